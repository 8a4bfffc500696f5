dv/unit/iter/hk_iter_lint.sv
