dv/unit/enc/hk_enc_lint.sv
