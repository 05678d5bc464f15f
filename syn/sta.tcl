# Setup timing of the synthesized netlist at the slow corner
set build $::env(BUILD)
set out build/synth/$build

suppress_msg 1212

foreach library [glob $out/lib/*.lib] {
  read_liberty $library
}
read_verilog $out/netlist.v
link_design rsl_top
read_sdc syn/rsl_top.sdc

check_setup -verbose -unconstrained_endpoints > $out/check_setup.rpt
report_checks -path_delay max -group_path_count 5 -fields {slew cap fanout} -digits 1 > $out/setup.rpt
foreach clock [all_clocks] {
  set name [get_name $clock]
  report_checks -path_delay max -path_group $name -group_path_count 5 -digits 1 > $out/setup_$name.rpt
  set handle [open $out/setup_$name.rpt]
  set text [read $handle]
  close $handle
  if {![string match "*slack*" $text]} {
    error "no setup path reported for clock $name"
  }
  puts "$name: [regexp -inline -- {-?[0-9.]+ +slack \([A-Z]+\)} $text]"
}
report_tns -digits 1
report_wns -digits 1
report_worst_slack -max -digits 1

# Clock domain crossings, each against its own maximum delay from the SDC
proc report_crossing {label file args} {
  report_checks -path_delay max {*}$args -fields {fanout} -digits 1 > $file
  set handle [open $file]
  set text [read $handle]
  close $handle
  if {![string match "*slack*" $text]} {
    error "no path reported for crossing $label"
  }
  puts "crossing $label: [regexp -inline -- {-?[0-9.]+ +slack \([A-Z]+\)} $text]"
}

proc cells_of_channel {cells channel} {
  set found {}
  foreach cell $cells {
    if {[string match "g_ch\\\[$channel\\\].*" [get_full_name $cell]]} {
      lappend found $cell
    }
  }
  if {$found == {}} {
    error "no crossing cells found for channel $channel"
  }
  return $found
}

set registers {ref_name =~ DFF*}
set core_sync [get_cells -filter $registers {*u_ingress.u_rd.u_sync_*.stage_q*}]
set adc_sync [get_cells -filter $registers {*u_ingress.u_wr.u_sync_*.stage_q*}]
set storage [get_cells -filter $registers {*u_ingress.u_ram.mem*}]
set head_tag [get_cells -quiet -filter $registers {*u_ingress.rd_head_first* *u_ingress.u_rd.head_first_q*}]

# Core registers other than the head tags, which have the shorter budget
set head_names {}
foreach cell $head_tag {
  lappend head_names [get_full_name $cell]
}
set beat_registers {}
foreach cell [all_registers -clock [get_clocks clk] -cells] {
  if {[lsearch -exact $head_names [get_full_name $cell]] < 0} {
    lappend beat_registers $cell
  }
}

foreach clock [all_clocks] {
  set name [get_name $clock]
  if {![regexp {^adc_clk([0-9]+)$} $name -> c]} {
    continue
  }
  set file $out/crossing_$name
  report_crossing "$name to clk, synchronizers" ${file}_sync_in.rpt \
    -from $clock -to [cells_of_channel $core_sync $c]
  report_crossing "$name to clk, storage to core registers" ${file}_storage.rpt \
    -from [cells_of_channel $storage $c] -to $beat_registers
  report_crossing "$name to clk, storage to head tag" ${file}_head.rpt \
    -from [cells_of_channel $storage $c] -to [cells_of_channel $head_tag $c]
  report_crossing "$name to clk, all" ${file}_in.rpt -from $clock -to [get_clocks clk]
  report_crossing "clk to $name, synchronizers" ${file}_sync_out.rpt \
    -from [get_clocks clk] -to [cells_of_channel $adc_sync $c]
  report_crossing "clk to $name, all" ${file}_out.rpt -from [get_clocks clk] -to $clock
}
