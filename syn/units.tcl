# Cells and area of rsl_top by unit, ASAP7 RVT at the slow corner. Each unit
# keeps its boundary and everything below it is flattened into it, so nothing
# is optimized across a unit boundary and the sum can exceed the flat figure.
set build $::env(BUILD)
set top rsl_top
set period 1739
set out build/synth/$build
source syn/liberty.tcl

yosys read_slang -f rtl/rsl_${build}.f --top $top --keep-hierarchy
yosys hierarchy -top $top

# One instance of a unit is one module here, named after its path
set units {rsl_ingress rsl_correction rsl_framer rsl_sysref_capture rsl_align_fsm rsl_skew_monitor
  rsl_apb_regs rsl_stats_engine rsl_qualifier rsl_cal_sequencer rsl_trim_ctrl}
foreach unit $units {
  yosys setattr -mod -set keep_hierarchy 1 $unit\$*
}

yosys synth -top $top -flatten -noabc
yosys opt -purge
yosys dfflibmap {*}$liberty {*}$dont_use
yosys opt
yosys abc -D $period -constr $out/abc.constr {*}$liberty {*}$dont_use
yosys opt_clean -purge

yosys tee -o $out/units.txt stat {*}$liberty
