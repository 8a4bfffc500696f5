DEMAP_TB := dv/unit/demap
DEMAP_FILES := rtl/pkg/pkg.f rtl/if/if.f rtl/common/common.f rtl/demap/demap.f dv/model/model.f
DEMAP_SOURCES := dv/sva/hk_demap_chk.sv dv/unit/common/hk_ctx_tb_pkg.sv $(DEMAP_TB)/hk_demap_tb_pkg.sv \
  $(DEMAP_TB)/hk_demap_tb.sv

# one build per LLR width runs every demapper test
TESTS += demap_llr5 demap_llr6 demap_llr8

# demap_llr5 and the default top-level build reach every line, branch and cover point of the
# other two
UNCOUNTED_TESTS += demap_llr6 demap_llr8

$(eval $(call vl_test,demap_llr5,hk_demap_tb,$(DEMAP_FILES),$(DEMAP_SOURCES),-GLLR_W=5,+count=20))
$(eval $(call vl_test,demap_llr6,hk_demap_tb,$(DEMAP_FILES),$(DEMAP_SOURCES),-GLLR_W=6,+count=30))
$(eval $(call vl_test,demap_llr8,hk_demap_tb,$(DEMAP_FILES),$(DEMAP_SOURCES),-GLLR_W=8,+count=20))

# the demapper behind flat ports, at LLR_W 5, 6 and 8
DEMAP_LINT := llr5 llr6 llr8

LINT_CFGS += $(addprefix demap_,$(DEMAP_LINT))
$(foreach config,$(DEMAP_LINT),$(eval LINT_TOP_demap_$(config) := hk_demap_lint))
$(foreach config,$(DEMAP_LINT),$(eval LINT_FILES_demap_$(config) := \
  rtl/pkg/pkg.f rtl/if/if.f rtl/common/common.f rtl/demap/demap.f $(DEMAP_TB)/lint.f))

LINT_PARAMS_demap_llr5 := -GLLR_W=5
LINT_PARAMS_demap_llr6 := -GLLR_W=6
LINT_PARAMS_demap_llr8 := -GLLR_W=8
