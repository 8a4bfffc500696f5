# hk_map at RADIX = 2 against the released engine, at each LLR width of the engine tests,
# outside CI
EQV_MAP_RELEASE := 1c81a6d
EQV_MAP_TARGETS := $(addprefix eqv-map-r2-llr,5 6 8)
YOSYS_ABC ?= yosys-abc

.PHONY: eqv-map-r2 $(EQV_MAP_TARGETS)
eqv-map-r2: $(EQV_MAP_TARGETS)

$(EQV_MAP_TARGETS): eqv-map-r2-llr%:
	YOSYS=$(YOSYS) YOSYS_ABC=$(YOSYS_ABC) formal/eqv_map/eqv_map.sh $(EQV_MAP_RELEASE) $* \
	  $(BUILD_DIR)/eqv_map/llr$*
