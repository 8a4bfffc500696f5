ITER_TB := dv/unit/iter

# default build, one engine at the narrowest LLR, sixteen engines at the widest LLR,
# twelve and three engines, and the layout size; the large arrays of NUM_MAP = 12 and 16
# at KMAX = 8192 elaborate slowly, so those sizes run in the decoder-core tests; the radix-4
# builds are the decoder-core test builds at RADIX = 4
ITER_LINT := m8 m1_llr5 m16_llr8 m12_k2048 m3_k6144 m2_k2048 \
  r4_m8 r4_m4_llr8 r4_m16_llr8 r4_m1_llr5 r4_m2_k2048

LINT_CFGS += $(addprefix iter_,$(ITER_LINT))
$(foreach config,$(ITER_LINT),$(eval LINT_TOP_iter_$(config) := hk_iter_lint))
$(foreach config,$(ITER_LINT),$(eval LINT_FILES_iter_$(config) := \
  rtl/pkg/pkg.f rtl/if/if.f rtl/common/common.f rtl/iter/iter.f $(ITER_TB)/lint.f))

LINT_PARAMS_iter_m8 := -GNUM_MAP=8 -GKMAX=8192 -GLLR_W=6
LINT_PARAMS_iter_m1_llr5 := -GNUM_MAP=1 -GKMAX=1024 -GLLR_W=5
LINT_PARAMS_iter_m16_llr8 := -GNUM_MAP=16 -GKMAX=1024 -GLLR_W=8
LINT_PARAMS_iter_m12_k2048 := -GNUM_MAP=12 -GKMAX=2048 -GLLR_W=6
LINT_PARAMS_iter_m3_k6144 := -GNUM_MAP=3 -GKMAX=6144 -GLLR_W=6
LINT_PARAMS_iter_m2_k2048 := -GNUM_MAP=2 -GKMAX=2048 -GLLR_W=6
LINT_PARAMS_iter_r4_m8 := -GNUM_MAP=8 -GKMAX=8192 -GLLR_W=6 -GRADIX=4
LINT_PARAMS_iter_r4_m4_llr8 := -GNUM_MAP=4 -GKMAX=4096 -GLLR_W=8 -GRADIX=4
LINT_PARAMS_iter_r4_m16_llr8 := -GNUM_MAP=16 -GKMAX=8192 -GLLR_W=8 -GRADIX=4
LINT_PARAMS_iter_r4_m1_llr5 := -GNUM_MAP=1 -GKMAX=1024 -GLLR_W=5 -GRADIX=4
LINT_PARAMS_iter_r4_m2_k2048 := -GNUM_MAP=2 -GKMAX=2048 -GLLR_W=6 -GRADIX=4
