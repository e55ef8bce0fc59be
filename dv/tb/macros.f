+define+CAR_RAM_MACROS
-F ../models/files.f
-F files.f
