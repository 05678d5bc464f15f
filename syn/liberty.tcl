# ASAP7 RVT slow-corner libraries and cell exclusions, shared by the synthesis scripts
set library_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
file mkdir $out/lib

# abc cannot read compressed Liberty, so unpack the slow-corner libraries first.
# Each file is renamed into place, because another run of the same build may
# be reading it.
set liberty {}
foreach name {AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123} {
  set target $out/lib/asap7sc7p5t_$name.lib
  set partial $target.[pid]
  if {[file exists $library_dir/asap7sc7p5t_$name.lib.gz]} {
    exec gzip -dc $library_dir/asap7sc7p5t_$name.lib.gz > $partial
  } else {
    file copy -force $library_dir/asap7sc7p5t_$name.lib $partial
  }
  file rename -force $partial $target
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

# Without a driver and a load abc leaves high-fanout nets unbuffered (load as in the platform config)
set handle [open $out/abc.constr.[pid] w]
puts $handle "set_driving_cell BUFx2_ASAP7_75t_R"
puts $handle "set_load 3.898"
close $handle
file rename -force $out/abc.constr.[pid] $out/abc.constr
