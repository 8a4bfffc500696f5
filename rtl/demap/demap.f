rtl/demap/hk_demap_pkg.sv
rtl/demap/hk_demap_recip.sv
rtl/demap/hk_demap_points.sv
rtl/demap/hk_demap_queue.sv
rtl/demap/hk_demap_llr.sv
rtl/demap/hk_demap.sv
