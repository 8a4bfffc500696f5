rtl/qpp/hk_qpp_add.sv
rtl/qpp/hk_qpp_mod_add.sv
rtl/qpp/hk_qpp_setup.sv
rtl/qpp/hk_qpp_setup_pair.sv
rtl/qpp/hk_qpp_wrbuf.sv
rtl/qpp/hk_qpp.sv
rtl/qpp/hk_qpp_lane.sv
