-GP=64
-GVARIANT=1
-f rtl/core.f
