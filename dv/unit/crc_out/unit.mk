CRC_OUT_TB := dv/unit/crc_out
CRC_OUT_FILES := rtl/pkg/pkg.f rtl/if/if.f rtl/common/common.f rtl/crc_out/crc_out.f
CRC_OUT_SOURCES := dv/sva/hk_crc_out_chk.sv $(CRC_OUT_TB)/hk_crc_out_tb.sv

TESTS += crc_out

$(eval $(call vl_test,crc_out,hk_crc_out_tb,$(CRC_OUT_FILES),$(CRC_OUT_SOURCES),,+seed=3))

# two and three hard-decision buffers, and the byte address of the smallest KMAX
CRC_OUT_LINT := bufs2 bufs3 k1024

LINT_CFGS += $(addprefix crc_out_,$(CRC_OUT_LINT))
$(foreach config,$(CRC_OUT_LINT),$(eval LINT_TOP_crc_out_$(config) := hk_crc_out_lint))
$(foreach config,$(CRC_OUT_LINT),$(eval LINT_FILES_crc_out_$(config) := \
  $(CRC_OUT_FILES) $(CRC_OUT_TB)/lint.f))

LINT_PARAMS_crc_out_bufs2 := -GBUF_W=1 -GBYTE_W=10
LINT_PARAMS_crc_out_bufs3 := -GBUF_W=2 -GBYTE_W=10
LINT_PARAMS_crc_out_k1024 := -GBUF_W=1 -GBYTE_W=7
