# Coefficient swap and raw neighbours of rsl_correction, four lanes
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -G NUM_LANES=4 --top rsl_correction_formal rsl_pkg.sv rsl_beat_if.sv rsl_coef_if.sv rsl_corr_lane.sv rsl_correction.sv rsl_correction_formal.sv
prep -top rsl_correction_formal
# The fold of the pending set is free, so the proof holds for any h
cutpoint w:u_correction.pending_h

[files]
rtl/pkg/rsl_pkg.sv
rtl/if/rsl_beat_if.sv
rtl/if/rsl_coef_if.sv
rtl/core/rsl_corr_lane.sv
rtl/core/rsl_correction.sv
dv/formal/rsl_correction_formal.sv
