# Synthesis of rsl_top on ASAP7 RVT at the slow corner
set build $::env(BUILD)
set top rsl_top
set period 1739
set out build/synth/$build
source syn/liberty.tcl

yosys read_slang -f rtl/rsl_${build}.f --top $top
yosys synth -top $top -flatten -noabc
yosys opt -purge

# Mapping
yosys dfflibmap {*}$liberty {*}$dont_use
yosys opt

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
