MAP_TB := dv/unit/map
MAP_FILES := rtl/pkg/pkg.f rtl/if/if.f rtl/common/common.f rtl/map/map.f dv/model/model.f
MAP_SOURCES := dv/sva/hk_map_chk.sv $(MAP_TB)/hk_map_tb.sv
MAP_RUN := +test=example,random,saturated,flush +count=60
MAP_R4_RUN := +test=example,random,saturated,flush,couple +count=60

# The radix-4 engine at the largest segment runs a third of the jobs in CI, and make regress runs
# the long form, whose simulation took 114 s of CPU time.
MAP_R4_RUN_SHORT := +test=example,random,saturated,flush,couple +count=20
REGRESS_TESTS += map_r4_llr5_full
$(eval $(call vl_test,map_r4_llr5_full,hk_map_tb,$(MAP_FILES),$(MAP_SOURCES),-GLLR_W=5 -GL_MAX=8192 -GRADIX=4,$(MAP_R4_RUN) +seed=45))

# one build per LLR width and radix runs every engine test
TESTS += map_llr5 map_llr6 map_llr8 map_r4_llr5 map_r4_llr6 map_r4_llr8

# No engine build counts coverage. The default top-level build reaches every line, branch and
# cover point of the radix-2 builds, and dec_r4_m2 every one of the radix-4 builds. make coverage
# never merges the long form.
UNCOUNTED_TESTS += map_llr5 map_llr6 map_llr8 map_r4_llr5 map_r4_llr6 map_r4_llr8 map_r4_llr5_full

$(eval $(call vl_test,map_llr5,hk_map_tb,$(MAP_FILES),$(MAP_SOURCES),-GLLR_W=5 -GL_MAX=8192,$(MAP_RUN) +seed=5))
$(eval $(call vl_test,map_llr6,hk_map_tb,$(MAP_FILES),$(MAP_SOURCES),-GLLR_W=6,$(MAP_RUN) +seed=6))
$(eval $(call vl_test,map_llr8,hk_map_tb,$(MAP_FILES),$(MAP_SOURCES),-GLLR_W=8,$(MAP_RUN) +seed=8))
$(eval $(call vl_test,map_r4_llr5,hk_map_tb,$(MAP_FILES),$(MAP_SOURCES),-GLLR_W=5 -GL_MAX=8192 -GRADIX=4,$(MAP_R4_RUN_SHORT) +seed=45))
$(eval $(call vl_test,map_r4_llr6,hk_map_tb,$(MAP_FILES),$(MAP_SOURCES),-GLLR_W=6 -GRADIX=4,$(MAP_R4_RUN) +seed=46))
$(eval $(call vl_test,map_r4_llr8,hk_map_tb,$(MAP_FILES),$(MAP_SOURCES),-GLLR_W=8 -GRADIX=4,$(MAP_R4_RUN) +seed=48))

# engine at LLR_W 5, 6 and 8 and at the largest segment, at both radices
MAP_LINT := llr5 llr6 llr8 lmax r4_llr5 r4_llr6 r4_llr8 r4_lmax

LINT_CFGS += $(addprefix map_,$(MAP_LINT))
$(foreach config,$(MAP_LINT),$(eval LINT_TOP_map_$(config) := hk_map_lint))
$(foreach config,$(MAP_LINT),$(eval LINT_FILES_map_$(config) := \
  rtl/pkg/pkg.f rtl/if/if.f rtl/common/common.f rtl/map/map.f $(MAP_TB)/lint.f))

LINT_PARAMS_map_llr5 := -GLLR_W=5
LINT_PARAMS_map_llr6 := -GLLR_W=6
LINT_PARAMS_map_llr8 := -GLLR_W=8
LINT_PARAMS_map_lmax := -GLLR_W=6 -GL_MAX=8192
LINT_PARAMS_map_r4_llr5 := -GLLR_W=5 -GRADIX=4
LINT_PARAMS_map_r4_llr6 := -GLLR_W=6 -GRADIX=4
LINT_PARAMS_map_r4_llr8 := -GLLR_W=8 -GRADIX=4
LINT_PARAMS_map_r4_lmax := -GLLR_W=6 -GL_MAX=8192 -GRADIX=4
