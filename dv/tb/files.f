-F ../../rtl/car.f
-F ../ref/files.f
+incdir+.
car_tb_pkg.sv
car_tb.sv
