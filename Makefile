# Run make from the repository root, because file lists name files relative to it.
#
# Every unit has dv/unit/<unit>/unit.mk, included below. A unit.mk
#   - appends its test names to TESTS and gives each test T a target run-T that
#     builds under $(BUILD_DIR)/T/ and exits nonzero when the test fails
#     (vl_test below makes one for a Verilator testbench);
#   - appends its lint configurations to LINT_CFGS and sets, for each config C,
#     LINT_TOP_C (top module), LINT_FILES_C (file lists, read with -f) and
#     LINT_PARAMS_C (-G overrides). make elab elaborates the same configs.
# The build adds the macro models and the common checkers itself, so unit file
# lists name neither.

SHELL := /bin/bash
export TMPDIR := /tmp

# lint, test and elab each report every failure, so one failing goal does not hide the next
MAKEFLAGS += --keep-going

BUILD_DIR ?= build
JOBS ?= 2
# tests or configs run side by side; a build that several tests share must be listed in SHARED_SIMS
RUN_JOBS ?= 1
SEED ?= 1
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3

MACRO_FILES := rtl/macros/macros.f
MACRO_MODELS = $(filter rtl/macros/fake%,$(shell cat $(MACRO_FILES)))
SVA_COMMON := dv/sva/sva_common.f
LINT_WAIVERS := rtl/lint_waivers.vlt

TESTS :=
LINT_CFGS :=
SHARED_SIMS :=

# Tests that CI runs in a short form have their long form as a test of its own, listed here,
# which make regress runs beside everything that make ci runs.
REGRESS_TESTS :=

# Builds without coverage counters list their tests here, and make coverage leaves them out.
UNCOUNTED_TESTS :=

# The C++ of every Verilator build goes through ccache when it is installed. Most builds share
# the runtime library objects, and a mutant copy shares with the build of its test the files
# that its mutated line leaves alone. Mutant copies compile in other folders, so the folder is
# left out of the hash, and the cache lives in the build folder because CI runs with an empty
# HOME. In depend mode a miss takes its include list from the compiler's dependency file
# instead of running the preprocessor first, which took 0.27 s for one unit of the rx build.
CCACHE ?= $(shell command -v ccache)
ifneq ($(CCACHE),)
export OBJCACHE := $(CCACHE)
export CCACHE_DIR ?= $(abspath $(BUILD_DIR))/ccache
export CCACHE_NOHASHDIR := 1
export CCACHE_MAXSIZE ?= 5G
export CCACHE_DEPEND ?= 1
endif

# Each simulation build goes through scripts/vl_build.sh, which deletes the build's precompiled
# headers and objects once its executable is linked.
VL_BUILD = scripts/vl_build.sh $(VERILATOR)

# Every build compiles its C++ at -Og unless it names another level. At -Og a build took about
# the CPU time of -O0 and its runs about that of -O1, so the builds that now compile at -Og and
# their CI tests took 2,713 s of CPU time in all, against 3,835 s at -O0 and -O1.
VL_OPT_FLAGS := -MAKEFLAGS OPT_FAST=-Og

# The default top-level build, whose tests take the most CPU time, compiles at -O1. At -Og it
# built in 131 s of CPU time against 250 s, but its tests ran about a fifth longer.
TOP_OPT_FLAGS := -MAKEFLAGS OPT_FAST=-O1

# The builds of rx, jobq and dec_m2 are cut into eight C++ files, so that a mutant copy compiles
# again only the file that holds its mutated line and takes the others from ccache. Smaller builds
# lost more to the extra files than their mutant rows gained.
VL_MUTANT_SPLIT_FLAGS := --output-groups 8

# Without the comments and spacing of its C++ (--no-decoration), top_map1 built in 81 s of CPU
# time against 88 s, and dec_r4_m8 in 80 s against 86 s.
VL_TEST_FLAGS := --binary --timing -j $(JOBS) --assert -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique --no-decoration $(VL_OPT_FLAGS) $(LINT_WAIVERS)
VL_RUN_FLAGS = +verilator+seed+$(SEED) +verilator+rand+reset+2

# An RTL simulation counts lines, branches and cover points unless UNCOUNTED_TESTS lists its
# tests, and each counted run writes its own data file next to its log for make coverage.
# COVERAGE=0 builds every simulation without the counters.
COVERAGE ?= 1
VL_COVERAGE_FLAGS := $(if $(filter 0,$(COVERAGE)),,--coverage-line --coverage-user dv/coverage/coverage.vlt)
# $(call vl_coverage_file,test,run)
vl_coverage_file = +verilator+coverage+file+$(BUILD_DIR)/$(1)/coverage_$(2).dat

# cover points of the test plan sit in dv/coverage/<unit>/ and join every build whose file
# lists name that unit; $(call cover_files,file lists)
cover_units = $(sort $(patsubst rtl/%/,%,$(dir $(filter rtl/%.f,$(1) $(shell cat $(1))))))
cover_files = $(wildcard $(addprefix dv/coverage/,$(addsuffix /*.sv,$(call cover_units,$(1)))))

# $(call vl_counted,test,text), the text unless UNCOUNTED_TESTS lists the test
vl_counted = $(if $(filter $(1),$(UNCOUNTED_TESTS)),,$(2))

# $(call vl_test,test,top module,file lists,sources,extra verilator flags,run arguments)
# The cover files are listed when the recipe runs, because each of the pool's 500 make calls
# reads this file, and listing them on every read took 0.14 s of its 0.18 s of CPU time. The
# counters are chosen then too, once every unit.mk has added its tests to UNCOUNTED_TESTS.
define vl_test
.PHONY: run-$(1)
run-$(1):
	@mkdir -p $(BUILD_DIR)/$(1)
	@rm -f $(BUILD_DIR)/$(1)/coverage_*.dat
	$(VL_BUILD) $(VL_TEST_FLAGS) $$(call vl_counted,$(1),$$(VL_COVERAGE_FLAGS)) $(5) \
	  --top-module $(2) --Mdir $(BUILD_DIR)/$(1)/obj -o sim \
	  $(addprefix -f ,$(3) $(MACRO_FILES) $(SVA_COMMON)) $(4) \
	  $$(call vl_counted,$(1),$$(call cover_files,$(3)))
	$(BUILD_DIR)/$(1)/obj/sim $(VL_RUN_FLAGS) $(call vl_coverage_file,$(1),1) $(6)
endef

include $(sort $(wildcard dv/unit/*/unit.mk))

# coverage, formal, mutants, gate-level and synthesis rules each bring a flow.mk in their own folder
include $(sort $(wildcard */flow.mk dv/*/flow.mk))

.PHONY: all lint test elab ci regress clean
all: lint test elab

lint:
	@MAKE="$(MAKE)" RUN_JOBS=$(RUN_JOBS) scripts/run_each.sh lint $(BUILD_DIR)/lint $(LINT_CFGS)

# The longest runs, and the runs of the longest shared builds, start first, so that none of them
# is left running alone at the end. The long forms of make regress lead.
TESTS_FIRST := top_soak_1 top_soak_2 top_soak_3 map_r4_llr5_full top_r4_map16_crc_cost_full \
  top_abort_retx_window_full top_abort_burst_window_full top_map16_crc_cost_full \
  top_expiry_burst_window_full dec_m8_full dec_m12_full dec_m2_full dec_m16_full
TESTS_FIRST += top_rings_1 top_rings_2 top_rings_3 top_r4_map8_rings_1 top_r4_map8_rings_2 \
  top_r4_map8_rings_3 top_r4_map16_crc_cost top_map16_crc_cost top_spill top_reset_spill \
  top_reset_rings map_r4_llr5 map_r4_llr6 map_r4_llr8 dec_r4_m8_basic dec_m12 dec_m8 \
  top_abort_retx_window top_abort_burst_window top_abort_crc_pass top_expiry_burst_window rx_w5 \
  rx_w8 demap_llr5 demap_llr6 demap_llr8 dec_r4_m16_llr8_basic top_r4_map4_radix_throughput \
  dec_r4_m2_late enc_kmax8192 enc_kmax1024 map_llr5 dec_m2 dec_m1_llr5
TEST_ORDER = $(filter $(TESTS),$(TESTS_FIRST)) $(filter-out $(TESTS_FIRST),$(TESTS))

# the builds that take longest, or that the longest runs wait for, start first
SIMS_FIRST = $(RADIX_MAP8_SIM) $(TOP_SIM) $(RX_SIM) $(addprefix $(BUILD_DIR)/,\
  top_r4_map16/obj/sim top_map16/obj/sim dec_r4_m16_llr8/obj/sim top_small/obj/sim \
  dec_r4_m8/obj/sim top_r4_map4/obj/sim jobq/obj/sim dec_m12/obj/sim dec_m8/obj/sim)
SIM_ORDER = $(filter $(SHARED_SIMS),$(SIMS_FIRST)) $(filter-out $(SIMS_FIRST),$(SHARED_SIMS))

# Each test starts once the shared builds that it needs are made. A shared build is made once,
# ahead of its tests, so that they can run side by side.
test:
	@mkdir -p $(BUILD_DIR)
	@MAKE="$(MAKE)" RUN_JOBS=$(RUN_JOBS) scripts/run_each.sh build $(BUILD_DIR)/shared_builds $(SIM_ORDER) \
	  -- run $(BUILD_DIR) $(TEST_ORDER)

# Everything that .ci/run checks, in one pool of RUN_JOBS, so that no phase waits for the end of
# the one before. Each kind still prints its own lines and summary and fails on its own failures.
# A mutant starts after the run of its test, whose build has then filled the C++ cache, and
# coverage merges the data once every test has ended.
ELAB_FIRST := top_r4_map16 top_map16 top_r4_map8 top_r4_map4 \
  top_map12 tdec_r4_m4_llr8 top_default iter_r4_m16_llr8
ELAB_ORDER = $(filter $(LINT_CFGS),$(ELAB_FIRST)) $(filter-out $(ELAB_FIRST),$(LINT_CFGS))

CI_TESTS ?= $(TESTS)

# every pool item's wall and CPU seconds, for the table of CI times
CI_CPU_LOG = $(abspath $(BUILD_DIR))/ci_cpu.tsv

ci:
	@mkdir -p $(BUILD_DIR)
	@rm -f $(CI_CPU_LOG)
	@status=0; MAKE="$(MAKE)" RUN_JOBS=$(RUN_JOBS) CPU_LOG=$(CI_CPU_LOG) scripts/run_each.sh \
	  build $(BUILD_DIR)/shared_builds $(SIM_ORDER) \
	  -- run $(BUILD_DIR) $(filter $(CI_TESTS),$(TESTS_FIRST)) \
	  -- mutant $(MUTANT_DIR) $(filter $(MUTANT_IDS),$(MUTANTS_FIRST)) \
	  -- run $(BUILD_DIR) $(filter-out $(TESTS_FIRST),$(CI_TESTS)) \
	  -- mutant $(MUTANT_DIR) $(filter-out $(MUTANTS_FIRST),$(MUTANT_IDS)) \
	  -- elab $(BUILD_DIR)/elab $(ELAB_ORDER) \
	  -- formal $(BUILD_DIR)/formal/logs $(FORMAL) \
	  -- lint $(BUILD_DIR)/lint $(LINT_CFGS) || status=1; \
	$(MAKE) --no-print-directory coverage || status=1; \
	exit $$status

# everything that make ci runs, and the long forms of the tests that CI runs short
regress:
	@$(MAKE) --no-print-directory ci CI_TESTS="$(TESTS) $(REGRESS_TESTS)"

elab:
	@MAKE="$(MAKE)" RUN_JOBS=$(RUN_JOBS) scripts/run_each.sh elab $(BUILD_DIR)/elab $(LINT_CFGS)

clean:
	rm -rf $(BUILD_DIR)

lint_files = $(addprefix -f ,$(LINT_FILES_$(1)))

lint-%:
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) --top-module $(LINT_TOP_$*) $(LINT_PARAMS_$*) \
	  $(call lint_files,$*) -f $(MACRO_FILES)
	$(SLANG) -q -Werror --top $(LINT_TOP_$*) $(LINT_PARAMS_$*) $(call lint_files,$*) -f $(MACRO_FILES)

# Macros stay black boxes, and proc must leave no latch. Only the buffers and the nets that they
# drive are written out for the undriven check, because the whole netlist took 400 MB and a
# fifth of the time at the largest builds. proc skips its closing constant folding, which only
# simplifies the netlist that check reads: the 73 configurations took 330 s of CPU time against
# 383 s with it, and wrote the same buffers.
elab_script = read_verilog -sv -lib $(MACRO_MODELS); \
  read_slang --top $(LINT_TOP_$(1)) $(LINT_PARAMS_$(1)) $(call lint_files,$(1)); \
  hierarchy -check -top $(LINT_TOP_$(1)); \
  proc -noopt; \
  select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr; \
  check -assert; \
  select -set buffers t:$$buf; \
  delete @buffers %x:+[Y] %n; \
  write_json $(BUILD_DIR)/elab/$(1)/buffers.json

elab-%:
	@mkdir -p $(BUILD_DIR)/elab/$*
	$(YOSYS) -q -l $(BUILD_DIR)/elab/$*/yosys.log -p '$(call elab_script,$*)'
	$(PYTHON) scripts/elab_undriven.py $(BUILD_DIR)/elab/$*/buffers.json
