# Elaboration check: no latch, loop, undriven or multiply driven net, no initial value
set build $::env(BUILD)
set top rsl_top
set out build/elab/$build
file mkdir $out

# read_slang only says "Bad command" when a listed file is missing
proc check_list {path} {
  set handle [open $path]
  set entries [split [read $handle] "\n"]
  close $handle
  foreach entry $entries {
    set entry [string trim [regsub {//.*} $entry ""]]
    if {[string match "-f *" $entry]} {
      check_list [string trim [string range $entry 3 end]]
    } elseif {$entry ne "" && ![string match -* $entry] && ![file exists $entry]} {
      error "missing file in $path: $entry"
    }
  }
}
check_list rtl/rsl_${build}.f

yosys read_slang -f rtl/rsl_${build}.f --top $top
yosys hierarchy -check -top $top
yosys proc
yosys flatten

# read_slang ties an undriven variable or input to constant x through a $buf,
# which opt then folds away, so catch them here before check can miss them
yosys write_rtlil $out/flat.il
set handle [open $out/flat.il]
set rtlil [read $handle]
close $handle
set undriven [regexp -all -inline {cell \$buf \S+\n(?:\s+parameter [^\n]*\n)*\s+connect \\A [^\n]*'x[^\n]*\n\s+connect \\Y ([^\n]+)} $rtlil]
if {[llength $undriven]} {
  foreach {match net} $undriven {
    puts "undriven: $net"
  }
  error "[expr {[llength $undriven] / 2}] undriven nets"
}

# check -assert turns every finding (logic loop, undriven bit, multiple drivers) into an error.
# It runs before opt as well, which would remove undriven logic that feeds nothing.
yosys check -assert
yosys opt
yosys check -assert
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$_DLATCH_* t:\$_SR_*

# Synthesis drops these without a word, so the RTL must not depend on them
yosys select -assert-none a:init

yosys tee -o $out/stat.txt stat
