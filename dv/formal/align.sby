# Divider reset handshake of rsl_align_fsm, small build
[tasks]
bmc
cover

[options]
bmc: mode bmc
# A request rises in step 14 at the earliest, and 56 is the least depth in
# which that request's wait can run past the progress bound of 40 cycles
bmc: depth 56
cover: mode cover
cover: depth 40

[engines]
# Bitwuzla finishes the depth-56 check in about half the time yices takes
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -G ACK_TIMEOUT=2 --top rsl_align_formal rsl_pkg.sv rsl_sync.sv rsl_align_if.sv rsl_sysref_if.sv rsl_csr_if.sv rsl_align_setup.sv rsl_timebase.sv rsl_align_fsm.sv rsl_align_formal.sv
prep -top rsl_align_formal

[files]
rtl/pkg/rsl_pkg.sv
rtl/lib/rsl_sync.sv
rtl/if/rsl_align_if.sv
rtl/if/rsl_sysref_if.sv
rtl/if/rsl_csr_if.sv
rtl/core/rsl_align_setup.sv
rtl/core/rsl_timebase.sv
rtl/core/rsl_align_fsm.sv
dv/formal/rsl_align_formal.sv
