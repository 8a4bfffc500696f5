DEC_TB := dv/unit/dec
DEC_FILES := rtl/pkg/pkg.f rtl/if/if.f rtl/common/common.f rtl/map/map.f rtl/qpp/qpp.f \
  rtl/iter/iter.f rtl/crc_out/crc_out.f dv/model/model.f
DEC_SOURCES := dv/sva/hk_map_chk.sv dv/sva/hk_qpp_chk.sv dv/sva/hk_crc_out_chk.sv \
  dv/sva/hk_iter_chk.sv \
  $(DEC_TB)/hk_dec_tb.sv

# test, parameters, run arguments
define dec_test
TESTS += dec_$(1)
$(eval $(call vl_test,dec_$(1),hk_dec_tb,$(DEC_FILES),$(DEC_SOURCES),$(2),$(3)))
endef

$(eval $(call dec_test,m1_llr5,-GNUM_MAP=1 -GKMAX=1024 -GLLR_W=5,+test=all +count=16 +seed=1))
# the default top-level build reaches every line, branch and cover point that this one reaches
UNCOUNTED_TESTS += dec_m1_llr5

# Shared builds, each built once and run by one or more tests
DEC_DEPS := $(wildcard rtl/*/*.sv rtl/*/*.f dv/sva/*.sv dv/model/*.sv dv/model/*.svh \
  dv/coverage/*/*.sv $(DEC_TB)/*.sv)

# Of the shared builds only dec_r4_m2 counts coverage. The lines, branches and cover points that
# the others reach are reached by the counted builds as well, dec_m2 and dec_m8 by dec_r4_m2 and
# the default top-level build.
DEC_COUNTED := r4_m2
dec_counted = $(filter $(1),$(DEC_COUNTED))

# the build of the hk_iter mutant rows
DEC_MUTANT_BUILDS := m2

# $(call dec_build,build,parameters)
define dec_build
SHARED_SIMS += $(BUILD_DIR)/dec_$(1)/obj/sim
$(BUILD_DIR)/dec_$(1)/obj/sim: $(DEC_DEPS)
	@mkdir -p $(BUILD_DIR)/dec_$(1)
	$(VL_BUILD) $(VL_TEST_FLAGS) $(if $(call dec_counted,$(1)),$(VL_COVERAGE_FLAGS)) $(2) \
	  $(if $(filter $(1),$(DEC_MUTANT_BUILDS)),$(VL_MUTANT_SPLIT_FLAGS)) \
	  --top-module hk_dec_tb --Mdir $(BUILD_DIR)/dec_$(1)/obj -o sim \
	  $(addprefix -f ,$(DEC_FILES) $(MACRO_FILES) $(SVA_COMMON)) $(DEC_SOURCES) \
	  $(if $(call dec_counted,$(1)),$$(call cover_files,$(DEC_FILES)))
endef

# $(call dec_run,test,build,run arguments)
define dec_run
TESTS += dec_$(1)
UNCOUNTED_TESTS += $(if $(call dec_counted,$(2)),,dec_$(1))
$(call dec_target,$(1),$(2),$(3))
endef

# the long form of a test that CI runs with fewer jobs, for make regress
# $(call dec_run_full,test,build,run arguments)
define dec_run_full
REGRESS_TESTS += dec_$(1)
UNCOUNTED_TESTS += dec_$(1)
$(call dec_target,$(1),$(2),$(3))
endef

# $(call dec_target,test,build,run arguments)
define dec_target
.PHONY: run-dec_$(1)
run-dec_$(1): $(BUILD_DIR)/dec_$(2)/obj/sim
	@mkdir -p $(BUILD_DIR)/dec_$(1)
	@rm -f $(BUILD_DIR)/dec_$(1)/coverage_*.dat
	$(BUILD_DIR)/dec_$(2)/obj/sim $(VL_RUN_FLAGS) $(call vl_coverage_file,dec_$(1),1) $(3)
endef

# two engines, which the mutant rows of hk_iter also build
$(eval $(call dec_build,m2,-GNUM_MAP=2 -GKMAX=2048 -GLLR_W=6))
$(eval $(call dec_run,m2,m2,+test=all +count=8 +seed=2))
$(eval $(call dec_run_full,m2_full,m2,+test=all +count=16 +seed=2))

# The largest builds are made with the shared builds, ahead of every run, because
# their compile takes far longer than their simulation.
$(eval $(call dec_build,m8,-GNUM_MAP=8 -GKMAX=8192 -GLLR_W=6))
# CI runs the random decoder-core tests of eight or more engines with a quarter of the jobs of their
# long forms
$(eval $(call dec_run,m8,m8,+test=all +count=6 +seed=8))
$(eval $(call dec_run_full,m8_full,m8,+test=all +count=24 +seed=8))
$(eval $(call dec_build,m4_llr8,-GNUM_MAP=4 -GKMAX=4096 -GLLR_W=8))
$(eval $(call dec_run,m4_llr8,m4_llr8,+test=all +count=16 +seed=4))
$(eval $(call dec_build,m12,-GNUM_MAP=12 -GKMAX=8192 -GLLR_W=6))
$(eval $(call dec_run,m12,m12,+test=all +count=3 +seed=12))
$(eval $(call dec_run_full,m12_full,m12,+test=all +count=12 +seed=12))
$(eval $(call dec_build,m16,-GNUM_MAP=16 -GKMAX=8192 -GLLR_W=6))
$(eval $(call dec_run,m16,m16,+test=all +count=3 +seed=16))
$(eval $(call dec_run_full,m16_full,m16,+test=all +count=12 +seed=16))

# CRC results held back past the next half-iteration, against the stop rule by index
$(eval $(call dec_test,m2_late,-GNUM_MAP=2 -GKMAX=2048 -GLLR_W=6 -GREAL_OUT=0,+test=stoplate +count=12 +seed=5))

# kills inside the output unit, while it reads the hard decisions and writes the block
$(eval $(call dec_run,m2_outkill,m2,+test=outkill +count=40 +seed=3))

# kills in the cycles around the read of a corrupted extrinsic word
$(eval $(call dec_run,m2_ecckill,m2,+test=ecckill +seed=7))

# Radix-4 builds, whose modes run as separate tests so that no single run is long
DEC_R4_BASIC := +test=basic,stop,big,rate,halfcycles
DEC_R4_RANDOM := +test=random,b2b
DEC_R4_ERRORS := +test=kill,ecc,ilv

$(eval $(call dec_build,r4_m8,-GNUM_MAP=8 -GKMAX=8192 -GLLR_W=6 -GRADIX=4))
$(eval $(call dec_run,r4_m8_basic,r4_m8,$(DEC_R4_BASIC) +count=12 +seed=48))
$(eval $(call dec_run,r4_m8_random,r4_m8,$(DEC_R4_RANDOM) +count=12 +seed=49))
$(eval $(call dec_run,r4_m8_errors,r4_m8,$(DEC_R4_ERRORS) +count=12 +seed=50))

$(eval $(call dec_build,r4_m4_llr8,-GNUM_MAP=4 -GKMAX=4096 -GLLR_W=8 -GRADIX=4))
$(eval $(call dec_run,r4_m4_llr8,r4_m4_llr8,+test=all +count=16 +seed=44))

$(eval $(call dec_build,r4_m16_llr8,-GNUM_MAP=16 -GKMAX=8192 -GLLR_W=8 -GRADIX=4))
$(eval $(call dec_run,r4_m16_llr8_basic,r4_m16_llr8,$(DEC_R4_BASIC) +count=8 +seed=416))
$(eval $(call dec_run,r4_m16_llr8_random,r4_m16_llr8,$(DEC_R4_RANDOM) +count=8 +seed=417))
$(eval $(call dec_run,r4_m16_llr8_errors,r4_m16_llr8,$(DEC_R4_ERRORS) +count=8 +seed=418))

# interleavers whose first bank conflict comes as late as any can, binary at both radices and
# double-binary at radix 4, for every P of the table that sixteen engines take
$(eval $(call dec_run,m16_ilvlate,m16,+test=ilvlate +seed=17))
$(eval $(call dec_run,r4_m16_llr8_ilvlate,r4_m16_llr8,+test=ilvlate +seed=419))

$(eval $(call dec_build,r4_m1_llr5,-GNUM_MAP=1 -GKMAX=1024 -GLLR_W=5 -GRADIX=4))
$(eval $(call dec_run,r4_m1_llr5,r4_m1_llr5,+test=all +count=16 +seed=41))

$(eval $(call dec_build,r4_m2,-GNUM_MAP=2 -GKMAX=2048 -GLLR_W=6 -GRADIX=4))
$(eval $(call dec_run,r4_m2,r4_m2,+test=all +count=16 +seed=42))

# Double-binary jobs, which the modes of all leave out
DEC_DB := +test=dbbasic,dbrandom,dbmixed,dbstop,dbecc,dbilv,dbkill
DEC_DB_SHORT := +test=dbrandom,dbmixed,dbilv,dbkill
$(eval $(call dec_run,r4_m2_db,r4_m2,$(DEC_DB) +count=6 +kills=7 +seed=43))
$(eval $(call dec_run,r4_m8_db,r4_m8,$(DEC_DB_SHORT) +count=4 +kills=3 +seed=51))
$(eval $(call dec_run_full,r4_m8_db_full,r4_m8,$(DEC_DB) +count=16 +kills=21 +seed=51))

# CRC results held back past the next half-iteration at radix 4
$(eval $(call dec_test,r4_m2_late,-GNUM_MAP=2 -GKMAX=2048 -GLLR_W=6 -GRADIX=4 -GREAL_OUT=0,+test=stoplate +count=12 +seed=6))
# dec_m2_late and dec_r4_m2 reach every line, branch and cover point that this test reaches
UNCOUNTED_TESTS += dec_r4_m2_late

# The whole block at the one radix-4 decoder-core size that no top-level build has. The other
# four sizes are the top-level builds r4_map8, r4_map16, r4_map1 and r4_small.
LINT_CFGS += tdec_r4_m4_llr8
LINT_TOP_tdec_r4_m4_llr8 := hk_tdec
LINT_FILES_tdec_r4_m4_llr8 := rtl/hk_tdec.f
LINT_PARAMS_tdec_r4_m4_llr8 := -GNUM_MAP=4 -GKMAX=4096 -GLLR_W=8 -GRADIX=4
