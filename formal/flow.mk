# one-completion proof: bounded at four slots, unbounded at two, each with its cover, and the
# bounded record time at two slots
FORMAL += jobq_big jobq_small jobq_live

.PHONY: formal-jobq_big formal-jobq_small formal-jobq_live
formal-jobq_big:
	@mkdir -p $(BUILD_DIR)/formal
	sby -f --prefix $(BUILD_DIR)/formal/jobq_big formal/jobq/jobq.sby bmc cover

formal-jobq_small:
	@mkdir -p $(BUILD_DIR)/formal
	sby -f --prefix $(BUILD_DIR)/formal/jobq_small formal/jobq/jobq.sby prove cover_small

formal-jobq_live:
	@mkdir -p $(BUILD_DIR)/formal
	sby -f --prefix $(BUILD_DIR)/formal/jobq_live formal/jobq/jobq.sby live live_cover

# each entry has its own prefix, because tasks of one .sby file that run side by side
# otherwise share one status database
# sby exits nonzero on a failed, undecided or timed-out task and on a cover it cannot reach
.PHONY: formal
formal:
	@MAKE="$(MAKE)" RUN_JOBS=$(RUN_JOBS) scripts/run_each.sh formal $(BUILD_DIR)/formal/logs $(FORMAL)

include formal/eqv_map/flow.mk
