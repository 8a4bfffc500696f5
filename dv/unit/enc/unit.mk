ENC_TB := dv/unit/enc
ENC_FILES := rtl/pkg/pkg.f rtl/if/if.f rtl/common/common.f rtl/qpp/qpp.f rtl/enc/enc.f dv/model/model.f
ENC_SOURCES := dv/sva/hk_enc_chk.sv $(ENC_TB)/hk_enc_tb_pkg.sv $(ENC_TB)/hk_enc_tb.sv

# the smallest and the default block size
TESTS += enc_kmax1024 enc_kmax8192

# enc_kmax8192 and the default top-level build reach every line, branch and cover point of
# enc_kmax1024
UNCOUNTED_TESTS += enc_kmax1024

$(eval $(call vl_test,enc_kmax1024,hk_enc_tb,$(ENC_FILES),$(ENC_SOURCES),-GKMAX=1024,+count=40))
$(eval $(call vl_test,enc_kmax8192,hk_enc_tb,$(ENC_FILES),$(ENC_SOURCES),-GKMAX=8192,+count=12))

# hk_enc has interface ports, so a flat wrapper is the lint and elab top
ENC_LINT := kmax1024 kmax8192

LINT_CFGS += $(addprefix enc_,$(ENC_LINT))
$(foreach config,$(ENC_LINT),$(eval LINT_TOP_enc_$(config) := hk_enc_lint))
$(foreach config,$(ENC_LINT),$(eval LINT_FILES_enc_$(config) := \
  rtl/pkg/pkg.f rtl/if/if.f rtl/common/common.f rtl/qpp/qpp.f rtl/enc/enc.f $(ENC_TB)/lint.f))

LINT_PARAMS_enc_kmax1024 := -GKMAX=1024
LINT_PARAMS_enc_kmax8192 := -GKMAX=8192
