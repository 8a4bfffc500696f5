TOP_TB_LIST := dv/tb/tb.f
TOP_RTL_LIST := rtl/hk_tdec.f
TOP_SIM := $(BUILD_DIR)/top/obj/sim
TOP_SMALL_SIM := $(BUILD_DIR)/top_small/obj/sim
TOP_SMALL_PARAMS := -GNUM_MAP=2 -GKMAX=2048 -GLLR_W=5
TOP_SEEDS ?= 1 2 3

# the top module itself, while the RTL list does not name it
TOP_MODULE_FILE := $(if $(findstring rtl/top/hk_tdec.sv,$(file < $(TOP_RTL_LIST))),,rtl/top/hk_tdec.sv)

# every unit checker binds itself to its unit
TOP_CHECKERS := $(filter-out $(shell cat $(SVA_COMMON)),$(wildcard dv/sva/hk_*_chk.sv))

TOP_SOURCES := $(wildcard rtl/*/*.sv rtl/*/*.f dv/sva/*.sv dv/model/*.sv dv/model/*.svh \
  dv/tb/*.sv dv/tb/*.svh dv/tb/axi/*.sv dv/tests/*.sv dv/tests/*.svh dv/coverage/*/*.sv) \
  $(TOP_RTL_LIST) $(TOP_TB_LIST)

TOP_DIRECTED := directed reset regs invalid job_errors cq_full abort_reuse silent reverse short_b2b \
  throughput encode
TOP_RANDOM := random

TOP_SMALL := directed random

TESTS += $(addprefix top_,$(TOP_DIRECTED) $(TOP_RANDOM)) $(addprefix top_small_,$(TOP_SMALL))

# $(call top_build,build folder,parameter overrides)
define top_build
	@mkdir -p $(BUILD_DIR)/$(1)
	$(VERILATOR) $(VL_TEST_FLAGS) $(VL_COVERAGE_FLAGS) --timescale 1ns/1ps --top-module hk_tb_top $(2) \
	  --Mdir $(BUILD_DIR)/$(1)/obj -o sim \
	  $(addprefix -f ,$(TOP_RTL_LIST) $(MACRO_FILES) $(SVA_COMMON)) $(TOP_MODULE_FILE) \
	  $(TOP_CHECKERS) $(call cover_files,$(TOP_RTL_LIST)) -f $(TOP_TB_LIST)
endef

# the default configuration runs every test, and the smallest one that
# layout uses runs two
SHARED_SIMS += $(TOP_SIM)
$(TOP_SIM): $(TOP_SOURCES)
	$(call top_build,top,)

SHARED_SIMS += $(TOP_SMALL_SIM)
$(TOP_SMALL_SIM): $(TOP_SOURCES)
	$(call top_build,top_small,$(TOP_SMALL_PARAMS))

# $(call top_test,name,simulation,test,seeds)
define top_test
.PHONY: run-$(1)
run-$(1): $(2)
	@mkdir -p $(BUILD_DIR)/$(1)
	@rm -f $(BUILD_DIR)/$(1)/coverage_*.dat
	set -e; for seed in $(4); do \
	  $(2) +verilator+seed+$$$$seed +verilator+rand+reset+2 +TEST=$(3) +SEED=$$$$seed \
	    $(call vl_coverage_file,$(1),$$$$seed); \
	done
endef

$(foreach test,$(TOP_DIRECTED),$(eval $(call top_test,top_$(test),$(TOP_SIM),$(test),1)))
$(foreach test,$(TOP_RANDOM),$(eval $(call top_test,top_$(test),$(TOP_SIM),$(test),$(TOP_SEEDS))))
$(foreach test,$(TOP_SMALL),$(eval $(call top_test,top_small_$(test),$(TOP_SMALL_SIM),$(test),1)))

# the shipped default build and the layout build
LINT_CFGS += top_default top_small
LINT_TOP_top_default := hk_tdec
LINT_FILES_top_default := $(TOP_RTL_LIST)
LINT_PARAMS_top_default := -GNUM_MAP=8 -GKMAX=8192 -GLLR_W=6
LINT_TOP_top_small := hk_tdec
LINT_FILES_top_small := $(TOP_RTL_LIST)
LINT_PARAMS_top_small := $(TOP_SMALL_PARAMS)
