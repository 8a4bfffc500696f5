CRC_OUT_TB := dv/unit/crc_out
CRC_OUT_FILES := rtl/pkg/pkg.f rtl/if/if.f rtl/common/common.f rtl/crc_out/crc_out.f
CRC_OUT_SOURCES := dv/sva/hk_crc_out_chk.sv $(CRC_OUT_TB)/hk_crc_out_tb.sv

# check lane of 8 bits at the default build, 16 at NUM_MAP 16, 32 at NUM_MAP 16 and RADIX 4
TESTS += crc_out crc_out_chk16 crc_out_chk32

# crc_out_chk16 and dec_r4_m2 reach every line, branch and cover point of the 8-bit lane
UNCOUNTED_TESTS += crc_out

$(eval $(call vl_test,crc_out,hk_crc_out_tb,$(CRC_OUT_FILES),$(CRC_OUT_SOURCES),,+seed=3))
$(eval $(call vl_test,crc_out_chk16,hk_crc_out_tb,$(CRC_OUT_FILES),$(CRC_OUT_SOURCES),\
  -GNUM_MAP=16 -GRADIX=2,+seed=16))
$(eval $(call vl_test,crc_out_chk32,hk_crc_out_tb,$(CRC_OUT_FILES),$(CRC_OUT_SOURCES),\
  -GNUM_MAP=16 -GRADIX=4,+seed=32))

# two and three hard-decision buffers, the byte address of the smallest KMAX, and the
# wider check lanes
CRC_OUT_LINT := bufs2 bufs3 k1024 chk16 chk32

LINT_CFGS += $(addprefix crc_out_,$(CRC_OUT_LINT))
$(foreach config,$(CRC_OUT_LINT),$(eval LINT_TOP_crc_out_$(config) := hk_crc_out_lint))
$(foreach config,$(CRC_OUT_LINT),$(eval LINT_FILES_crc_out_$(config) := \
  $(CRC_OUT_FILES) $(CRC_OUT_TB)/lint.f))

LINT_PARAMS_crc_out_bufs2 := -GBUF_W=1 -GBYTE_W=10
LINT_PARAMS_crc_out_bufs3 := -GBUF_W=2 -GBYTE_W=10
LINT_PARAMS_crc_out_k1024 := -GBUF_W=1 -GBYTE_W=7
LINT_PARAMS_crc_out_chk16 := -GNUM_MAP=16 -GRADIX=2 -GBUF_W=2 -GBYTE_W=10
LINT_PARAMS_crc_out_chk32 := -GNUM_MAP=16 -GRADIX=4 -GBUF_W=2 -GBYTE_W=10
