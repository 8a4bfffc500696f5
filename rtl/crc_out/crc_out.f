rtl/crc_out/hk_crc_engine.sv
rtl/crc_out/hk_crc_lane.sv
rtl/crc_out/hk_out_pack.sv
rtl/crc_out/hk_out_lane.sv
rtl/crc_out/hk_stats.sv
rtl/crc_out/hk_crc_out.sv
