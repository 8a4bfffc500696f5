SYN_BUILD = $(abspath $(BUILD_DIR))/syn
SYN_CORES ?= 2
NUM_MAP ?= 8
KMAX ?= 8192
LLR_W ?= 6

# the top module itself, while the RTL list does not name it
SYN_TOP_FILE := $(if $(findstring rtl/top/hk_tdec.sv,$(file < rtl/hk_tdec.f)),,rtl/top/hk_tdec.sv)

SYN_UNIT_DIR = $(patsubst hk_%,%,$(UNIT))
SYN_UNIT_WRAPPER = $(wildcard dv/unit/$(SYN_UNIT_DIR)/$(UNIT)_lint.sv)
SYN_UNIT_LISTS ?= rtl/pkg/pkg.f rtl/if/if.f rtl/common/common.f $(wildcard rtl/$(SYN_UNIT_DIR)/$(SYN_UNIT_DIR).f) \
  $(SYN_UNIT_EXTRA_$(UNIT))

# lists of units whose top has interface ports (hk_rx wraps hk_ratematch and hk_softbuf,
# hk_dma is taken as its read and write halves) or that borrow another unit's modules
SYN_UNIT_EXTRA_hk_rx := rtl/ratematch/ratematch.f rtl/softbuf/softbuf.f
SYN_UNIT_EXTRA_hk_dma_rd := rtl/dma/dma.f
SYN_UNIT_EXTRA_hk_dma_wr := rtl/dma/dma.f
SYN_UNIT_EXTRA_hk_enc := rtl/qpp/qpp.f

# the flow runs in a make of its own, so flags and goals of this one stay out of it
# $(call syn_flow,design,top,lists,sources,num_map,kmax,goals)
syn_flow = MAKEFLAGS= $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_BUILD) NUM_CORES=$(SYN_CORES) \
  SYN_DESIGN=$(1) SYN_TOP=$(2) SYN_LISTS="$(3)" SYN_SOURCES="$(4)" \
  NUM_MAP=$(5) KMAX=$(6) LLR_W=$(LLR_W) $(7)

# flow stages, then the timing report of the last one
# $(call syn_run,design,top,lists,sources,num_map,kmax,stage)
define syn_run
	@test -n "$$FLOW_HOME" || { echo "FLOW_HOME is not set"; exit 1; }
	$(call syn_flow,$(1),$(2),$(3),$(4),$(5),$(6),$(if $(filter final,$(7)),finish,synth))
	SYN_STAGE=$(7) $(call syn_flow,$(1),$(2),$(3),$(4),$(5),$(6),run \
	  RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=sta_$(7))
endef

.PHONY: synth synth-unit pnr

# full size
synth:
	$(call syn_run,hk_tdec,hk_tdec,rtl/hk_tdec.f,$(SYN_TOP_FILE),$(NUM_MAP),$(KMAX),synth)

# one unit, through its flat wrapper where it has one (make synth-unit UNIT=hk_map)
synth-unit:
	@test -n "$(UNIT)" || { echo "usage: make synth-unit UNIT=<module>"; exit 1; }
	$(call syn_run,$(UNIT),$(if $(SYN_UNIT_WRAPPER),$(UNIT)_lint,$(UNIT)),$(SYN_UNIT_LISTS),$(SYN_UNIT_WRAPPER),$(NUM_MAP),$(KMAX),synth)

# reduced size through routing
pnr:
	$(call syn_run,hk_tdec,hk_tdec,rtl/hk_tdec.f,$(SYN_TOP_FILE),2,2048,final)
