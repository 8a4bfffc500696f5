# design selection, overridden by syn/flow.mk
SYN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SYN_TOP ?= hk_tdec
SYN_DESIGN ?= $(SYN_TOP)
SYN_LISTS ?= rtl/hk_tdec.f
SYN_SOURCES ?=
NUM_MAP ?= 8
KMAX ?= 8192
LLR_W ?= 6
RADIX ?= 2

# file lists name files relative to the repository root and may nest with -f
syn_list_files = $(foreach list,$(1),$(call syn_list_files,$(shell sed -n 's/^-f[[:space:]]*//p' $(SYN_ROOT)/$(list))) \
  $(shell sed -e '/^-/d' -e '/^[[:space:]]*$$/d' $(SYN_ROOT)/$(list)))

export PLATFORM = asap7
export DESIGN_NAME = $(SYN_TOP)
export DESIGN_NICKNAME = $(SYN_DESIGN)
export FLOW_VARIANT = map$(NUM_MAP)_k$(KMAX)_llr$(LLR_W)$(if $(filter 4,$(RADIX)),_r4)

export VERILOG_FILES := $(addprefix $(SYN_ROOT)/,$(call syn_list_files,$(SYN_LISTS)) $(SYN_SOURCES))
SYN_PARAMS ?=

# a top without one of these parameters ignores it
export VERILOG_TOP_PARAMS = NUM_MAP $(NUM_MAP) KMAX $(KMAX) LLR_W $(LLR_W) RADIX $(RADIX) $(SYN_PARAMS)
export SDC_FILE = $(SYN_ROOT)/syn/constraint.sdc

# synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# libraries, slow corner for mapping
export CORNER = WC
export CORNERS = WC BC
SYN_MACROS := $(basename $(notdir $(filter rtl/macros/fake%,$(shell cat $(SYN_ROOT)/rtl/macros/macros.f))))
export ADDITIONAL_LEFS = $(foreach macro,$(SYN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SYN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and macros
export CORE_UTILIZATION = 40
export MACRO_PLACE_HALO = 2 2
export PDN_TCL = $(SYN_ROOT)/syn/pdn.tcl

# hk_softbuf_data is mostly macros. At a 2 um halo the macro placer left 4.6 um channels between
# rows of macros, and detailed placement could not legalize the tie cells of the macro pins that
# global placement had put in them. At 4 um a channel holds rows of its own.
ifeq ($(SYN_DESIGN),hk_softbuf_data)
export MACRO_PLACE_HALO = 4 4
endif

# With the macro grids of syn/pdn.tcl, the 2 um halo of hk_dma_wr left a 0.5 um channel beside a
# macro that the grid could not fill with M2 rails (PDN-0179) on two runs.
ifeq ($(SYN_DESIGN),hk_dma_wr)
export MACRO_PLACE_HALO = 4 4
endif
export GDS_ALLOW_EMPTY = fake.*

# hk_iter at RADIX = 4 keeps its channel and parity banks in 128x64 register files, whose
# 212 pins sit on one edge. In the 4 um channels of a 2 um halo the clock leaf wires to those
# pins detoured around the macros, took 270 ps at the fast corner, and the flop-to-macro paths
# missed hold by 50 ps. A 4 um halo gives the channels tracks of their own. At RADIX = 2 the
# 2 um halo left the columns between parity-bank macros short of vertical tracks, and global
# routing ended with an overflow of 6 on M5 and M7 (GRT-0116).
ifeq ($(SYN_DESIGN),hk_iter)
export MACRO_PLACE_HALO = 4 4
endif

# Hold repair runs on placement and global-route parasitics, and routed flop-to-macro paths came
# out up to 10 ps short at the fast corner, where the macros' 50 ps hold time does not scale with
# the cells. Repair therefore aims 25 ps past zero.
export HOLD_SLACK_MARGIN = 25

