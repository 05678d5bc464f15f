# Trim bus and update handshake of rsl_trim_ctrl, two lanes per channel, acknowledge timeout up to 2.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 72
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
bmc: read_slang -G NUM_LANES=2 --top rsl_trim_formal rsl_pkg.sv rsl_sync.sv rsl_csr_if.sv rsl_trim_if.sv rsl_trim_ctrl.sv rsl_trim_formal.sv
cover: read_slang -G NUM_LANES=2 --top rsl_trim_formal rsl_pkg.sv rsl_sync.sv rsl_csr_if.sv rsl_trim_if.sv rsl_trim_ctrl.sv rsl_trim_formal.sv
prep -top rsl_trim_formal
# Interface signals that the controller does not drive or read become free
setundef -undriven -anyseq

[files]
rtl/pkg/rsl_pkg.sv
rtl/lib/rsl_sync.sv
rtl/if/rsl_csr_if.sv
rtl/if/rsl_trim_if.sv
rtl/core/rsl_trim_ctrl.sv
dv/formal/rsl_trim_formal.sv
