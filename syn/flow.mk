SYN_BUILD = $(abspath $(BUILD_DIR))/syn
SYN_CORES ?= 2
NUM_MAP ?= 8
KMAX ?= 8192
LLR_W ?= 6
RADIX ?= 2

# layout build
PNR_NUM_MAP := 2
PNR_KMAX := 2048
PNR_LLR_W := 6

# the top module itself, while the RTL list does not name it
SYN_TOP_FILE := $(if $(findstring rtl/top/hk_tdec.sv,$(file < rtl/hk_tdec.f)),,rtl/top/hk_tdec.sv)

# A unit is synthesized through its flat wrapper where it has one. A sub-module taken as a
# layout module of its own names its wrapper and file lists below.
syn_unit_dir = $(patsubst hk_%,%,$(1))
syn_unit_wrapper = $(or $(SYN_UNIT_WRAPPER_$(1)),$(wildcard dv/unit/$(call syn_unit_dir,$(1))/$(1)_lint.sv))
syn_unit_top = $(if $(call syn_unit_wrapper,$(1)),$(basename $(notdir $(call syn_unit_wrapper,$(1)))),$(1))
syn_unit_lists = rtl/pkg/pkg.f rtl/if/if.f rtl/common/common.f \
  $(wildcard rtl/$(call syn_unit_dir,$(1))/$(call syn_unit_dir,$(1)).f) $(SYN_UNIT_EXTRA_$(1))

# lists of units whose top has interface ports (hk_rx wraps hk_ratematch and hk_softbuf,
# hk_dma is taken as its read and write halves) or that borrow another unit's modules
SYN_UNIT_EXTRA_hk_rx := rtl/ratematch/ratematch.f rtl/softbuf/softbuf.f
SYN_UNIT_EXTRA_hk_dma_rd := rtl/dma/dma.f
SYN_UNIT_EXTRA_hk_dma_wr := rtl/dma/dma.f
SYN_UNIT_EXTRA_hk_enc := rtl/qpp/qpp.f

# Sub-modules of hk_rx. A sub-module taken as top is given the sizes that hk_tdec and its
# parent derive from NUM_MAP, KMAX and LLR_W; $(call syn_unit_params,module,num_map,kmax,llr_w)
SYN_UNIT_EXTRA_hk_ratematch_cmb := rtl/ratematch/ratematch.f
SYN_UNIT_EXTRA_hk_ratematch_load := rtl/ratematch/ratematch.f rtl/iter/iter.f
SYN_UNIT_EXTRA_hk_softbuf_ctrl := rtl/softbuf/softbuf.f
SYN_UNIT_EXTRA_hk_softbuf_data := rtl/softbuf/softbuf.f
SYN_UNIT_PARAMS_hk_ratematch_load = BANK_W hk_iter_pkg::bank_w($(2)) \
  WORD_W hk_iter_pkg::load_word_w(hk_iter_pkg::seg_max($(3),$(2)))
SYN_UNIT_PARAMS_hk_softbuf_data = WORDS hk_pkg::ncb_max($(3))/8
syn_unit_params = $(SYN_UNIT_PARAMS_$(1))

# sub-modules of hk_map, laid out alone at RADIX = 4, where the engine is past 60,000 cells
SYN_UNIT_EXTRA_hk_map_recursion := rtl/map/map.f
SYN_UNIT_EXTRA_hk_map_llr := rtl/map/map.f
SYN_UNIT_PARAMS_hk_map_recursion = BACKWARD 1
SYN_UNIT_PARAMS_hk_map_llr = MET_W hk_pkg::met_w($(4),$(RADIX))

# the hard-decision buffers of hk_iter with their check-lane read, at the sizes hk_iter gives them
SYN_UNIT_EXTRA_hk_iter_hd := rtl/iter/iter.f
SYN_UNIT_PARAMS_hk_iter_hd = L_MAX hk_pkg::l_max($(3),$(2)) HD_BUFS hk_pkg::hd_bufs($(2)) \
  CHK_W hk_pkg::check_w($(2),$(RADIX))

# sub-modules of hk_regs_jobq, which take their sizes from the package
SYN_JOBQ_PARTS := hk_job_table hk_job_end hk_cpl_writer hk_desc_check hk_job_issue hk_job_sweep \
  hk_tag_cam hk_ring_ctrl
$(foreach module,$(SYN_JOBQ_PARTS),$(eval SYN_UNIT_EXTRA_$(module) := rtl/regs_jobq/regs_jobq.f))

# the flow runs in a make of its own, so flags and goals of this one stay out of it
# $(call syn_flow,design,top,lists,sources,num_map,kmax,llr_w,goals)
syn_flow = MAKEFLAGS= $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_BUILD) NUM_CORES=$(SYN_CORES) \
  SYN_DESIGN=$(1) SYN_TOP=$(2) SYN_LISTS="$(3)" SYN_SOURCES="$(4)" \
  NUM_MAP=$(5) KMAX=$(6) LLR_W=$(7) RADIX=$(RADIX) SYN_PARAMS="$(call syn_unit_params,$(1),$(5),$(6),$(7))" $(8)

# flow stages, then the timing report of the last one
# $(call syn_run,design,top,lists,sources,num_map,kmax,llr_w,stage)
define syn_run
	@test -n "$$FLOW_HOME" || { echo "FLOW_HOME is not set"; exit 1; }
	$(call syn_flow,$(1),$(2),$(3),$(4),$(5),$(6),$(7),$(if $(filter final,$(8)),finish,synth))
	SYN_STAGE=$(8) $(call syn_flow,$(1),$(2),$(3),$(4),$(5),$(6),$(7),run \
	  RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=sta_$(8))
endef

.PHONY: synth synth-unit pnr pnr-report

# full size
synth:
	$(call syn_run,hk_tdec,hk_tdec,rtl/hk_tdec.f,$(SYN_TOP_FILE),$(NUM_MAP),$(KMAX),$(LLR_W),synth)

# one unit, through its flat wrapper where it has one (make synth-unit UNIT=hk_map)
synth-unit:
	@test -n "$(UNIT)" || { echo "usage: make synth-unit UNIT=<module>"; exit 1; }
	$(call syn_run,$(UNIT),$(call syn_unit_top,$(UNIT)),$(call syn_unit_lists,$(UNIT)),$(call syn_unit_wrapper,$(UNIT)),$(NUM_MAP),$(KMAX),$(LLR_W),synth)

# Layout runs module by module at the layout build, smallest first, one at a time. A unit
# too large to lay out here whole is replaced by its largest sub-modules.
PNR_MODULES ?= hk_ring_ctrl hk_qpp hk_ratematch_cmb hk_tag_cam hk_job_sweep hk_job_issue \
  hk_desc_check hk_dma_rd hk_dma_wr hk_ratematch_load hk_crc_out hk_softbuf_ctrl hk_softbuf_data \
  hk_enc hk_cpl_writer hk_job_table hk_map hk_demap hk_iter

# The radix-4 build lays out the units that RADIX changes at the layout build, hk_map as its
# recursion and LLR units, because the whole engine is past 60,000 cells at RADIX = 4. The
# check lane of hk_crc_out stays at 8 bits there, so it is the radix-2 module.
PNR_MODULES_R4 := hk_qpp hk_map_recursion hk_map_llr hk_iter
ifeq ($(RADIX),4)
PNR_MODULES := $(PNR_MODULES_R4)
endif
PNR_VARIANT := map$(PNR_NUM_MAP)_k$(PNR_KMAX)_llr$(PNR_LLR_W)$(if $(filter 4,$(RADIX)),_r4)
PNR_REPORT = $(PYTHON) scripts/pnr_report.py --work $(SYN_BUILD) --variant $(PNR_VARIANT) $(PNR_MODULES)

define pnr_module
.PHONY: pnr-$(1)
pnr-$(1):
	$$(call syn_run,$(1),$$(call syn_unit_top,$(1)),$$(call syn_unit_lists,$(1)),$$(call syn_unit_wrapper,$(1)),$$(PNR_NUM_MAP),$$(PNR_KMAX),$$(PNR_LLR_W),final)
endef
$(foreach module,$(sort $(PNR_MODULES) $(PNR_MODULES_R4)),$(eval $(call pnr_module,$(module))))

pnr:
	failed=0; for module in $(PNR_MODULES); do \
	  $(MAKE) --no-print-directory pnr-$$module || failed=1; \
	done; \
	$(PNR_REPORT) || failed=1; exit $$failed

# figures of the finished layouts, without running the flow
pnr-report:
	$(PNR_REPORT)

# The whole block at the layout build, from the hierarchical synthesis of make gate, placed but
# not routed, and timed with placement parasitics, so that the paths between units are timed
# whole. Global placement is neither timing- nor routability-driven, to bound its run time. The
# floorplan skips its setup repair, which spent its time on the reset net before that is buffered.
PNR_BLOCK_VARIANT = $(PNR_VARIANT)_hier
PNR_BLOCK_FLAGS = SYNTH_HIERARCHICAL=1 FLOW_VARIANT=$(PNR_BLOCK_VARIANT) GPL_TIMING_DRIVEN=0 \
  GPL_ROUTABILITY_DRIVEN=0 REMOVE_ABC_BUFFERS=1

.PHONY: pnr-block
pnr-block:
	@test -n "$$FLOW_HOME" || { echo "FLOW_HOME is not set"; exit 1; }
	$(call syn_flow,hk_tdec,hk_tdec,rtl/hk_tdec.f,$(SYN_TOP_FILE),$(PNR_NUM_MAP),$(PNR_KMAX),$(PNR_LLR_W),place \
	  $(PNR_BLOCK_FLAGS))
	SYN_STAGE=place $(call syn_flow,hk_tdec,hk_tdec,rtl/hk_tdec.f,$(SYN_TOP_FILE),$(PNR_NUM_MAP),$(PNR_KMAX),$(PNR_LLR_W),run \
	  $(PNR_BLOCK_FLAGS) RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=sta_place)
