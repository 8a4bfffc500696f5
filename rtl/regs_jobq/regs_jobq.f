rtl/regs_jobq/hk_jobq_pkg.sv
rtl/regs_jobq/hk_apb_regs.sv
rtl/regs_jobq/hk_ring_ctrl.sv
rtl/regs_jobq/hk_desc_fetch.sv
rtl/regs_jobq/hk_prime_table.sv
rtl/regs_jobq/hk_desc_qpp.sv
rtl/regs_jobq/hk_desc_check.sv
rtl/regs_jobq/hk_tag_cam.sv
rtl/regs_jobq/hk_job_table.sv
rtl/regs_jobq/hk_job_end.sv
rtl/regs_jobq/hk_job_sweep.sv
rtl/regs_jobq/hk_job_list.sv
rtl/regs_jobq/hk_job_issue.sv
rtl/regs_jobq/hk_ctx_port.sv
rtl/regs_jobq/hk_cpl_writer.sv
rtl/regs_jobq/hk_regs_jobq.sv
