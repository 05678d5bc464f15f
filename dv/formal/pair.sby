# Pair-mode merge of two rsl_framer ports, eight lanes, symbolic P up to 2^24
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -G NUM_LANES=8 --top rsl_pair_formal rsl_pkg.sv rsl_beat_if.sv rsl_framer.sv rsl_pair_formal.sv
prep -top rsl_pair_formal

[files]
rtl/pkg/rsl_pkg.sv
rtl/if/rsl_beat_if.sv
rtl/core/rsl_framer.sv
dv/formal/rsl_pair_formal.sv
