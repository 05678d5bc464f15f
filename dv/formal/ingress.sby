# rsl_ingress elastic buffer on two free-running clocks (multiclock)
[tasks]
bmc
bmc_no_midrun_reset
cover

[options]
multiclock on
bmc: mode bmc
bmc: depth 32
bmc_no_midrun_reset: mode bmc
bmc_no_midrun_reset: depth 52
cover: mode cover
cover: depth 48

[engines]
bmc: abc bmc3
bmc_no_midrun_reset: abc bmc3
cover: smtbmc yices

[script]
bmc: read_slang -G NUM_LANES=2 --top rsl_ingress_formal rsl_pkg.sv rsl_sync.sv rsl_dc_ram.sv rsl_align_if.sv rsl_beat_if.sv rsl_ingress_wr.sv rsl_ingress_rd.sv rsl_ingress.sv rsl_ingress_formal_chk.sv rsl_ingress_formal.sv
cover: read_slang -G NUM_LANES=2 --top rsl_ingress_formal rsl_pkg.sv rsl_sync.sv rsl_dc_ram.sv rsl_align_if.sv rsl_beat_if.sv rsl_ingress_wr.sv rsl_ingress_rd.sv rsl_ingress.sv rsl_ingress_formal_chk.sv rsl_ingress_formal.sv
bmc_no_midrun_reset: read_slang -D INGRESS_INVARIANTS -G NUM_LANES=2 -G MIDRUN_RESETS=0 --top rsl_ingress_formal rsl_pkg.sv rsl_sync.sv rsl_dc_ram.sv rsl_align_if.sv rsl_beat_if.sv rsl_ingress_wr.sv rsl_ingress_rd.sv rsl_ingress.sv rsl_ingress_formal_chk.sv rsl_ingress_formal.sv
prep -top rsl_ingress_formal

[files]
rtl/pkg/rsl_pkg.sv
rtl/lib/rsl_sync.sv
rtl/lib/rsl_dc_ram.sv
rtl/if/rsl_align_if.sv
rtl/if/rsl_beat_if.sv
rtl/core/rsl_ingress_wr.sv
rtl/core/rsl_ingress_rd.sv
rtl/core/rsl_ingress.sv
dv/formal/rsl_ingress_formal_chk.sv
dv/formal/rsl_ingress_formal.sv
