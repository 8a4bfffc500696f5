RX_TB := dv/unit/rx
RX_LISTS := rtl/pkg/pkg.f rtl/if/if.f rtl/common/common.f rtl/ratematch/ratematch.f rtl/softbuf/softbuf.f
RX_CHECKERS := dv/sva/hk_ratematch_chk.sv dv/sva/hk_softbuf_chk.sv dv/sva/hk_softbuf_spill_chk.sv \
  dv/sva/hk_softbuf_refill_chk.sv
RX_SOURCES := $(RX_CHECKERS) dv/unit/common/hk_ctx_tb_pkg.sv $(RX_TB)/hk_rx_tb_pkg.sv $(RX_TB)/hk_rx_tb.sv

# the decoder load interface has a signal named abort, which Verilator flags as a C++ word
RX_FLAGS := -Wno-SYMRSVDWORD

TESTS += rx rx_ctx_kill rx_w5 rx_w8 rx_softbuf rx_softbuf_lost rx_softbuf_cases

# The default build is made once, with the shared builds, and runs the full sequence and
# ctx_kill, which is left out of it. rx_ctx_lift runs one case of the full sequence alone.
RX_SIM := $(BUILD_DIR)/rx/obj/sim
RX_DEPS := $(wildcard rtl/*/*.sv rtl/*/*.f dv/sva/*.sv dv/model/*.sv dv/model/*.svh \
  dv/coverage/*/*.sv $(RX_TB)/*.sv) dv/unit/common/hk_ctx_tb_pkg.sv
SHARED_SIMS += $(RX_SIM)

# no counters, because rx_w8 and the default top-level build reach every line, branch and cover
# point that the runs of this build reach
UNCOUNTED_TESTS += rx rx_ctx_kill

$(RX_SIM): $(RX_DEPS)
	@mkdir -p $(BUILD_DIR)/rx
	$(VL_BUILD) $(VL_TEST_FLAGS) $(VL_MUTANT_SPLIT_FLAGS) $(RX_FLAGS) \
	  --top-module hk_rx_tb \
	  --Mdir $(BUILD_DIR)/rx/obj -o sim \
	  $(addprefix -f ,$(RX_LISTS) dv/model/model.f $(MACRO_FILES) $(SVA_COMMON)) $(RX_SOURCES)

# $(call rx_run,test,run arguments)
define rx_run
.PHONY: run-$(1)
run-$(1): $(RX_SIM)
	@mkdir -p $(BUILD_DIR)/$(1)
	@rm -f $(BUILD_DIR)/$(1)/coverage_*.dat
	$(RX_SIM) $(VL_RUN_FLAGS) $(call vl_coverage_file,$(1),1) $(2)
endef

# The full sequence ends near 400,000 cycles, so a hang is cut off at 2,000,000 rather than at the
# bench's default of 20,000,000.
$(eval $(call rx_run,rx,+cycles=2000000))
$(eval $(call rx_run,rx_ctx_kill,+tests=ctx_kill))
$(eval $(call rx_run,rx_ctx_lift,+tests=ctx_lift))
# rx_w8 and the default top-level build reach every line, branch and cover point of rx_w5
UNCOUNTED_TESTS += rx_w5
$(eval $(call vl_test,rx_w5,hk_rx_tb,$(RX_LISTS) dv/model/model.f,$(RX_SOURCES),$(RX_FLAGS) -GLLR_W=5 -GKMAX=1024,+random=20))
$(eval $(call vl_test,rx_w8,hk_rx_tb,$(RX_LISTS) dv/model/model.f,$(RX_SOURCES),$(RX_FLAGS) -GLLR_W=8 -GKMAX=2048,+random=20))

# The soft buffer alone, with combine requests that meet the read-after-write hazard. One build
# runs the full sequence, as rx_softbuf_lost the aborted retransmission of a lost process, and as
# rx_softbuf_cases the spill victim choice, the ECC armings on write-backs and refills, and kills
# that meet a corrected read.
SB_SIM := $(BUILD_DIR)/rx_softbuf/obj/sim
SB_SOURCES := $(filter-out %ratematch_chk.sv,$(RX_CHECKERS)) $(RX_TB)/hk_sb_tb.sv
SHARED_SIMS += $(SB_SIM)

# no counters, because the default top-level build reaches every line, branch and cover point
# that the runs of this build reach
UNCOUNTED_TESTS += rx_softbuf rx_softbuf_lost rx_softbuf_cases

$(SB_SIM): $(RX_DEPS)
	@mkdir -p $(BUILD_DIR)/rx_softbuf
	$(VL_BUILD) $(VL_TEST_FLAGS) $(RX_FLAGS) --top-module hk_sb_tb \
	  --Mdir $(BUILD_DIR)/rx_softbuf/obj -o sim \
	  $(addprefix -f ,$(RX_LISTS) $(MACRO_FILES) $(SVA_COMMON)) $(SB_SOURCES)

# $(call sb_run,test,run arguments)
define sb_run
.PHONY: run-$(1)
run-$(1): $(SB_SIM)
	@mkdir -p $(BUILD_DIR)/$(1)
	@rm -f $(BUILD_DIR)/$(1)/coverage_*.dat
	$(SB_SIM) $(VL_RUN_FLAGS) $(call vl_coverage_file,$(1),1) $(2)
endef

$(eval $(call sb_run,rx_softbuf,))
$(eval $(call sb_run,rx_softbuf_lost,+tests=lost_abort))
$(eval $(call sb_run,rx_softbuf_cases,+tests=cases))

# rate matcher and soft buffer joined, at the default and the extreme widths and sizes
RX_LINT := default w5_k1024 w8_k2048
LINT_CFGS += $(addprefix rx_,$(RX_LINT))
$(foreach config,$(RX_LINT),$(eval LINT_FILES_rx_$(config) := $(RX_LISTS) $(RX_TB)/hk_rx_lint.f))
$(foreach config,$(RX_LINT),$(eval LINT_TOP_rx_$(config) := hk_rx_lint))
LINT_PARAMS_rx_default :=
LINT_PARAMS_rx_w5_k1024 := -GLLR_W=5 -GKMAX=1024
LINT_PARAMS_rx_w8_k2048 := -GLLR_W=8 -GKMAX=2048
