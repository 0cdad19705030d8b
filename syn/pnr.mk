export PLATFORM       = asap7
export DESIGN_HOME_CK := $(abspath $(dir $(DESIGN_CONFIG))/..)

# One unit of ck_icn at full size, or a top of syn/pnr_reduced.sv, chosen by UNIT.
UNIT ?= ck_pwr
export DESIGN_NAME     = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

export VERILOG_FILES   = $(addprefix $(DESIGN_HOME_CK)/,$(shell cat $(DESIGN_HOME_CK)/rtl/ck_icn.f)) \
                         $(DESIGN_HOME_CK)/syn/asap7_blackbox.sv \
                         $(wildcard $(DESIGN_HOME_CK)/syn/pnr_reduced.sv)
export VERILOG_DEFINES = -D CK_ASAP7_MACROS -D CK_ASAP7_CELLS
export SDC_FILE        = $(DESIGN_HOME_CK)/syn/constraints.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
# Skip the generic ABC pass of yosys's synth, because the flow maps to the library with its own.
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 2000
export SYNTH_MEMORY_MAX_BITS = 65536
# Empty, so the platform's full and half adder cells are not mapped and ABC maps the arithmetic.
export ADDER_MAP_FILE =

# MACROS AND CORNERS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export CORNER  = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN
# Units with wide ports get a larger core, so their pins fit around it.
CORE_UTIL ?= 40
export CORE_UTILIZATION = $(CORE_UTIL)
# PLACE_DENS lowers the placement density of a unit whose logic congests the router locally,
# because a lower CORE_UTIL alone leaves the cells packed at the same density.
PLACE_DENS ?= 0.55
export PLACE_DENSITY    = $(PLACE_DENS)
export MACRO_PLACE_HALO = 2 2
# HOLD_MARGIN=-1000 leaves hold unrepaired, so that a run whose hold repair would stop at the
# flow's buffer limit still ends and the report shows the hold slack it has.
HOLD_MARGIN ?= 5
export HOLD_SLACK_MARGIN = $(HOLD_MARGIN)
# HOLD_MARGIN_GRT replaces the margin in the repair after global routing alone, the last repair
# before detailed routing, whose parasitics can take more hold slack than the global route
# estimated. Each flow step runs as its own make goal, so the goal selects the margin.
HOLD_MARGIN_GRT ?= $(HOLD_MARGIN)
ifneq ($(filter do-5_1_grt,$(MAKECMDGOALS)),)
export HOLD_SLACK_MARGIN = $(HOLD_MARGIN_GRT)
endif
export SETUP_SLACK_MARGIN = 0
