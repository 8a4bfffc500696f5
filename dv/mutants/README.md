# Mutants

The rows of `mutants.tsv` are deliberate test bugs. Each is a one-line fault in
the RTL, drawn with `scripts/mutants_draw.sh` (shuf over the unit's code lines,
half of them control logic, with the fault taken from a fixed operator list),
and is applied only to a copy of the tree by `scripts/mutants_run.sh`, which
runs the row's test there. The product never carries a mutant.

A row leaves the table only if it does not build or its line is gone. Later
draws only add rows. A survivor gets a new test or a proof of equivalence, and
at most two rows are waived in `waivers.tsv`, each with its reason.

A survivor is proved equivalent in one of two ways. Where the two forms agree
for every input, eqy compares the mutated module with the original. Where they
agree only in the states that can be reached, a SymbiYosys harness in
`formal/mutants` runs the original and the mutated design side by side from one
power-up state and proves that their outputs never differ. Both proofs run
again in every mutant run, against a fresh copy of the row's file, so a proof
that no longer holds makes the mutant a survivor.
