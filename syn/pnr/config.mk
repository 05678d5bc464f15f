# OpenROAD flow settings for one layout unit, chosen by UNIT
UNIT ?= channel
PROJECT_DIR := $(abspath $(dir $(DESIGN_CONFIG))/../..)

export PLATFORM = asap7
export DESIGN_NICKNAME = $(UNIT)

export DESIGN_NAME = rsl_pnr_$(UNIT)
WRAPPER := $(PROJECT_DIR)/syn/pnr/rsl_pnr_$(UNIT).sv

export VERILOG_FILES = $(addprefix $(PROJECT_DIR)/,$(shell grep -v '^//' $(PROJECT_DIR)/rtl/rsl_sources.f)) $(WRAPPER)

# One group's statistics engine is about 58,000 cells at four lanes and the
# sequencer with its update datapath about 46,000, past what routes here, so
# both are laid out at two lanes per channel
ifneq ($(filter stats seq,$(UNIT)),)
export VERILOG_TOP_PARAMS = NUM_LANES 2
endif

export SDC_FILE = $(PROJECT_DIR)/syn/pnr/unit.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# The statistics window's taper table is a 512 x 16 ROM that maps to logic,
# but the flow counts it against the RAM limit
export SYNTH_MEMORY_MAX_BITS = 8192

# Timing corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement. The register block has about 1,500 ports for 10,000
# cells and the alignment unit about 430 for 11,000, and at the usual
# utilization the router cannot reach all their pins.
ifeq ($(UNIT),regs)
export CORE_UTILIZATION ?= 12
else ifeq ($(UNIT),align)
export CORE_UTILIZATION ?= 25
else ifeq ($(UNIT),seq)
# The update datapath's wide adders and multipliers left about 10,800
# violations after the router's first pass at 45% and density 0.60
export CORE_UTILIZATION ?= 30
export PLACE_DENSITY ?= 0.45
else
export CORE_UTILIZATION ?= 45
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60
export TNS_END_PERCENT = 100

# Slack per corner for the report script
export POST_FINAL_REPORT_TCL = $(PROJECT_DIR)/syn/pnr/corners.tcl
