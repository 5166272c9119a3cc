-GP=64
-GVARIANT=0
-f rtl/core.f
-f rtl/metro_cd.f
