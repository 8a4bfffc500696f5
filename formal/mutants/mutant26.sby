# mutant 26 against the original, in two unbounded proofs: hk_desc_check never ends a job
# with status OK, and under that rule the job table and completion writer with the mutated
# CRC_OK of a validation end give the outputs of the original (k-induction at depth 3); the
# covers reach a validation end and its record
[tasks]
check_prove check prove
check_cover check cover
miter_prove miter prove
miter_cover miter cover

[options]
timeout 900
prove: mode prove
cover: mode cover
cover: depth 16

miter_prove: depth 3

[engines]
check_prove: abc pdr
miter_prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
check: read_slang --top hk_mutant26_check_formal hk_pkg.sv hk_jobq_pkg.sv hk_prime_table.sv hk_desc_qpp.sv hk_desc_check.sv hk_mutant26_check_formal.sv
miter: read_slang --top hk_mutant26_formal hk_pkg.sv hk_ram_macro_pkg.sv hk_ram_1r1w_macro.sv hk_ram_1r1w.sv hk_jobq_pkg.sv hk_lowest_set.sv hk_job_table.sv hk_job_end.sv hk_cpl_writer.sv hk_jobq_core.sv hk_mutant26_formal.sv
check: prep -top hk_mutant26_check_formal
miter: prep -top hk_mutant26_formal
memory_map
opt -fast

[files]
rtl/pkg/hk_pkg.sv
rtl/common/hk_ram_macro_pkg.sv
rtl/common/hk_ram_1r1w_macro.sv
rtl/common/hk_ram_1r1w.sv
rtl/common/hk_lowest_set.sv
rtl/regs_jobq/hk_jobq_pkg.sv
rtl/regs_jobq/hk_prime_table.sv
rtl/regs_jobq/hk_desc_qpp.sv
rtl/regs_jobq/hk_desc_check.sv
rtl/regs_jobq/hk_job_table.sv
rtl/regs_jobq/hk_job_end.sv
rtl/regs_jobq/hk_cpl_writer.sv
formal/mutants/hk_mutant26_check_formal.sv
formal/jobq/hk_jobq_core.sv
formal/mutants/hk_mutant26_formal.sv
