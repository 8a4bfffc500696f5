rtl/pkg/hk_pkg.sv
