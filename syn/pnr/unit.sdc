# Layout constraints shared by every unit wrapper, times in ps
set period 1739
set input_max [expr {0.25 * $period}]
set input_min 20
set output_max [expr {0.25 * $period}]
set output_min 20

# Input ports of each wrapper, split into pins of rsl_top and ports that a
# neighbouring unit drives. An input in neither list stops the flow, so a new
# port is never given the clock insertion credit by default.
set top_pins [dict create \
  rsl_pnr_align {clk rst_n sysref_phase sysref_early sysref_late div_reset_ack} \
  rsl_pnr_channel {clk rst_n adc_clk adc_rst_n adc_valid adc_data adc_ovr m_axis_tready} \
  rsl_pnr_regs {clk rst_n paddr psel penable pwrite pwdata pstrb pprot} \
  rsl_pnr_seq {clk rst_n trim_ack} \
  rsl_pnr_qual {clk rst_n} \
  rsl_pnr_stats {clk rst_n} \
  rsl_pnr_rule {clk rst_n}]

set unit_ports [dict create \
  rsl_pnr_align {
    align_cfg cmd_align_start cmd_align_stop cmd_relock cmd_sysref_arm skew_cfg
    wr_running wr_flushed wr_restarted wr_writing wr_late rd_released rd_head_first
    rd_occupancy rd_mark_pop rd_occ_samples evt_slip evt_overflow evt_underflow evt_lost
  } \
  rsl_pnr_channel {
    ramp_en frame_len_m1 mframe_len_m1 ch_enable align_mode flush restart_arm
    start_point start_valid release_pulse aligned coef_update coef_offset coef_gain
    coef_tap partner_valid partner_sample partner_ramp pair_mode
  } \
  rsl_pnr_regs {
    frame_boundary align_status sysref_status ch_running skew_stat coef_active_offset
    coef_active_gain coef_active_tap trim_active cal_status evt_global evt_lock
    evt_ingress evt_drop evt_drift evt_cal evt_cal_window
  } \
  rsl_pnr_seq {
    stats_busy stats_started stats_done stats_discarded stats_finished stats_read_data
    qual_read_en qual_read_subadc qual_read_quantity qual_busy qual_done qual_reasons
    qual_arith_request qual_arith_operate qual_arith_load qual_arith_base qual_arith_x
    qual_arith_negate_x qual_arith_y qual_arith_negate_y qual_arith_mult_a
    qual_arith_mult_b rule_busy rule_done rule_step_valid rule_step rule_gated
    rule_read_en rule_read_subadc rule_read_quantity coef_active_offset
    coef_active_gain coef_active_tap manual_tap coef_pending coef_swapped pair_mode
    ch_enabled ch_running cal_cfg manual_trim_code commit_applied frame_boundary
    frame_boundary_ahead
  } \
  rsl_pnr_qual {
    start full band pair_mode window_log2_m10 qual_ovr_thresh qual_power_thresh
    qual_tone_c read_data drift_busy drift arith_result arith_product
  } \
  rsl_pnr_stats {
    beat_valid beat_sample beat_ovr beat_mark beat_mark_lane beat_first beat_ramp
    beat_index beat_aligned beat_pair coef_pending coef_swapped enable request kind lag
    window_log2_m10 pair_mode take read_en read_subadc read_quantity
  } \
  rsl_pnr_rule {clear start set lag taps spread read_data}]

set design [expr {[info exists ::env(DESIGN_NAME)] ? $::env(DESIGN_NAME) : ""}]
if {![dict exists $top_pins $design]} {
  error "unit.sdc: no port lists for design '$design'"
}
set unit_top_pins [dict get $top_pins $design]
set unit_internal [dict get $unit_ports $design]

# Clocks
create_clock -name clk -period $period [get_ports clk]
if {[llength [get_ports -quiet adc_clk]] > 0} {
  create_clock -name adc_clk -period $period [get_ports adc_clk]

  # The ADC clock is mesochronous to clk with an unknown phase. Crossings go
  # through rsl_sync stages and Gray pointers, and the buffer words are read
  # only after their pointer has crossed, so each crossing gets a datapath
  # limit of one core period and no hold check.
  set_max_delay -ignore_clock_latency $period -from [get_clocks adc_clk] -to [get_clocks clk]
  set_max_delay -ignore_clock_latency $period -from [get_clocks clk] -to [get_clocks adc_clk]
  set_false_path -hold -from [get_clocks adc_clk] -to [get_clocks clk]
  set_false_path -hold -from [get_clocks clk] -to [get_clocks adc_clk]
}

# Sort the inputs
set core_pins {}
set adc_pins {}
set internal_ports {}
set seen {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  regsub {\[[0-9]+\]$} $name {} base
  lappend seen $base
  if {$base in {clk adc_clk}} {
    continue
  } elseif {$base in $unit_top_pins} {
    if {[string match adc_* $base]} {
      lappend adc_pins $port
    } else {
      lappend core_pins $port
    }
  } elseif {$base in $unit_internal} {
    lappend internal_ports $port
  } else {
    error "unit.sdc: input $name of $design is in neither port list"
  }
}
foreach base [concat $unit_top_pins $unit_internal] {
  if {$base ni $seen} {
    error "unit.sdc: listed input $base is not a port of $design"
  }
}

# Pins of rsl_top keep the block's own constraints
set_input_delay -clock clk -max $input_max $core_pins
set_input_delay -clock clk -min $input_min $core_pins
if {[llength $adc_pins] > 0} {
  set_input_delay -clock adc_clk -max $input_max $adc_pins
  set_input_delay -clock adc_clk -min $input_min $adc_pins
}

# An internal port is launched by a flop of a neighbouring unit on the same
# clock tree, so its arrival includes that tree's insertion delay. We measure
# it from the clock pin of a register of this unit that drives an output,
# which stands in for the neighbour's launching flop. With ideal clocks the
# reference adds nothing, and after clock tree synthesis each corner adds its
# own propagated latency. Without the credit the sequencer, which latches its
# whole configuration straight from its ports, asks for thousands of hold
# buffers. OpenSTA keeps one reference pin per port and clock edge, so the
# maximum delay is measured from it as well.
if {[llength $internal_ports] > 0} {
  set clock_pins [dict create]
  foreach pin [all_registers -clock [get_clocks clk] -clock_pins] {
    dict set clock_pins [get_full_name [get_cells -of_objects $pin]] $pin
  }
  set launch_regs {}
  foreach port [all_outputs] {
    set net [get_nets -quiet [get_full_name $port]]
    foreach driver [get_pins -quiet -of_objects $net -filter "direction == output"] {
      set cell [get_full_name [get_cells -of_objects $driver]]
      if {[dict exists $clock_pins $cell]} {
        lappend launch_regs $cell
      }
    }
  }
  if {[llength $launch_regs] == 0} {
    error "unit.sdc: no register of $design drives an output, so there is no reference pin"
  }
  set reference_pin [dict get $clock_pins [lindex [lsort $launch_regs] 0]]

  set_input_delay -clock clk -max $input_max $internal_ports
  set_input_delay -clock clk -min $input_min -reference_pin $reference_pin $internal_ports
}

# The acknowledges are asynchronous by contract and go straight into rsl_sync
set_false_path -from [get_ports -quiet {div_reset_ack trim_ack*}]

# Outputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

set_load 1.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs]
