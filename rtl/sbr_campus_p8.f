-GP=8
-GVARIANT=1
-f rtl/core.f
