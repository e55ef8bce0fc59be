+define+CAR_RAM_MACROS
+incdir+../../../rtl
../../../rtl/car_ram_1r1w.sv
-F ../../models/files.f
car_ram_check.sv
car_ram_model_check.sv
car_ram_tb.sv
