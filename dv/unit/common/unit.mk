COMMON_TB := dv/unit/common

TESTS += common_secded common_ram common_stream

# dec_r4_m2 reaches every line, branch and cover point of hk_secded, and the default top-level
# build every one of the stream primitives
UNCOUNTED_TESTS += common_secded common_stream

$(eval $(call vl_test,common_secded,hk_secded_tb,rtl/common/common.f,\
  $(COMMON_TB)/hk_secded_tb_width.sv $(COMMON_TB)/hk_secded_tb.sv))

$(eval $(call vl_test,common_ram,hk_ram_tb,rtl/common/common.f,\
  $(COMMON_TB)/hk_ram_sp_tb_shape.sv $(COMMON_TB)/hk_ram_1r1w_tb_shape.sv $(COMMON_TB)/hk_ram_tb.sv))

$(eval $(call vl_test,common_stream,hk_stream_tb,rtl/common/common.f,\
  $(COMMON_TB)/hk_stream_tb_case.sv $(COMMON_TB)/hk_stream_tb.sv))

# primitives at the shapes the units use
COMMON_LINT := ram_sp_flop ram_sp_softbuf ram_sp_ext ram_sp_wide ram_1r1w_flop ram_1r1w_wide \
  fifo_flop fifo_ram skid secded_enc_40 secded_dec_40 secded_enc_64 secded_dec_64 \
  secded_enc_6 secded_dec_9

LINT_CFGS += $(addprefix common_,$(COMMON_LINT))
$(foreach config,$(COMMON_LINT),$(eval LINT_FILES_common_$(config) := rtl/common/common.f))

LINT_TOP_common_ram_sp_flop := hk_ram_sp
LINT_PARAMS_common_ram_sp_flop := -GDEPTH=100 -GWIDTH=40
LINT_TOP_common_ram_sp_softbuf := hk_ram_sp
LINT_PARAMS_common_ram_sp_softbuf := -GDEPTH=3168 -GWIDTH=55
LINT_TOP_common_ram_sp_ext := hk_ram_sp
LINT_PARAMS_common_ram_sp_ext := -GDEPTH=1024 -GWIDTH=12
LINT_TOP_common_ram_sp_wide := hk_ram_sp
LINT_PARAMS_common_ram_sp_wide := -GDEPTH=200 -GWIDTH=300
LINT_TOP_common_ram_1r1w_flop := hk_ram_1r1w
LINT_PARAMS_common_ram_1r1w_flop := -GDEPTH=32 -GWIDTH=20
LINT_TOP_common_ram_1r1w_wide := hk_ram_1r1w
LINT_PARAMS_common_ram_1r1w_wide := -GDEPTH=300 -GWIDTH=130
LINT_TOP_common_fifo_flop := hk_fifo
LINT_PARAMS_common_fifo_flop := -GWIDTH=16 -GDEPTH=5
LINT_TOP_common_fifo_ram := hk_fifo
LINT_PARAMS_common_fifo_ram := -GWIDTH=128 -GDEPTH=64
LINT_TOP_common_skid := hk_skid
LINT_PARAMS_common_skid := -GWIDTH=72
LINT_TOP_common_secded_enc_40 := hk_secded_enc
LINT_PARAMS_common_secded_enc_40 := -GDATA_W=40
LINT_TOP_common_secded_dec_40 := hk_secded_dec
LINT_PARAMS_common_secded_dec_40 := -GDATA_W=40
LINT_TOP_common_secded_enc_64 := hk_secded_enc
LINT_PARAMS_common_secded_enc_64 := -GDATA_W=64
LINT_TOP_common_secded_dec_64 := hk_secded_dec
LINT_PARAMS_common_secded_dec_64 := -GDATA_W=64
LINT_TOP_common_secded_enc_6 := hk_secded_enc
LINT_PARAMS_common_secded_enc_6 := -GDATA_W=6
LINT_TOP_common_secded_dec_9 := hk_secded_dec
LINT_PARAMS_common_secded_dec_9 := -GDATA_W=9

# register header against the tables of the specification
TESTS += common_regs_header
REGS_HEADER_DIR = $(BUILD_DIR)/common_regs_header

.PHONY: run-common_regs_header
run-common_regs_header:
	@mkdir -p $(REGS_HEADER_DIR)
	$(PYTHON) scripts/spec_regs.py doc/interface.rst sw/include/hk_tdec_regs.h \
	  > $(REGS_HEADER_DIR)/hk_spec_values.inc
	gcc -std=c99 -Wall -Wextra -pedantic -Werror -I sw/include -I $(REGS_HEADER_DIR) \
	  $(COMMON_TB)/hk_regs_header_test.c -o $(REGS_HEADER_DIR)/regs_test
	$(REGS_HEADER_DIR)/regs_test
