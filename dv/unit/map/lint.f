dv/unit/map/hk_map_lint.sv
