dv/unit/crc_out/hk_crc_out_lint.sv
