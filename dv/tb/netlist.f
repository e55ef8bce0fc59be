+incdir+../../rtl
../../rtl/car_pkg.sv
-F ../ref/files.f
-F ../models/files.f
+incdir+.
-F ../common/files.f
car_tb_pkg.sv
car_tb.sv
