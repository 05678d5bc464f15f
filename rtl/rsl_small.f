-GNUM_CH=2
-GNUM_LANES=4
-GPAIR_EN=0
-f rtl/rsl_sources.f
