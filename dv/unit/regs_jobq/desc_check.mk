# descriptor validation alone, check 10 against a gcd reference at the default build and the
# smallest
DESC_CHECK_FILES := rtl/pkg/pkg.f rtl/if/if.f rtl/common/common.f rtl/regs_jobq/regs_jobq.f
DESC_CHECK_SOURCES := $(JOBQ_TB)/hk_desc_check_tb.sv

TESTS += desc_check_m8 desc_check_m1_k1024

$(eval $(call vl_test,desc_check_m8,hk_desc_check_tb,$(DESC_CHECK_FILES),$(DESC_CHECK_SOURCES),-GNUM_MAP=8 -GKMAX=8192,+seed=8))
$(eval $(call vl_test,desc_check_m1_k1024,hk_desc_check_tb,$(DESC_CHECK_FILES),$(DESC_CHECK_SOURCES),-GNUM_MAP=1 -GKMAX=1024,+seed=1))
