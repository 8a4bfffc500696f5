# stop rules and decode time at the default build, where RADIX is 2
TOP_RADIX2 := stop_rules stop_mirror stop_limit crc_cost half_iter
TESTS += $(addprefix top_,$(TOP_RADIX2)) top_map16_crc_cost
UNCOUNTED_TESTS += top_map16_crc_cost
$(foreach test,$(TOP_RADIX2),$(eval $(call top_test,top_$(test),$(TOP_SIM),$(test),1)))

# At P = 16, CI leaves out the decode without a CRC, which only the log reports, and make regress
# runs the test whole.
CRC_COST_SHORT := +NO_CRC_DECODE=0
$(eval $(call top_test,top_map16_crc_cost,$(BUILD_DIR)/top_map16/obj/sim,crc_cost $(CRC_COST_SHORT),1))
REGRESS_TESTS += top_map16_crc_cost_full top_r4_map16_crc_cost_full
UNCOUNTED_TESTS += top_map16_crc_cost_full top_r4_map16_crc_cost_full
$(eval $(call top_test,top_map16_crc_cost_full,$(BUILD_DIR)/top_map16/obj/sim,crc_cost,1))
$(eval $(call top_test,top_r4_map16_crc_cost_full,$(BUILD_DIR)/top_r4_map16/obj/sim,crc_cost +RADIX=4,1))

# Radix-4 builds. Every run passes +RADIX=4, because the bench learns the
# radix of its build from the run arguments.
RADIX_BUILDS := r4_map8 r4_map4 r4_map16 r4_map1 r4_small
RADIX_PARAMS_r4_map8 := -GNUM_MAP=8 -GKMAX=8192 -GLLR_W=6 -GRADIX=4
RADIX_PARAMS_r4_map4 := -GNUM_MAP=4 -GKMAX=8192 -GLLR_W=6 -GRADIX=4
RADIX_PARAMS_r4_map16 := -GNUM_MAP=16 -GKMAX=8192 -GLLR_W=8 -GRADIX=4
RADIX_PARAMS_r4_map1 := -GNUM_MAP=1 -GKMAX=1024 -GLLR_W=5 -GRADIX=4
RADIX_PARAMS_r4_small := $(TOP_SMALL_PARAMS) -GRADIX=4

# The eight-engine build compiles at -Og in Verilator's own files, where its C++ took 184 s of
# CPU time against 223 s at -Og and 329 s at -O1 in 16 files, and its 33 tests of its own ran
# 348 s against 338 s and 272 s.
RADIX_CFLAGS_r4_map8 :=

RADIX_TESTS_r4_map8 := directed short crc_first saturate kmax stop_rules stop_mirror ecc \
  recover_ecc_ext reset crc_cost radix_throughput stop_limit qpp qpp_cases
RADIX_TESTS_r4_map4 := directed random radix_throughput
RADIX_TESTS_r4_map16 := directed random short crc_first saturate crc_cost
RADIX_TESTS_r4_map1 := directed random saturate
RADIX_TESTS_r4_small := directed random short crc_first saturate db_encode db_invalid \
  global_regs

# Past the directed and random tests, CI runs at these builds only the tests that measure a target
# (the CRC stop cost at P = 16), and make regress runs the rest. top_r4_small_global_regs stays in
# CI, because it reads every register, CONFIG.DB among them, at a RADIX = 4 build.
RADIX_REGRESS_r4_map16 := short crc_first saturate
RADIX_REGRESS_r4_map1 := saturate
RADIX_REGRESS_r4_small := short crc_first saturate

define radix_variant
TESTS += $$(addprefix top_$(1)_,$$(filter-out $$(RADIX_REGRESS_$(1)),$$(RADIX_TESTS_$(1))))
REGRESS_TESTS += $$(addprefix top_$(1)_,$$(RADIX_REGRESS_$(1)))
UNCOUNTED_TESTS += $$(addprefix top_$(1)_,$$(RADIX_TESTS_$(1)))
SHARED_SIMS += $$(BUILD_DIR)/top_$(1)/obj/sim
$$(BUILD_DIR)/top_$(1)/obj/sim: $$(TOP_SOURCES)
	$$(call top_build,top_$(1),$$(RADIX_PARAMS_$(1)) $$(RADIX_CFLAGS_$(1)))

LINT_CFGS += top_$(1)
LINT_TOP_top_$(1) := hk_tdec
LINT_FILES_top_$(1) := $$(TOP_RTL_LIST)
LINT_PARAMS_top_$(1) := $$(RADIX_PARAMS_$(1))
endef

$(foreach build,$(RADIX_BUILDS),$(eval $(call radix_variant,$(build))))
RADIX_ARGS_r4_map16_crc_cost = $(CRC_COST_SHORT)
$(foreach build,$(RADIX_BUILDS),$(foreach test,$(RADIX_TESTS_$(build)),\
  $(eval $(call top_test,top_$(build)_$(test),$(BUILD_DIR)/top_$(build)/obj/sim,$(test) +RADIX=4 $(RADIX_ARGS_$(build)_$(test)),1))))

RADIX_MAP8_SIM := $(BUILD_DIR)/top_r4_map8/obj/sim

# random traffic on the seeds of the default build
TESTS += top_r4_map8_random
UNCOUNTED_TESTS += top_r4_map8_random
$(eval $(call top_test,top_r4_map8_random,$(RADIX_MAP8_SIM),random +RADIX=4,$(TOP_SEEDS)))

# eight rings at once, as at the default build, with the long form in make regress
# $(call radix_rings_args,jobs)
radix_rings_args = +TEST=rings +RADIX=4 +JOBS=$(1) \
  +WATCHDOG=$$(( $(1) * $(TOP_RINGS_CYCLES_PER_JOB) + 1000000 ))

# CI runs each seed apart, and make run-top_r4_map8_rings runs them side by side
TESTS += $(addprefix top_r4_map8_rings_,$(TOP_RINGS_SEEDS))
UNCOUNTED_TESTS += $(addprefix top_r4_map8_rings_,$(TOP_RINGS_SEEDS))
REGRESS_TESTS += $(addprefix top_r4_map8_rings_full_,$(TOP_RINGS_SEEDS))
UNCOUNTED_TESTS += $(addprefix top_r4_map8_rings_full_,$(TOP_RINGS_SEEDS))
.PHONY: run-top_r4_map8_rings $(addprefix run-top_r4_map8_rings_,$(TOP_RINGS_SEEDS)) \
  $(addprefix run-top_r4_map8_rings_full_,$(TOP_RINGS_SEEDS))
run-top_r4_map8_rings: $(RADIX_MAP8_SIM)
	$(call seeds_run,top_r4_map8_rings,$(RADIX_MAP8_SIM),$(TOP_RINGS_SEEDS),$(call radix_rings_args,$(TOP_RINGS_JOBS)))

$(addprefix run-top_r4_map8_rings_,$(TOP_RINGS_SEEDS)): run-top_r4_map8_rings_%: $(RADIX_MAP8_SIM)
	$(call seeds_run,top_r4_map8_rings_$*,$(RADIX_MAP8_SIM),$*,$(call radix_rings_args,$(TOP_RINGS_JOBS)))

$(addprefix run-top_r4_map8_rings_full_,$(TOP_RINGS_SEEDS)): run-top_r4_map8_rings_full_%: $(RADIX_MAP8_SIM)
	$(call seeds_run,top_r4_map8_rings_full_$*,$(RADIX_MAP8_SIM),$*,$(call radix_rings_args,$(TOP_RINGS_FULL_JOBS)))

# The half-iteration span of the radix-4 build is held against the span that
# the default build gives in the same test, run first here.
RADIX2_SPAN_FILE := $(BUILD_DIR)/top_r4_map8_half_iter_r2/span
RADIX_SPAN_ARGS = +TEST=half_iter +RADIX=4 +RADIX2_SPAN=$$(cat $(RADIX2_SPAN_FILE))

TESTS += top_r4_map8_half_iter
UNCOUNTED_TESTS += top_r4_map8_half_iter
.PHONY: run-top_r4_map8_half_iter
run-top_r4_map8_half_iter: $(TOP_SIM) $(RADIX_MAP8_SIM)
	$(call seeds_run,top_r4_map8_half_iter_r2,$(TOP_SIM),1,+TEST=half_iter)
	sed -n 's/^half-iteration span: \([0-9][0-9]*\) cycles over .* at RADIX 2$$/\1/p' \
	  $(BUILD_DIR)/top_r4_map8_half_iter_r2/seed_1.log >$(RADIX2_SPAN_FILE)
	@test -s $(RADIX2_SPAN_FILE) || { echo "FAIL: no radix-2 half-iteration span"; exit 1; }
	$(call seeds_run,top_r4_map8_half_iter,$(RADIX_MAP8_SIM),1,$(RADIX_SPAN_ARGS))

# Double-binary decode jobs. The eight-engine build runs every DB test, and the
# builds of other sizes and LLR widths run those whose cases they change.
DB_TESTS_r4_map8 := db_directed db_random db_loopback db_mixed db_short db_crc_first db_puncture \
  db_saturate db_abort_writes db_refill_ecc db_ecc db_throughput db_half_iter
DB_TESTS_r4_small := db_directed db_random db_short db_saturate
DB_TESTS_r4_map1 := db_directed db_random db_saturate
DB_TESTS_r4_map16 := db_directed db_saturate
DB_TESTS_r4_map4 := db_directed

# as for the binary tests, the builds other than r4_map8 run their DB corner cases in make regress
DB_REGRESS_r4_small := db_short db_saturate
DB_REGRESS_r4_map1 := db_saturate
DB_REGRESS_r4_map16 := db_saturate

$(foreach build,$(RADIX_BUILDS),$(eval TESTS += \
  $(addprefix top_$(build)_,$(filter-out $(DB_REGRESS_$(build)),$(DB_TESTS_$(build))))))
$(foreach build,$(RADIX_BUILDS),$(eval REGRESS_TESTS += $(addprefix top_$(build)_,$(DB_REGRESS_$(build)))))
$(foreach build,$(RADIX_BUILDS),$(eval UNCOUNTED_TESTS += $(addprefix top_$(build)_,$(DB_TESTS_$(build)))))
$(foreach build,$(RADIX_BUILDS),$(foreach test,$(DB_TESTS_$(build)),\
  $(eval $(call top_test,top_$(build)_$(test),$(BUILD_DIR)/top_$(build)/obj/sim,$(test) +RADIX=4,1))))

# random DB jobs at length, in make regress
DB_RANDOM_FULL_JOBS ?= 60
REGRESS_TESTS += top_r4_map8_db_random_full
UNCOUNTED_TESTS += top_r4_map8_db_random_full
$(eval $(call top_test,top_r4_map8_db_random_full,$(RADIX_MAP8_SIM),db_random +RADIX=4 \
  +JOBS=$(DB_RANDOM_FULL_JOBS) +WATCHDOG=20000000,$(TOP_SEEDS)))

# The DB accuracy workload through the RTL, outside CI: the first
# ACCURACY_FRAMES frames of the bit-exact model's DB FER run at the float
# model's 1 % point, which model-db-target finds
ACCURACY_DB_EBN0_MDB ?= 800

.PHONY: accuracy-rtl-db
accuracy-rtl-db: $(RADIX_MAP8_SIM)
	time $(RADIX_MAP8_SIM) +verilator+seed+1 +verilator+rand+reset+2 +TEST=db_accuracy +SEED=1 \
	  +FRAMES=$(ACCURACY_FRAMES) +EBN0_MDB=$(ACCURACY_DB_EBN0_MDB) +FRAME_SEED=1 \
	  +WATCHDOG=5000000 +RADIX=4
