+incdir+.
car_ref_pkg.sv
