DMA_TB := dv/unit/dma
DMA_TESTS := random errors timeout exhaust limits kill reset hung
DMA_SEEDS ?= 1 2 3
DMA_SIM := $(BUILD_DIR)/dma/obj/sim
DMA_SOURCES := $(shell cat rtl/dma/dma.f dv/tb/axi/axi.f) $(wildcard $(DMA_TB)/*.sv) dv/sva/hk_dma_chk.sv dv/sva/hk_dma_intake_chk.sv \
  $(wildcard dv/coverage/dma/*.sv)

TESTS += $(addprefix dma_,$(DMA_TESTS))

# one build serves every test
SHARED_SIMS += $(DMA_SIM)
$(DMA_SIM): $(DMA_SOURCES) $(DMA_TB)/dma.f
	@mkdir -p $(BUILD_DIR)/dma
	$(VL_BUILD) $(VL_TEST_FLAGS) $(VL_COVERAGE_FLAGS) --top-module hk_dma_tb --Mdir $(BUILD_DIR)/dma/obj -o sim \
	  -f $(DMA_TB)/dma.f -f $(MACRO_FILES) -f $(SVA_COMMON) $(call cover_files,$(DMA_TB)/dma.f)

define dma_test
.PHONY: run-dma_$(1)
run-dma_$(1): $(DMA_SIM)
	@mkdir -p $(BUILD_DIR)/dma_$(1)
	@rm -f $(BUILD_DIR)/dma_$(1)/coverage_*.dat
	set -e; for seed in $(DMA_SEEDS); do \
	  $(DMA_SIM) +verilator+seed+$$$$seed +verilator+rand+reset+2 +TEST=$(1) +SEED=$$$$seed \
	    $(call vl_coverage_file,dma_$(1),$$$$seed); \
	done
endef

$(foreach test,$(DMA_TESTS),$(eval $(call dma_test,$(test))))

# hk_dma itself has interface ports, so its two halves are the lint and elab tops
LINT_CFGS += dma_rd dma_wr
LINT_TOP_dma_rd := hk_dma_rd
LINT_FILES_dma_rd := rtl/pkg/pkg.f rtl/if/if.f rtl/common/common.f rtl/dma/dma.f
LINT_PARAMS_dma_rd :=
LINT_TOP_dma_wr := hk_dma_wr
LINT_FILES_dma_wr := rtl/pkg/pkg.f rtl/if/if.f rtl/common/common.f rtl/dma/dma.f
LINT_PARAMS_dma_wr :=
