export PLATFORM = asap7

# one unit at a time for layout, the whole engine otherwise
EJ_UNIT ?= ej_top
export DESIGN_NAME = $(EJ_UNIT)
export DESIGN_NICKNAME = $(EJ_UNIT)

# a unit past 40,000 cells does not fit one layout, so it is laid out at a reduced size
ifeq ($(EJ_UNIT),ej_rot)
export VERILOG_TOP_PARAMS = LANES 2
endif
ifeq ($(EJ_UNIT),ej_jac)
export VERILOG_TOP_PARAMS = M_MAX 8
endif

export VERILOG_FILES = $(addprefix $(EJ_ROOT)/,$(filter %.v,$(shell cat $(EJ_ROOT)/rtl/ej_top.f)))
export VERILOG_INCLUDE_DIRS = $(EJ_ROOT)/rtl/include
export VERILOG_DEFINES = -D EJ_RAM_MACRO
export SDC_FILE = $(EJ_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc -booth
export ADDER_MAP_FILE :=

# units stay separate modules so that the area report is per unit
export SYNTH_HIERARCHICAL = 1

# a flop without reset maps to DFFHQNx1 and an inverter (0.335 um2) instead of the
# larger DFFHQx4 (0.365 um2), which dfflibmap otherwise takes as the only direct match
override export DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG* DFFHQx4_ASAP7*

# register-file macros behind ej_ram_1r1w
MACRO_LIB_64X64 = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib

# Clock tree synthesis balances the macro clock pins against the average flop.
# The group buffer of ej_cov takes its write data from the input ports through
# one adder, and its clock then arrived up to 49 ps after that of the flop the
# port delays refer to, so 431 of the 898 hold buffers at BC went into the
# write data. ej_cov therefore reads a copy of the macro liberty with a clock
# tree path of 150 ps on rclk and wclk, so clock tree synthesis clocks its
# macros that much earlier at WC, and 12 of 649 remain there. Timing does not
# read the path. The copy is written while the makefile is read, because
# synthesis already needs it.
ifeq ($(EJ_UNIT),ej_cov)
MACRO_LIB_64X64 := $(WORK_HOME)/fakeregfile_64x64_early.lib
MACRO_LIB_STATUS := $(shell mkdir -p $(WORK_HOME) && $(EJ_ROOT)/syn/macro_lib.py \
  $(abspath $(dir $(firstword $(MAKEFILE_LIST))))/platforms/asap7/lib/NLDM/fakeregfile_64x64.lib \
  $(MACRO_LIB_64X64) 0.150 && echo written)
ifneq ($(MACRO_LIB_STATUS),written)
$(error syn/macro_lib.py could not write $(MACRO_LIB_64X64))
endif
endif

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib \
  $(MACRO_LIB_64X64) $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 55

# These units have more ports than the die at 55 % has pin positions (ej_mdl:
# 2,401 pins against 1,712, ej_prep: 3,318 against 2,664), so their core is
# made larger.
ifneq ($(filter ej_mdl ej_res ej_prep,$(EJ_UNIT)),)
export CORE_UTILIZATION = 20
endif

# The owner multiplexers of ej_top are a few gates per port bit, so their
# dies are sized by the pins (ej_top_rot_mux: 3,492, ej_top_ms_mux: 1,662,
# ej_top_cor_mux: 344). The synchronizer is three cells and gets a die of its
# own size, because a core sized by utilization is too small for the power
# grid.
ifeq ($(EJ_UNIT),ej_top_rot_mux)
export CORE_UTILIZATION = 4
endif
ifeq ($(EJ_UNIT),ej_top_ms_mux)
export CORE_UTILIZATION = 6
endif
ifeq ($(EJ_UNIT),ej_top_cor_mux)
export CORE_UTILIZATION = 30
endif
ifeq ($(EJ_UNIT),ej_rst_sync)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 12 12
export CORE_AREA = 2 2 10 10
endif

# The write data of the covariance group buffer needs about 130 ps of hold
# buffers per bit at BC, and at 55 % the detailed placement found no room for
# some of them beside the macros.
ifeq ($(EJ_UNIT),ej_cov)
export CORE_UTILIZATION = 40
endif

# The detailed routing of ej_rot at 55 % still had thousands of violations
# after three iterations and 50 minutes, so the other units built around wide
# multipliers and adders are placed at 40 %.
ifneq ($(filter ej_jac ej_spec ej_cordic ej_esp,$(EJ_UNIT)),)
export CORE_UTILIZATION = 40
endif

# At a placement density of 0.60 the detailed routing of ej_jac at 40 % still
# had about 3,500 violations after its first two iterations, most of them
# end-of-line keep-outs on M2 between the pins of neighbouring cells. The wide
# arithmetic units are spread to 0.50 and keep a site free on each side of a
# cell in the detailed placement. ej_cov keeps 0.60, the only setting at which
# its clock tree synthesis passed (1,206 hold buffers). At 0.50 it needed
# 2,396 hold buffers with the free sites and 2,617 without, and the detailed
# placement found no room for some of them beside the macros.
ifneq ($(filter ej_jac ej_spec ej_cordic ej_esp,$(EJ_UNIT)),)
export PLACE_DENSITY = 0.50
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
endif

# The global routing of ej_prep at 20 % ended with an overflow of 6 on M3, M5
# and M7, and that of ej_dma at 55 % with an overflow of 1 on M6 once its
# snapshot buffers moved into two 128x64 macros. For both the router proposed
# a capacity reduction of 22 % instead of the platform's 25 %.
# syn/fastroute.tcl is the platform's setup with the value from
# ROUTING_LAYER_ADJUSTMENT.
ifneq ($(filter ej_prep ej_dma,$(EJ_UNIT)),)
export ROUTING_LAYER_ADJUSTMENT = 0.20
export FASTROUTE_TCL = $(EJ_ROOT)/syn/fastroute.tcl
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Hold is repaired to 20 ps rather than 0, because the repair works on the
# estimated wires and left 3 ps of removal violation on the reset after routing.
# ej_prep writes lane results straight into its macros, whose clock arrives
# about 65 ps after that of the sending flops, and after routing one such bit
# missed hold by 6 ps at BC with a 20 ps margin.
# ej_spec writes its pairing macros from flops through one gate, and with a
# 20 ps margin one such bit missed hold by 8 ps at BC after routing.
ifneq ($(filter ej_prep ej_spec,$(EJ_UNIT)),)
export HOLD_SLACK_MARGIN = 40
endif
export HOLD_SLACK_MARGIN ?= 20
