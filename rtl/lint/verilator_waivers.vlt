`verilator_config
// Every waiver carries its reason on the line above it.

// The package holds register offsets and field constants for software and the testbench as well, so not every one is read by RTL
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/rsl_pkg.sv"

// The bandwidth rule's formats are shared by both halves, and each half reads only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/rsl_bw_pkg.sv"

// The back half's formats are read only where the rule engine is instantiated, which a top without it does not do
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/rsl_bw_back_pkg.sv"

// Restart and writing status of each write side are synchronized for testbenches to observe; the FSM sequences on wr_late and the release checks instead
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/rsl_align_if.sv" -match "*'wr_restarted'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/rsl_align_if.sv" -match "*'wr_writing'*"

// The corrected beat keeps the whole beat layout, and the framer has no use for the first-word and ramp flags
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/rsl_beat_if.sv" -match "*'first'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/rsl_beat_if.sv" -match "*'ramp'*"

// A build without pair mode never reads the beat's pair flag
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/rsl_beat_if.sv" -match "*'pair'*"

