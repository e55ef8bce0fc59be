-F ../../rtl/car.f
-F ../ref/files.f
+incdir+.
-F ../common/files.f
car_tb_pkg.sv
car_tb.sv
