# Layout constraints shared by every unit wrapper, times in ps
set period 1739
set input_max [expr {0.25 * $period}]

# Every core input of a unit is launched by a flop of a neighbouring unit on
# the same clock tree, so its earliest arrival includes that tree's insertion
# delay. Without it, a unit whose inputs feed flops directly (the sequencer
# latches its whole configuration) asks for thousands of hold buffers.
set clock_insertion_min 150
set input_min [expr {20 + $clock_insertion_min}]
set output_max [expr {0.25 * $period}]
set output_min 20

# Clocks
create_clock -name clk -period $period [get_ports clk]
set adc_ports {}
if {[llength [get_ports -quiet adc_clk]] > 0} {
  create_clock -name adc_clk -period $period [get_ports adc_clk]
  set adc_ports [get_ports {adc_valid adc_data* adc_ovr*}]

  # The ADC clock is mesochronous to clk with an unknown phase. Crossings go
  # through rsl_sync stages and Gray pointers, and the buffer words are read
  # only after their pointer has crossed, so each crossing gets a datapath
  # limit of one core period and no hold check.
  set_max_delay -ignore_clock_latency $period -from [get_clocks adc_clk] -to [get_clocks clk]
  set_max_delay -ignore_clock_latency $period -from [get_clocks clk] -to [get_clocks adc_clk]
  set_false_path -hold -from [get_clocks adc_clk] -to [get_clocks clk]
  set_false_path -hold -from [get_clocks clk] -to [get_clocks adc_clk]
}

# Inputs
set core_inputs {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {$name in {clk adc_clk} || $port in $adc_ports} {
    continue
  }
  if {$name eq "adc_rst_n"} {
    set_input_delay -clock adc_clk -max $input_max $port
    set_input_delay -clock adc_clk -min $input_min $port
  } else {
    lappend core_inputs $port
  }
}
set_input_delay -clock clk -max $input_max $core_inputs
set_input_delay -clock clk -min $input_min $core_inputs
if {[llength $adc_ports] > 0} {
  set_input_delay -clock adc_clk -max $input_max $adc_ports
  set_input_delay -clock adc_clk -min $input_min $adc_ports
}

# The acknowledges are asynchronous by contract and go straight into rsl_sync
set_false_path -from [get_ports -quiet {div_reset_ack trim_ack*}]

# Outputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

set_load 1.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs]
