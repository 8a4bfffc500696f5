# Mutants

The rows of `mutants.tsv` are deliberate test bugs. Each is a one-line fault in
the RTL, drawn with `scripts/mutants_draw.sh` (shuf over the unit's code lines,
half of them control logic, with the fault taken from a fixed operator list),
and is applied only to a copy of the tree by `scripts/mutants_run.sh`, which
runs the row's test there. The product never carries a mutant.

A row leaves the table only if it does not build or its line is gone. Later
draws only add rows. A survivor gets a new test or a proof of equivalence, and
at most two rows are waived in `waivers.tsv`, each with its reason.
