# Timing constraints for rsl_top, slow corner, times in ps
set period 1739
set input_max [expr {0.25 * $period}]
set input_min 20
set output_max [expr {0.25 * $period}]
set output_min 20

set num_ch [llength [get_ports adc_clk*]]
set num_lanes [expr {[llength [get_ports adc_data*]] / (12 * $num_ch)}]

# Clocks
create_clock -name clk -period $period [get_ports clk]
for {set c 0} {$c < $num_ch} {incr c} {
  create_clock -name adc_clk$c -period $period [get_ports "adc_clk\[$c\]"]
}

# Every ADC clock is mesochronous to clk and crosses only through rsl_sync
# stages and Gray-coded pointers, so the crossings are not timed as paths
for {set c 0} {$c < $num_ch} {incr c} {
  set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks adc_clk$c]
}

# Resets are excluded until layout buffers their trees, because before placement
# a reset net with thousands of sinks would swamp the data path report
set_false_path -from [get_ports {rst_n adc_rst_n*}]

# The acknowledges are asynchronous by contract and go straight into rsl_sync
set_false_path -from [get_ports {div_reset_ack trim_ack*}]

# ADC data pins, each channel on its own clock
for {set c 0} {$c < $num_ch} {incr c} {
  set ports [get_ports "adc_valid\[$c\]"]
  for {set bit [expr {12 * $num_lanes * $c}]} {$bit < 12 * $num_lanes * ($c + 1)} {incr bit} {
    lappend ports [get_ports "adc_data\[$bit\]"]
  }
  for {set bit [expr {$num_lanes * $c}]} {$bit < $num_lanes * ($c + 1)} {incr bit} {
    lappend ports [get_ports "adc_ovr\[$bit\]"]
  }
  set_input_delay -clock adc_clk$c -max $input_max $ports
  set_input_delay -clock adc_clk$c -min $input_min $ports
}

# Core data pins
set core_inputs [get_ports {sysref_phase* sysref_early* sysref_late* m_axis_tready* paddr* psel penable pwrite pwdata* pstrb* pprot*}]
set_input_delay -clock clk -max $input_max $core_inputs
set_input_delay -clock clk -min $input_min $core_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

set_load 1.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs]
