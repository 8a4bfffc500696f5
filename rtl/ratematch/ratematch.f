rtl/ratematch/hk_ratematch_pkg.sv
rtl/ratematch/hk_ratematch_cols.sv
rtl/ratematch/hk_ratematch_walk.sv
rtl/ratematch/hk_ratematch_cmb.sv
rtl/ratematch/hk_ratematch_xpose.sv
rtl/ratematch/hk_ratematch_load.sv
rtl/ratematch/hk_ratematch.sv
