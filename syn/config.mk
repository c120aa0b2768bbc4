export PLATFORM = asap7
export DESIGN_NAME = ej_top
export DESIGN_NICKNAME = esja_doa

export VERILOG_FILES = $(addprefix $(EJ_ROOT)/,$(filter %.v,$(shell cat $(EJ_ROOT)/rtl/ej_top.f)))
export VERILOG_INCLUDE_DIRS = $(EJ_ROOT)/rtl/include
export SDC_FILE = $(EJ_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc -booth
export ADDER_MAP_FILE :=

# units stay separate modules so that the area report is per unit
export SYNTH_HIERARCHICAL = 1

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 55
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
