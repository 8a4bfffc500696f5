# mutant 28 against the original: hk_iter_sched with the hard-decision store of hk_iter,
# all other inputs free; prove is unbounded, cover shows a stable half-iteration compared
[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang --top hk_mutant28_formal hk_pkg.sv hk_iter_pkg.sv hk_iter_hd.sv hk_iter_sched.sv hk_iter_sched_mutant.sv hk_mutant28_side.sv hk_mutant28_side_mutant.sv hk_mutant28_formal.sv
prep -top hk_mutant28_formal
memory_map
opt -fast

[files]
rtl/pkg/hk_pkg.sv
rtl/iter/hk_iter_pkg.sv
rtl/iter/hk_iter_hd.sv
rtl/iter/hk_iter_sched.sv
formal/mutants/hk_mutant28_side.sv
formal/mutants/hk_mutant28_formal.sv
$MUTANT_WORK/hk_iter_sched_mutant.sv
$MUTANT_WORK/hk_mutant28_side_mutant.sv
