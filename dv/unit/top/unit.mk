TOP_TB_LIST := dv/tb/tb.f
TOP_RTL_LIST := rtl/hk_tdec.f
TOP_SIM := $(BUILD_DIR)/top/obj/sim
TOP_SMALL_SIM := $(BUILD_DIR)/top_small/obj/sim
TOP_SMALL_PARAMS := -GNUM_MAP=2 -GKMAX=2048 -GLLR_W=6
TOP_SEEDS ?= 1 2 3

# the top module itself, while the RTL list does not name it
TOP_MODULE_FILE := $(if $(findstring rtl/top/hk_tdec.sv,$(file < $(TOP_RTL_LIST))),,rtl/top/hk_tdec.sv)

# every unit checker binds itself to its unit
TOP_CHECKERS := $(filter-out $(shell cat $(SVA_COMMON)),$(wildcard dv/sva/hk_*_chk.sv))

TOP_SOURCES := $(wildcard rtl/*/*.sv rtl/*/*.f dv/sva/*.sv dv/model/*.sv dv/model/*.svh \
  dv/tb/*.sv dv/tb/*.svh dv/tb/axi/*.sv dv/tests/*.sv dv/tests/*.svh dv/coverage/*/*.sv) \
  $(TOP_RTL_LIST) $(TOP_TB_LIST)

TOP_DIRECTED := directed reset regs invalid qpp qpp_cases job_errors cq_full abort_reuse silent \
  reverse short_b2b throughput encode
TOP_DIRECTED += ecc $(addprefix recover_,read_slverr read_decerr write_timeout ecc_sb ecc_ext \
  tag_mismatch abort)
TOP_DIRECTED += retx spill_race refill_ecc spill_err refill_err spill_abort
TOP_DIRECTED += reset_spill_write reset_refill refill_kill refill_expire refill_window \
  refill_post_window
TOP_DIRECTED += enc_abort recover_expiry_burst
TOP_DIRECTED += abort_burst_window abort_retx_window expiry_burst_window
TOP_DIRECTED += abort_dup_window abort_post_window
TOP_DIRECTED += kill_ctx_read
TOP_DIRECTED += abort_crc_pass
TOP_DIRECTED += enc_kill_slots enc_kill_take
TOP_DIRECTED += abort_slow_burst
TOP_DIRECTED += global_regs idle inject
TOP_DIRECTED += db_encode db_invalid
TOP_DIRECTED += enc_kill_read ecc_corr_kill
TOP_DIRECTED += binary_couple timeout_raise
TOP_DIRECTED += enc_ring_abort enc_ring_error enc_ring_reuse
TOP_DIRECTED += meet_w1c meet_count meet_tlast meet_round_robin meet_tail_abort
TOP_DIRECTED += meet_abort_expiry
TOP_DIRECTED += cap_bound
TOP_DIRECTED += abort_held_slots
TOP_RANDOM := random

TOP_SMALL := directed random db_encode db_invalid

TESTS += $(addprefix top_,$(TOP_DIRECTED) $(TOP_RANDOM)) $(addprefix top_small_,$(TOP_SMALL))
UNCOUNTED_TESTS += $(addprefix top_small_,$(TOP_SMALL))
TESTS += top_spill

# Only the default build counts coverage. Every line, branch and cover point that the other
# builds reach is also reached by the counted builds, so their counters would cost time and add
# nothing to the figure.
TOP_COUNTED = $(VL_COVERAGE_FLAGS)

# $(call top_build,build folder,parameter overrides,coverage flags), the cover points with the
# flags; the cover points follow the RTL, whose packages they use
define top_build
	@mkdir -p $(BUILD_DIR)/$(1)
	$(VL_BUILD) $(VL_TEST_FLAGS) $(3) --timescale 1ns/1ps --top-module hk_tb_top $(2) \
	  --Mdir $(BUILD_DIR)/$(1)/obj -o sim \
	  $(addprefix -f ,$(TOP_RTL_LIST) $(MACRO_FILES) $(SVA_COMMON)) $(TOP_MODULE_FILE) \
	  $(TOP_CHECKERS) $(if $(3),$(call cover_files,$(TOP_RTL_LIST))) -f $(TOP_TB_LIST)
endef

# The builds compiled at -O1 are cut into 16 C++ files, because Verilator otherwise
# makes one file per build job, and the default build's largest file then took 180 s
# of a 511 s compile at -Os and three jobs, against 39 s of 491 s in 16 files.
TOP_BUILD_JOBS ?= $(JOBS)
TOP_SPLIT_FLAGS = --output-groups 16 --build-jobs $(TOP_BUILD_JOBS)

# the default configuration runs every test, and the smallest one that
# layout uses runs two
SHARED_SIMS += $(TOP_SIM)
$(TOP_SIM): $(TOP_SOURCES)
	$(call top_build,top,$(TOP_OPT_FLAGS) $(TOP_SPLIT_FLAGS),$(TOP_COUNTED))

SHARED_SIMS += $(TOP_SMALL_SIM)
$(TOP_SMALL_SIM): $(TOP_SOURCES)
	$(call top_build,top_small,$(TOP_SMALL_PARAMS))

# Seeds of one test run side by side, each with its own log, which is printed
# once all have ended so that the caller sees every error line.
# $(call seeds_run,name,simulation,seeds,arguments before the coverage file)
define seeds_run
	@mkdir -p $(BUILD_DIR)/$(1)
	@rm -f $(BUILD_DIR)/$(1)/coverage_*.dat $(BUILD_DIR)/$(1)/seed_*.log
	pids=""; for seed in $(3); do \
	  $(2) +verilator+seed+$$seed +verilator+rand+reset+2 +SEED=$$seed $(4) \
	    $(call vl_coverage_file,$(1),$$seed) >$(BUILD_DIR)/$(1)/seed_$$seed.log 2>&1 & \
	  pids="$$pids $$!"; \
	done; failed=0; for pid in $$pids; do wait $$pid || failed=1; done; \
	for seed in $(3); do echo "seed $$seed"; cat $(BUILD_DIR)/$(1)/seed_$$seed.log; done; exit $$failed
endef

# $(call top_test,name,simulation,test,seeds)
define top_test
.PHONY: run-$(1)
run-$(1): $(2)
	$$(call seeds_run,$(1),$(2),$(4),+TEST=$(3))
endef

# The abort sweeps run in CI their first pass (stream idle before the header, slow bus) and their
# last (header right behind another burst, bus answering in one cycle), and the expiry sweep runs
# every second offset and both offsets on each side of where the outcome may change. make regress
# runs the whole sweeps.
TOP_ARGS_abort_burst_window := +WINDOW_PASSES=9
TOP_ARGS_abort_retx_window := +WINDOW_PASSES=9
TOP_ARGS_expiry_burst_window := +WINDOW_STRIDE=2
TOP_WINDOW_FULL := abort_burst_window abort_retx_window expiry_burst_window
REGRESS_TESTS += $(addsuffix _full,$(addprefix top_,$(TOP_WINDOW_FULL)))
$(foreach test,$(TOP_WINDOW_FULL),$(eval $(call top_test,top_$(test)_full,$(TOP_SIM),$(test),1)))

# The killed-read sweeps run in CI the aborts every 15 cycles and the abort offsets around the
# reads of the corrected words, and make regress runs every offset.
TOP_ARGS_enc_kill_read := +OFFSET_STEP=15
TOP_ARGS_ecc_corr_kill := +SB_FIRST=18 +SB_LAST=30 +EXT_FIRST=366 +EXT_LAST=380
TOP_KILL_READ_FULL := enc_kill_read ecc_corr_kill
REGRESS_TESTS += $(addsuffix _full,$(addprefix top_,$(TOP_KILL_READ_FULL)))
$(foreach test,$(TOP_KILL_READ_FULL),$(eval $(call top_test,top_$(test)_full,$(TOP_SIM),$(test),1)))
# The take sweep runs in CI with the default bus only and aborts from 8 cycles before to 12
# after the last label, and make regress also runs the fast bus and 30 before to 20 after.
TOP_ARGS_enc_kill_take := +TAKE_PASSES=5 +TAKE_FIRST=-8 +TAKE_LAST=12
REGRESS_TESTS += top_enc_kill_take_full
$(eval $(call top_test,top_enc_kill_take_full,$(TOP_SIM),enc_kill_take,1))
# CI aborts a block of K = 1,024 and runs a 400-symbol tail past E/Qm, and make regress takes
# K = 6,144 and a 2,000-symbol tail
REGRESS_TESTS += top_abort_slow_burst_full
$(eval $(call top_test,top_abort_slow_burst_full,$(TOP_SIM),abort_slow_burst +SLOW_K=6144 +SLOW_TAIL=2000 +SLOW_RUNNING=1 +SLOW_REFILL=1,1))

$(foreach test,$(TOP_DIRECTED),$(eval $(call top_test,top_$(test),$(TOP_SIM),$(test) $(TOP_ARGS_$(test)),1)))
$(foreach test,$(TOP_RANDOM),$(eval $(call top_test,top_$(test),$(TOP_SIM),$(test),$(TOP_SEEDS))))
$(foreach test,$(TOP_SMALL),$(eval $(call top_test,top_small_$(test),$(TOP_SMALL_SIM),$(test),1)))
# spill traffic runs on two seeds
$(eval $(call top_test,top_spill,$(TOP_SIM),spill,1 2))

# the shipped default build and the layout build
LINT_CFGS += top_default top_small
LINT_TOP_top_default := hk_tdec
LINT_FILES_top_default := $(TOP_RTL_LIST)
LINT_PARAMS_top_default := -GNUM_MAP=8 -GKMAX=8192 -GLLR_W=6
LINT_TOP_top_small := hk_tdec
LINT_FILES_top_small := $(TOP_RTL_LIST)
LINT_PARAMS_top_small := $(TOP_SMALL_PARAMS)

# Target 2 through the RTL, outside CI: the first ACCURACY_FRAMES frames of the
# bit-exact FER run at the float model's 1 % point, which model-target2 finds
ACCURACY_FRAMES ?= 200
ACCURACY_EBN0_MDB ?= 700

# RADIX=4 runs the frames on the radix-4 build of eight engines
ACCURACY_SIM = $(if $(filter 4,$(RADIX)),$(BUILD_DIR)/top_r4_map8/obj/sim,$(TOP_SIM))

.PHONY: accuracy-rtl
accuracy-rtl: $(ACCURACY_SIM)
	time $(ACCURACY_SIM) +verilator+seed+1 +verilator+rand+reset+2 +TEST=accuracy +SEED=1 \
	  +FRAMES=$(ACCURACY_FRAMES) +EBN0_MDB=$(ACCURACY_EBN0_MDB) +FRAME_SEED=1 +WATCHDOG=5000000 \
	  $(if $(filter 4,$(RADIX)),+RADIX=4)

# corner cases at the default build
TOP_CORNERS := short crc_first puncture saturate abort_writes
TESTS += $(addprefix top_,$(TOP_CORNERS))
$(foreach test,$(TOP_CORNERS),$(eval $(call top_test,top_$(test),$(TOP_SIM),$(test),1)))

# builds across the parameter ranges, each with the directed and random tests
# and the corner cases that need its parameters
TOP_BUILDS := map1 map3 map12 map16
TOP_PARAMS_map1 := -GNUM_MAP=1 -GKMAX=1024 -GLLR_W=8
TOP_PARAMS_map3 := -GNUM_MAP=3 -GKMAX=4096 -GLLR_W=7
TOP_PARAMS_map12 := -GNUM_MAP=12 -GKMAX=2048 -GLLR_W=6
TOP_PARAMS_map16 := -GNUM_MAP=16 -GKMAX=8192 -GLLR_W=5
TOP_TESTS_map1 := directed random saturate global_regs spill_width
TOP_TESTS_map3 := directed random kmax saturate spill_width
TOP_TESTS_map12 := directed random kmax
TOP_TESTS_map16 := directed random short crc_first saturate global_regs spill_width

# CI runs the directed and random tests of these builds, and make regress runs the rest
TOP_REGRESS_map1 := saturate global_regs
TOP_REGRESS_map3 := kmax saturate
TOP_REGRESS_map12 := kmax
TOP_REGRESS_map16 := short crc_first saturate global_regs

# Three variants compile their C++ without optimisation, where the build and the CI tests took
# 16 s less CPU time in all than at -Og. The others compile at -Og.
TOP_CFLAGS_map1 := -MAKEFLAGS OPT_FAST=-O0
TOP_CFLAGS_map3 := -MAKEFLAGS OPT_FAST=-O0
TOP_CFLAGS_map12 := -MAKEFLAGS OPT_FAST=-O0

define top_variant
TESTS += $$(addprefix top_$(1)_,$$(filter-out $$(TOP_REGRESS_$(1)),$$(TOP_TESTS_$(1))))
REGRESS_TESTS += $$(addprefix top_$(1)_,$$(TOP_REGRESS_$(1)))
UNCOUNTED_TESTS += $$(addprefix top_$(1)_,$$(TOP_TESTS_$(1)))
SHARED_SIMS += $$(BUILD_DIR)/top_$(1)/obj/sim
$$(BUILD_DIR)/top_$(1)/obj/sim: $$(TOP_SOURCES)
	$$(call top_build,top_$(1),$$(TOP_PARAMS_$(1)) $$(TOP_CFLAGS_$(1)))

LINT_CFGS += top_$(1)
LINT_TOP_top_$(1) := hk_tdec
LINT_FILES_top_$(1) := $$(TOP_RTL_LIST)
LINT_PARAMS_top_$(1) := $$(TOP_PARAMS_$(1))
endef

$(foreach build,$(TOP_BUILDS),$(eval $(call top_variant,$(build))))
$(foreach build,$(TOP_BUILDS),$(foreach test,$(TOP_TESTS_$(build)),\
  $(eval $(call top_test,top_$(build)_$(test),$(BUILD_DIR)/top_$(build)/obj/sim,$(test),1))))

# Eight rings at once, on fixed seeds in CI and on many more in the soak run. CI runs 60 jobs a
# seed, and make regress also runs the 200-job form of each seed.
TOP_RINGS_SEEDS ?= 1 2 3
TOP_RINGS_JOBS ?= 60
TOP_RINGS_FULL_JOBS ?= 200
TOP_RINGS_CYCLES_PER_JOB := 20000
SOAK_SEEDS ?= 101 102 103 104 105 106 107 108 109 110
SOAK_JOBS ?= 2000
SOAK_ARGS ?=

# CI runs each seed apart, and make run-top_rings runs them side by side
TESTS += $(addprefix top_rings_,$(TOP_RINGS_SEEDS)) top_reset_rings
REGRESS_TESTS += $(addprefix top_rings_full_,$(TOP_RINGS_SEEDS))

# $(call rings_run,name,seeds,jobs,extra arguments)
rings_run = $(call seeds_run,$(1),$(TOP_SIM),$(2),+TEST=rings +JOBS=$(3) \
  +WATCHDOG=$$(( $(3) * $(TOP_RINGS_CYCLES_PER_JOB) + 1000000 )) $(4))

.PHONY: run-top_rings soak $(addprefix run-top_rings_,$(TOP_RINGS_SEEDS)) \
  $(addprefix run-top_rings_full_,$(TOP_RINGS_SEEDS))
run-top_rings: $(TOP_SIM)
	$(call rings_run,top_rings,$(TOP_RINGS_SEEDS),$(TOP_RINGS_JOBS),)

$(addprefix run-top_rings_,$(TOP_RINGS_SEEDS)): run-top_rings_%: $(TOP_SIM)
	$(call rings_run,top_rings_$*,$*,$(TOP_RINGS_JOBS),)

$(addprefix run-top_rings_full_,$(TOP_RINGS_SEEDS)): run-top_rings_full_%: $(TOP_SIM)
	$(call rings_run,top_rings_full_$*,$*,$(TOP_RINGS_FULL_JOBS),)

soak: $(TOP_SIM)
	$(call rings_run,soak,$(SOAK_SEEDS),$(SOAK_JOBS),$(SOAK_ARGS))

$(eval $(call top_test,top_reset_rings,$(TOP_SIM),reset_rings,1))

# Ring traffic with ABORT writes, jobs on failing and late bus regions, jobs left to expire and
# resets between phases, in make regress on three seeds
TOP_SOAK_SEEDS ?= 1 2 3
TOP_SOAK_JOBS ?= 400
REGRESS_TESTS += $(addprefix top_soak_,$(TOP_SOAK_SEEDS))
$(foreach seed,$(TOP_SOAK_SEEDS),$(eval $(call top_test,top_soak_$(seed),$(TOP_SIM),soak \
  +JOBS=$(TOP_SOAK_JOBS) +WATCHDOG=$$$$(( $(TOP_SOAK_JOBS) * $(TOP_RINGS_CYCLES_PER_JOB) + 1000000 )),$(seed))))

# reset while spill and refill traffic is in flight
TESTS += top_reset_spill
$(eval $(call top_test,top_reset_spill,$(TOP_SIM),reset_rings +SPILL_MIX=1,1))

# CONFIG.DB and one DB decode job at the radix-2 builds, where the job ends
# with code 19
TOP_DB_CONFIG := top_db_config top_small_db_config $(addprefix top_,$(addsuffix _db_config,$(TOP_BUILDS)))
TESTS += $(TOP_DB_CONFIG)
UNCOUNTED_TESTS += $(filter-out top_db_config,$(TOP_DB_CONFIG))
$(eval $(call top_test,top_db_config,$(TOP_SIM),db_config,1))
$(eval $(call top_test,top_small_db_config,$(TOP_SMALL_SIM),db_config,1))
$(foreach build,$(TOP_BUILDS),\
  $(eval $(call top_test,top_$(build)_db_config,$(BUILD_DIR)/top_$(build)/obj/sim,db_config,1)))

# Resets of one and of two cycles, from power-up and in a decode. They run on seed 5, whose random
# power-up state puts reads in the extrinsic read pipeline of hk_iter_chk.
TESTS += top_short_reset_1 top_short_reset_2
$(foreach cycles,1 2,\
  $(eval $(call top_test,top_short_reset_$(cycles),$(TOP_SIM),short_reset +RESET_CYCLES=$(cycles),5)))

# a binary job with the double-binary fields set, also at the eight-engine radix-4 build
TESTS += top_r4_map8_binary_couple
UNCOUNTED_TESTS += top_r4_map8_binary_couple
$(eval $(call top_test,top_r4_map8_binary_couple,$(BUILD_DIR)/top_r4_map8/obj/sim,binary_couple +RADIX=4,1))

# Resets of one, two and three cycles from power-up and in traffic, against the handshake ports
# and the first APB access and symbol beat after each
TESTS += $(addprefix top_reset_ports_,1 2 3)
$(foreach cycles,1 2 3,\
  $(eval $(call top_test,top_reset_ports_$(cycles),$(TOP_SIM),reset_ports +RESET_CYCLES=$(cycles),1)))
