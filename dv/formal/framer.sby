# rsl_framer hold-and-drop, one port of two lanes
[tasks]
single
pair_upper
pair_lower
cover

[options]
single: mode prove
single: depth 12
pair_upper: mode prove
pair_upper: depth 12
pair_lower: mode prove
pair_lower: depth 12
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
single: read_slang -G PAIR_EN=0 -G UPPER=0 --top rsl_framer_formal rsl_pkg.sv rsl_beat_if.sv rsl_framer.sv rsl_framer_formal.sv
pair_upper: read_slang -G PAIR_EN=1 -G UPPER=1 --top rsl_framer_formal rsl_pkg.sv rsl_beat_if.sv rsl_framer.sv rsl_framer_formal.sv
pair_lower: read_slang -G PAIR_EN=1 -G UPPER=0 --top rsl_framer_formal rsl_pkg.sv rsl_beat_if.sv rsl_framer.sv rsl_framer_formal.sv
cover: read_slang -G PAIR_EN=0 -G UPPER=0 --top rsl_framer_formal rsl_pkg.sv rsl_beat_if.sv rsl_framer.sv rsl_framer_formal.sv
prep -top rsl_framer_formal

[files]
rtl/pkg/rsl_pkg.sv
rtl/if/rsl_beat_if.sv
rtl/core/rsl_framer.sv
dv/formal/rsl_framer_formal.sv
