dv/unit/rx/hk_rx_lint.sv
