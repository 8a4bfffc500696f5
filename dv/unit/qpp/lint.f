dv/unit/qpp/hk_qpp_lint.sv
