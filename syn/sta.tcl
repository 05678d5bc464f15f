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
