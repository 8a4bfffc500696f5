rtl/softbuf/hk_softbuf_pkg.sv
rtl/softbuf/hk_softbuf_bank.sv
rtl/softbuf/hk_softbuf_data.sv
rtl/softbuf/hk_proc_table.sv
rtl/softbuf/hk_softbuf_victim.sv
rtl/softbuf/hk_softbuf_slots.sv
rtl/softbuf/hk_softbuf_bind.sv
rtl/softbuf/hk_softbuf_post.sv
rtl/softbuf/hk_softbuf_evt.sv
rtl/softbuf/hk_softbuf_ctrl.sv
rtl/softbuf/hk_softbuf_spill.sv
rtl/softbuf/hk_softbuf_refill.sv
rtl/softbuf/hk_softbuf.sv
