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

$(eval $(call dec_test,m8,-GNUM_MAP=8 -GKMAX=8192 -GLLR_W=6,+test=all +count=24 +seed=8))
$(eval $(call dec_test,m1_llr5,-GNUM_MAP=1 -GKMAX=1024 -GLLR_W=5,+test=all +count=16 +seed=1))
$(eval $(call dec_test,m2,-GNUM_MAP=2 -GKMAX=2048 -GLLR_W=6,+test=all +count=16 +seed=2))
$(eval $(call dec_test,m4_llr8,-GNUM_MAP=4 -GKMAX=4096 -GLLR_W=8,+test=all +count=16 +seed=4))
$(eval $(call dec_test,m12,-GNUM_MAP=12 -GKMAX=8192 -GLLR_W=6,+test=all +count=12 +seed=12))
$(eval $(call dec_test,m16,-GNUM_MAP=16 -GKMAX=8192 -GLLR_W=6,+test=all +count=12 +seed=16))

# kills inside the output unit, while it reads the hard decisions and writes the block
$(eval $(call dec_test,m2_outkill,-GNUM_MAP=2 -GKMAX=2048 -GLLR_W=6,+test=outkill +count=40 +seed=3))
