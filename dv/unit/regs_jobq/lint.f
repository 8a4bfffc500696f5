dv/unit/regs_jobq/hk_regs_jobq_lint.sv
