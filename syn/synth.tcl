# Synthesis of rsl_top on ASAP7 RVT at the slow corner
set build $::env(BUILD)
set top rsl_top
set period 1739
set out build/synth/$build
set library_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
file mkdir $out/lib

# abc cannot read compressed Liberty, so unpack the slow-corner libraries first
set liberty {}
foreach name {AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123} {
  set target $out/lib/asap7sc7p5t_$name.lib
  if {[file exists $library_dir/asap7sc7p5t_$name.lib.gz]} {
    exec gzip -dc $library_dir/asap7sc7p5t_$name.lib.gz > $target
  } else {
    file copy -force $library_dir/asap7sc7p5t_$name.lib $target
  }
  lappend liberty -liberty $target
}

# Same exclusions as the platform: fractional drive cells, scan flops and clock gates
set dont_use {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $pattern
}

foreach {option file} $liberty {
  yosys read_liberty -lib $file
}
yosys read_slang -f rtl/rsl_${build}.f --top $top
yosys synth -top $top -flatten -noabc
yosys opt -purge

# Mapping
yosys dfflibmap {*}$liberty {*}$dont_use
yosys opt

# Without a driver and a load abc leaves high-fanout nets unbuffered (load as in the platform config)
set handle [open $out/abc.constr w]
puts $handle "set_driving_cell BUFx2_ASAP7_75t_R"
puts $handle "set_load 3.898"
close $handle
yosys abc -D $period -constr $out/abc.constr {*}$liberty {*}$dont_use
yosys opt_clean
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys setundef -zero
yosys insbuf -buf BUFx2_ASAP7_75t_R A Y
yosys opt_clean -purge
yosys check -assert -mapped

# Name cells after their nets so that timing paths can be read
yosys autoname

# Reports and netlist
yosys tee -o $out/cells.txt stat {*}$liberty
yosys write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
