export PLATFORM       = asap7
export DESIGN_NAME    = ck_icn
export DESIGN_HOME_CK := $(abspath $(dir $(DESIGN_CONFIG))/..)

export VERILOG_FILES  = $(addprefix $(DESIGN_HOME_CK)/,$(shell cat $(DESIGN_HOME_CK)/rtl/ck_icn.f)) \
                        $(DESIGN_HOME_CK)/syn/asap7_blackbox.sv
export VERILOG_DEFINES = -D CK_ASAP7_MACROS -D CK_ASAP7_CELLS
export SDC_FILE       = $(DESIGN_HOME_CK)/syn/constraints.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
# Skip the generic ABC pass of yosys's synth, because the flow maps to the library with its own.
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 2000
# The connection tables and small queues stay in flops on purpose.
export SYNTH_MEMORY_MAX_BITS = 65536
# ADDERS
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
# make synth stops after synthesis, so these are not used. Layouts take theirs from syn/pnr.mk.
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.50
export MACRO_PLACE_HALO = 2 2
