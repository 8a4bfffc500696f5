# make test must run first: every simulation writes its own data next to its log
COVERAGE_DIR := $(BUILD_DIR)/coverage
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.tsv
COVERAGE_PLAN := doc/verification.rst

# tests that simulate no RTL
COVERAGE_WITHOUT_RTL := model_core model_pkg model_float model_xcheck common_regs_header

.PHONY: coverage
coverage:
	$(PYTHON) scripts/coverage_report.py --build $(BUILD_DIR) --out $(COVERAGE_DIR) \
	  --exclusions $(COVERAGE_EXCLUSIONS) --plan $(COVERAGE_PLAN) \
	  --without-rtl "$(COVERAGE_WITHOUT_RTL)" $(filter-out $(UNCOUNTED_TESTS),$(TESTS))
