# Coefficient offers of rsl_cal_sequencer, four lanes, update datapath cut out
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang -G NUM_LANES=4 --top rsl_offer_formal rsl_pkg.sv rsl_stats_if.sv rsl_coef_if.sv rsl_trim_if.sv rsl_cal_arith_if.sv rsl_cal_tap_if.sv rsl_mult.sv rsl_cal_mult.sv rsl_cal_bw_mult.sv rsl_cal_wide.sv rsl_cal_gears.sv rsl_cal_skew_if.sv rsl_cal_apply.sv rsl_cal_skew.sv rsl_cal_stop.sv rsl_cal_update.sv rsl_cal_lags.sv rsl_cal_share.sv rsl_cal_sets.sv rsl_cal_sequencer.sv rsl_offer_formal.sv
prep -top rsl_offer_formal
# Every net of the update datapath becomes free
cutpoint w:u_sequencer.u_update.* w:*.clk %d
# The settle counter is free too, so that the covers reach RUN within their
# depth instead of after the 256-cycle wait. A free counter only adds behaviour.
cutpoint w:u_sequencer.settle_q
setundef -undriven -anyseq

[files]
rtl/pkg/rsl_pkg.sv
rtl/if/rsl_stats_if.sv
rtl/if/rsl_coef_if.sv
rtl/if/rsl_trim_if.sv
rtl/if/rsl_cal_arith_if.sv
rtl/if/rsl_cal_tap_if.sv
rtl/lib/rsl_mult.sv
rtl/core/rsl_cal_mult.sv
rtl/core/rsl_cal_bw_mult.sv
rtl/core/rsl_cal_wide.sv
rtl/core/rsl_cal_gears.sv
rtl/core/rsl_cal_apply.sv
rtl/if/rsl_cal_skew_if.sv
rtl/core/rsl_cal_skew.sv
rtl/core/rsl_cal_stop.sv
rtl/core/rsl_cal_update.sv
rtl/core/rsl_cal_lags.sv
rtl/core/rsl_cal_share.sv
rtl/core/rsl_cal_sets.sv
rtl/core/rsl_cal_sequencer.sv
dv/formal/rsl_offer_formal.sv
