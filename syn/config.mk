export PLATFORM = asap7
export DESIGN_NAME = vdf_top
export DESIGN_NICKNAME = vdf_top

export VERILOG_FILES = $(addprefix $(VDF_ROOT)/,$(shell cat $(VDF_ROOT)/rtl/vdf_top.f))
export SDC_FILE = $(VDF_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE :=

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.60

# The constant tables of vdf_elem are inferred as read-only memories, which map to logic.
export SYNTH_MEMORY_MAX_BITS = 524288
