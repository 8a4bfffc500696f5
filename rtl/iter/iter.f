rtl/iter/hk_iter_pkg.sv
rtl/iter/hk_iter_xbar.sv
rtl/iter/hk_iter_gather.sv
rtl/iter/hk_iter_read.sv
rtl/iter/hk_iter_write.sv
rtl/iter/hk_iter_chan.sv
rtl/iter/hk_iter_ext.sv
rtl/iter/hk_iter_hd.sv
rtl/iter/hk_iter_jobs.sv
rtl/iter/hk_iter_sched.sv
rtl/iter/hk_iter_stop.sv
rtl/iter/hk_iter_evt.sv
rtl/iter/hk_iter.sv
