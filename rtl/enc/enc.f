rtl/enc/hk_enc_pkg.sv
rtl/enc/hk_enc_rsc.sv
rtl/enc/hk_enc_payload.sv
rtl/enc/hk_enc_write.sv
rtl/enc/hk_enc_cols.sv
rtl/enc/hk_enc_walk.sv
rtl/enc/hk_enc_label.sv
rtl/enc/hk_enc.sv
