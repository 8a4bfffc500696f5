JOBQ_TB := dv/unit/regs_jobq
JOBQ_LISTS := rtl/pkg/pkg.f rtl/if/if.f rtl/common/common.f rtl/regs_jobq/regs_jobq.f
JOBQ_SOURCES := dv/sva/hk_regs_jobq_chk.sv $(JOBQ_TB)/hk_jobq_tb_apb_if.sv $(JOBQ_TB)/hk_jobq_tb_pkg.sv \
  $(JOBQ_TB)/hk_regs_jobq_tb.sv
JOBQ_DIRECTED := regs invalid dup_proc cap expiry abort abort_end crc_abort cq_full cpl_err irq_phase \
  set_clear review_fill counters reset idle ecc_arm kill_release kill_take
JOBQ_SEEDS ?= 1 2 3 4 5
JOBQ_SIM := $(BUILD_DIR)/jobq/obj/sim

TESTS += $(addprefix jobq_,$(JOBQ_DIRECTED)) jobq_random

# one build serves every test
SHARED_SIMS += $(JOBQ_SIM)
$(JOBQ_SIM): $(shell cat $(JOBQ_LISTS)) $(JOBQ_SOURCES) $(JOBQ_TB)/hk_jobq_tests.svh \
  $(wildcard dv/coverage/regs_jobq/*.sv)
	@mkdir -p $(BUILD_DIR)/jobq
	$(VL_BUILD) $(VL_TEST_FLAGS) $(VL_COVERAGE_FLAGS) $(VL_MUTANT_SPLIT_FLAGS) \
	  --timescale 1ns/1ps -I$(JOBQ_TB) \
	  --top-module hk_regs_jobq_tb \
	  --Mdir $(BUILD_DIR)/jobq/obj -o sim $(addprefix -f ,$(JOBQ_LISTS) $(MACRO_FILES) $(SVA_COMMON)) \
	  $(JOBQ_SOURCES) $(call cover_files,$(JOBQ_LISTS))

define jobq_test
.PHONY: run-jobq_$(1)
run-jobq_$(1): $(JOBQ_SIM)
	@mkdir -p $(BUILD_DIR)/jobq_$(1)
	@rm -f $(BUILD_DIR)/jobq_$(1)/coverage_*.dat
	set -e; for seed in $(2); do \
	  $(JOBQ_SIM) +verilator+seed+$$$$seed +verilator+rand+reset+2 +TEST=$(1) +SEED=$$$$seed \
	    $(call vl_coverage_file,jobq_$(1),$$$$seed) $(3); \
	done
endef

$(foreach test,$(JOBQ_DIRECTED),$(eval $(call jobq_test,$(test),1)))
# A seed of the random test ends near 17,000 cycles, so its watchdog is cut from the bench's
# 400,000 to 100,000 cycles, which a hang reaches sooner.
$(eval $(call jobq_test,random,$(JOBQ_SEEDS),+LIMIT=100000))

# hk_regs_jobq has interface ports, so a flat wrapper is the lint and elab top
LINT_CFGS += regs_jobq
LINT_TOP_regs_jobq := hk_regs_jobq_lint
LINT_FILES_regs_jobq := $(JOBQ_LISTS) $(JOBQ_TB)/lint.f
LINT_PARAMS_regs_jobq :=

include $(JOBQ_TB)/desc_check.mk

# the jobq build reaches every line, branch and cover point of both descriptor-check builds
UNCOUNTED_TESTS += desc_check_m8 desc_check_m1_k1024
