-GNUM_CH=4
-GNUM_LANES=8
-GPAIR_EN=1
-f rtl/rsl_sources.f
