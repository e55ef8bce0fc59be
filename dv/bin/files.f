-F ../../rtl/car_bin.f
-F tb.f
