-F ../../rtl/car_tex.f
-F tb.f
