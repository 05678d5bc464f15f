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

# Clock domain crossings
#
# Every ADC clock has the frequency of clk and an unknown, drifting phase, so
# the edge relation that STA assumes between them means nothing. Each crossing
# is given a maximum delay of its own instead, with clock latency left out so
# that the figure stays a data path budget after clock tree synthesis. A path
# into a synchronizer first stage, or from a quasi-static setting that its
# synchronized qualifier guards, gets one core period.
#
# The elastic buffer storage is read through an asynchronous mux. A word is
# written at least two core cycles before the read side can pop it, because
# its Gray write pointer must first pass both synchronizer flops, so the beat
# registers have two periods. The registered head tag samples the head word
# every cycle and is used as soon as the occupancy counts the word, which
# leaves it one period.
#
# Hold is not checked across the domains. A synchronizer first stage takes
# any arrival time, and a storage word is stable for cycles around its read.
set storage [get_cells -filter {ref_name =~ DFF*} {*u_ingress.u_ram.mem*}]
# The head tag is named after its output port in our netlist and after its
# register in the layout flow's
set head_tag [get_cells -quiet -filter {ref_name =~ DFF*} {*u_ingress.rd_head_first* *u_ingress.u_rd.head_first_q*}]
if {[llength $storage] == 0 || [llength $head_tag] != $num_ch} {
  error "elastic buffer storage or head tag registers not found"
}

for {set c 0} {$c < $num_ch} {incr c} {
  set_max_delay $period -ignore_clock_latency -from [get_clocks adc_clk$c] -to [get_clocks clk]
  set_max_delay $period -ignore_clock_latency -from [get_clocks clk] -to [get_clocks adc_clk$c]
  set_false_path -hold -from [get_clocks adc_clk$c] -to [get_clocks clk]
  set_false_path -hold -from [get_clocks clk] -to [get_clocks adc_clk$c]
}
set_max_delay [expr {2 * $period}] -ignore_clock_latency -from $storage -to [get_clocks clk]
set_max_delay $period -ignore_clock_latency -from $storage -to $head_tag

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
