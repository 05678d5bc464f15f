-GNUM_CH=4
-GNUM_LANES=8
-GPAIR_EN=1
rtl/pkg/rsl_pkg.sv
rtl/if/rsl_beat_if.sv
rtl/if/rsl_coef_if.sv
rtl/if/rsl_align_if.sv
rtl/if/rsl_csr_if.sv
rtl/lib/rsl_sync.sv
