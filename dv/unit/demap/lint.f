dv/unit/demap/hk_demap_lint.sv
