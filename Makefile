# Roselite-TIADC flow targets
BUILD ?= small large
TOP := rsl_top
PYTHON ?= python3
TEST_ARGS ?=

export TMPDIR ?= /tmp

.PHONY: all lint elab test synth units mutants-ci coverage formal clean

all: lint test elab

# Lint
lint: $(addprefix lint-,$(BUILD))

lint-%:
	verilator --lint-only --quiet -Wall --top-module $(TOP) rtl/lint/verilator_waivers.vlt -f rtl/rsl_$*.f -f rtl/rsl_check.f
	slang -q --top $(TOP) -Werror -f rtl/lint/slang_waivers -f rtl/rsl_$*.f -f rtl/rsl_check.f
	@echo "lint $*: clean"

# Elaboration
elab: $(addprefix elab-,$(BUILD))

elab-%:
	@mkdir -p build/elab/$*
	BUILD=$* yosys -q -l build/elab/$*/elab.log -c syn/elab.tcl
	@echo "elab $*: no latch, loop, undriven or multiply driven net, no initial value"

# Simulation
# COVERAGE=1 builds the models with coverage and keeps the data for make coverage RERUN=0.
# It is not exported, because cocotb reads COVERAGE from the environment for Python coverage.
COVERAGE ?= 0
unexport COVERAGE
RUN_OPTIONS = $(if $(filter 1,$(COVERAGE)),--coverage) $(addprefix --build ,$(BUILD)) $(TEST_ARGS)

test:
	$(PYTHON) dv/run.py $(RUN_OPTIONS)

# Coverage, one report per build
# Test failures are left to the test target, so the report is still written when a test fails.
# RERUN=0 reads the data that make test COVERAGE=1 left instead of running the suite again.
RERUN ?= 1

coverage:
	@command -v verilator_coverage > /dev/null || { echo "coverage: verilator_coverage not found"; exit 1; }
ifeq ($(RERUN),1)
	-$(PYTHON) dv/run.py --coverage $(addprefix --build ,$(BUILD)) $(TEST_ARGS)
endif
	$(PYTHON) dv/coverage/report.py $(BUILD)

# Synthesis and timing at the slow corner
synth: $(addprefix synth-,$(BUILD))

synth-%:
	@mkdir -p build/synth/$*
	BUILD=$* yosys -q -l build/synth/$*/yosys.log -c syn/synth.tcl
	BUILD=$* sta -no_init -no_splash -exit syn/sta.tcl > build/synth/$*/sta.log
	@grep -E " cells$$|Chip area" build/synth/$*/cells.txt || { echo "synth $*: no cell or area report"; exit 1; }
	@grep -E "^(clk|adc_clk[0-9]+):" build/synth/$*/sta.log || { echo "synth $*: no per-clock setup report"; exit 1; }
	@grep -E "^(wns|tns|worst slack) max" build/synth/$*/sta.log || { echo "synth $*: no WNS or TNS"; exit 1; }

# Cells and area by unit, outside CI
units: $(addprefix units-,$(BUILD))

units-%:
	@mkdir -p build/synth/$*
	BUILD=$* yosys -q -l build/synth/$*/units.log -c syn/units.tcl > build/synth/$*/units.out 2>&1
	@grep -A 40 "Count including submodules" build/synth/$*/units.txt | grep -E "rsl_" || { echo "units $*: no hierarchy report"; exit 1; }

# Mutants marked for CI
mutants-ci:
	PYTHON=$(PYTHON) dv/mutants/run.sh --ci

# Formal proofs. Every task runs, and any failed or undecided one fails the target.
# The list is longest first, so that the long proofs do not start last.
FORMAL_TASKS ?= trim:bmc align:bmc ingress:bmc_no_midrun_reset ingress:cover align:cover \
	offer:prove offer:cover ingress:bmc pair:prove correction:prove trim:cover \
	framer:single framer:pair_lower framer:pair_upper framer:cover \
	pair:cover correction:cover

# FORMAL_PARALLEL tasks run at once, each on one core. Each task gets a session of its own, because
# the kernel shares the cores between sessions and every test process of make test has its own.
FORMAL_PARALLEL ?= 1

formal:
	@mkdir -p build/formal
	@$(MAKE) --no-print-directory -k -j $(FORMAL_PARALLEL) $(addprefix formal-task-,$(subst :,@,$(FORMAL_TASKS))) \
	  || { echo "formal: failed or undecided tasks above"; exit 1; }

formal-task-%:
	@job='$*'; unit=$${job%%@*}; task=$${job#*@}; log=build/formal/$${unit}_$${task}.log; \
	start=$$(date +%s); \
	setsid -w sby -f -d build/formal/$${unit}_$${task} dv/formal/$${unit}.sby $${task} > $$log 2>&1; \
	result=$$(grep -o 'DONE ([A-Z]*' $$log | tail -1 | cut -c7-); \
	echo "formal $${unit}:$${task}: $${result:-no result} ($$(( $$(date +%s) - start )) s)"; \
	grep -q 'DONE (PASS' $$log

clean:
	rm -rf build

# Layout unit by unit, and the gate-level checks, outside CI
PNR_UNITS := channel regs align stats qual seq rule
UNIT ?= $(PNR_UNITS)
NUM_CORES ?= 3

.PHONY: pnr gate

ASAP7_CELLS := $(foreach name,SEQ_RVT_TT_220101 SIMPLE_RVT_TT_201020 AO_RVT_TT_201020 OA_RVT_TT_201020 INVBUF_RVT_TT_201020,\
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_$(name).v)

pnr:
	@mkdir -p build/pnr
	@failed=""; \
	for unit in $(UNIT); do \
	  echo "pnr $$unit: running, log in build/pnr/$$unit.log"; \
	  $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk UNIT=$$unit \
	    WORK_HOME=$(CURDIR)/build/pnr NUM_CORES=$(NUM_CORES) > build/pnr/$$unit.log 2>&1 || failed="$$failed $$unit"; \
	done; \
	$(PYTHON) syn/pnr_report.py build/pnr $(UNIT) || failed="$$failed report"; \
	if [ -n "$$failed" ]; then echo "pnr: failed:$$failed"; exit 1; fi

build/synth/small/netlist.v:
	$(MAKE) synth-small

gate: build/synth/small/netlist.v
	@mkdir -p build/gate
	iverilog -g2012 -o build/gate/reset.vvp -s rsl_gate_reset_tb dv/gate/rsl_gate_reset_tb.sv $< $(ASAP7_CELLS) 2> build/gate/iverilog.log
	vvp -n build/gate/reset.vvp > build/gate/reset.log
	@cat build/gate/reset.log
	@grep -q "gate reset: PASS" build/gate/reset.log || { echo "gate: reset check failed"; exit 1; }
	$(PYTHON) dv/gate/run_top.py --netlist $< --module test_datapath --test test_ramp
	$(PYTHON) dv/gate/run_top.py --netlist $< --module test_ramp_lock --test test_ramp_through_lock
	$(PYTHON) dv/gate/run_top.py --netlist $< --module test_align --test test_error_retry_relock
	$(PYTHON) dv/gate/run_top.py --netlist $< --module test_align --test test_gap_and_period_error_after_lock
	$(PYTHON) dv/gate/run_top.py --netlist $< --module test_tap --test test_tap_gain_step
