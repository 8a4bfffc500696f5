Verification
============

The block is signed off by self-checking simulation, code coverage with the
test plan's cover points, SymbiYosys proofs and planted faults. Every check
runs from the Makefile, and each one fails when it cannot run, when its data
is missing or when a proof is left undecided.

.. list-table::
   :header-rows: 1
   :widths: 14 60

   * - Target
     - Checks
   * - ``lint``
     - Verilator ``-Wall`` and slang on every lint configuration of the
       ``unit.mk`` files, each a unit or primitive at the sizes it is used
       at, and hk_tdec at the eleven top-level builds and at the one
       RADIX = 4 decoder-bench size that no top-level build has
       (NUM_MAP = 4, KMAX = 4,096, LLR_W = 8).
   * - ``elab``
     - Yosys elaboration of the same configurations, failing on a latch, a
       combinational loop, or an undriven or multiply driven net.
   * - ``test``
     - Unit and top-level tests, directed and random on fixed seeds, against
       the bit-exact model, with every bound checker asserting.
   * - ``coverage``
     - Line and branch coverage of ``rtl/`` over the runs of ``test``, and
       every cover point of the test plan below.
   * - ``formal``
     - Every SymbiYosys task of the interleaver, one-completion and record
       time proofs.
   * - ``mutants``
     - The planted faults of ``dv/mutants/mutants.tsv``, each against its
       test, with the proofs of equivalence for the survivors.
   * - ``pnr``
     - Layout of the layout build module by module, outside CI, with every
       net routed, no router DRC violation and no negative slack at either
       corner.
   * - ``gate``
     - ``top_directed`` on the synthesized netlist of the layout build, and a
       reset from X in Icarus, outside CI.

CI run
------

``.ci/run`` calls ``make ci``, which feeds the shared builds, the tests, the
mutant copies, the proofs and the elaboration and lint configurations into one
pool of ``RUN_JOBS`` jobs and runs ``coverage`` once the pool is empty. An item
starts when a job is free and the items that it waits for have ended. A test
waits for the shared builds that its target names, and a mutant waits for the
run of its test. A test whose shared build failed is reported as failed
without being run. The longest builds and runs are listed first in the
Makefile (``SIMS_FIRST``, ``TESTS_FIRST`` and ``ELAB_FIRST``) and in
``dv/mutants/flow.mk`` (``MUTANT_TESTS_FIRST``), so that none of them starts
last. Each kind prints the same
PASS and FAIL lines and summary as its own target, and fails ``make ci`` on its
own failures. ``make test`` uses the same pool for the shared builds and the
tests. The seeds of one test run side by side, except those of ``top_rings``
and of ``top_r4_map8_rings``, which CI runs as one test per seed.

A whole ``.ci/run`` must stay under 110 min of CPU time (user and system) and
under 60 min of wall time on a machine of two cores. The machine that runs CI
can be up to 1.8 times slower than the one on which the figures below were
taken, so the CPU time measured here should stay near 75 min. ``.ci/run`` on a clean
clone of commit ebaf927 with an empty HOME, pinned to two cores
(``taskset -c 0,1``, so that ``nproc`` gives two) on an otherwise idle
machine, passed in 62 min 27 s with 117.0 min of user and 7.3 min of system
time, 124.4 min in all, the package install and ``make coverage`` included.
``make ci`` writes every pool item's wall and CPU seconds to
``build/ci_cpu.tsv``, and the tables of commit ebaf927 below come from that
run.

.. list-table:: CI CPU time by kind, commit f75d664, two cores
   :header-rows: 1
   :widths: 20 12 16

   * - Kind
     - Items
     - CPU time
   * - shared builds
     - 27
     - 41.8 min
   * - tests, with the builds of single-test benches
     - 221
     - 35.6 min
   * - mutants
     - 42
     - 15.1 min
   * - proofs
     - 25
     - 8.1 min
   * - elaboration
     - 73
     - 6.8 min
   * - lint
     - 73
     - 4.4 min

``.ci/run`` on a clean clone of commit f75d664 with an empty HOME, pinned to
two cores (``taskset -c 0,1``) on an otherwise idle machine, passed in 56 min
22 s with 104.9 min of user and 7.3 min of system time, 112.2 min in all, the
package install and ``make coverage`` included. The wall time is within its
60 min and the CPU time is 2.2 min over its 110 min. The table above sums
``build/ci_cpu.tsv`` of that run (111.8 min). The longest items were the
builds of ``top_r4_map16`` (261 s), ``top_r4_map8`` (245 s),
``dec_r4_m16_llr8`` (227 s) and ``top`` (225 s). Every test, proof, lint and
elaboration configuration passed, and the 42 mutant rows gave 34 killed, 6
equivalent and 2 waived.

``.ci/run`` on a clean clone of commit 56fc5e5 with an empty HOME, on all
eight cores of an otherwise idle machine, passed in 16 min 43 s with 122.0 min
of user and 7.0 min of system time, 129.0 min in all. By kind the pool took
50.6 min for the shared builds, 42.6 min for the tests, 18.1 min for the
mutants, 6.8 min for the proofs, 6.2 min for elaboration and 3.9 min for lint.
The same run on commit 713d993, with six tests fewer, took 133.3 min. The
top-level build of ``top_r4_map8`` now compiles at -Og and is no longer cut
into 16 files, and builds that are not cut compile their fast-path C++
without a precompiled header. On two cores, from single builds and runs beside
other work, these save about 6.5 min of CPU time against f75d664, which would
put the two-core figure near 105.5 min. A two-core run of ``.ci/run`` on
commit 10bd7c2, set up as for f75d664, did not bear that out. It passed in
59 min 48 s with 112.6 min of user and 6.3 min of system time, 118.9 min in
all, 8.9 min over the budget. Its last 20 minutes ran beside formal and
simulation checks on the other six cores. By kind the pool took 43.9 min for
the shared builds, 43.1 min for the tests, 15.8 min for the mutants, 6.1 min
for the proofs, 5.8 min for elaboration and 3.4 min for lint. The tests took
7.5 min more than on f75d664, for 19 more tests and the radix-4 top-level
tests at -Og.

``.ci/run`` on a clean clone of commit 1be78da with an empty HOME, pinned to
two cores (``taskset -c 0,1``) on an otherwise idle machine, passed in 68 min
44 s with 129.7 min of user and 7.3 min of system time, 137.0 min in all, over
both budgets. By kind the pool took 50.0 min for the shared builds, 47.8 min
for the 246 tests, 13.8 min for the mutants, 11.2 min for the proofs, 6.5 min
for elaboration and 3.7 min for lint. Against 10bd7c2 the proofs took 5.1 min
more (the record-time bound of the job queue is 19 cycles and the live proof
runs to depth 29, and the mutant 26 miter has the new registers of the
completion writer and the job table), the tests 4.7 min more and the builds
6.1 min more.

``.ci/run`` on a clean clone of commit 3c4039d with an empty HOME, pinned to
two cores (``taskset -c 0,1``) on an otherwise idle machine, passed in 59 min
26 s with 111.7 min of user and 6.6 min of system time, 118.3 min in all. The
wall time is within its 60 min on this machine and the CPU time is 8.3 min
over its 110 min. By kind the pool took 43.0 min for the shared builds,
40.4 min for the 253 tests, 14.4 min for the mutants, 10.0 min for the
proofs, 6.1 min for elaboration and 4.0 min for lint. Against 1be78da the
shared builds took 7.0 min less and the tests 7.4 min less, with three tests
more and 21 builds without coverage counters. That tree's per-build saving
measured alone was 3.5 min, and the rest of the difference has not been
traced to a cause.

``.ci/run`` on a clean clone of commit b5b220b with an empty HOME, on all
eight cores of an otherwise idle machine, passed in 21 min 59 s with 137.5 min
of user and 7.8 min of system time, 145.3 min in all, over the CPU budget. By
kind the pool took 55.2 min for the shared builds, 47.0 min for the 250 tests,
16.9 min for the mutants, 14.2 min for the proofs, 7.0 min for elaboration and
4.5 min for lint.

``.ci/run`` on a clean clone of commit 0f0dfcc with an empty HOME, on all
eight cores of an otherwise idle machine, passed in 20 min 19 s with 130.2 min
of user and 7.6 min of system time, 137.8 min in all, over the CPU budget. By
kind the pool took 53.4 min for the shared builds, 45.9 min for the 250 tests,
16.9 min for the mutants, 11.0 min for the proofs, 6.5 min for elaboration and
3.7 min for lint. It has not been run on two cores.

``.ci/run`` on a clean clone of commit e022b63 with an empty HOME, on all
eight cores beside a gate-level run, two unit layouts at their end and
simulation builds of other work, passed in 31 min 45 s with 131.6 min of user
and 7.3 min of system time, 138.8 min in all, over the CPU budget. By kind the
pool took 52.8 min for the shared builds, 45.1 min for the 250 tests,
17.0 min for the mutants, 12.3 min for the proofs, 6.5 min for elaboration and
4.5 min for lint. It has not been run on two cores.

``.ci/run`` on a clean clone of commit bba5e7e with an empty HOME, on all
eight cores of an otherwise idle machine, took 19 min 1 s with 139.2 min of
user and 8.6 min of system time, 147.8 min in all, over the budget. By kind
the pool took 47.3 min for the shared builds, 59.1 min for the tests with
their single-test builds, 20.5 min for the mutants, 9.5 min for the proofs,
7.2 min for elaboration and 3.8 min for lint. Items took more CPU time there
than when two or three run at once (the default top-level build 291 s against
237 s), so the figure on two cores is likely lower, but it was not measured
on that tree. The run failed on nine mutant rows whose lines the
double-binary work had moved, and every other item passed. The rows now name
their lines, and run alone they gave the results of the table in Planted
faults.

Commit 8924962 builds 21 more simulations without coverage counters, whose
lines, branches and cover points the counted builds reach as well
(Coverage). Measured one at a time, their builds and CI runs took 211 s less
CPU time, about 3.5 min of the 145.3 min of commit b5b220b, which stays over
the budget. No whole ``.ci/run`` has been run on that commit.

``hk_map_chk`` checks its own trellis table against the package
at time zero, over every memory, direction, state, path and feedback
polynomial. With its trellis functions inlined, Verilator unrolled that check
into every engine's checker, and the conversion step of a top-level build with
16 engines took 1,187 s of its 1,466 s. The functions are now kept out of line
(``no_inline_task``), and the same conversion takes 20 to 33 s. A run of
``.ci/run`` on commit 7374f97, set up as above, was stopped at the end of
its session after 45 min, with 45 items passed and none failed, every
shared build among them, and the clone peaked at 2,217 MB on disk. Its 26 shared builds took 61.4 min of CPU time, against
33.9 min on commit ebaf927 (``top`` 438 s against 270 s, ``top_r4_map8``
402 s against 245 s). The figures of the whole run were not measured.

.. list-table:: CI CPU time by kind, commit ebaf927, two cores
   :header-rows: 1
   :widths: 20 12 16

   * - Kind
     - Items
     - CPU time
   * - shared builds
     - 26
     - 33.9 min
   * - tests, with the builds of single-test benches
     - 199
     - 51.0 min
   * - mutants
     - 36
     - 21.5 min
   * - proofs
     - 19
     - 8.1 min
   * - elaboration
     - 73
     - 6.5 min
   * - lint
     - 73
     - 2.9 min

.. list-table:: Largest CI items other than mutants, commit ebaf927, two cores
   :header-rows: 1
   :widths: 16 40 14

   * - Kind
     - Item
     - CPU time
   * - build
     - ``top``
     - 270 s
   * - build
     - ``top_r4_map8``
     - 245 s
   * - build
     - ``top_r4_map16``
     - 142 s
   * - build
     - ``jobq``
     - 124 s
   * - formal
     - ``jobq_big``
     - 120 s
   * - build
     - ``dec_r4_m16_llr8``
     - 108 s
   * - test
     - ``top_abort_retx_window``
     - 103 s
   * - build
     - ``rx``
     - 101 s
   * - test
     - ``map_r4_llr5``
     - 100 s
   * - build
     - ``top_map16``
     - 92 s
   * - formal
     - ``jobq_live``
     - 91 s
   * - test
     - ``top_r4_map16_crc_cost``
     - 88 s

The largest mutant, row 29 on ``dec_m2``, took 194 s. The figures of the other
mutant items were not kept.

The steps below brought the pool from about 227 min to 124 min. The earlier
figure comes from the same items on commit 04f851b, each run with its CPU time
recorded on a machine shared with a layout and other builds (the default
top-level build, which did not change, took 287 s there against 270 s in the
final run), so each saving is approximate.

.. list-table:: CI savings
   :header-rows: 1
   :widths: 50 20

   * - Step
     - Saving
   * - Coverage counters only in the counted builds (Coverage), and
       top_small at -O0: the 17 other shared builds went from 3,160 s to
       1,346 s (top_r4_map8 at -Os from 1,184 s to 245 s), and the runs of
       their tests were faster by about as much again
     - about 55 min
   * - The rings tests at 60 jobs a seed, with the 200-job forms in
       ``make regress``: 582 s to 183 s
     - 6.7 min
   * - dec_m8, dec_m12 and dec_m16 at half their jobs, with the long forms in
       ``make regress``: 268 s to 174 s
     - 1.6 min
   * - The four lint and elaboration configurations that repeated top-level
       builds exactly (tdec_r4_m8, tdec_r4_m16_llr8, tdec_r4_m1_llr5 and
       tdec_r4_m2) dropped
     - 4.0 min
   * - ``rx`` stops a hung run at 2,000,000 cycles: mutants 6 and 9 ran to
       the 20,000,000-cycle watchdog in 421 s and 373 s before, most of it
       simulation, and now stop after a tenth of those cycles (estimated from
       the cycle limit, not measured alone)
     - about 7 min

The 36 mutants took 60.1 min in the loaded run against 21.5 min, more than
these steps explain, so the load of that machine accounts for much of the
difference there.

The C++ of every -Os build was then moved to -O1, with the savings below
measured on commit 5380aa9. The figures are per item, each the CPU time that
``scripts/run_each.sh`` records for it with a cold ccache, measured through a
shared build slot of an eight-core machine that other builds were using. The
top-level items were measured in two runs about 40 min apart, and an earlier -Os build of ``top`` under other
load took 314 s, so their savings are approximate. The other pairs were
measured side by side.

.. list-table:: CI savings on commit 5380aa9, per item
   :header-rows: 1
   :widths: 40 15 15

   * - Item
     - -Os
     - -O1
   * - build ``top``
     - 370 s
     - 237 s
   * - build ``top_r4_map8``
     - 324 s
     - 262 s
   * - tests ``top_rings_1``, ``top_abort_retx_window`` and
       ``top_throughput``
     - 32 s, 104 s and 19 s
     - 22 s, 94 s and 16 s
   * - tests ``top_r4_map8_rings_1``, ``top_r4_map8_crc_cost`` and
       ``top_r4_map8_directed``
     - 32 s, 21 s and 2 s
     - 19 s, 20 s and 1 s
   * - build ``jobq``
     - 133 s
     - 118 s
   * - build ``dma``
     - 48 s
     - 38 s
   * - the 25 jobq and dma tests together
     - 24 s
     - 18 s
   * - build ``rx``
     - 119 s
     - 112 s
   * - test ``rx``
     - 5 s
     - 4 s
   * - mutants 4 and 7 (test ``rx``)
     - 50 s and 46 s
     - 42 s and 38 s

A whole ``make ci`` was not run on commit 5380aa9.

Every simulation build compiles its C++ at -Og (``VL_OPT_FLAGS`` in the
Makefile), except ``top``, which compiles at -O1 (``TOP_OPT_FLAGS``), and
``top_map1``, ``top_map3`` and ``top_map12``, which compile at -O0. Verilator
compiles the slow-path files of every build, which hold the initialisation,
without optimisation at any level. The level of each
build was chosen from its measured build and run CPU time. The tables below
first compare -O0, -O1 and -Os, which set the levels until -Og was measured
on commit cee4166 (see the -Og table further down).

.. list-table:: Build and run CPU time by optimisation level, commit 5380aa9
   :header-rows: 1
   :widths: 34 16 16 16

   * - Build and the runs measured with it
     - -O0
     - -O1
     - -Os
   * - ``top``, C++ compile alone, without ccache
     - 101 s
     - 188 s
     - 306 s
   * - ``top_rings_1`` on that build
     - 169 s
     - 25 s
     - 35 s
   * - ``top_r4_map16`` and its six tests
     - 176 s and 170 s
     - 329 s and 37 s
     -
   * - ``dec_r4_m8`` and its three tests
     - 77 s and 71 s
     - 143 s and 11 s
     -
   * - ``demap_llr6``, build and run
     - 29 s
     - 57 s
     -
   * - ``rx_w5``, build and run
     - 58 s
     - 107 s
     -
   * - ``map_r4_llr6``, build and run
     - 62 s
     - 55 s
     -

The figures are per item, each measured alone through a shared build slot of
an eight-core machine that other builds were using at the time. -O2 compiled
``top`` in 377 s and ran ``top_rings_1`` in 22 s, against 23 s at -O1 in the
same conditions, so it does not repay its compile. ``map_r4_llr6`` took 7 s
less at -O1, but the other map_r4 benches were not measured there, so all
three stay at -O0.

The shared unit builds were measured again on commit 92635e6, together with
the mutant copies that rebuild them. Each item ran alone through a shared
build slot, with a C++ cache that was empty before the build, so the runtime
library is included. The ``jobq``, ``rx`` and ``rx_softbuf`` builds were
then moved to -O0. The ``dma`` build stayed at -O1, because its tests ran five
times as long at -O0. ``dec_m2`` became a shared build at -O1 that
``dec_m2_outkill`` also runs, where it had been built twice at -O0 with the
same parameters. Its own build and run cost the same at both levels, and the
hk_iter mutants that rebuild it are killed sooner. The figure of mutant 30 at
-O0 comes from the CI run on commit bba5e7e. As a shared build, ``dec_m2``
took 70 s and its two tests 4 s and 1 s, against 79 s and 18 s for the two
builds and runs before.

.. list-table:: Build and run CPU time by optimisation level, commit 92635e6
   :header-rows: 1
   :widths: 46 16 16

   * - Build and the runs measured with it
     - -O0
     - -O1
   * - ``jobq`` build
     - 62 s
     - 152 s
   * - the 18 jobq tests
     - 41 s
     - 11 s
   * - mutant 25 (``jobq_random``)
     - 125 s
     - 131 s
   * - ``rx`` build
     - 55 s
     - 132 s
   * - ``rx`` and ``rx_ctx_kill``
     - 25 s
     - 4 s
   * - mutants 4 and 7 (``rx``)
     - 47 s and 20 s
     - 49 s and 45 s
   * - ``rx_softbuf`` build
     - 23 s
     - 32 s
   * - its three tests
     - 3 s
     - 1 s
   * - ``dma`` build
     - 39 s
     - 53 s
   * - the eight dma tests
     - 53 s
     - 11 s
   * - mutant 31 (``dma_random``)
     - 18 s
     - 23 s
   * - ``dec_m2``, build and run
     - 79 s
     - 80 s
   * - mutants 28, 29 and 30 (``dec_m2``)
     - 47 s, 210 s and 18 s
     - 35 s, 77 s and 32 s
   * - ``qpp_m8``, build and run
     - 23 s
     - 31 s
   * - ``qpp_r4_m16``, build and run
     - 38 s
     - 43 s
   * - ``desc_check_m8``, build and run
     - 30 s
     - 54 s
   * - ``enc_kmax1024``, build and run
     - 37 s
     - 58 s
   * - ``enc_kmax8192``, build and run
     - 100 s
     - 87 s
   * - ``crc_out``, build and run
     - 50 s
     - 41 s

The other six qpp benches and ``desc_check_m1_k1024`` followed the measured
bench of their kind without a measurement of their own. ``enc_kmax8192``,
``crc_out`` and the two wider forms of ``crc_out`` stayed at -O1.

Every simulation build is verilated with ``--no-decoration``, which leaves
the comments and spacing out of the C++. ``top_map1`` built in 81 s of CPU time
against 88 s with it, and ``dec_r4_m8`` in 80 s against 86 s. The tests of
``top_map1`` passed on that build, and the coverage file of ``crc_out`` held
the same 295 points as in the CI run on commit bba5e7e.

Three other build options were measured and not taken. With
``--output-groups 0`` every C++ file of the rx build compiles alone, so that a
mutant copy recompiles only the files of its module, but the build took 102 s
against 55 s and mutants 4 and 7 saved only 3 s and 6 s. ``-fno-dfg`` cut
the conversion of ``top_r4_map16`` by Verilator from 84 s to 72 s, but its
C++ grew by a third. -Og built ``top`` in 165 s against 228 s at -O1, but
``top_rings_1`` ran 35 s against 27 s, and the tests of ``top`` took 832 s in
the CI run on commit bba5e7e, so it would cost more than it saves.

The bounded tasks keep their engines. On the bounded task of ``jobq_big``,
abc bmc3 took 196 s and smtbmc with yices had not finished after 390 s, against
120 s for the whole entry with bitwuzla in the CI run on commit ebaf927. On
commit 92635e6 the same task took 74 s with bitwuzla, and with bitwuzla and
the smtbmc options ``--nopresat``, ``--syn``, ``--stbv`` and ``--nounroll``
85 s, 113 s, 114 s and 68 s. The last is within the spread of single runs on
this machine, so the task keeps its setting. Boolector took more than 280 s.
The three cover tasks of ``formal/jobq/jobq.sby`` now run on yices, which
reached every cover point at the same step as bitwuzla. The interleaver
entries keep bitwuzla too. On commit cee4166 their bmc and cover tasks took
8 s to 22 s an entry with it (``qpp_p2_l*`` and ``qpp_p4_l8``), and with yices
``qpp_p2_l16`` took 4 s against 8 s, but ``qpp_p2_l8``, ``qpp_p2_l24`` and
``qpp_p2_l32`` took 16 s, 22 s and 15 s against 8 s, 15 s and 10 s, and
``qpp_p4_l8`` 273 s against 22 s.

.. list-table:: Cover tasks of the job-table proof, commit 92635e6
   :header-rows: 1
   :widths: 40 20 20

   * - Task
     - bitwuzla
     - yices
   * - ``cover`` (four slots, depth 24)
     - 33 s
     - 5 s
   * - ``cover_small`` (two slots, depth 24)
     - 28 s
     - 5 s
   * - ``live_cover`` (two slots, depth 28)
     - 86 s
     - 5 s

The C++ of every Verilator build goes through ccache when it is installed
(``.ci/run`` installs it), with the cache in ``build/ccache``, in depend mode,
so that a miss does not run the preprocessor before the compiler. One
preprocessor pass over a compile unit of ``rx`` took 0.27 s. The builds of
``dec_r4_m8`` and ``rx`` took 75 s and 59 s in depend mode against 82 s and
55 s without it, which is within the spread of single runs on this machine, so
the saving is not measured. A mutant copy is
built with the flags of its test's build, so it takes from the cache every
file that the mutated line leaves unchanged. Verilator joins the C++ of a
build into one file per build job unless ``--output-groups`` is given, so a
mutated module recompiles the whole file that holds it. The three crc_out
mutants took 20 or 21 of their 22 compiles from the cache, and the two rx
mutants above 23 of their 26. A mutated line that changes a generated header
changes what every file of the build includes, and then nothing but the
runtime objects comes from the cache.

The builds of ``rx``, ``jobq`` and ``dec_m2``, whose mutant rows took the
longest to compile again, are cut into eight files (``--output-groups 8``) and
so keep the precompiled header of their fast path. A mutant copy of one of
them recompiles about an eighth of the fast-path C++ where it recompiled about
half. The pairs below were measured on commit 4ed77c3, back to back through one
shared build slot of an eight-core machine that layouts and other builds were
using, with two build jobs. Each mutant ran with the C++ cache that its test's
build had just filled. Single runs on that machine spread by up to a sixth.
The same split made the ``enc``, ``map_r4_llr6`` and ``dma`` builds dearer by
more than their mutant rows saved, so they keep the default. Over the twelve
rows of ``rx``, ``jobq`` and ``dec_m2`` the saving is estimated at about
3 min of CPU time a CI run, from the rows in the table.

.. list-table:: CPU time in two and in eight files, commit 4ed77c3
   :header-rows: 1
   :widths: 46 16 16

   * - Item
     - Two files
     - Eight files
   * - build ``rx``
     - 81 s
     - 79 s
   * - mutants 4 and 7 (``rx``)
     - 31 s and 27 s
     - 16 s and 14 s
   * - build and run ``jobq_invalid``
     - 84 s
     - 76 s
   * - mutant 26 (``jobq_invalid``)
     - 60 s
     - 38 s
   * - build and run ``dec_m2``
     - 57 s
     - 56 s
   * - mutant 28 (``dec_m2``)
     - 68 s
     - 59 s
   * - build and run ``enc_kmax1024``, mutant 22
     - 52 s, 15 s
     - 63 s, 16 s
   * - build and run ``map_r4_llr6``, mutant 33
     - 50 s, 29 s
     - 57 s, 26 s
   * - build and run ``dma_random``, mutant 31
     - 40 s, 10 s
     - 44 s, 9 s

A perf profile of ``top_rings_1`` on the default build put about half of its
samples in the RTL, 30 % in the model classes (``map_segment`` and
``backward_step`` of ``hk_turbo_model`` alone 14 %) and 19 % in the Verilator
runtime and the C library. The test classes of ``hk_top_tests_pkg`` have under
1 % of the samples but take half of the fast-path compile of ``top_small``
at -Og, 40 s of CPU time compiled piece by piece against 25 s at -O0. Verilator
joins them into the same files as RTL code, so they compile at the level of
their build.

Five more options were measured on commit 4ed77c3 in the same conditions and
not taken:

* clang++ 14 compiled one fast-path file of ``top_small`` at -O0 in 6 s of CPU
  time against 24 s for g++ at -Og, but the file that holds the test classes
  and their coroutines took 60 s against 56 s, and the tests ran three to four
  times as long (``top_small_random`` 21 s against 5 s). At -O1 it took 31 s
  against 21 s on the first file, and the second had run for more than three
  minutes when it was stopped.
* The runtime library at -O2 in place of -Os ran ``top_rings_1`` in 29 s and
  25 s against 24 s and 28 s, within the spread.
* The gold linker linked ``top_small`` in 0.1 s against 0.3 s, which is
  negligible beside its build.
* ``--verilate-jobs 1`` converted ``top_small`` in 15.9 s of CPU time against
  16.7 s with two threads (means of five runs), within the spread.
* ``top_small`` at -O0 built in 101 s against 127 s at -Og, but its five CI
  tests ran 68 s against 25 s.

The fast-path files of a build that is not cut with ``--output-groups`` include the
plain header instead of a precompiled one (``scripts/vl_build.sh``), because
the precompiled header served only two to four files and cost more CPU time
to make than it saved. Built side by side with the old script, each on its
own core and without ccache, ``qpp_m8`` built and ran in 30.0 s against 33.8 s
(mean of four runs) and ``crc_out`` in 31.1 s against 34.1 s (two runs). The
slow-path files keep theirs, where the same comparison gave no clear saving.

Each elaboration item writes out only the buffers and the nets that they
drive for the undriven check of ``scripts/elab_undriven.py``, where it wrote
the whole netlist before. At ``top_r4_map16`` the item took 93 s of CPU time
against 103 s on commit 92635e6, and 80 s without the check. On a small design
with two undriven nets, both forms reported the same two nets.

The build-side changes on commit 92635e6 saved 523 s of CPU time, 8.7 min,
over the items that were measured before and after, as the table below sums
up. The figures of ``dec_m2_outkill`` and mutant 30 before the change come
from the CI run on commit bba5e7e. Items of the same kind that were not
measured themselves (six qpp benches, ``desc_check_m1_k1024``, four rx and two
jobq mutant rows, and the other 72 elaboration configurations) are not
counted.

.. list-table:: Build-side CI savings on commit 92635e6, per measured item
   :header-rows: 1
   :widths: 52 14 14

   * - Change and the items measured
     - Before
     - After
   * - ``jobq`` at -O0, build and 18 tests
     - 163 s
     - 103 s
   * - ``jobq`` at -O0, mutant 25
     - 131 s
     - 125 s
   * - ``rx`` at -O0, build, ``rx`` and ``rx_ctx_kill``
     - 136 s
     - 80 s
   * - ``rx`` at -O0, mutants 4 and 7
     - 94 s
     - 66 s
   * - ``rx_softbuf`` at -O0, build and three tests
     - 33 s
     - 27 s
   * - ``dec_m2`` built once at -O1, build, ``dec_m2`` and ``dec_m2_outkill``
     - 97 s
     - 75 s
   * - ``dec_m2`` built once at -O1, mutants 28, 29 and 30
     - 275 s
     - 143 s
   * - ``qpp_m8``, ``qpp_r4_m16``, ``desc_check_m8`` and ``enc_kmax1024`` at
       -O0
     - 186 s
     - 127 s
   * - the three cover tasks of the job-table proof on yices
     - 148 s
     - 15 s
   * - elaboration of ``top_r4_map16`` with the buffers alone written out
     - 103 s
     - 93 s
   * - ``--no-decoration``, builds of ``top_map1`` and ``dec_r4_m8``
     - 173 s
     - 161 s

On commit cee4166 every build that compiled at -O0 or -O1, other than ``top``
and ``top_r4_map8``, was built again at -Og and run with its CI tests, with
the levels set on the make command line. Each item was measured alone with ``scripts/run_each.sh``, in the order
of the pool, through a shared build slot of an eight-core machine that a
layout and other builds were using. The C++ cache held the runtime library
for both levels and nothing else of these builds. A build took about as long
at -Og as at -O0, and less than at -O1, while a run took about as long as at
-O1. Every build and test passed at -Og, and the 88 coverage files that the
tests wrote at both levels were identical. The table gives each group of
builds with its CI tests.

.. list-table:: CI savings of -Og on commit cee4166, builds with their CI tests
   :header-rows: 1
   :widths: 52 12 12 12

   * - Builds and tests
     - Level before
     - Before
     - At -Og
   * - ``top_small``, ``top_map16``, ``top_r4_map4``, ``top_r4_map16``,
       ``top_r4_map1`` and ``top_r4_small``, with their 28 tests
     - -O0
     - 1,152 s
     - 846 s
   * - the nine shared decoder builds other than ``dec_m2``, with their 15
       tests, and ``dec_m1_llr5``, ``dec_m2_late`` and ``dec_r4_m2_late``
     - -O0
     - 1,207 s
     - 862 s
   * - ``jobq`` with its 18 tests, ``desc_check_m8`` and
       ``desc_check_m1_k1024``
     - -O0
     - 166 s
     - 117 s
   * - ``rx`` and ``rx_softbuf`` with their five tests
     - -O0
     - 113 s
     - 103 s
   * - the three demap and three map_r4 benches, ``rx_w5``, ``rx_w8``,
       ``enc_kmax1024`` and the eight qpp benches
     - -O0
     - 713 s
     - 505 s
   * - ``dec_m2`` with ``dec_m2`` and ``dec_m2_outkill``
     - -O1
     - 78 s
     - 38 s
   * - ``dma`` with its eight tests
     - -O1
     - 59 s
     - 36 s
   * - the three crc_out benches, ``map_llr5``, ``map_llr6``, ``map_llr8`` and
       ``enc_kmax8192``
     - -O1
     - 273 s
     - 163 s
   * - the three common benches, ``model_tb`` with ``model_core`` and
       ``model_pkg``, and ``model_run`` with ``model_xcheck``
     - -O1
     - 74 s
     - 43 s
   * - the 42 mutant rows, each with the C++ cache filled by its test's build
     - -O0 and -O1
     - 920 s
     - 695 s

The builds and tests took 3,835 s at their former levels and 2,713 s at -Og,
and the mutant rows 920 s and 695 s, 22.5 min less in all. The largest single savings were ``top_r4_map16_crc_cost``
(109 s against 22 s), ``map_r4_llr5`` (97 s against 36 s) and the runs of
``dec_m8``, ``dec_m12`` and ``dec_r4_m8_basic`` (65 s, 63 s and 57 s against
19 s, 16 s and 12 s). ``enc_kmax1024`` took 39 s against 36 s and follows its
kind at -Og, because its five mutant rows took 73 s against 90 s. The
mutant rows gave the same results at both levels (34 killed, 6 proved
equivalent and 2 waived). Rows 25 and 28, the longest, took 63 s and 53 s
against 83 s and 80 s, and the five rx rows 4 to 8, which end soon after
their build, took 128 s against 111 s.

Two level changes were measured and not taken. ``top_map1``, ``top_map3`` and
``top_map12`` with their six CI tests took 308 s at -Og against 292 s at -O0,
so they stay at -O0. At -Og ``top`` and ``top_r4_map8`` built in 131 s and
159 s against 250 s and 263 s, but 22 of their tests (the rings, the abort
and expiry sweeps, the crc_cost, stop_limit and qpp tests at both builds,
``top_spill``, ``top_refill_expire``, ``top_db_encode`` and the three radix-4
target tests) ran 715 s against 597 s, 20 % longer. Their 99 CI tests took
1,022 s at -O1, so -Og would cost about as much in the runs as it saves in
the builds, and ``top`` stays at -O1. Measured alone on a later tree, the C++
of ``top_r4_map8`` took 329 s at -O1 and 223 s at -Og in 16 files, and 184 s
at -Og in the files that Verilator makes by default, and the 33 CI tests that
run only on it took 272 s, 338 s and 348 s. That build now compiles at -Og
without ``--output-groups``.

The ``proc`` pass of each elaboration item skips its closing constant folding
(``proc -noopt``), which only simplifies the netlist that ``check`` then
reads. On commit cee4166, measured as above, the 73 items took 330 s of CPU
time against 383 s (``top_r4_map16`` 67 s against 77 s and ``top_r4_map8``
34 s against 43 s), every one passed, and each wrote the same buffers for the
undriven check.

.. list-table:: CI savings on commit cee4166, per measured item
   :header-rows: 1
   :widths: 44 24 12 12

   * - Items
     - Change
     - Before
     - After
   * - the builds that now compile at -Og, with their CI tests
     - -Og for -O0 and -O1
     - 3,835 s
     - 2,713 s
   * - the 42 mutant rows
     - -Og for -O0 and -O1
     - 920 s
     - 695 s
   * - the 73 elaboration configurations
     - ``proc -noopt``
     - 383 s
     - 330 s

Together these items took 5,138 s before and 3,738 s after, 23.3 min less.

``make regress`` runs everything that ``make ci`` runs and, in the same pool,
the long forms of ``REGRESS_TESTS``. It passed on commit ebaf927, run with
eight jobs in the clone of the CI run above, whose shared builds it reused:
208 of 208 tests (the 199 of CI and the nine long forms), 36 mutant rows
(30 killed, 4 proved equivalent, 2 waived), 73 lint and 73 elaboration
configurations, 19 proofs and coverage as in CI, in 14 min 56 s and 114 min
of CPU time. On commit f75d664, the first tree with double-binary decoding at
the radix-4 builds, it passed again in the clone of that tree's two-core CI
run, with eight jobs: 259 of 259 tests (the 221 of CI and the 38 long forms),
the 42 mutant rows (34 killed, 6 proved equivalent, 2 waived), 73 lint and 73
elaboration configurations, 25 proofs and coverage as in CI, in 8 min 26 s and
60.3 min of CPU time. The three double-binary tests changed after that commit
(db_random, db_loopback and db_mixed) were not part of it.

Tests in CI and in make regress
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

CI runs a shorter form of the longest tests, and the long form is a test of
its own in ``REGRESS_TESTS``. A short form checks the same properties and
measures the same figures as its long form, with fewer jobs or fewer offsets
of a sweep, and runs on the same seed. At the top-level builds other than the
default and r4_map8, CI runs the directed and random tests, the tests that
measure a target at that build, the double-binary tests other than
``db_short`` and ``db_saturate``, ``spill_width`` at map1, map3 and map16 and
``top_r4_small_global_regs``, and the rest of their tests run in
``make regress`` (see Tests). No test that a mutant row names left CI.
The coverage data of every shortened test that counts coverage was compared
point by point with that of its long form in the CI run of commit bba5e7e,
and every line, branch and cover point that a short form no longer reaches is
reached by another counted test. The tests moved to ``make regress`` all run
at builds without coverage counters.

A testbench stops at its first failed check (see Tests), so a mutant that
fails a check no longer runs on to a wait or the cycle watchdog. Two rows
still end at a wait, because no check fails before it. Row 29 ends at the
first idle wait of ``dec_m2`` (400,000 cycles, where it ran on to the
2,000,000-cycle stall watchdog before), and row 25 at the watchdog of
``jobq_random``, now 100,000 cycles against 400,000, where a passing seed
ends near 17,000.

The table compares the CPU time of each changed item in the CI run of commit
bba5e7e (``build/ci_cpu.tsv``) with the same item on the tree of commit
e9ac898, measured alone through a shared build slot of an eight-core machine
that layouts and other builds were using. A test on a shared build is its
run, a single-test bench is its build and run, and a mutant is the whole
``scripts/mutants_run.sh`` of its row with the C++ cache of its test's build
filled, as in CI.

.. list-table:: CI savings on the test side, per item
   :header-rows: 1
   :widths: 34 36 12 12

   * - Item
     - Change
     - bba5e7e
     - e9ac898
   * - mutant 29 (``dec_m2``)
     - first failed check
     - 215 s
     - 59 s
   * - mutant 11 (``demap_llr6``)
     - first failed check
     - 67 s
     - 8 s
   * - mutants 9 and 6 (``rx``)
     - first failed check
     - 71 s and 71 s
     - 47 s and 47 s
   * - mutant 25 (``jobq_random``)
     - watchdog at 100,000 cycles
     - 157 s
     - 138 s
   * - mutants 28 and 30 (``dec_m2``)
     - shorter ``dec_m2``
     - 94 s and 18 s
     - 69 s and 14 s
   * - ``map_r4_llr5``, build and run
     - 20 jobs a test against 60
     - 155 s
     - 87 s
   * - ``top_abort_retx_window``
     - two passes of four
     - 89 s
     - 43 s
   * - ``top_abort_burst_window``
     - two passes of four
     - 80 s
     - 39 s
   * - ``top_expiry_burst_window``
     - 39 offsets of 73
     - 68 s
     - 34 s
   * - ``top_map16_crc_cost``
     - no decode without a CRC
     - 77 s
     - 56 s
   * - ``top_r4_map16_crc_cost``
     - no decode without a CRC
     - 113 s
     - 100 s
   * - ``dec_m8``, ``dec_m12`` and ``dec_m16``
     - a quarter of the long form's jobs, against half
     - 68 s, 63 s and 31 s
     - 57 s, 56 s and 25 s
   * - run of ``dec_m2``
     - half of the long form's jobs
     - 27 s
     - 20 s
   * - 17 tests of the smaller top-level builds
     - moved to ``make regress``
     - 174 s
     - none

Together these items took 1,638 s of CPU time in the CI run of commit
bba5e7e and 897 s here, about 12 min less. The CPU time of a build
depends on the state of the C++ cache, so the test figures above are the
better comparison. ``map_r4_llr5`` was compiled at -O0 then, and its short
run still took 50 s, against 114 s for the long form. Most of the
remaining time of ``enc_kmax8192``, ``enc_kmax1024``, ``rx_w5``, ``rx_w8``,
``dec_r4_m2_late`` and ``dec_m1_llr5`` is their own build (20 s, 5 s, 12 s,
24 s, 18 s and 17 s of simulation in CI against 82 s, 65 s, 63 s, 78 s, 81 s
and 51 s in all), so their runs were left whole.

The long forms of the three sweeps passed alone on commit e9ac898
(``top_abort_retx_window_full`` in 93 s, ``top_abort_burst_window_full`` in
90 s and ``top_expiry_burst_window_full`` in 74 s), and ``dec_m2`` passed at
16 jobs as ``dec_m2_full`` runs it. The other long forms, and the tests moved
to ``make regress``, are the former CI tests unchanged. ``make regress`` was
not run on commit e9ac898.

Tests
-----

A test is one make target, ``run-<test>``, and ``make test`` runs every test
of ``TESTS``. A test passes when its target exits with zero and its log holds
no ``%Error`` or ``%Fatal`` line. Every RTL testbench prints its first
failed check and stops there with a nonzero exit, so that a failing test or a
mutant copy does not run on to a wait or a watchdog after it has failed.
``+ERROR_LIMIT=n``
(``+error_limit=n`` on the benches whose run arguments are in lower case) lets
a run go on to its n-th failure. The primitive benches (``common_*``) and the
model's self-tests run a fixed sequence and report every mismatch at its end.
A failing test that is listed in
``dv/known_failures.tsv`` with its reason is reported as a known failure and
does not fail ``make test``. Every simulation is built with assertions on
and starts from random flop and memory contents (``--x-initial unique`` and
``+verilator+rand+reset+2``). In hk_tdec the units take their reset from a
register of ``rst_n``, which also starts random, so at the first edge of a
top-level run the units take one step from their random state. The top-level
bench therefore turns assertions and cover points on only after that edge,
from which on the units are in reset. Expected values come from the bit-exact model in
``dv/model``, which is written from the specification, or from a reference in
the bench itself (a bit-serial CRC, the interleaver polynomial, a register
model of the statistics counters), and never from the design.

.. list-table:: Primitives and models
   :header-rows: 1
   :widths: 24 18 58

   * - Test
     - Bench
     - Runs
   * - ``common_secded``
     - hk_secded_tb
     - the SECDED coder at data widths 6, 7, 8, 9, 40, 48, 56 and 64, with
       single-bit and double-bit errors
   * - ``common_ram``
     - hk_ram_tb
     - both RAM wrappers at seven single-port and six two-port shapes, in
       flops and tiled from macros, against a reference array
   * - ``common_stream``
     - hk_stream_tb
     - hk_fifo in flops at depths 1, 2, 5 and 16 and in RAM at 64 and 150,
       and two skid buffers, under random valid and ready
   * - ``common_regs_header``
     - C program
     - every value of ``sw/include/hk_tdec_regs.h`` against the register
       tables of the specification, which ``scripts/spec_regs.py`` reads
   * - ``model_core``
     - hk_model_tb
     - self-tests of the bit-exact model: the trellis table of the reference
       tutorial, CRC, interleaver, validation, rate matching, combining
       saturation, demapper, reciprocal, descriptor and record packing,
       channel, saturated metric spread, noiseless decodes at K = 2,048 and
       8,192, and the job model. For double-binary codes: the DB fields,
       lengths and check 19, the four-state DB table of the specification,
       the trellis against a register-level rule, the binary reading of the
       DB code, rate matching, the extrinsic saturation with each couple
       value most likely, the metric spread, noiseless decodes at ν = 2, 3
       and 4 with and without TERM and SWAP, and the records of DB jobs at
       P = 1 and above
   * - ``model_pkg``
     - hk_model_tb
     - the derived sizes of hk_pkg against the model
   * - ``model_float``
     - ``float_test.py``
     - self-tests of the NumPy float model
   * - ``model_xcheck``
     - ``xcheck.py``
     - the bit-exact model against the float model, which must decode at
       least 90 % of the frames and agree on 99 % of the hard decisions, for
       binary and DB codes. The DB encoder is compared bit for bit, and so is
       the DB decoder at K = 64 against the float model's max-log decoder
       with the extrinsic rounding and saturation of the specification

The unit benches drive a unit, or a group of units, through its interfaces
with the neighbours modelled in the bench. The build parameters and run
arguments of each test are in its ``unit.mk``. Every hk_dma test runs on seeds
1 to 3, ``jobq_random`` on seeds 1 to 5, and every other unit test on one
fixed seed. Every decoder bench but those of ``dec_m1_llr5``, ``dec_m2_late``
and ``dec_r4_m2_late`` is built with the shared builds ahead of every run. The
larger ones take far longer to compile than to simulate, and ``dec_m2`` serves
three tests in CI and its long form. The RADIX = 4 benches of eight and sixteen
engines run their cases as three tests each. The bench of eight engines runs
its double-binary cases as a fourth, and both benches of sixteen engines run
mode ilvlate as a test of its own. The double-binary modes of hk_dec_tb run at
RADIX = 4 only, and ``+test=all`` leaves them out.

.. list-table:: Unit tests
   :header-rows: 1
   :widths: 24 18 58

   * - Test
     - Bench
     - Runs
   * - ``jobq_regs``
     - hk_regs_jobq_tb
     - reset values, writable bits, read-only registers and the ring
       registers of hk_regs_jobq
   * - ``jobq_idle``
     - hk_regs_jobq_tb
     - STATUS.IDLE with a descriptor read answered 200 cycles after its time
       limit, with only the bus busy, and with a posted job holding a slot
   * - ``jobq_ecc_arm``
     - hk_regs_jobq_tb
     - one arm request per ECC_INJECT write and ARM read back from the
       memories
   * - ``jobq_invalid``
     - hk_regs_jobq_tb
     - every validation code, also on double-binary encode descriptors, valid
       double-binary jobs, and failed descriptor reads
   * - ``desc_check_m8``, ``desc_check_m1_k1024``
     - hk_desc_check_tb
     - check 10 against gcd and trial division in the bench: pairs that fail
       each condition at K with no, one, two and three odd primes, over bits
       and over the couples of double-binary jobs, valid and random pairs,
       fetch errors between descriptors at full rate and with gaps, the order
       of checks 1, 19, 7, 9, 10 and 11, each double-binary rule of checks 7
       and 19 failing alone and passing at its bound, the double-binary fields
       and the stream length D in every context written, and a fixed
       validation latency
   * - ``jobq_dup_proc``
     - hk_regs_jobq_tb
     - duplicate tags and busy process IDs
   * - ``jobq_cap``
     - hk_regs_jobq_tb
     - the posting cap and the reserved count
   * - ``jobq_expiry``
     - hk_regs_jobq_tb
     - lookups at both edges of the expiry window, lowered limits, lookups in
       the cycle of the expiry, and every ring full of expiring jobs until
       both ends of the window have been seen
   * - ``jobq_abort``
     - hk_regs_jobq_tb
     - aborts of jobs in every phase and holder, and an ended job that keeps
       its status
   * - ``jobq_abort_end``
     - hk_regs_jobq_tb
     - unit ends in the cycle of an abort write and 1, 4 and 6 cycles after
       it, and validation failures in the cycle of the write and one cycle
       after it, while the abort walk is busy with eight lower slots: ends
       after the write are recorded ABORTED, earlier ones keep their status
   * - ``jobq_crc_abort``
     - hk_regs_jobq_tb
     - a decode job whose CRC passes, reported in each cycle from 3 before to
       12 after its ring's abort write while eight jobs in lower slots hold
       the abort walk back, so that the pass comes before the write, between
       the write and the kill, or is dropped at the kill (the test fails
       unless all three were seen). Also jobs with a passing CRC that end
       with AXI_ERR or ECC_ERR, an OK job whose CRC fails, and a pass on
       another ring just after the abort write. The process image is
       released once for every OK record with CRC_OK set and never for any
       other record. Deciding the release from the CRC result that the unit
       reported, instead of from the record, makes it fail at the first
       offset after the write
   * - ``jobq_kill_release``
     - hk_regs_jobq_tb
     - encode jobs and posted decode jobs of an aborted ring wait behind an
       offer that the encoder or soft buffer does not take, and
       RING_STATUS.JOBS must fall to 0 within 200 cycles. Six rings of four
       encode jobs are aborted three times over, and ring 7 must still fetch
   * - ``jobq_kill_take``
     - hk_regs_jobq_tb
     - the encoder becomes ready 0 to 15 cycles after the abort of the job
       offered to it, and a killed job must never be taken and its record
       must be ABORTED
   * - ``jobq_cq_full``
     - hk_regs_jobq_tb
     - one ring with a full completion queue while another completes
   * - ``jobq_cpl_err``
     - hk_regs_jobq_tb
     - a failed completion write
   * - ``jobq_irq_phase``
     - hk_regs_jobq_tb
     - interrupt lines and the phase bit
   * - ``jobq_set_clear``
     - hk_regs_jobq_tb
     - a record, good or failed, in the cycle of a clearing write
   * - ``jobq_review_fill``
     - hk_regs_jobq_tb
     - eight rings of four posted jobs in 32 slots while ring 0 keeps
       fetching
   * - ``jobq_counters``
     - hk_regs_jobq_tb
     - the injection arm, bus status and the statistics registers
   * - ``jobq_reset``
     - hk_regs_jobq_tb
     - reset in mid-traffic
   * - ``jobq_random``
     - hk_regs_jobq_tb
     - random traffic
   * - ``dma_random``
     - hk_dma_tb
     - random latency, reordering, interleaving and backpressure with 4 KB
       splits
   * - ``dma_errors``
     - hk_dma_tb
     - SLVERR and DECERR, also in requests that run into an error region
   * - ``dma_timeout``
     - hk_dma_tb
     - silent and late regions, and the time limit at its edge
   * - ``dma_exhaust``
     - hk_dma_tb
     - late responses that hold every ID
   * - ``dma_limits``
     - hk_dma_tb
     - live limits, per-job limits, and the slots kept for descriptors and
       completions
   * - ``dma_kill``
     - hk_dma_tb
     - a killed job loses its unissued requests and the rest finish
   * - ``dma_reset``
     - hk_dma_tb
     - reset in mid-traffic and requests in the first cycle after it
   * - ``dma_hung``
     - hk_dma_tb
     - one job's region never answers while the other clients go on
   * - ``demap_llr5``, ``demap_llr6``, ``demap_llr8``
     - hk_demap_tb
     - every modulation, extreme samples and settings, saturation, dropped
       bursts, length errors, kills in the burst and in every setup cycle,
       backpressure, reset and random traffic, at LLR_W = 5, 6 and 8
   * - ``rx``, ``rx_w5``, ``rx_w8``
     - hk_rx_tb
     - hk_ratematch and hk_softbuf together: 8PSK at K = 6,144 at one symbol
       per cycle, also with a second burst that combines while the first
       loads, retransmissions, short and wrapping transmissions,
       saturation, double-binary tails at ν = 2, 3 and 4, every modulation,
       binds in reverse posting order, kills (one taken in the cycle in which
       the combiner's column table is done, followed by a job that must come
       out whole), ECC, image release, reset, random and concurrent jobs, spill, refill
       and their failures (among them a double-bit word found by the load
       pass while a read waits), a posted retransmission killed in every cycle
       of a window around the order of its prefetch refill, a job killed while
       the rate matcher waits for its context and released before the answer
       (also alone as ``rx_ctx_lift``, outside CI), kills in every cycle
       around the one in which the soft buffer writes a bound or posted job's
       handle into a slot, kills from 8 cycles before to 6 after the load
       read that corrects a planted single-bit error, each job's ECC_CORR
       events against the rise of ECC_SB_CORR (``ecc_kill``), and the time of
       a maximum-size spill and refill (``rx`` at the default build, ``rx_w5``
       at LLR_W = 5 and KMAX = 1,024, ``rx_w8`` at LLR_W = 8 and
       KMAX = 2,048, where the K = 6,144 cases are left out). The full
       sequence ends near 400,000 cycles, and ``rx`` stops a hung run at
       2,000,000 cycles (``+cycles``) instead of the bench's default of
       20,000,000
   * - ``rx_ctx_kill``
     - hk_rx_tb
     - a bound job killed in each cycle from 0 to 40 after its bind request,
       while the rate matcher waits for its context, at the default build
   * - ``rx_softbuf``
     - hk_sb_tb
     - hk_softbuf alone, with combines that meet their own writes, a posted
       job held from the order of its refill until the read has ended, and the
       refill of a job killed while it waits for the bus
   * - ``rx_softbuf_lost``
     - hk_sb_tb
     - a retransmission of a process whose spill failed, killed in the cycle
       its slot request is taken, and the next retransmission of the process,
       which must end with BUF_LOST
   * - ``rx_softbuf_cases``
     - hk_sb_tb
     - four images closed in an order other than that of their binds, so that
       recency kept at bind alone and recency kept at bind and close name
       different victims in three spills (started by a bound burst, by a post
       and ahead of a refill), with each spilled process, location and content,
       the slot the waiting job takes and the refill that brings the image
       back, and single and double ECC armings on write-backs of corrected
       words and on refill words, swept across the read so that requests also
       fall in the cycle of the write, each word read back through the load
       port. Dropping the injection from refill or write-back words, storing a
       double arming as a single one, or keeping recency at bind alone makes
       it fail, and ``a_inject_fill``, ``a_inject_ld`` or ``a_spill_lru`` fires
       as well. Recency kept at close alone always names the same victim,
       because a slot holds an image again only after the close that follows
       its last bind. The test also kills a job 0 to 7 cycles after a combine
       read or a load read finds a planted single-bit error, and the job must
       receive its ECC_CORR event before its release
   * - ``qpp_m8``, ``qpp_m1_k1024``, ``qpp_m2_k2048``, ``qpp_m16``
     - hk_qpp_tb
     - addresses against the interleaver polynomial with random read and
       write spacing, conflicting coefficients, reset in a half-iteration, and
       the encoder lane, with cfg_db set at random and ignored. At every P
       from 3 to NUM_MAP the coefficients of the latest first conflict (Late
       interleaver conflicts) run one half-iteration, in which the conflict
       flag must first rise in the read cycle of that step
   * - ``qpp_r4_m8``, ``qpp_r4_m1_k1024``, ``qpp_r4_m4``, ``qpp_r4_m16``
     - hk_qpp_tb
     - as above at RADIX = 4, both lanes of every engine, conflicts over bank
       and half for reads and writes, and K = 64, f1 = 7, f2 = 16 at
       P = 1, 2, 4 and 8. DB jobs are mixed at random with binary ones and
       checked against the couple polynomial, and directed DB jobs run at
       P = 1, 2, 4 and 8 with K = 64, 192, 960, 840, 3,360 and 6,720 where the
       build allows, then K = 64, f1 = 3, f2 = 2 between binary jobs at
       P = 1, 2, 4 and 8. The latest first conflicts run as DB jobs as well,
       in couple steps, and a binary one is checked in the cycle of its pair
   * - ``map_llr5``, ``map_llr6``, ``map_llr8``
     - hk_map_tb
     - the trellis example and decodes of the reference tutorial, random
       jobs, saturated inputs on 16 states, and flushes and resets in
       mid-half-iteration
   * - ``map_r4_llr5``, ``map_r4_llr6``, ``map_r4_llr8``
     - hk_map_tb
     - the same tests on the RADIX = 4 engine, against the same step-by-step
       model, with odd tails, short last windows and the port timing of both
       radices. ``map_r4_llr5``, at the largest segment, runs 20 jobs a test
       in CI against 60 in ``map_r4_llr5_full``, which ``make regress`` runs
   * - ``dec_m8``, ``dec_m1_llr5``, ``dec_m2``, ``dec_m4_llr8``, ``dec_m12``,
       ``dec_m16``
     - hk_dec_tb
     - hk_iter, hk_qpp, NUM_MAP hk_map and hk_crc_out bit-exact against the
       model: basic and random jobs, each stop rule, back-to-back jobs with
       the output lane held off, kills, extrinsic ECC, an interleaver
       conflict, the largest block and the decode rate. ``dec_m2`` runs half
       the random, back-to-back and kill jobs of ``dec_m2_full``, and
       ``dec_m8``, ``dec_m12`` and ``dec_m16`` a quarter of those of
       ``dec_m8_full``, ``dec_m12_full`` and ``dec_m16_full``. The long forms
       run in ``make regress``
   * - ``dec_m2_late``
     - hk_dec_tb
     - CRC results held back by a behavioural check lane until the next
       half-iteration has ended stable, with the record still that of the
       first half-iteration at which a stop rule holds
   * - ``dec_m2_outkill``
     - hk_dec_tb
     - kills of jobs that hk_crc_out holds while it reads and writes the block
   * - ``dec_m2_ecckill``
     - hk_dec_tb
     - kills 0 to 5 cycles after the read data of a corrupted word in either
       extrinsic memory, and each job must report its corrected read before
       its release
   * - ``dec_r4_m4_llr8``, ``dec_r4_m1_llr5``, ``dec_r4_m2``
     - hk_dec_tb
     - every case of the ``dec_m8`` row at RADIX = 4, at NUM_MAP = 4, 1 and 2
   * - ``dec_r4_m8_basic``, ``dec_r4_m16_llr8_basic``
     - hk_dec_tb
     - at RADIX = 4, basic jobs, each stop rule, the largest block, the decode
       rate and, where the build holds K = 6,144 on eight engines, the
       half-iteration length at W = 64 against 55 % of the radix-2 engine
       schedule
   * - ``dec_r4_m8_random``, ``dec_r4_m16_llr8_random``
     - hk_dec_tb
     - at RADIX = 4, random jobs, and back-to-back jobs with the output lane
       held off
   * - ``dec_r4_m8_errors``, ``dec_r4_m16_llr8_errors``
     - hk_dec_tb
     - at RADIX = 4, kills, extrinsic ECC and an interleaver conflict
   * - ``dec_r4_m2_db``
     - hk_dec_tb
     - double-binary jobs at RADIX = 4 and NUM_MAP = 2, checked as binary ones
       are, with the X(11) values of every half-iteration and the X(11) a
       priori of every couple step also against the model. Mode dbbasic
       decodes noiseless blocks of the four-state table code of the
       specification at K = 64 and 512, with and without SWAP and TERM, to the
       block that was sent (finding 18 of the design review). dbrandom runs
       random DB jobs at ν = 2 to 4 with fixed counts of two to six
       half-iterations (finding 23). dbstop runs SWAP with an even
       half-iteration limit alone and with a stability or a CRC stop, so that
       decoder 2 gives the last decisions (finding 19). dbmixed alternates
       binary and DB jobs, so that each kind follows the other while both
       channel sets are loaded. dbecc arms single-bit and double-bit errors in
       both extrinsic memories of DB jobs, and each injection must land in a
       third half. dbilv gives DB jobs an interleaver that is not a
       permutation. An even F1 on two engines puts both segments on one bank
       from couple step 0. The other case needs three engines or more and runs
       in ``dec_r4_m8_db``, where an F2 that misses a prime of N gives a first
       conflict in a later couple step, which for a QPP comes before step P.
       Each such job must end with ILV_ERR in half-iteration 2, be released
       with no pass or output, and have written half-iteration 1 as the model
       does. dbkill kills DB jobs in seven places: while loading,
       in a couple step of decoder 1 and of decoder 2, during the third-half
       writes of each decoder, and in hk_crc_out up to 15 cycles after its
       take and up to 3 cycles after its first write request. The kill must
       reach the job in that place, and the decoder or hk_crc_out must release
       it within 200 cycles and report nothing else. Every job of dbilv and
       dbkill is followed by a clean DB job and a clean binary job, which must
       decode bit-exactly, third halves included
   * - ``dec_r4_m8_db``
     - hk_dec_tb
     - modes dbrandom and dbmixed at NUM_MAP = 8, four jobs each, dbilv, and
       the first three kills of dbkill (third-half writes of decoder 2, a
       couple step of decoder 1 and the first write request).
       ``dec_r4_m8_db_full`` runs all seven modes, with 16 jobs each in
       dbrandom and dbmixed, three rounds of dbilv and each kill of dbkill
       three times, in ``make regress``
   * - ``dec_r4_m2_late``
     - hk_dec_tb
     - as ``dec_m2_late`` at RADIX = 4
   * - ``dec_m16_ilvlate``, ``dec_r4_m16_llr8_ilvlate``
     - hk_dec_tb
     - mode ilvlate, at every P from 3 to 16 a job with the coefficients of
       the latest first conflict (Late interleaver conflicts), binary at both
       radices and double-binary at RADIX = 4. Each job must end with ILV_ERR,
       be released with no pass or output after writing half-iteration 1, and
       raise the conflict flag first in the read cycle of that step. A clean
       job of the last shape follows
   * - ``crc_out``, ``crc_out_chk16``, ``crc_out_chk32``
     - hk_crc_out_tb
     - both lanes against a bit-serial CRC with check lanes of 8, 16 and 32
       bits (NUM_MAP = 8, NUM_MAP = 16, NUM_MAP = 16 with RADIX = 4), blocks
       that start and end inside a check word, the check time of the largest
       blocks, the statistics against a register model, reset in traffic, and
       counter saturation
   * - ``enc_kmax1024``, ``enc_kmax8192``
     - hk_enc_tb
     - code shapes at the edges of the definition, the label rate, random
       jobs, payload read faults, kills with the stream held off, kills and
       read errors while a payload read is outstanding, which release the job
       within the kill bound and take the next job while the read runs
       (``read_end``, ``stale``), kills in the cycle after
       the done event, which owe a closing beat (``done_kill``), and reset in
       mid-block

.. list-table:: Top-level tests at the default build
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Runs
   * - ``top_directed``
     - one QPSK job at K = 1,024 with its interrupt, record and block
   * - ``top_random``
     - random valid jobs with gaps and backpressure on seeds 1 to 3
   * - ``top_reset``
     - reset twice in mid-traffic, an APB access and a burst header in the
       first cycle after reset, then a clean job
   * - ``top_reset_ports_1`` to ``top_reset_ports_3``
     - resets of one, two and three cycles from random power-up state and in
       mid-traffic: every handshake port low from the fall of ``rst_n`` to the
       edges that Clock and reset gives, sampled at both clock edges, an APB
       write and read and a symbol beat presented in the first cycle after
       ``rst_n`` rises with their wait states counted exactly, and a job after
       each reset checked against the model
   * - ``top_short_reset_1``, ``top_short_reset_2``
     - a reset of one or two cycles from random power-up state, then another
       halfway through a decode of eight fixed half-iterations on one engine,
       each followed by an APB read and a burst header in the first cycle
       after reset and by a job checked against the model, on seed 5, whose
       random power-up state holds reads in the extrinsic read pipeline of
       hk_iter_chk
   * - ``top_regs``
     - reset values, the registers of every ring, offsets outside the map and
       unaligned ones, read-only registers, DROPPED and the ECC injection arm
   * - ``top_global_regs``
     - every global register at its reset value (ID and VERSION from the
       specification, CONFIG from the build), writes to ID, VERSION and
       CONFIG ignored, and ID and VERSION read in the first cycle after
       reset (also at the map1, map16 and r4_small builds). CONFIG.DB must
       read 1 exactly at RADIX = 4
   * - ``top_idle``
     - STATUS.IDLE polled while a timed-out descriptor read and held spill
       write responses are outstanding with no job slot in use
   * - ``top_timeout_raise``
     - 18 descriptor reads on two rings answered 2,000 to 2,400 cycles late
       at DMA_TIMEOUT = 16, so their jobs end with FETCH_ERR, then DMA_TIMEOUT
       raised to 4,000 before the late responses arrive, then four decode
       jobs. The failed reads must stay out of the live counts
   * - ``top_inject``
     - ECC_INJECT re-armed as soon as ARM reads 0, double-bit arms after a
       taken single-bit arm at a sweep of delays, each arm one corrupted word
   * - ``top_invalid``
     - every validation code on two rings, DUP_TAG, and stray or malformed
       bursts
   * - ``top_qpp``
     - QPP coefficients at blocks with one, two and three odd prime factors
       (K = 96, 1,016, 120, 280, 840 and 1,848 where the build holds them):
       valid pairs decoded at the most and the fewest engines that divide the
       block and encoded, then for every odd prime of K an F1 that it divides
       or an F2 that it does not divide, on decode and encode jobs that must
       end INVALID
   * - ``top_qpp_cases``
     - the review's cases: K = 96 with F1 = 1 and F2 = 2, which is no
       permutation, ends INVALID with code 10 on a decode and an encode job,
       and K = 64 with F1 = 7 and F2 = 16 and K = 96 with F1 = 1 and F2 = 6
       decode at every engine count that divides the block and encode
   * - ``top_job_errors``
     - PROC_BUSY, burst length errors, a failed descriptor read and NO_BURST
   * - ``top_cq_full``
     - a full completion queue on one ring while another completes
   * - ``top_abort_reuse``
     - an abort in the middle of a long burst with a new job behind it
   * - ``top_silent``
     - an output region that never answers while another ring completes
   * - ``top_reverse``
     - more posted jobs than soft buffer slots, bursts in reverse order
   * - ``top_short_b2b``
     - short jobs back to back while output writes are held off
   * - ``top_throughput``
     - target 1 (8PSK, K = 6,144, rate 1/3, six fixed iterations, back-to-back
       jobs)
   * - ``top_cap_bound``
     - bursts sent back to back without waiting for their descriptors, on a
       ring at CAP 4 and one at CAP 1, so that bursts come while the job CAP
       places ahead still decodes, and every one finds its job posted
   * - ``top_encode``
     - four encode jobs on ring 0, each payload carrying its CRC, whose labels
       must be the model's with the label stream ready in half the cycles.
       Their labels go back through AWGN as decode bursts on ring 1 with the
       CRC stop, and every decode job must match the model. The second and
       fourth have random codes, rates, labels, permutations and starts and go
       back at 3 dB. The fourth also has decode-only descriptor fields out of
       range (P = 0, W = 0, MAX_HALF = 0, SCALE = 31 and SPILL_ADDR
       4 bytes off its alignment), which encoding ignores. The first and third are sent as a
       link would send them (K = 1,024 with F1 = 31 and F2 = 64 on 1, 2, 4 or
       8 engines, ν from 2 to 4, W from 32 to 64, CRC-24, rate 1/3 from
       K0 = 0, no filler, the identity permutation and Gray labels), the first
       in QPSK at 3.5 dB and the third in 8PSK at 4 dB. For these two the model
       must give back the payload, and the block that the decoder writes must
       equal the payload with the CRC passing in its record. Eb/N0 counts the
       payload bits without the CRC. The two points come from the FER bench of
       the bit-exact model with the weakest of these codes (ν = 2, eight
       engines, W = 32), which lost 1 frame in 500 in QPSK at 2 dB and none
       at 2.5 dB, none in 300 in 8PSK from 2.5 dB, and none in 2,000 at either
       point of the test. On seeds 1 to 10 every link block decoded to its
       payload, and so did 2 of the 20 random blocks
   * - ``top_enc_abort``
     - aborts while the modulator holds a label in mid-block and on the tlast
       beat
   * - ``top_enc_kill_slots``
     - three encode jobs of ring 1 queued behind ring 0's encode job, whose
       payload read is answered after 3,000 cycles (DMA_TIMEOUT 4,000), and
       ring 1 aborted: RING_STATUS.JOBS and ACTIVE read 0 in the release
       cycle, three ABORTED records and ABORT_DONE, the ring's configuration
       writable again and ring 0's block as the model gives it. Then 63 encode
       jobs of rings 1 to 6 killed in three abort rounds behind a payload read
       that never answers, each round's rings at JOBS 0 and ACTIVE 0 in their
       own release cycle, and a decode job of ring 7 fetched within 2,000
       cycles and decoded. A lowered DMA_TIMEOUT then ends ring 0's job with
       AXI_ERR. The release cycle of an abort in cycle a that kills n jobs is
       the later of a + n + 201 and, for each job of the ring, the cycle from
       which the specification stops counting it in JOBS after its completion
       write (Ring registers). The bench takes each B response from its own
       watch of the AXI bus and bounds the other slot releases of those
       cycles from every ring's completion writes. The deciding RING_STATUS
       read is placed in exactly that cycle, and a ring that fails it is read
       on so that the log shows when it let go. Each such record must end
       within 2,000 cycles of the abort, plus the raise of DMA_TIMEOUT over its
       reset value where the test raises it, an allowance that the
       specification does not give. On seed 1 every deciding read came at
       a + n + 201
   * - ``top_enc_ring_abort``, ``top_enc_ring_error``
     - an encode job of ring 0 aborted 50 cycles after its payload read was
       issued (answered after 3,000 cycles, DMA_TIMEOUT 20,000), or failed by
       SLVERR on the first of two payload bursts with the second answered 300
       cycles later, and an encode job of ring 1 posted 10 cycles after the
       abort or the error beat: ring 1's record within its time alone plus
       200 cycles, labels from the model, and ring 0's record after the last
       beat of its read
   * - ``top_enc_ring_reuse``
     - ring 0 enabled again after ABORT_DONE of such an abort and given a new
       encode job, whose labels and record come from the model while the
       killed read is still outstanding
   * - ``top_meet_w1c``
     - IRQ_STATUS and RING_STATUS written 1 to 8 cycles after the B response
       of a record, against the CPL and ABORT_DONE bits and the CPL_ERR and
       ERR bits of a record write answered SLVERR. A bit reads 1 exactly when
       the write lands no later than its set event
   * - ``top_meet_count``
     - DROPPED cleared around the header of a stray burst, and STAT_CLEAR
       written around the B response of a record, each after two counts or
       more: the counter reads 0 or 1 afterwards, never the old count plus
       one, and steps from 1 to 0 once along the sweep. The specification
       does not give the cycle of a count, so a write in that cycle cannot be
       told from one a cycle away
   * - ``top_meet_tlast``
     - an ABORT write from 2 cycles before to 3 cycles after the tlast
       handshake of an encode job: up to the handshake the job ends ABORTED
       with a closing beat, after it OK with none
   * - ``top_meet_round_robin``
     - descriptor reads and record writes of several rings with work at
       once: between two items of one ring every other ring with work left
       gives exactly one. The record phase runs on a bus that answers in one
       cycle, because a ring's next record waits for CQ_TAIL, which moves
       after the previous B response
   * - ``top_meet_tail_abort``
     - an ABORT write 3 to 12 cycles after a RING_TAIL write: a descriptor
       that RING_HEAD passed ends ABORTED with its read presented by the
       abort plus 2 cycles, and one held back by the posting cap stays unread
       until the next enable and then decodes
   * - ``top_meet_abort_expiry``
     - an ABORT write around the posting time limit P of a posted job: the
       job ends ABORTED up to P + 1,024 and NO_BURST from P + 1,088
   * - ``top_enc_kill_take``
     - an encode job of ring 1 offered while the encoder holds two jobs, the
       first with its last label held by the sink, and ring 1 aborted in
       every cycle from 8 before to 12 after the sink takes that label, with
       the two jobs from ring 0 and from ring 1: one record per job, ABORTED
       for every killed job, JOBS 0 and ACTIVE 0 in the release cycle of
       ``top_enc_kill_slots``, whole blocks for ring 0 and a closing beat
       after every killed block that presented a label.
       ``top_enc_kill_take_full`` in ``make regress`` sweeps from 30 before to
       20 after, also with a bus that answers in one cycle
   * - ``top_abort_held_slots``
     - ring 0 aborted while it holds ten slots: a decode job of K = 6,144
       decoding, three decode jobs whose bursts have bound behind it (two
       received, the last still arriving), two encode jobs in the encoder
       (the first with its last label held by the sink until after the
       deciding read), and at its cap of four two queued encode jobs and two
       decode jobs posted without a burst. Ring 1 has a decode job whose burst
       has been received, a decode job posted with its burst queued behind
       ring 0's, and an encode job queued behind ring 0's. RING_STATUS of
       ring 0 must read JOBS 0 and ACTIVE 0 in the release cycle of
       ``top_enc_kill_slots``, every record of both rings must be the
       model's, each ABORTED record must come within 2,000 cycles, and ring
       1's jobs must complete after the abort. The ring's ten records are
       written in turn, so the release cycle follows the last of them. On
       seed 1 its B response came 483 cycles after the abort, and the read
       8 cycles later found JOBS 0 and ACTIVE 0
   * - ``top_db_encode``
     - double-binary encode jobs at ν = 2, 3 and 4, with and without TERM and
       SWAP, in QPSK, 8PSK and 16APSK, at K = 64, K = KMAX and drawn sizes
       between, on four rings with binary encode jobs between them and the
       label stream ready in 30, 50 or 100 % of cycles. Labels and records
       come from the model. Fields that a job's kind of code ignores (FF of a
       DB job, SWAP, FB2, FY and FW of a binary job) carry random values.
       The test also runs at the small and r4_small builds, where K = KMAX is
       2,048
   * - ``top_db_invalid``
     - decode descriptors with DB set, valid or failing one or two other
       checks, end INVALID with code 19 at a build whose CONFIG.DB reads 0,
       except for a bad TYPE. Binary decode descriptors are not refused by
       check 19. DB encode descriptors fail each DB condition of checks 7 and
       10, every other check that applies to encode jobs, and pairs of checks
       in the specification's order, and valid DB encode descriptors run. Then
       160 random descriptors, binary and DB, decode and encode, each with up
       to three fields broken (DB, SWAP and the w13 fields among them), are
       checked against the model's first failing check. The model is given
       CONFIG.DB as read from the build. Binary decode jobs and encode jobs
       run on two other rings meanwhile. The test also runs at the small and
       r4_small builds
   * - ``top_db_config``
     - CONFIG.DB, which must read 0 at RADIX = 2, and one DB decode job at
       K = 256 on one engine, which must end INVALID with code 19. Its burst
       is not sent, because a refused job is never posted. The test runs at
       every RADIX = 2 build
   * - ``top_binary_couple``
     - binary decode jobs at ν = 3 and 4 with SWAP = 1, FB2 = 0x1F and random
       nonzero FY and FW, which a binary job ignores, decoded against the
       model (also at the r4_map8 build)
   * - ``top_ecc``
     - single-bit and double-bit errors in the soft buffer and both
       extrinsic memories
   * - ``top_recover_read_slverr``, ``top_recover_read_decerr``,
       ``top_recover_write_timeout``, ``top_recover_ecc_sb``,
       ``top_recover_ecc_ext``, ``top_recover_tag_mismatch``,
       ``top_recover_abort``
     - target 3, one event each, with the error record within 2,000 cycles
       while ring 1 keeps completing
   * - ``top_recover_expiry_burst``
     - 28 jobs of seven rings expiring together while ring 0 decodes
   * - ``top_retx``
     - retransmissions at other redundancy versions combined into one
       process each
   * - ``top_spill``
     - twice as many images as slots over four rings, every process
       retransmitted, on seeds 1 and 2
   * - ``top_spill_race``
     - a retransmission posted as its process starts spilling, with late
       write responses
   * - ``top_refill_ecc``
     - spilled images corrupted in memory by one and two bits
   * - ``top_spill_err``
     - spills into SLVERR memory and into memory that never answers
   * - ``top_refill_err``
     - a refill read that answers SLVERR
   * - ``top_spill_abort``
     - an abort of the ring whose job caused another ring's spill
   * - ``top_refill_kill``
     - an abort while the refill read waits for the bus
   * - ``top_refill_expire``
     - expiries during held refill reads, half of them answered with SLVERR
   * - ``top_refill_window``
     - a posted retransmission whose image was spilled, aborted in every cycle
       from 4 before to 12 after the first read address of its prefetch
       refill, with the refill answered in time and, in a second pass, past
       its time limit: every job ABORTED with one record whose write address
       follows the end of every refill burst issued for it, no refill address
       presented later than the release time of the specification after the
       abort, and the image still whole for the retransmission decoded at the
       end
   * - ``top_refill_post_window``
     - as ``top_refill_window``, with the abort in every cycle from 6 before
       to 8 after the specified posting time, so that some aborts come before
       the refill order and some after it
   * - ``top_abort_burst_window``
     - one decode job of ring 0 per offset, aborted in every cycle from 4
       before to 24 after its burst header is accepted, while ring 1 has a
       burst just before and one just after it on the stream: one ABORTED
       record within 2,000 cycles, ring 1's jobs and a new job on the killed
       job's process decoded as the model gives them, and the burst counted
       in DROPPED exactly when the abort write completes one cycle or less
       after the header is accepted (the Abort cut-off of the
       specification).
       A second pass sends the header right after ring 1's burst, without an
       idle cycle, and aborts from 3 to 24 cycles after it. Both passes are
       run again with a bus that answers in one cycle, so that the killed
       job's record is written as early as the block allows. CI runs the
       first pass and the last (``+WINDOW_PASSES=9``), and
       ``top_abort_burst_window_full`` in ``make regress`` runs all four
   * - ``top_abort_retx_window``
     - as ``top_abort_burst_window``, with each killed job a retransmission
       of an image that failed its CRC, so that the header's lookup reads a
       stored process, followed by a further retransmission of the same
       process that shows whether the image was kept (burst never bound) or
       invalidated (burst bound). As there, CI runs the first and last pass
       and ``top_abort_retx_window_full`` runs all four
   * - ``top_abort_dup_window``
     - a job of ring 1 with the tag of a posted job of ring 0, posted in every
       cycle from 3 before to 3 after ring 0's ABORT write, one run per
       offset: DUP_TAG at offsets up to 0, and from +1 a posted job that binds
       its burst and decodes as the model gives it, with ring 0's job ABORTED
       within 2,000 cycles and one record per job
   * - ``top_abort_post_window``
     - a valid job of the aborting ring posted in the cycle of the ABORT write
       or up to 3 cycles after it ends ABORTED, and a burst with its tag is
       dropped and counted while a later job of another ring with that tag
       decodes. A descriptor of the ring that fails validation, ending from 3
       cycles before to 3 after the write, keeps INVALID up to offset 0 and
       ends ABORTED from +1
   * - ``top_kill_ctx_read``
     - a decode job of ring 0 aborted so that the rate matcher takes its kill
       1 to 4 cycles after the job's context request is taken, one job per
       offset, the abort moved by each run's measured timing, in five passes
       (idle stream, back to back behind a burst of ring 1, a
       retransmission, and the first and third with a bus that answers in
       one cycle): every record, ring 1's jobs and a later job on the killed
       job's process against the model, and a failure unless every offset and
       both a kill taken with the context answer and one taken in the cycle
       after it were reached
   * - ``top_abort_crc_pass``
     - a decode job on two engines at K = 256 whose CRC passes after three to
       five half-iterations, aborted once per offset in every cycle from 96
       before its first output address (or from 32 after the end of its load
       pass, if that is later) to 4 after its record address, with a bus that
       answers in one cycle. Each run is followed by a retransmission of the
       process that passes its CRC only in the first burst's image: an
       ABORTED record must keep the image and an OK record release it, and
       the test fails unless both statuses were seen
   * - ``top_enc_kill_read``
     - an encode job at K = 1,024 whose payload lies 64 bytes below a 4 KB
       boundary, read in two bursts that are both issued before the first
       answers SLVERR, with the second answered 100 to 400 cycles later
       (three runs) or past a DMA_TIMEOUT of 150 (one run), and an encode job
       aborted 20 to 80 cycles after its payload read address while the read
       is held for 150 to 300 cycles. Each record must be AXI_ERR or ABORTED
       as the model gives it, its write address must follow the last beat or
       the time limit of every payload read of the job, RING_STATUS.JOBS must
       read nonzero and no descriptor of the ring may be read while such a
       read is open, and the next encode job, posted when the record is seen
       or right after the abort with ENABLE set again, must be sent whole.
       CI aborts every 15 cycles (``+OFFSET_STEP=15``), and
       ``top_enc_kill_read_full`` in ``make regress`` in every cycle
   * - ``top_ecc_corr_kill``
     - a NEW_DATA decode job at K = 192 on two engines with a single-bit error
       armed in the soft buffer, and then in extrinsic B, aborted a set number
       of cycles after the last beat of its burst, one job per offset. The
       record's ECC_CORR must equal the corrected words that the job added to
       ECC_SB_CORR and ECC_EXT_CORR, and no other ECC counter may move. The
       interleaver is fixed (F1 = 23, F2 = 48), so that decoder 2 reads the
       corrupted word of B at the same step in every run. CI aborts 18 to 30
       cycles after the burst for the soft buffer and 366 to 380 for
       extrinsic B, where the corrupted words are read, and
       ``top_ecc_corr_kill_full`` in ``make regress`` aborts from 4 to 120
       and from 4 to 700 cycles after it
   * - ``top_abort_slow_burst``
     - a QPSK decode job of ring 0 at rate 1/3, whose symbols come with a 90%
       chance of an idle cycle before each beat, aborted 300 symbols into its
       burst while the source sends nothing until the release has been seen.
       The ABORTED record, ABORT_DONE, the ring's JOBS and ACTIVE at 0 and
       STATUS.IDLE must come within 2,000 cycles of the abort and before the
       burst's last beat, STATUS.IDLE must not read 1 before JOBS and ACTIVE
       read 0, and the rest of the burst is taken without a count in
       DROPPED. Jobs of ring 1 and of the re-enabled ring 0 are posted
       while the burst drains, send their bursts right behind its last beat
       and must decode as the model gives them. A job of ring 1 at K = 256
       whose burst runs on slowly past E/Qm ends BURST_LEN, and its record,
       JOBS, ACTIVE and STATUS.IDLE must likewise come before that burst's
       last beat. CI takes K = 1,024 and a tail of 400 symbols.
       ``top_abort_slow_burst_full`` in ``make regress`` takes K = 6,144 and a
       tail of 2,000, first runs the abort once more with the beats still
       coming during the release, and last kills a retransmission mid-burst
       by a refill read of its spilled image that answers after its time
       limit: the AXI_ERR record within 2,000 cycles of the limit, and the
       record, JOBS, ACTIVE and STATUS.IDLE before the burst's last beat
   * - ``top_expiry_burst_window``
     - POST_TIMEOUT at 1 and the header of ring 0's job accepted in every
       cycle from 4 before to 68 after posting plus 1,024 cycles, with ring 1
       bursts just before and after it: a job bound by its header decodes as
       the model gives it, an expired one ends NO_BURST with its burst counted
       in DROPPED, headers before the limit always bind and from 63 cycles
       after it never do, and a new job on the same process then decodes. CI
       places the header at every second offset from 4 before, and at 1
       before and 63 after (``+WINDOW_STRIDE=2``), 39 offsets in all, and
       ``top_expiry_burst_window_full`` places it at all 73
   * - ``top_reset_spill_write``, ``top_reset_refill``
     - reset while spill write bursts, or refill read beats, are in flight
   * - ``top_short``
     - segments of 8 steps, segments shorter than a window and partial
       windows
   * - ``top_crc_first``
     - a CRC pass after the first half-iteration, then a retransmission that
       starts from zeros
   * - ``top_puncture``
     - transmissions that send no parity of one constituent
   * - ``top_saturate``
     - every channel LLR saturated on 16 states, then a retransmission into
       the saturated image
   * - ``top_abort_writes``
     - an abort during held output writes while ring 1 runs
   * - ``top_rings_1``, ``top_rings_2``, ``top_rings_3``
     - eight rings at once with backpressure and gaps on every port, 60 jobs
       on seed 1, 2 or 3 (``make run-top_rings`` runs the three seeds side by
       side). ``top_rings_full_1`` to ``_3`` in ``make regress`` run 200 jobs
       on the same seeds
   * - ``top_reset_rings``, ``top_reset_spill``
     - reset while several rings decode and a block is sent, the second with
       spill and refill traffic, then clean jobs on every ring
   * - ``top_soak_1``, ``top_soak_2``, ``top_soak_3`` (``make regress`` only)
     - the traffic of ``top_rings``, 400 jobs in four phases, with ABORT
       writes to random rings about every 20,000 cycles, 3 % of jobs on bus
       regions that answer SLVERR, DECERR or (in the second and fourth phase)
       past DMA_TIMEOUT, and 2 % of decode jobs whose burst is never sent,
       under POST_TIMEOUT = 48. Each phase but the last ends, with a chance of
       one half, in a reset in traffic followed by an APB read and a header in
       the first cycle after it, and otherwise drains and runs the
       end-of-test checks. Every job that a ring held at its abort may end
       ABORTED or as the model predicts, a process whose job was killed or
       failed takes new data next, and a killed burst counts in DROPPED when
       its header came at or after the cycle before the ABORT write. The test
       checks ABORTED records within 2,000 cycles of the write and NO_BURST
       records after the posting limit and within 2,000 cycles of the expiry,
       where the queue cannot fill, and that every other header came inside
       its limit
   * - ``top_stop_rules``
     - a burst found with the model whose CRC passes after half-iteration n
       and whose hard decisions are first stable after n + 1, at K = 6,144 on
       eight engines, decoded with both stop rules and with each alone, each
       record against the model's half-iteration count
   * - ``top_stop_mirror``
     - as ``top_stop_rules`` for the mirror case, stable decisions with a
       failing CRC after n and a passing CRC after n + 1, searched for in up
       to 800 model runs at K = 512 on the 4-state code
   * - ``top_stop_limit``
     - a burst whose CRC first passes after half-iteration n, decoded with
       MAX_HALF at n − 1, n and n + 1 under each stop rule, at K = 6,144, 512
       and 256 on eight engines, each record against the model
   * - ``top_crc_cost``
     - a block coded with CRC-24A and decoded under CRC-24B, which never
       passes, at K = KMAX on eight engines: STOP_CRC must add at most 5 % to
       a decode of 16 half-iterations, taken as 16 times the per-half-iteration
       slope between MAX_HALF 2 and 16 with the stop off. A fourth decode
       without a CRC is reported in the log only. At P = 16
       (``top_map16_crc_cost`` and ``top_r4_map16_crc_cost``) CI leaves it
       out (``+NO_CRC_DECODE=0``), and the ``_full`` forms in
       ``make regress`` run it
   * - ``top_half_iter``
     - the half-iteration span at K = 6,144 on eight engines with W = 64 and
       no CRC, the growth of the decode time from MAX_HALF 4 to 12, printed
       for ``top_r4_map8_half_iter``

The double-binary decode tests below run at the RADIX = 4 builds, as the table
of the other builds lists them. Each test first reads CONFIG.DB, which must be
1, and gives the model the value of the specification instead of the
register's, so that a build that refuses DB jobs fails on their records.
Records and blocks are checked against the model as in the binary tests.

.. list-table:: Top-level double-binary decode tests
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Runs
   * - ``db_directed``
     - noiseless blocks at ν = 2: two at K = 512 on up to four engines in the
       four-state table code of the specification, with LLRs near half the
       range, with and without SWAP, and an all-zero block at K = 64 on one
       engine with FB = FB2 = 111 and every channel LLR at +LLR_MAX, at
       MAX_HALF 1 and 4 (the case of finding 18 of the design review). The
       model must give back the block that was coded
   * - ``db_random``
     - the cases of findings 19, 20 and 23 first. K = 64 with F1 = 3,
       F2 = 2, SWAP and W = 32 runs on two engines (on one at a build of one
       engine) at MAX_HALF 6, stopped by stability alone, by the CRC alone and
       by neither. K = 1,024 with SWAP runs under each stop. Five jobs at
       K = 768 and 1 dB have fixed counts of two to six half-iterations, with
       W = 32, 40, 48, 56 and 64, ν = 2, 3 and 4 with TERM set and clear,
       every modulation, and SWAP on and off at even and odd counts. The
       largest block of the build runs on the most engines. Then 10 random DB
       jobs with P from 1 to NUM_MAP in turn, at K up to 1,536 and Eb/N0 from
       −1 to 4 dB. The test fails unless its jobs hold every ν with TERM set
       and clear, both SWAP values, every modulation, W = 32, 64 and a width
       between, every P of the build, K = 64, the largest block, each fixed
       count from two to six and an even one with SWAP.
       ``top_r4_map8_db_random_full`` in ``make regress`` runs 60 random jobs
       on seeds 1 to 3
   * - ``db_loopback``
     - six DB encode jobs at K up to 2,048, each payload carrying its CRC,
       with the label stream ready in half the cycles. Their labels go back
       through AWGN as DB decode bursts with the CRC stop. Three have random
       rates, labels, permutations and starts and go back at 3 dB. The other
       three are sent as a link would send them (K near 1,024 at rate 1/3
       from K0 = 0, no filler, the identity permutation and Gray labels), in
       QPSK at 4 dB and 8PSK at 6 dB, and the model must give back their
       payloads with the CRC passing
   * - ``db_mixed``
     - binary and DB decode jobs in turn: 16 random jobs at K up to 1,024 over
       four rings, where each ring takes both kinds in turn, and on ring 0 four
       jobs at K = 64 on the same two engines, the DB ones with F1 = 3 and
       F2 = 2
   * - ``db_short``
     - segments of 8 bits (4 couples) at K = 64 on up to eight engines at
       ν = 2, 3 and 4, segments shorter than a window, a last window of 4
       couple steps, and P = 3 and 6 where NUM_MAP is at least 6. A build of
       one engine leaves out the blocks below 64 bits
   * - ``db_crc_first``
     - three DB jobs whose CRC (CRC-16, CRC-24 and CRC-32) passes after the
       first half-iteration, which must stop them there, a CRC pass without
       STOP_CRC that runs on to the stability stop after the second, then a
       retransmission on the released process that starts from zeros
   * - ``db_puncture``
     - transmissions at K up to 2,048 with random sub-block permutations that
       end before the parity of encoder 2, or start at it and wrap to the
       systematic part, so that no parity of one constituent is sent. The
       bench checks the positions sent
   * - ``db_saturate``
     - every channel LLR saturated in three jobs at ν = 4, 3 and 2, so that
       the extrinsic values of couples saturate against their most likely
       value. The test fails unless each of the four couple values was the
       most likely one in a saturated couple. Then eight jobs whose inverted
       systematic bits are sent at full strength, at rates 1/2 and 0.8, so
       that the saturation rule reaches the decisions, and a retransmission
       into the saturated image. The model's ACS gap and metric spread must
       stay below half the radix-4 metric range in every job (findings 18 and
       22)
   * - ``db_abort_writes``
     - an abort of ring 0 while the output writes of a DB job at K = KMAX are
       held by B responses 400 to 600 cycles late, with ring 1 decoding DB
       jobs. The abort must be done within 2,000 cycles, the ABORTED record
       must follow the last output response, no output write may be issued
       more than 200 cycles after the abort, and ring 1's jobs must complete,
       the last of them after the abort
   * - ``db_refill_ecc``
     - two more DB images than soft buffer slots, so that images spill, and
       two bits of one beat of a spilled image flipped in memory. Its
       retransmission must end ECC_ERR within 2,000 cycles of the beat being
       read back, with ECC_SB_UNCORR counting it, while ring 2 decodes, and
       the next retransmission starts from zeros
   * - ``db_ecc``
     - DB jobs at K = 512 with four half-iterations and every position sent
       once, with a single-bit and then a double-bit error armed in each
       extrinsic memory, which in a DB job reaches the third half holding
       X(11). A single error must show in the record's ECC_CORR and the
       counters, and a double error must end the job ECC_ERR while ring 1's
       binary jobs keep completing
   * - ``db_throughput``
     - the workload of target 1 (8PSK, K = 6,144, rate 1/3, six fixed
       iterations, back-to-back jobs) with a DB code at ν = 3 on eight
       engines and the bus always ready. Six jobs, timed between the first
       and last record, must give at least 0.90 decoded bits per clock. The
       test runs at NUM_MAP = 8 and RADIX = 4 only
   * - ``db_half_iter``
     - the half-iteration span of a binary and a DB job (ν = 3, SWAP) at
       K = 6,144, P = 8, W = 64 and no CRC, each the growth of the decode
       time from MAX_HALF 4 to 12, in one run of the build. The DB span must
       be at most 1.02 times the binary one

The same bench runs at five more builds at RADIX = 2 and five at RADIX = 4.
Each runs ``directed`` and ``random``, and the corner cases that need its
parameters. At every build but the default and r4_map8, CI runs the directed
and random tests, the double-binary tests other than ``db_short`` and
``db_saturate``, and the tests that measure a target at that build
(``crc_cost`` at P = 16 and ``radix_throughput`` at NUM_MAP = 4). The other
tests of those builds, marked (regress) below, run in ``make regress``, and
``top_r4_small_global_regs`` runs in CI as well. ``spill_width`` runs in CI at
map1, map3 and map16, so that spill and refill are seen at LLR_W = 8, where a
beat holds one code word, at LLR_W = 7, the widest with two, and at LLR_W = 5.
It keeps six images of K = 512 without a CRC, so at least two are spilled,
and sends a retransmission of every process drawn so that a start from zeros
would decode differently.

.. list-table:: Top-level tests at other builds
   :header-rows: 1
   :widths: 16 30 54

   * - Build
     - Parameters
     - Tests
   * - small
     - NUM_MAP = 2, KMAX = 2,048, LLR_W = 6
     - ``top_small_directed``, ``top_small_random``, ``top_small_db_encode``,
       ``top_small_db_invalid``, ``top_small_db_config``
   * - map1
     - NUM_MAP = 1, KMAX = 1,024, LLR_W = 8
     - ``top_map1_directed``, ``top_map1_random``, ``top_map1_saturate``
       (regress), ``top_map1_global_regs`` (regress), ``top_map1_db_config``,
       ``top_map1_spill_width``
   * - map3
     - NUM_MAP = 3, KMAX = 4,096, LLR_W = 7
     - ``top_map3_directed``, ``top_map3_random``, ``top_map3_kmax``
       (regress), ``top_map3_saturate`` (regress), ``top_map3_db_config``,
       ``top_map3_spill_width``
   * - map12
     - NUM_MAP = 12, KMAX = 2,048, LLR_W = 6
     - ``top_map12_directed``, ``top_map12_random``, ``top_map12_kmax``
       (regress), ``top_map12_db_config``
   * - map16
     - NUM_MAP = 16, KMAX = 8,192, LLR_W = 5
     - ``top_map16_directed``, ``top_map16_random``, ``top_map16_short``
       (regress), ``top_map16_crc_first`` (regress), ``top_map16_saturate``
       (regress), ``top_map16_global_regs`` (regress),
       ``top_map16_crc_cost``, ``top_map16_db_config``,
       ``top_map16_spill_width``
   * - r4_map8
     - NUM_MAP = 8, KMAX = 8,192, LLR_W = 6, RADIX = 4
     - ``top_r4_map8_directed``, ``top_r4_map8_random`` (seeds 1 to 3),
       ``top_r4_map8_short``, ``top_r4_map8_crc_first``,
       ``top_r4_map8_saturate``, ``top_r4_map8_kmax``,
       ``top_r4_map8_stop_rules``, ``top_r4_map8_stop_mirror``,
       ``top_r4_map8_ecc``, ``top_r4_map8_recover_ecc_ext``,
       ``top_r4_map8_reset``, ``top_r4_map8_crc_cost``,
       ``top_r4_map8_radix_throughput``, ``top_r4_map8_rings_1`` to ``_3``
       (60 jobs on seed 1, 2 or 3, run side by side by
       ``make run-top_r4_map8_rings``, with the 200-job
       ``top_r4_map8_rings_full_1`` to ``_3`` in ``make regress``),
       ``top_r4_map8_half_iter``, ``top_r4_map8_stop_limit``,
       ``top_r4_map8_qpp``, ``top_r4_map8_qpp_cases``,
       ``top_r4_map8_binary_couple``, and every DB decode
       test: ``top_r4_map8_db_directed``, ``top_r4_map8_db_random`` (with
       ``top_r4_map8_db_random_full`` in ``make regress``),
       ``top_r4_map8_db_loopback``, ``top_r4_map8_db_mixed``,
       ``top_r4_map8_db_short``, ``top_r4_map8_db_crc_first``,
       ``top_r4_map8_db_puncture``, ``top_r4_map8_db_saturate``,
       ``top_r4_map8_db_abort_writes``, ``top_r4_map8_db_refill_ecc``,
       ``top_r4_map8_db_ecc``, ``top_r4_map8_db_throughput``,
       ``top_r4_map8_db_half_iter``
   * - r4_map4
     - NUM_MAP = 4, KMAX = 8,192, LLR_W = 6, RADIX = 4
     - ``top_r4_map4_directed``, ``top_r4_map4_random``,
       ``top_r4_map4_radix_throughput``, ``top_r4_map4_db_directed``
   * - r4_map16
     - NUM_MAP = 16, KMAX = 8,192, LLR_W = 8, RADIX = 4
     - ``top_r4_map16_directed``, ``top_r4_map16_random``,
       ``top_r4_map16_short`` (regress), ``top_r4_map16_crc_first``
       (regress), ``top_r4_map16_saturate`` (regress),
       ``top_r4_map16_crc_cost``, ``top_r4_map16_db_directed``,
       ``top_r4_map16_db_saturate`` (regress)
   * - r4_map1
     - NUM_MAP = 1, KMAX = 1,024, LLR_W = 5, RADIX = 4
     - ``top_r4_map1_directed``, ``top_r4_map1_random``,
       ``top_r4_map1_saturate`` (regress), ``top_r4_map1_db_directed``,
       ``top_r4_map1_db_random``, ``top_r4_map1_db_saturate`` (regress)
   * - r4_small
     - NUM_MAP = 2, KMAX = 2,048, LLR_W = 6, RADIX = 4
     - ``top_r4_small_directed``, ``top_r4_small_random``,
       ``top_r4_small_short`` (regress), ``top_r4_small_crc_first``
       (regress), ``top_r4_small_saturate`` (regress),
       ``top_r4_small_db_encode``,
       ``top_r4_small_db_invalid``, ``top_r4_small_global_regs``,
       ``top_r4_small_db_directed``, ``top_r4_small_db_random``,
       ``top_r4_small_db_short`` (regress), ``top_r4_small_db_saturate``
       (regress)

The ``kmax`` case decodes K = KMAX at the largest power-of-two engine count,
and on every engine where NUM_MAP is not a power of two. Every run of a
RADIX = 4 build is given ``+RADIX=4``, because the bench learns the radix of
its build from its run arguments. ``radix_throughput`` runs the workload of
target 1 as ``top_throughput`` does and holds the build to its radix-4
throughput target, 0.90 decoded bits per clock at NUM_MAP = 8 and 0.58 at
NUM_MAP = 4. ``top_r4_map8_half_iter`` runs ``top_half_iter`` on the default
build first and holds the radix-4 span to at most 55 % of the span that it
printed.

These runs are kept outside CI. ``make model-target2`` measures target 2 with
the float and bit-exact models, ``make accuracy-rtl`` runs 200 of its frames
through the RTL against the bit-exact model (on the r4_map8 build with
``RADIX=4``), ``make accuracy-rtl-db`` runs 200 frames of the DB accuracy
workload at 0.80 dB through the r4_map8 build against the bit-exact model, which
must give the same blocks and as many frame errors (Double-binary accuracy),
and ``make soak`` runs ``top_rings`` on ``SOAK_SEEDS`` with
``SOAK_JOBS`` jobs each.

The README gives the measured figure of each target. The figures below come
from the same CI run as the README's, unless a row names another tree. The
recovery cases of target 3 count the cycles from the event to its error
record, and the worst case is given in the README.

.. list-table:: Recovery cases of target 3
   :header-rows: 1
   :widths: 44 36 20

   * - Case
     - Cycles
     - Test
   * - Read SLVERR
     - 47
     - ``top_recover_read_slverr``
   * - Read DECERR
     - 47
     - ``top_recover_read_decerr``
   * - Write time-out
     - 18
     - ``top_recover_write_timeout``
   * - Soft buffer ECC
     - 293
     - ``top_recover_ecc_sb``
   * - Extrinsic ECC
     - the worst case, in the README
     - ``top_recover_ecc_ext``
   * - Abort
     - 527
     - ``top_recover_abort``
   * - Tag mismatch, counted from posting plus the posting limit to the
       NO_BURST record
     - 71 (records 17 to 71 cycles after the limit)
     - ``top_recover_tag_mismatch``
   * - Expiry of the jobs of seven rings together while the eighth decodes,
       counted as for a tag mismatch
     - 165
     - ``top_recover_expiry_burst``
   * - Refill with an uncorrectable word
     - 415
     - ``top_refill_ecc``
   * - Failed refill read
     - 120
     - ``top_refill_err``
   * - Abort done after a ring abort during outstanding output writes
     - 429, the ABORTED record after the job's last B response
     - ``top_abort_writes``
   * - ABORTED record of an encode job aborted while the modulator holds a
       label
     - 17 cycles after the abort write in mid-block and 15 on the tlast beat,
       the held label kept, the block closed
       by a tlast beat with tuser set
     - ``top_enc_abort``

.. list-table:: Further measured figures
   :header-rows: 1
   :widths: 30 18 36 16

   * - Figure
     - Required
     - Measured
     - Test
   * - Decode cycles with the CRC stop on against off, block that never
       passes, K = 8,192
     - within 5 %
     - +0.00 % at P = 8 (RADIX 2 and 4) and at P = 16 (RADIX 2 and 4)
     - ``top_crc_cost``, ``top_map16_crc_cost``, ``top_r4_map8_crc_cost``,
       ``top_r4_map16_crc_cost``
   * - CRC check of K = 8,192 from the context response
     - keeps pace with a half-iteration
     - 1,036 cycles at CHK_W = 8, 524 at 16, 268 at 32
     - ``crc_out``, ``crc_out_chk16``, ``crc_out_chk32``
   * - Combine of burst n + 1 while burst n loads, 8PSK, K = 6,144
     - the two overlap
     - 889 cycles with a combine and a load access of different slots
       together, the second burst at one symbol per cycle (commits f4eb975
       and 4097545)
     - ``rx``
   * - 8PSK combining at K = 6,144
     - one symbol per cycle
     - 6,148 symbols in 6,148 cycles
     - ``rx``
   * - Spill and refill of a maximum-size image (K = 8,192, LLR_W = 6,
       memory always ready)
     - no target
     - 3,168 words in 1,584 beats, spill 3,172 cycles, refill 3,175 cycles
     - ``rx`` (spill_time)
   * - Label rate while a block is sent
     - no target
     - 1.000 labels per cycle at KMAX = 8,192
     - ``enc_kmax8192``
   * - ACS candidate gap with every LLR saturated, 16 states, from the model
       on the test stimulus
     - below half the metric range
     - 153 of 256 (LLR_W 5), 313 of 512 (6), 1,273 of 2,048 (8)
     - ``top_*saturate``
   * - Target 2 through the RTL, 200 of its frames at 0.70 dB against the
       bit-exact model, commit cee4166
     - every block and record equal
     - 0 mismatches, 10 frame errors in the RTL and 10 in the model, at
       RADIX = 2 (397,509 cycles, 76 s of simulation) and on r4_map8 at
       RADIX = 4 (325,994 cycles, 70 s)
     - ``make accuracy-rtl``, ``make accuracy-rtl RADIX=4``
   * - Random soak, eight rings, decode and encode jobs, errors and
       retransmissions
     - every job ends in one correct record
     - 10 seeds (101 to 110) of 2,000 jobs each, 20,000 records, all pass,
       on commit e03d44b (1,964,512 checks in 21,730,119 cycles)
     - ``make soak``
   * - Random soak with ABORT writes, failing and late transfers, expiry
       and resets in traffic, eight rings, commit 4e39cdc
     - every job ends in one record that the model or the abort allows,
       DROPPED and the statistics exact, ABORTED records within 2,000
       cycles of the write
     - ``top_soak_1`` to ``_3`` pass: 1,200 jobs, 40 aborts that killed 41
       jobs, 23 jobs on failing transfers, 12 expiries and 6 resets in
       traffic in 936,013 cycles, ABORTED records at most 168 cycles after
       the write
     - ``make regress``

The two accuracy runs through the RTL took 202 s and 238 s of wall time,
each with its build of two jobs.

``make model-target2`` was run again on commit d623bc7, after the float model
and the job input of the FER bench had been restructured. It ran once as it
stands and once with ``FER_ARGS="--stop-crc 0"``, which runs every frame in
both models to the 16 half-iterations of the limit. Each run located the float
model's 1 % point with 500 frames at each of 0.4, 0.6, 0.8, 1.0 and 1.2 dB,
which gave the same error counts in both runs and none from 0.8 dB up. It then
ran 2,000 frames at 0.65 and 0.70 dB and found E1 at 0.70 dB. At the end the
bit-exact model ran 2,000 frames at E1 beside 2,000 frames of the float model
at 0.40 dB.

.. list-table:: Target 2 on commit d623bc7
   :header-rows: 1
   :widths: 12 14 14 10 10 12 16

   * - Eb/N0
     - Model
     - Stop
     - Frames
     - Errors
     - FER
     - Half-iterations (mean)
   * - 0.40 dB
     - float
     - CRC
     - 500
     - 67
     - 13.4 %
     - 10.06
   * - 0.60 dB
     - float
     - CRC
     - 500
     - 14
     - 2.80 %
     - 7.77
   * - 0.80 dB
     - float
     - CRC
     - 500
     - 0
     - 0
     - 6.24
   * - 0.65 dB
     - float
     - CRC
     - 2,000
     - 49
     - 2.45 %
     - 7.35
   * - 0.70 dB
     - float
     - CRC
     - 2,000
     - 16
     - 0.80 %
     - 6.96
   * - 0.40 dB
     - float
     - CRC
     - 2,000
     - 290
     - 14.5 %
     - 10.10
   * - 0.70 dB
     - bit-exact
     - CRC
     - 2,000
     - 144
     - 7.20 %
     - 10.06
   * - 0.65 dB
     - float
     - limit only
     - 2,000
     - 49
     - 2.45 %
     - 16
   * - 0.70 dB
     - float
     - limit only
     - 2,000
     - 16
     - 0.80 %
     - 16
   * - 0.40 dB
     - float
     - limit only
     - 2,000
     - 291
     - 14.55 %
     - 16
   * - 0.70 dB
     - bit-exact
     - limit only
     - 2,000
     - 149
     - 7.45 %
     - 16

The target holds in both runs. With the CRC stop the bit-exact FER at
0.70 dB is 7.20 % against 14.5 % for the float model at 0.40 dB, the same
error counts as on commit a3cb623. With every frame run to the limit it is
7.45 % against 14.55 % (149 and 291 errors). The two runs took 148 s and 300 s
of wall time on two processes, with ``OMP_NUM_THREADS=1``.

Late interleaver conflicts
~~~~~~~~~~~~~~~~~~~~~~~~~~

Coefficients that validation rejects reach hk_qpp only in the unit benches,
where they test the conflict flag and ILV_ERR. In step x every segment reads
offset π(x) mod L, and segment j reads bank
(⌊π(x)/L⌋ + j·F1 + j²·L·F2 + 2j·x·F2) mod P, so segments i and j meet exactly
when (j − i)(F1 + (i + j)·L·F2 + 2x·F2) ≡ 0 mod P. With an even F1 and an even
P the segments P/2 apart meet in step 0. Otherwise a pair can meet only through
an odd prime p of P. If p divides F2, such a pair needs p to divide F1 as well,
and then the segments P/p apart meet in step 0. If p does not divide F2, the
segments P/p apart meet within the first p steps. A first conflict therefore
comes before step r, the largest odd prime factor of P, and in step 0 when P is
a power of two. With r ≤ 13 for P ≤ 16 and W ≥ 32 it always falls in the first
window. A DB job follows the same rule in couple steps, with N and Lc in place
of K and L.

``dv/tests/cases/qpp_late_conflict.py`` searched every P from 1 to 16, every K
and N that checks 2 and 4 accept at KMAX = 8,192, and every F1 and F2 below K
or N of either parity. It reduces the coefficients modulo 2P and the steps to
the first 4P, as the bank formula allows, and ``--literal 256`` compared that
reduction with every coefficient pair and every step for K up to 256. The
latest first conflict is step r − 1 (2, 4, 6, 10 and 12 for r = 3, 5, 7, 11
and 13), reached with an odd F1 and an even F2 exactly when r divides L (Lc for
a DB job), and step 0 at P = 2, 4, 8 and 16. Under the bank-and-half rule of
RADIX = 4 the latest conflicting cycle is ⌊(r − 1)/2⌋, because an even F1 + F2
puts both steps of every pair in one half and gives a conflict in cycle 0. The
script writes, for each P from 3 to 16 and for binary and DB jobs, the smallest
K that reaches the latest step, with its coefficients and that step, to
``qpp_late_conflict.txt``, which hk_qpp_tb and hk_dec_tb read. Each bench first
checks the step against its own reference and then the design against it.
Every P from 3 to 16 is run at NUM_MAP = 16 (``qpp_m16``, ``qpp_r4_m16``,
``dec_m16_ilvlate`` and ``dec_r4_m16_llr8_ilvlate``).

Coverage
--------

The counted builds are built with Verilator line, branch and user coverage:
the default top-level build, the decoder build dec_r4_m2, the benches of
``jobq`` and ``dma``, the eight qpp builds, and the single-test builds
dec_m2_late, rx_w8, enc_kmax8192, demap_llr5, common_ram, crc_out_chk16 and
crc_out_chk32. Each of their runs writes its own data file next to its log
(``build/<test>/coverage_<run>.dat``). The other builds carry no counters,
and ``UNCOUNTED_TESTS`` lists their tests. On the data of a run in which every
build counted (commit 04f851b), leaving out the other top-level builds and the
larger decoder builds changed neither figure (lines 3,208 of 3,240, branches
2,573 of 2,627) and left every cover point hit, while leaving out all
top-level tests lost ``c_abort_crc_out`` and leaving out all decoder benches
lost ``c_stop_crc_late``.

On the data of the CI run of commit b5b220b, 21 more builds lost their
counters: rx, rx_w5, rx_softbuf, dec_m2, dec_m8, dec_m1_llr5, dec_r4_m2_late,
enc_kmax1024, demap_llr6, demap_llr8, the six map builds, both desc_check
builds, crc_out, common_secded and common_stream. They were taken one at a
time, largest measured saving first, and a build was taken only when the
builds still counted reached every line, branch and cover point that it had
reached. Where two builds reached the same points (enc_kmax1024 and
enc_kmax8192, the demapper widths, dec_m2_late and dec_r4_m2_late), the one
whose counters cost more lost them. Merged by
``scripts/coverage_report.py``, the files of the tests that stay counted gave
the same covered and total lines and branches in every unit as the whole run
(3,399 of 3,427 lines, 2,741 of 2,785 branches), the same missed lines and
branches, and all 88 cover points hit. On commit 8924962 the 138 tests that
stay counted and the 26 tests of the builds that lost their counters passed,
run one at a time, and ``make coverage`` on their data gave those figures
again. ``make coverage`` does not simulate.
It merges the files of the counted tests that passed with ``verilator_coverage``,
writes annotated sources to ``build/coverage/annotated`` and the report to
``build/coverage/report.txt``, and lists every missed line and branch in
``build/coverage/missed.txt``. It fails when a counted test has not run,
when a passing test wrote no data, when line or branch coverage of ``rtl/`` is
below 90 % or when a cover point of the test plan is never hit. A failing test
adds no data, and the report names it.

Only ``rtl/`` is measured, without the macro models in ``rtl/macros``.
``dv/coverage/coverage.vlt`` turns line and branch counting off for the
testbench, the model and the checkers, which keeps their cover points. A line
counts as covered when a run reached it in any instance at any parameter set.
Lines are the statement lines of procedural blocks that Verilator counts, so
declarations and continuous assignments carry none. Branches are the ``if``
and ``else`` arms, both results of the conditional operator and the ``case``
items. Exclusions are listed in ``dv/coverage/exclusions.tsv``, one per line
with its reason, and an exclusion that matches no coverage point fails the
target. The tests
that simulate no RTL (the model self-tests and the register header check) are
named in ``dv/coverage/flow.mk``.

The counters slow simulation by a quarter or more, and the runs of rx took
twice the CPU time with them (below). On an earlier tree the top-level
throughput run took 18.9 s of CPU time instrumented against 15.4 s without, and the instrumented top-level simulation was 7.1 MB against 4.2 MB,
which lengthens its C++ build. ``COVERAGE=0`` builds without the counters.
The mutant copies build with the flags of their test's build, so the rows of
an uncounted test build without counters.

The table gives the CPU time (user and system) of each build that lost its
counters, with its CI runs, on commit 8924962 and with counters as on
b5b220b. Each was measured alone at ``JOBS=1`` with ``/usr/bin/time``, on a
machine that ran layout jobs beside it. Each variant had a ccache of its own,
which the builds before it had filled, as in CI. The 21 builds and their runs
took 211 s less, about 3.5 min of a CI run. The saving is largest at the
decoder and radix-4 engine benches, and the runs of rx and dec_m2 took about
half the CPU time without counters. Five mutant rows of these tests (4, 10,
22, 28 and 33) took 212 s with counters and 175 s without, with the same
results, and the other 24 rows of these tests were not measured. The eight qpp builds, built in turn on fresh caches, took 177.5 s
with counters and 178.3 s without, so they keep them. Without counters each
compiles into fewer C++ files (13 against 20 at qpp_r4_m4), and its build
took longer, most likely because fewer of those files are served by ccache
from the qpp builds before it.

.. list-table:: CPU time of the builds without counters, commit 8924962
   :header-rows: 1
   :widths: 34 16 16

   * - Build and its CI runs
     - With counters
     - Without
   * - ``dec_r4_m2_late``
     - 104 s
     - 64 s
   * - ``dec_m8`` build and its test
     - 108 s
     - 78 s
   * - ``map_r4_llr8``
     - 52 s
     - 30 s
   * - ``dec_m2`` build and its three tests
     - 83 s
     - 62 s
   * - ``map_r4_llr5``
     - 59 s
     - 40 s
   * - ``map_r4_llr6``
     - 50 s
     - 35 s
   * - ``dec_m1_llr5``
     - 42 s
     - 33 s
   * - ``rx`` build and its two tests
     - 116 s
     - 107 s
   * - ``map_llr8``
     - 30 s
     - 23 s
   * - ``rx_softbuf`` build and its three tests
     - 28 s
     - 22 s
   * - ``map_llr6``
     - 29 s
     - 24 s
   * - ``desc_check_m1_k1024``
     - 25 s
     - 21 s
   * - ``demap_llr8``
     - 43 s
     - 39 s
   * - ``map_llr5``
     - 34 s
     - 30 s
   * - ``common_secded``
     - 20 s
     - 17 s
   * - ``demap_llr6``
     - 42 s
     - 39 s
   * - ``enc_kmax1024``
     - 58 s
     - 55 s
   * - ``crc_out``
     - 19 s
     - 16 s
   * - ``common_stream``
     - 5 s
     - 3 s
   * - ``rx_w5``
     - 92 s
     - 91 s
   * - ``desc_check_m8``
     - 26 s
     - 25 s
   * - all 21
     - 1067 s
     - 855 s

A run of every test of ``make test`` in CI on the release tree (commit
a3cb623) gave these figures. Every cover point of the test plan was hit, and
no line or branch is excluded.

.. list-table::
   :header-rows: 1
   :widths: 14 18 18

   * - Unit
     - Lines
     - Branches
   * - common
     - 30 of 30, 100.0 %
     - 60 of 60, 100.0 %
   * - crc_out
     - 140 of 143, 97.9 %
     - 150 of 154, 97.4 %
   * - demap
     - 206 of 208, 99.0 %
     - 161 of 169, 95.3 %
   * - dma
     - 227 of 227, 100.0 %
     - 148 of 148, 100.0 %
   * - enc
     - 232 of 243, 95.5 %
     - 207 of 220, 94.1 %
   * - iter
     - 246 of 249, 98.8 %
     - 217 of 232, 93.5 %
   * - map
     - 197 of 197, 100.0 %
     - 133 of 133, 100.0 %
   * - qpp
     - 97 of 98, 99.0 %
     - 99 of 100, 99.0 %
   * - ratematch
     - 277 of 281, 98.6 %
     - 211 of 218, 96.8 %
   * - regs_jobq
     - 463 of 469, 98.7 %
     - 335 of 337, 99.4 %
   * - softbuf
     - 385 of 385, 100.0 %
     - 236 of 242, 97.5 %
   * - all of ``rtl/``
     - 2,500 of 2,530, 98.8 %
     - 1,957 of 2,013, 97.2 %

The 90 % figures apply to the whole of ``rtl/``, and every unit is above them
on its own too. A later CI run, on commit d88b0b5 with the radix-4 engines,
gave 3,208 of 3,240 lines and 2,573 of 2,627 branches over the whole of
``rtl/``, with every unit above 93 % in both. The coverage figures of the
README come from its CI run on commit 3c4039d, the first with the 21 builds
without counters, in which every unit is above 94 % in both (hk_enc is the
lowest, 264 of 277 lines and 236 of 250 branches).

Test plan
---------

The cover points are ``cover property`` statements in the checkers of
``dv/coverage``, one folder per unit. Each checker binds to its module, and a
build takes the checkers of every unit that its file lists name, so unit
benches and the top-level bench count the same points. ``make coverage`` reads
the list below from this document. Eight of the points in the list
(``c_two_ends``, ``c_kill_while_writing``, ``c_closing``,
``c_closing_after_stall``, ``c_overlap``, ``c_conflict``,
``c_two_windows_ahead`` and ``c_join``) sit in the bound checkers of
``dv/sva`` instead, beside the assertions on the same signals.

.. list-table::
   :header-rows: 1
   :widths: 26 20 40

   * - Cover point
     - Bound to
     - Event
   * - ``c_status_ok``
     - hk_cpl_writer
     - A completion record with status OK is written.
   * - ``c_status_invalid``
     - hk_cpl_writer
     - A record with INVALID.
   * - ``c_status_fetch_err``
     - hk_cpl_writer
     - A record with FETCH_ERR.
   * - ``c_status_dup_tag``
     - hk_cpl_writer
     - A record with DUP_TAG.
   * - ``c_status_burst_len``
     - hk_cpl_writer
     - A record with BURST_LEN.
   * - ``c_status_axi_err``
     - hk_cpl_writer
     - A record with AXI_ERR.
   * - ``c_status_ecc_err``
     - hk_cpl_writer
     - A record with ECC_ERR.
   * - ``c_status_buf_lost``
     - hk_cpl_writer
     - A record with BUF_LOST.
   * - ``c_status_ilv_err``
     - hk_cpl_writer
     - A record with ILV_ERR.
   * - ``c_status_aborted``
     - hk_cpl_writer
     - A record with ABORTED.
   * - ``c_status_no_burst``
     - hk_cpl_writer
     - A record with NO_BURST.
   * - ``c_status_proc_busy``
     - hk_cpl_writer
     - A record with PROC_BUSY.
   * - ``c_cq_full``
     - hk_cpl_writer
     - A released job waits because its completion queue is full.
   * - ``c_abort_fetch``
     - hk_job_table
     - A ring abort kills a job whose descriptor is being fetched.
   * - ``c_abort_posted``
     - hk_job_table
     - A ring abort kills a posted decode job that no burst has bound.
   * - ``c_abort_queued``
     - hk_job_table
     - A ring abort kills a queued encode job.
   * - ``c_abort_demap``
     - hk_job_table
     - A ring abort kills a job held by hk_demap.
   * - ``c_abort_ratematch``
     - hk_job_table
     - A ring abort kills a job held by hk_ratematch.
   * - ``c_abort_softbuf``
     - hk_job_table
     - A ring abort kills a job held by hk_softbuf.
   * - ``c_abort_iter``
     - hk_job_table
     - A ring abort kills a job held by hk_iter.
   * - ``c_abort_crc_out``
     - hk_job_table
     - A ring abort kills a job held by hk_crc_out.
   * - ``c_abort_enc``
     - hk_job_table
     - A ring abort kills a job held by hk_enc.
   * - ``c_two_ends``
     - hk_job_end
     - Two or more job ends enter the end queue in the same cycle.
   * - ``c_mod_qpsk``
     - hk_demap
     - A QPSK burst starts.
   * - ``c_mod_8psk``
     - hk_demap
     - An 8PSK burst starts.
   * - ``c_mod_16apsk``
     - hk_demap
     - A 16APSK burst starts.
   * - ``c_ctx_kill_at_answer``
     - hk_ratematch_cmb
     - The combiner first takes a job's kill in the cycle of its context
       answer.
   * - ``c_ctx_kill_after_answer``
     - hk_ratematch_cmb
     - The combiner first takes a job's kill in the cycle after its context
       answer.
   * - ``c_ctx_kill_lifted``
     - hk_ratematch_cmb
     - The context answer or setup of a job comes after the job's kill was
       taken and lifted.
   * - ``c_nu2_4_states``
     - hk_iter_sched
     - A half-iteration on the 4-state trellis (ν = 2) starts.
   * - ``c_nu3_8_states``
     - hk_iter_sched
     - A half-iteration on the 8-state trellis (ν = 3) starts.
   * - ``c_nu4_16_states``
     - hk_iter_sched
     - A half-iteration on the 16-state trellis (ν = 4) starts.
   * - ``c_stop_crc``
     - hk_iter_stop
     - A decode stops on the CRC alone.
   * - ``c_stop_stable``
     - hk_iter_stop
     - A decode stops on hard-decision stability alone.
   * - ``c_stop_limit``
     - hk_iter_stop
     - A decode stops at the iteration limit alone.
   * - ``c_stop_nonconv``
     - hk_iter_stop
     - A decode stops and is flagged as not converged.
   * - ``c_stop_crc_first_half``
     - hk_iter_stop
     - The CRC passes after the first half-iteration.
   * - ``c_stop_crc_late``
     - hk_iter_stop
     - A decode stops on a CRC pass that arrives after the next half-iteration
       has ended stable.
   * - ``c_crc_none``
     - hk_crc_engine
     - A block is checked without a CRC.
   * - ``c_crc_16``
     - hk_crc_engine
     - A block is checked with the 16-bit CRC.
   * - ``c_crc_24``
     - hk_crc_engine
     - A block is checked with the 24-bit CRC.
   * - ``c_crc_32``
     - hk_crc_engine
     - A block is checked with the 32-bit CRC.
   * - ``c_check_width_8``
     - hk_crc_lane
     - The check lane takes a word of 8 bits.
   * - ``c_check_width_16``
     - hk_crc_lane
     - The check lane takes a word of 16 bits.
   * - ``c_check_width_32``
     - hk_crc_lane
     - The check lane takes a word of 32 bits.
   * - ``c_check_short_step``
     - hk_crc_lane
     - A check ends with a step shorter than the lane.
   * - ``c_check_filler_in_word``
     - hk_crc_lane
     - The first word of a check starts with filler bits.
   * - ``c_ecc_single_softbuf``
     - hk_softbuf
     - A soft buffer word is corrected.
   * - ``c_ecc_double_softbuf``
     - hk_softbuf
     - A soft buffer word is uncorrectable.
   * - ``c_spill_done``
     - hk_softbuf
     - A spill ends with every write response OK.
   * - ``c_spill_failed``
     - hk_softbuf
     - A spill ends with a failed or timed-out write, so its process is lost.
   * - ``c_refill_done``
     - hk_softbuf
     - A refill ends with every word in the slot and no read failed.
   * - ``c_refill_failed``
     - hk_softbuf
     - A refill ends with an error.
   * - ``c_ecc_single_ext_a``
     - hk_iter_ext
     - An extrinsic memory A word is corrected.
   * - ``c_ecc_single_ext_b``
     - hk_iter_ext
     - An extrinsic memory B word is corrected.
   * - ``c_ecc_double_ext_a``
     - hk_iter_ext
     - An extrinsic memory A word is uncorrectable.
   * - ``c_ecc_double_ext_b``
     - hk_iter_ext
     - An extrinsic memory B word is uncorrectable.
   * - ``c_dma_rd_ids_exhausted``
     - hk_dma_rd
     - A read waits because every read ID is in use.
   * - ``c_dma_wr_ids_exhausted``
     - hk_dma_wr
     - A write waits because every write ID is in use.
   * - ``c_dma_rd_page_split``
     - hk_dma
     - A read burst is cut short at a 4 KB boundary.
   * - ``c_dma_wr_page_split``
     - hk_dma
     - A write burst is cut short at a 4 KB boundary.
   * - ``c_kill_while_writing``
     - hk_crc_out
     - A job is killed while its output beats are being written.
   * - ``c_closing``
     - hk_enc
     - A closing beat (tuser set) is taken by the modulator.
   * - ``c_closing_after_stall``
     - hk_enc
     - A job is released while the modulator holds one of its labels.
   * - ``c_overlap``
     - hk_enc
     - The coded bit buffer is written and read in the same cycle.
   * - ``c_conflict``
     - hk_qpp
     - The bank conflict check fires on a read step that clashes.
   * - ``c_two_windows_ahead``
     - hk_qpp
     - The window address buffer holds two windows more than the replay.
   * - ``c_join``
     - hk_desc_check
     - The remainders of check 10 join a descriptor that was read.
   * - ``c_r4_odd_tail``
     - hk_map_ctrl
     - A RADIX = 4 engine runs the single last step of an odd tail.
   * - ``c_r4_short_window``
     - hk_map_ctrl
     - A RADIX = 4 engine starts a last window shorter than W.
   * - ``c_db_tail_odd_nu``
     - hk_map_ctrl
     - A RADIX = 4 engine runs a double-binary tail couple at ν = 3.
   * - ``c_db_tail_even_nu``
     - hk_map_ctrl
     - A RADIX = 4 engine runs a double-binary tail couple at ν = 2 or 4.
   * - ``c_couple_sat_00``
     - hk_map_llr_couple
     - The lead of the most likely couple 00 over another couple passes
       EXT_MAX and is saturated.
   * - ``c_couple_sat_10``
     - hk_map_llr_couple
     - The same with 10 the most likely couple.
   * - ``c_couple_sat_01``
     - hk_map_llr_couple
     - The same with 01 the most likely couple.
   * - ``c_couple_sat_11``
     - hk_map_llr_couple
     - The same with 11 the most likely couple.
   * - ``c_db_after_binary``
     - hk_qpp
     - A double-binary job is set up right after a binary one.
   * - ``c_db_odd_segment_end``
     - hk_qpp
     - With two or more engines in DB mode, an interleaved read takes the last
       couple of a segment, which is odd and so exchanged by SWAP.
   * - ``c_enc_db_tail_odd_nu``
     - hk_enc_rsc
     - A double-binary tail couple is encoded at ν = 3.
   * - ``c_enc_db_tail_even_nu``
     - hk_enc_rsc
     - A double-binary tail couple is encoded at ν = 2 or 4.
   * - ``c_enc_swap``
     - hk_enc_payload
     - SWAP exchanges a and b of an interleaved couple whose two bits differ.
   * - ``c_iter_db_tail_odd_nu``
     - hk_iter_sched
     - hk_iter starts a terminated double-binary job at ν = 3.
   * - ``c_iter_db_tail_even_nu``
     - hk_iter_sched
     - hk_iter starts a terminated double-binary job at ν = 2 or 4.
   * - ``c_iter_db_after_binary``
     - hk_iter_sched
     - hk_iter takes a double-binary job right after a binary one.
   * - ``c_swap_segment_end``
     - hk_iter_sched
     - SWAP exchanges the values of the last couple step of a segment.
   * - ``c_swap_window_end``
     - hk_iter_sched
     - SWAP exchanges the values of the last couple step of a window inside
       a segment.
   * - ``c_ecc_single_third``
     - hk_iter_ext
     - A word of a third extrinsic half is corrected.
   * - ``c_ecc_double_third``
     - hk_iter_ext
     - A word of a third extrinsic half is uncorrectable.

Formal proofs
-------------

``make formal`` runs every task below with SymbiYosys, each with a time limit
of 900 s. A failed assertion, an unreached cover, an undecided proof and a
time-out all fail the target. A bounded proof holds for every input sequence
up to its depth, and its cover task shows that the depth reaches the end of
the behaviour that is checked. The harnesses are in ``formal/``.

.. list-table::
   :header-rows: 1
   :widths: 16 30 22 14 10

   * - Entry
     - Property
     - Size
     - Depth
     - Time (s)
   * - ``qpp_p2_l8``
     - Interleaver permutation, distinct read banks, no conflict flag, every
       address against the polynomial, read spacing free
     - 2 engines, K = 16
     - 34, bounded
     - 11
   * - ``qpp_p2_l16``
     - As above, reads at full rate
     - 2 engines, K = 32
     - 42, bounded
     - 7
   * - ``qpp_p2_l24``
     - As above
     - 2 engines, K = 48
     - 50, bounded
     - 31
   * - ``qpp_p2_l32``
     - As above
     - 2 engines, K = 64
     - 58, bounded
     - 13
   * - ``qpp_p4_l8``
     - As for ``qpp_p2_l8``
     - 4 engines, K = 32
     - 37, bounded
     - 56
   * - ``qpp_p4_l16``
     - Permutation and distinct read banks, read spacing free, no polynomial
       check
     - 4 engines, K = 64
     - 45, bounded
     - 130
   * - ``qpp_p4_l16f``
     - As for ``qpp_p2_l16``
     - 4 engines, K = 64
     - 45, bounded
     - 10
   * - ``qpp_r4_p2_l8``
     - At RADIX = 4 permutation, distinct (bank, half) over the four reads
       and over the four writes of a cycle, no conflict flag, every address
       against the polynomial, read and write spacing free
     - 2 engines, K = 16
     - 40, bounded
     - 52
   * - ``qpp_r4_p2_l16``
     - As above, reads and writes at full rate
     - 2 engines, K = 32
     - 48, bounded
     - 22
   * - ``qpp_r4_p2_l24``
     - As above
     - 2 engines, K = 48
     - 56, bounded
     - 74
   * - ``qpp_r4_p4_l8``
     - As for ``qpp_r4_p2_l8``, over eight reads and eight writes
     - 4 engines, K = 32
     - 45, bounded
     - 152
   * - ``qpp_r4_p4_l16``
     - As for ``qpp_r4_p2_l16`` without the polynomial check
     - 4 engines, K = 64
     - 53, bounded
     - 28
   * - ``qpp_r4_p4_l16f``
     - As for ``qpp_r4_p2_l16``
     - 4 engines, K = 64
     - 53, bounded
     - 51
   * - ``qpp_db_p2_l8``
     - In DB mode permutation, distinct (bank, half) over the four reads and
       over the four writes of a cycle, no conflict flag, every address
       against the couple polynomial, both bits of a couple at one bank and
       address, read and write spacing free
     - 2 engines, K = 16
     - 40, bounded
     - 7
   * - ``qpp_db_p2_l16``
     - As above, reads and writes at full rate
     - 2 engines, K = 32
     - 48, bounded
     - 8
   * - ``qpp_db_p2_l24``
     - As above
     - 2 engines, K = 48
     - 56, bounded
     - 11
   * - ``qpp_db_p2_l32``
     - As above
     - 2 engines, K = 64
     - 64, bounded
     - 10
   * - ``qpp_db_p4_l8``
     - As for ``qpp_db_p2_l8``, over eight reads and eight writes
     - 4 engines, K = 32
     - 45, bounded
     - 16
   * - ``qpp_db_p4_l16``
     - As for ``qpp_db_p2_l16``
     - 4 engines, K = 64
     - 53, bounded
     - 13
   * - ``qpp_wrbuf_l3``, ``_l10``, ``_l13``
     - The window address buffer gives back every recorded entry at its step
     - windows of 4, segments of 3, 10 and 13
     - 14, 26 and 28, bounded
     - 2, 18 and 38
   * - ``jobq_big``
     - At most one completion record per accepted descriptor, a slot released
       only after its record is written and no unit holds it, a free slot held
       by no unit, record request and beat in order
     - 4 slots, 2 rings
     - 24, bounded
     - 313
   * - ``jobq_small``
     - As for ``jobq_big``
     - 2 slots, 2 rings
     - unbounded (PDR)
     - 115
   * - ``jobq_live``
     - The record write of every ended job ends within 19 cycles, with the
       environment limits given below
     - 2 slots, 2 rings
     - 29, bounded
     - 157

In the interleaver harness f1, f2, the two positions that are compared and
the half-iteration (natural or interleaved) are free, with f1 and f2 limited
to valid QPP coefficients. Two different positions never read one address,
so the interleaver is a permutation. The write addresses are the read
addresses of the same step, given back by the window address buffer, so its
proof and the distinct read banks give distinct write banks too. At RADIX = 4
the harness also writes the window back after the reads and checks the
(bank, half) pairs of the writes directly, and its depth covers reset, setup,
the reads, the three cycles before the first replayed pair and the writes. The
times are the wall-clock seconds of each entry in one run of
``make formal RUN_JOBS=2`` on commit 9c6adb3, which took 488 s on a shared
machine while other builds ran. The RADIX = 4 entries were timed in a later
run on commit 9a9de6f, two at a time.
The job queue entries were timed before the soft buffer's take of a posted job
was added to their environment.

The DB entries set cfg_db with setup and limit f1 and f2 to valid coefficients
of the couple polynomial, below K/2. Position 2c + i is checked against
2π(c) + i with π over the K/2 couples, and lane 1 of every engine must name
the bank of lane 0 and its offset plus one, with lane 0 at an even offset, in
every read and write cycle. Their depths are those of the RADIX = 4 entries,
because a couple takes one cycle as a step pair does. The DB entries were
timed one at a time with ``make formal-<entry>``, as the sum of the
SymbiYosys times of the bmc and cover tasks. Run in the same way, ``qpp_r4_p2_l8`` took 9 s and ``qpp_r4_p4_l16f`` 11 s.

Each property is also a concurrent assertion in a bound checker and runs in
every simulation.

.. list-table::
   :header-rows: 1
   :widths: 34 40

   * - Harness assertion
     - Checker assertion
   * - ``a_permutation``
     - ``a_permutation`` in hk_qpp_chk
   * - ``a_distinct_read_banks``
     - ``a_distinct_read_banks`` and ``a_distinct_write_banks`` in hk_qpp_chk
   * - ``a_distinct_write_banks``
     - ``a_distinct_write_banks`` in hk_qpp_chk
   * - ``a_no_conflict``
     - ``a_no_conflict_when_valid`` in hk_qpp_chk
   * - ``a_read_address``
     - ``a_polynomial`` in hk_qpp_chk
   * - ``a_couple_read``, ``a_couple_write``
     - ``a_db_read_pair`` and ``a_db_write_pair`` in hk_qpp_chk
   * - ``a_replay``
     - ``a_replay`` in hk_qpp_chk
   * - ``a_one_record``, ``a_first_record``
     - ``a_cpl_once`` in hk_regs_jobq_chk
   * - ``a_release_after_record``, ``a_release_unheld``
     - ``a_free_after_one_cpl`` in hk_regs_jobq_chk
   * - ``a_kill_until_release``
     - ``a_kill_until_free`` in hk_regs_jobq_chk
   * - ``a_free_slot_unheld``
     - ``a_free_slot_unheld`` in hk_regs_jobq_chk
   * - ``a_record_when_released``
     - ``a_cpl_when_released`` in hk_regs_jobq_chk
   * - ``a_alloc_free_slot``
     - ``a_alloc_free_slot`` in hk_regs_jobq_chk
   * - ``a_beat_before_request``, ``a_beat_after_request``
     - ``a_wr_not_both``, ``a_wr_data_after_req`` and ``a_wr_data_hold`` in
       hk_regs_jobq_chk
   * - ``a_record_in_time``
     - ``a_abort_record_in_time`` in hk_jobq_live_chk

At RADIX = 4 the assertions of hk_qpp_chk cover both lanes of every engine,
and two accesses clash only when they meet on one bank and one half. In DB
mode ``a_polynomial`` follows the couple polynomial, and ``a_db_coefficients``
requires f1 and f2 below K/2 at a DB setup, because hk_qpp_setup reduces
their doubled sums by one subtraction.

The job queue harness gives a unit event only for a job that some unit holds
and that is not killed. The soft buffer may also take a posted job that no
unit holds, as it does in the cycle in which it orders the prefetch refill of
a spilled image, and the cover ``c_prefetch_hold`` requires such a take to be
reachable. In simulation, ``a_phase_one_owner`` in hk_regs_jobq_chk allows a
hold on a posted job from the soft buffer alone, and hk_softbuf_chk asserts
that a refill takes its job in the cycle of its order (``a_refill_take``),
that a prefetch is ordered only for a job whose kill is low
(``a_refill_live_job``), and that the job stays held while its refill read is
open (``a_refill_held``). The same checker holds the early reads of the
process table equal to the entries that a bind and a post act on
(``a_bind_read``, ``a_post_read``), their spill locations equal to the table's
(``a_bind_location``, ``a_post_location``). The post read names a new request
from the second cycle after its handshake, so the two post checks leave out the
cycle after it, and ``a_post_decision_read`` asserts that no post is decided in
that cycle. The checker also holds the address and size of every
refill order equal to the spilled image's (``a_refill_location``), and the kill registers of the slots and the
refill equal to the kill of their handles (``a_slot_kill``, ``a_fill_kill``).
hk_ratematch_chk asserts that a job killed during the context read gets no
setup (``a_ctx_kill_held``).

The soft buffer flags a double-bit error of a combine read four cycles after
the read at the earliest, and sends its ECC_ERR event only while the slot is
bound. hk_softbuf_chk therefore asserts that no combine read of a slot falls
in the cycle of the slot's end or in the three before it
(``a_end_after_combine``), and that an error already flagged when the slot
ends goes out in that cycle (``a_end_after_ecc_err``). The rate matcher's load
pass makes at least 96 reads after the last combine, and a copy of the ``rx``
bench that printed the gap saw at least 112 cycles from a combine read to its
slot's end, over 243 slot ends.

hk_map_chk builds its own trellis from the encoder shift register of the
specification (Code definition), and its shadow recursions take their
neighbours from that table. ``a_trellis_neighbour`` checks the package
function that the engine is built from against it at time zero, at ν = 2, 3
and 4, in both directions, for paths of one and two steps and every valid FB.
Mutant row 1 fails it in ``map_llr6``.

The proofs show that no job gets a second record and that no slot is reused
before its one record is written. ``jobq_live`` adds the other half, that the
record of an ended job is written in bounded time. Its environment releases an
ended job within one cycle (no unit holds it, none of its writes is pending,
its descriptor fetch has returned and it is not queued for the encoder). A
record request and its beat each wait at most one cycle for ready, the response
comes at most two cycles after the beat, a completion queue becomes full only
in the cycle after a record of its ring is written, and it is freed within one
cycle. The bound counts from the first cycle in which the job is marked ended to
the cycle of its write response, good or failed.

At two slots at most one job of the same ring ended before the job that is
measured. Both are released and listed in their ring within 2 cycles. Each
record takes 7 cycles from its pick to its response at the longest, and the
next record of the ring waits one cycle for the ring to clear and two for queue
space, because the completion writer picks from registered flags and sees the
freed queue a cycle late. This gives 2 + 7 + 1 + 2 + 7 = 19 cycles. A record of
the other ring can be written first only when no job of the measured job's ring
is ahead, and it costs less. The cover ``c_whole_bound`` reaches 19 cycles at
step 26, so the bound is exact, and the bounded proof checks every step up to
28.

That a job ends at all is left to the units and to software. A unit error
kills the job, an abort or the posting time limit ends it, and a decode or
encode that runs on ends it by its own result. In simulation the specification's
limit is checked instead: while a ring aborts, every job of the ring has its
record within 2,000 cycles in which its completion queue has space
(``a_abort_record_in_time``). The recovery tests and the completion time limits
of the top-level bench check the rest.

Equivalence of the radix-2 engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The radix-4 work moved the LLR unit of hk_map into per-lane modules.
``make eqv-map-r2`` proves ``hk_map_lint`` at RADIX = 2 sequentially
equivalent to ``hk_map_lint`` on commit 1c81a6d, the released engine, at
LLR_W = 5, 6 and 8, outside CI. ``formal/eqv_map/eqv_map.sh`` takes the
released sources with ``git archive``, Yosys reads and flattens both sides, and
abc's ``dprove`` checks the miter. The macros are cut out: their read data are
inputs shared by both sides, and every pin that a side drives into a macro is
compared. Every flop of both sides starts at zero, so the proof holds from that
state for every input sequence, resets included, at the default L_MAX of the
wrapper. x constants read as zero on both sides. The miter has 11,050 flops at
LLR_W = 6. On commit 0574cc5 the three proofs passed in 4 min 7 s of wall time
and 5 min 31 s of CPU time with two jobs. On commit d14af43, whose engine has the
double-binary couple path, they passed again in 5 min 33 s of wall time with two
jobs, beside a layout. On commit 7b278b2, whose radix-4 recursions register
the start of a run, they passed in one job, with ``dprove`` taking 48 s, 71 s
and 144 s at LLR_W = 5, 6 and 8. On commit f14bb7a, which forms the seed and
start selects of hk_map_seed once for both radices, they passed again at the
three widths. Three planted one-line faults in
copies of the engine (an LLR rounding constant, the seed of a terminated
segment and the window offset step) each gave a counterexample.

Planted faults
--------------

``dv/mutants/mutants.tsv`` holds 43 one-line faults, 22 in control logic and
21 in datapath. Each row gives its ID, unit, file, line, kind, old text, new
text and the test that must catch it. ``scripts/mutants_draw.sh`` draws the
lines of one unit with shuf, from every file of the unit or from the files
that it is given, and takes each fault from a fixed list of operators. The
``<=`` of a non-blocking assignment is never turned into ``<``. The script
reads the first ``<=`` of a line as such an assignment when the text before
it, with its bracketed groups taken out, is a name after an optional case
label, ``if``, ``else``, ``begin`` or ``end``. An indexed left side
(``tail1_q[4*tail_index_q+:4] <=``) or a write behind an ``if`` on the same
line therefore gets its fault from another operator of the list, and a line
with no other operator is passed over. With ``-n`` the script prints its draw
and leaves the table alone. Rows are only added, and a row leaves the table
only when it no longer builds or its line is gone.

Rows 1 to 30 were drawn three to a unit. Rows 13 and 14 left when their lines
moved into hk_dma_slots, and rows 31 and 32 were drawn in their place. Row 14
is back in the table on the line of hk_dma_slots that now holds its code. Run
alone with ``scripts/mutants_run.sh 14`` on commit ff77409 (the RTL of
f14bb7a), it is killed by ``dma_random``, where ``a_rd_live_agree`` fails at
cycle 125 of the first seed. Rows 33
to 38 were drawn on files that the RADIX = 4 work added or widened: three on
the radix-4 engine (hk_map_acs4 and hk_map_llr_lane, with ``map_r4_llr6`` as
their test), two on the modular add of the pair setup of hk_qpp (``qpp_r4_m8``), and one on the CRC engine of the wide check lane
(hk_crc_engine, ``crc_out_chk32``). That add has since moved into
hk_qpp_mod_add, which both setups use, so rows 36 and 37 now name its lines and
change every modular add of the interleaver setup.

Rows 39 to 44 were drawn on commit a661ab9, over the double-binary lines of
the units that handled DB jobs then. The pool was every line that
``git blame -w`` gives to the commits that added the DB mode, less the lines
that already carry a row. The script ran once per unit on a copy of the tree
in which every other line was blank, so that the line numbers hold. Two tail
writes of hk_enc_rsc were left out of the pool, because the script of that
time read the ``<=`` after their indexed left side as a comparison and would
have turned it into a ``<`` that does not build. The rule above has since
replaced that one, and it reads the old text of every earlier row the same
way. A first draw, taken with ``git blame`` without ``-w`` and so over lines
that the DB commits had only indented, was discarded before it was committed
or run, and the rows come from the one draw after it. hk_map and hk_enc got
one control and one datapath row each, hk_qpp one datapath row (none of its DB
lines is control logic by the script's rule) and hk_desc_check one control
row. Each row names the cheapest unit bench that runs DB jobs of its unit.
This gives eight rows in hk_map, six in hk_qpp, five in hk_enc, four in
hk_regs_jobq, hk_crc_out and hk_dma, and three in every other unit. hk_iter took DB
jobs after that draw, so its DB lines (the third extrinsic halves, the SWAP
multiplexers and the wider injection choice) carry no row. The results of
``make mutants`` are given in the README.

Each DB row was run alone with ``scripts/mutants_run.sh``, after the run of its
test had filled the C++ cache, on commit a661ab9 and, for rows 39 and 43, again
once their proofs were in place. The CPU time is that of the whole row (copy,
build, run and proof).

.. list-table:: Double-binary mutants
   :header-rows: 1
   :widths: 8 30 12 36 10

   * - Row
     - Line
     - Test
     - Result
     - CPU time
   * - 39
     - hk_map_db_trellis, the taps of ν = 3
     - ``map_r4_llr6``
     - Survives, proved equivalent (Mutant equivalence)
     - 24.5 s
   * - 40
     - hk_map_llr_couple, X(u) = D(u) − D(00)
     - ``map_r4_llr6``
     - Killed by ``a_couple_extrinsic`` of hk_map_chk
     - 15.9 s
   * - 41
     - hk_enc_rsc, b of a tail couple of encoder 1
     - ``enc_kmax1024``
     - Killed, labels differ from the model
     - 23.5 s
   * - 42
     - hk_enc_payload, the odd flag of the interleaved couples
     - ``enc_kmax1024``
     - Killed, labels differ from the model
     - 23.3 s
   * - 43
     - hk_qpp, reset value of the DB mode flag
     - ``qpp_r4_m1_k1024``
     - Survives, proved equivalent (Mutant equivalence)
     - 15.7 s
   * - 44
     - hk_desc_check, the precedence of check 10
     - ``desc_check_m1_k1024``
     - Killed, validation codes differ from the reference
     - 8.4 s

``make mutants`` runs ``scripts/mutants_run.sh``, which applies each row to its
own copy of the tree and runs the row's test there with the build flags of
the test's own build, with its counters where that build has them, so that
ccache can serve the C++ files that the mutated line leaves alone, with a time
limit of 1,800 s. A failing test kills the mutant. A survivor
counts only when it is proved equivalent (below) or waived in
``dv/mutants/waivers.tsv``, which holds rows 3 and 10 with their reasons. A
survivor without either, a row that does not build, a time-out and a line that
no longer holds the old text fail the target. A survivor listed in
``dv/known_failures.tsv`` as ``mutant-<ID>`` is reported as a known survivor
instead.

Mutant equivalence
~~~~~~~~~~~~~~~~~~

A surviving mutant listed in ``dv/mutants/equivalent.tsv`` counts only when
its proof passes again in the mutant run. A combinational equivalence is
proved by eqy, which ``scripts/mutant_eqy.sh`` runs on the module named in the
table (mutant 24, hk_enc_walk). A mutant that differs only in states that
cannot be reached has a SymbiYosys harness, ``formal/mutants/mutant<ID>.sby``,
which ``scripts/mutant_sby.sh`` runs against a copy of the row's file with the
mutation applied and the module renamed. The original and the mutated design
run side by side on the same inputs from the same power-up state, take reset
together, and must give the same outputs in every cycle. The proved module is
connected once, in a wrapper (``formal/mutants/hk_mutant<ID>_side.sv``), and
the script writes a renamed twin of the wrapper around the mutated copy.
Mutant 26 changes a constant input instead, so its harness places the wrapper
of the job table and completion writer that the one-completion proofs use
(``formal/jobq/hk_jobq_core.sv``) twice. Mutant 39 differs only for parity
polynomials that check 7 rejects, so its harness compares the two label
tables, which are combinational, under that rule and needs no wrapper.

.. list-table::
   :header-rows: 1
   :widths: 8 30 40 10

   * - Mutant
     - Compared
     - Rule the proof rests on
     - Proof
   * - 20
     - hk_out_lane, original and mutated, on the inputs of hk_crc_out
     - In hk_crc_out the output lane hears a context response exactly while
       it waits for one (``a_response_when_waiting``, proved on hk_crc_out
       with hk_regs_jobq answering every request in the next cycle). The read
       address is compared while it is enabled, and the request fields and
       block length when they are pushed, because fields loaded in a reset
       cycle from the state before reset differ until the next context load.
     - PDR, and k-induction at depth 4
   * - 26
     - hk_job_table and hk_cpl_writer with the original and the mutated
       CRC_OK of a validation end
     - hk_desc_check never ends a job with status OK
       (``a_check_end_not_ok``, proved on hk_desc_check from any state).
     - PDR, and k-induction at depth 3
   * - 28
     - hk_iter_sched and hk_iter_hd, original and mutated, with the write
       busy term of hk_iter
     - None beyond the modules themselves.
     - PDR
   * - 39
     - hk_map_db_trellis, original and mutated, a combinational table
     - Check 7 holds FY and FW below 32 at ν = 3, the only memory whose taps
       the mutated line builds.
     - PDR
   * - 43
     - hk_qpp at RADIX = 4, original and mutated, on the same inputs
     - A restart comes only after a setup has ended (``a_restart_after_setup``
       in hk_qpp_chk), and the setup loads the flop in both designs. The
       harness proves as lemmas that both setups are idle and not done while
       the two flags differ, and that every other flop stays equal but the
       residues of hk_qpp_setup. A reset cycle that powers up in the reduce
       state with its step past K_W selects an undefined bit into them, so
       they are shown to differ only while that setup is idle.
     - k-induction at depth 2

The harnesses run at small sizes (NUM_MAP = 2 with segments of 16 for mutant
28, two slots and two rings for mutant 26, NUM_MAP = 2 with OFS_W = 3 and
WIN_MAX = 8 for mutant 43). The rule that hk_regs_jobq answers a context
request in the next cycle, and only then, is assumed in the proof for mutant
20 and asserted in simulation by ``a_ctx_response`` and
``a_ctx_no_stray_response`` in hk_regs_jobq_chk. The two rules proved on
hk_crc_out and hk_desc_check have no concurrent assertion in the checkers.
Check 7 at ν = 3, assumed for mutant 39, is tested by ``desc_check_m8`` and
``desc_check_m1_k1024`` (each DB rule of check 7 failing alone and passing at
its bound). For mutant 43, abc pdr proved the same comparison without the
lemmas in 409 s of CPU time, against 2 s for the k-induction.

Synthesis
---------

``make synth`` synthesizes the whole block at full size at the slow corner,
with a 2,083 ps clock. The figures below are of the default build
(NUM_MAP = 8, KMAX = 8,192, LLR_W = 6) on commit a3cb623, the release tree.
The ports-included figure leaves out ``rst_n``, which fans out unbuffered
until placement. Counted as a data input at the 30 % port budget, ``rst_n``
gives the worst path of the netlist at −62.9 ps.

.. list-table:: Full-size synthesis
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Measured
   * - Cells, flops, macros
     - 894,940, 123,721, 284
   * - Area
     - 197,251 µm²
   * - Worst setup slack, register to register
     - +208.5 ps (hk_regs_jobq, a ring's CQ_TAIL to the completion writer's
       info RAM output register)
   * - Worst setup slack, ports included
     - +188.2 ps (``paddr`` to ``prdata``)
   * - Worst hold slack at the fast corner, before clock tree and hold repair
     - −2.0 ps (completion data into a DMA write buffer macro)

The worst register-to-register slack of each other unit inside that netlist
is +291.9 ps for hk_ratematch, +311.9 for hk_crc_out, +364.2 for hk_demap,
+449.0 for hk_enc, +452.4 for hk_iter, +481.1 for hk_dma, +538.3 for
hk_softbuf, +675.6 for hk_map and +768.0 for hk_qpp. hk_regs_jobq, with the
worst register-to-register slack above, keeps the 10 % routing margin
(Radix-4 build) by 0.2 ps.

``make synth-unit UNIT=<module>`` synthesizes one unit alone, at the default
parameters unless the row names others. These runs came before some of the
release changes, so each row gives its tree. "c933399 or earlier" is commit
c933399 or an earlier tree with the same RTL of that unit (before the
per-write ECC injection arming, the VERSION register and the DMA idle term),
and "earlier" is an earlier tree on which the RTL of that unit was as
released. The full-size run above is the figure of the release tree. Three
units gave at the default parameters the same figures as their rows in Layout
at the layout build, and are left out of the table: hk_crc_out and hk_demap
(earlier trees) the same cells, flops, macros and register-to-register slack,
and hk_dma_wr (c933399 or earlier) the same cells, flops and macros, with
+1,192.2 ps register to register. The radix-4 runs are in Radix-4 build.

.. list-table:: Units alone
   :header-rows: 1
   :widths: 26 10 8 8 30 18

   * - Unit
     - Cells
     - Flops
     - Macros
     - Register-to-register slack
     - Tree
   * - hk_map
     - 42,278
     - 5,896
     - 9
     - +1,032.8 ps
     - 7914353
   * - hk_enc
     - 18,624
     - 3,059
     - 19
     - +749.3 ps
     - earlier
   * - hk_iter
     - 193,216
     - 21,979
     - 112
     - +931.6 ps
     - c933399 or earlier
   * - hk_iter, NUM_MAP = 16
     - 293,692
     - 35,466
     - 112
     - +826.3 ps (ports included +210.9 ps)
     - c933399 or earlier
   * - hk_qpp
     - 11,064
     - 884
     - 4
     - +1,035.3 ps
     - earlier
   * - hk_rx (hk_ratematch and hk_softbuf), KMAX = 1,024
     - 84,189
     - 13,508
     - 10
     - +475.3 ps (ports included +241.7 ps)
     - 9a9de6f
   * - hk_rx, KMAX = 8,192
     - 150,096
     - 24,420
     - 54
     - +307.0 ps (ports included +212.3 ps, ``rst_n`` left out)
     - a62411d
   * - hk_dma_rd
     - 16,062
     - 2,724
     - 0
     - +1,005.1 ps
     - c933399 or earlier
   * - hk_ratematch_cmb
     - 12,502
     - 1,599
     - 0
     - +638.2 ps (input to register +431.0 ps, all paths but ``rst_n``
       +296.5 ps)
     - 93ba1f3
   * - hk_regs_jobq
     - 130,614
     - 15,553
     - 12
     - +511.6 ps (all paths, ``rst_n`` included, +89.6 ps)
     - c933399 or earlier

The hard-decision buffers of hk_iter hold the check lane's read: CHK_W/8
byte multiplexers over every buffer flop. ``make synth-unit UNIT=hk_iter_hd
NUM_MAP=16 KMAX=8192 LLR_W=8`` synthesizes them alone at the sizes hk_iter
gives them (commit ff6590f). At RADIX = 4 (CHK_W = 32) that is 262,010 cells
and 25,353 flops, register to register +924.7 ps, and +299.6 ps on the worst
path, from the ``chk_buf`` port to ``chk_rd_data`` after the 30 % input
budget. At RADIX = 2 (CHK_W = 16) it is 250,396 cells, +880.0 ps and
+269.5 ps. The read takes 5,981 µm² of logic at CHK_W = 32 and 4,553 µm² at
CHK_W = 16. The whole hk_iter, synthesized alone at NUM_MAP = 16,
KMAX = 8,192 and RADIX = 4, gave 2,114,989 cells and 401,251 flops, 363,394
of them the bank RAMs that fall to flops in the wrapper at that size. The
LLR_W and the tree of that run were not recorded. Its timing run passed 8 GB
and was stopped, so it has no timing figure.

Radix-4 build
~~~~~~~~~~~~~

At RADIX = 4 the recursions of hk_map must close one cycle at 480 MHz with
10 % of the period (208.3 ps) left register to register at the slow corner,
as a margin for routing.

The full-size ``make synth RADIX=4 SYNTH_HIERARCHICAL=1`` on commit 75716d0,
with the per-slot abort flags, the registered corrected-word events of
hk_job_table and the later post read of hk_softbuf_ctrl, meets setup at WC on
every path but ``rst_n``. It took 1 h 40 min 59 s on four flow threads beside
two unit layouts, the placed block and a gate-level run, 1 h 19 min 54 s of it
synthesis with a peak of 5.8 GB, and the timing run peaked at 10.7 GB.

.. list-table:: Full-size synthesis at RADIX = 4, commit 75716d0
   :header-rows: 1

   * - Figure
     - Value
   * - Cells, flops, macros
     - 1,760,969, 183,540, 349
   * - Area
     - 313,266 µm²
   * - Setup WC, register to register
     - +331.4 ps
   * - Setup WC, input to register
     - +376.7 ps
   * - Setup WC, register to output
     - +201.0 ps
   * - Setup WC, input to output
     - no timed path
   * - Setup BC, all paths, ``rst_n`` included
     - −53.6 ps
   * - Hold WC and BC, all paths, ideal clock
     - −14.1 ps and −6.3 ps

The worst register paths start at the phase flags of hk_job_table and end in
the job links of the read slots of hk_dma (+331.4 ps), the read register of
hk_crc_out (+520.6 ps) and the front handle of hk_enc (+619.0 ps). Inside the
other units the worst are +358.6 ps (hk_ratematch), +367.3 ps (hk_softbuf,
from its unit reset register), +663.3 ps (hk_iter), +710.0 ps (hk_map),
+785.6 ps (hk_demap) and +1,037.6 ps (hk_qpp). The hold figures come before
placement, with an ideal clock and without hold repair.

The run on commit f14bb7a,
with the APB decode registered in the setup phase, took 1 h 12 min 26 s of
synthesis on two flow threads beside layouts, with a peak of 5.8 GB, and
23 min 11 s of timing, with a peak of 10.2 GB.

.. list-table:: Full-size synthesis at RADIX = 4, commit f14bb7a
   :header-rows: 1

   * - Figure
     - Value
   * - Cells, flops, macros
     - 1,763,431, 183,385, 349
   * - Area
     - 313,508 µm²
   * - Setup WC, register to register
     - −128.3 ps
   * - Setup WC, input to register
     - +319.4 ps
   * - Setup WC, register to output
     - +201.0 ps
   * - Setup WC, input to output
     - no timed path
   * - Setup BC, all paths
     - −53.6 ps
   * - Hold WC and BC, all paths, ideal clock
     - −14.1 ps and −6.3 ps

The register-to-register miss starts at ``aborting_q`` of hk_job_table, the
abort flags of the rings that the per-slot flags of commit 75716d0 replace,
and runs through the kill vector into the units and
back through their event ports into the ECC counts of the job table
(``ecc_q``). The worst paths of hk_dma (−99.6 ps, into the job links of its
read slots) start at the same flags. Every port path meets its half-period
budget, and the APB read path of the run below is gone. The hold figures come
before placement, with an ideal clock and without hold repair.

The earlier run with the hierarchy kept
(``make synth RADIX=4 SYNTH_HIERARCHICAL=1``) on tree 4ed77c3, with the
double-binary third halves of hk_iter, the couple path of hk_map and the port
budgets of half a period. It took 1 h 45 min 45 s with two flow threads beside
layouts and simulation builds, with a peak of 10.7 GB in the timing run.

.. list-table:: Full-size synthesis at RADIX = 4, tree 4ed77c3
   :header-rows: 1

   * - Figure
     - Value
   * - Cells, flops, macros
     - 1,759,402, 182,679, 349
   * - Area
     - 313,237 µm²
   * - Setup WC, register to register
     - +16.2 ps
   * - Setup WC, input to register
     - +87.5 ps
   * - Setup WC, register to output
     - +172.3 ps
   * - Setup WC, input to output
     - −716.5 ps
   * - Setup BC, all paths
     - −339.2 ps
   * - Hold WC and BC, all paths, ideal clock
     - −14.1 ps and −6.3 ps

The register-to-register figure is met. Its worst path runs inside
hk_ratematch_cmb, from the busy handle of the combiner through the kill lookup
of the walk's start into ``nxt_len_q``, which commit 93ba1f3 takes off the
start. Every port-to-port path that misses runs from ``paddr`` through the
combinational APB read multiplexer to ``prdata``, which gets no time with
half the period on each side. The APB decode has been registered in the setup
phase since (Placed block), as in the runs above. The hold figures come before
placement, with an ideal clock and without hold repair.

The earlier run on tree 8e60713, whose RTL is that of commit 92635e6, before
hk_iter took double-binary jobs, was made under the former port budget of
30 % of the period with six flow threads. It ran alone but for two simulation
builds, in 1 h 25 min 30 s, of which the synthesis took 1 h 8 min with a peak
of 5.7 GB and the timing run the rest, with a peak of 10.9 GB.

.. list-table:: Full-size synthesis at RADIX = 4, tree 8e60713
   :header-rows: 1

   * - Cells
     - Flops
     - Macros
     - Area
     - Setup WC, all paths but ``rst_n``
     - Setup WC, register to register
     - Setup BC
     - Hold WC
   * - 1,745,441
     - 180,906
     - 317
     - 305,494 µm²
     - +22.2 ps
     - +22.2 ps
     - +180.8 ps
     - +47.7 ps

On that tree too the worst setup path at WC ran from the busy handle of the
combiner to ``nxt_len_q``, and that module passed its layout with +41.0 ps
under the former budget. Hold at BC is −2.0 ps before layout,
on flop-to-macro write data paths of the context RAM of hk_regs_jobq with an
ideal clock, where the macro's 50 ps hold time is met by the hold repair of
the layout. Earlier attempts were stopped for memory: two flat runs (commits
03235ad and e4cbe7a), one beside two layouts at 6.7 GB and one in ABC
technology mapping after 2 h 5 min when the builds of a CI run started beside
it, and a run with the hierarchy kept beside two layouts, stopped by the
kernel at 5.4 GB after 35 min.

Each unit that RADIX changes at full size is synthesized alone with
``make synth-unit UNIT=<unit> RADIX=4`` (work folder suffix ``_r4``) at the
default NUM_MAP = 8, KMAX = 8,192 and LLR_W = 6. hk_crc_out is among them
because its check lane is 16 bits wide there, against 8 at RADIX = 2. On tree
216840a every one has positive setup slack over all paths at WC. These
figures count ``rst_n`` as a data input, because ``syn/sta.tcl`` took the
worst slack over every path on that tree. The synthesis report has left
``rst_n`` out of that figure since commit 04a394c, which can only raise it.

.. list-table:: Radix-4 units alone at full size, tree 216840a
   :header-rows: 1
   :widths: 30 20 30

   * - Unit
     - Cells
     - Setup, WC, all paths
   * - hk_iter
     - 210,034
     - +188.5 ps
   * - hk_map
     - 86,060
     - +471.1 ps
   * - hk_crc_out
     - 26,009
     - +191.7 ps
   * - hk_qpp
     - 19,423
     - +491.8 ps

hk_iter has 23,532 flops, 128 macros and +812.2 ps register to register, and
its run took 10 min with a peak of 1.6 GB. With the third extrinsic halves, the SWAP
multiplexers and the wider ECC injection choice of double-binary decoding,
hk_iter alone at full size on tree 5aad301 has 220,067 cells, 24,176 flops and
160 macros, +198.8 ps of setup slack at WC over all paths but ``rst_n`` and
+773.8 ps register to register, with +1.1 ps of hold slack at BC before
placement (ideal clock). That run took 10 min 34 s with a peak of 1.7 GB. hk_map has +864.4 ps register to
register, the same figures as on commit 03235ad below.

The engine alone at LLR_W = 6 and 8 gave the figures below on commit 03235ad,
after its modules were regrouped, at the default L_MAX = 1,024, before it took
the double-binary couple path. With that path the engine has been synthesized
again at LLR_W = 6 only (Double-binary logic). The figures come from the synthesis stage
(``sta_synth.txt``), with the all-paths figure taken without ``rst_n``.

.. list-table:: hk_map at RADIX = 4, commit 03235ad
   :header-rows: 1
   :widths: 10 10 12 10 10 18 18

   * - LLR_W
     - MET_W
     - Cells
     - Flops
     - Macros
     - Setup, WC, register to register (ps)
     - Setup, WC, all paths (ps)
   * - 6
     - 11
     - 86,060
     - 9,641
     - 11
     - +864.4
     - +471.1
   * - 8
     - 13
     - 110,774
     - 11,577
     - 14
     - +827.9
     - +438.5

At LLR_W = 6 the worst register-to-register path is the scaling product of
an LLR lane, and the ACS paths keep more (+986.7 ps into the backward ACS in
``make synth-unit UNIT=hk_map_recursion RADIX=4`` at the layout build). At
LLR_W = 8 the worst path runs from the forward unit's step token through the
radix-4 ACS into a metric register. On commit 9a9de6f the engine at
RADIX = 2 and LLR_W = 6 gave 41,380 cells, 5,896 flops, 9 macros and
+1,063.9 ps register to register, so the radix-4 engine is about twice the
radix-2 one in cells.

Double-binary logic
~~~~~~~~~~~~~~~~~~~

The double-binary path of hk_map (the couple label table, the couple LLR unit
and the tail couples) is built at RADIX = 4 only, while hk_enc encodes DB jobs
at every build. At RADIX = 4 the ACS with DB labels must close one cycle at
480 MHz with the 208.3 ps margin above, and hk_map must stay within about 15 %
of its 86,060 cells without DB (commit 03235ad). Both units were synthesized
alone on tree 92635e6 at the default NUM_MAP = 8, KMAX = 8,192 and LLR_W = 6,
hk_map at the default L_MAX = 1,024 of its flat wrapper. Each run held one
build slot of an eight-core machine that other builds were using. The run
time is the wall time of the whole ``make``, and the peak memory is the largest
resident size of any of its processes, both from ``/usr/bin/time``. The figures come from ``sta_synth.txt``, with the all-paths figure
taken without ``rst_n``.

.. list-table:: Double-binary units alone, tree 92635e6
   :header-rows: 1
   :widths: 30 10 8 8 10 12 12 10 10

   * - Command
     - Cells
     - Flops
     - Macros
     - Area (µm²)
     - Setup, WC, register to register (ps)
     - Setup, WC, all paths (ps)
     - Run time
     - Peak memory
   * - ``make synth-unit UNIT=hk_map RADIX=4 SYN_CORES=2``
     - 88,413
     - 9,723
     - 11
     - 12,893
     - +901.3
     - +450.5
     - 4 min 0 s
     - 807 MB
   * - ``make synth-unit UNIT=hk_map RADIX=4 SYN_CORES=1``, double-binary
       inputs free, tree 644ccd9
     - 111,108
     - 11,512
     - 11
     - 15,477
     - +885.5
     - −102.9
     - 11 min 39 s
     - 952 MB
   * - ``make synth-unit UNIT=hk_map RADIX=4 SYN_CORES=1``, double-binary
       inputs free, commit 7b278b2
     - 111,766
     - 11,516
     - 11
     - 15,563
     - +875.3
     - +263.6
     - 6 min 37 s
     - 957 MB
   * - ``make synth-unit UNIT=hk_map RADIX=4 SYN_CORES=1``, double-binary
       inputs free, commit f14bb7a
     - 113,812
     - 11,516
     - 11
     - 15,857
     - +906.4
     - +257.8
     - 5 min 16 s
     - 970 MB
   * - ``make synth-unit UNIT=hk_enc SYN_CORES=2``
     - 19,465
     - 3,116
     - 19
     - 7,756
     - +869.4
     - +374.3
     - 47 s
     - 415 MB

The run on tree 92635e6 took the flat wrapper of the engine tests, which tied
the double-binary inputs (``cfg_db``, ``cfg_fb2``, ``cfg_fy``, ``cfg_fw`` and
``step_la_third``) to zero, so synthesis removed the couple path and its
figures are those of the engine without it. The wrapper now leaves those inputs
free, and the equivalence proof of the radix-2 engine turns them back into
undriven wires on its own side (``formal/eqv_map/eqv_map.sh``). On tree 644ccd9
the worst register-to-register path ends in a metric register of the backward
ACS (``u_bwd.g_radix.u_acs.metric_q``) and starts at the register of the code memory,
``u_ctrl.nu_q``, so the ACS keeps +885.5 ps, more than the 208.3 ps required,
and every other register-to-register path of the engine keeps at least as
much. That target is met. The engine has 111,108 cells, 29.1 % more than its
86,060 cells without DB, so the target of about 15 % is missed. Its all-paths
figure is that of the half-period port budget. The output ``out_le_third`` left
the couple LLR unit through a multiplexer selected by ``u_ctrl.db_q``, which
fans out across the engine, and missed that budget by 102.9 ps.

From commit 7b278b2 the outputs of hk_map_llr are selected by a copy of the
couple mode held in the LLR unit, one cycle behind ``u_ctrl.db_q``. No output
comes in the cycle after ``hi_start`` (``a_out_start_gap`` of hk_map_chk), so
the copy always matches when an output is valid. On that commit the engine keeps
+263.6 ps over all paths but ``rst_n``, on the ``en`` port into the read
register of the seed store, and +664.4 ps from a register to an output. The
worst register-to-register path runs from ``u_ctrl.nu_q`` into a branch sum
register of an LLR lane and keeps +875.3 ps, and the worst path into an ACS
metric register starts at the load flag of the forward recursion
(``u_fwd.acs_load``) and keeps +877.2 ps. The engine has 111,766 cells,
29.9 % more than without DB, so the cell target is still missed. On commit
f14bb7a, where hk_map_seed forms its seed and start selects once for both
radices and the radix-4 logic is otherwise that of 7b278b2, the engine has
113,812 cells (+32.2 %), +906.4 ps register to register (from the load flag of
the backward recursion into an ACS metric register) and +257.8 ps on all paths
but ``rst_n``, from an input port to a register.

The backward recursion at the layout build (``make synth-unit
UNIT=hk_map_recursion RADIX=4 NUM_MAP=2 KMAX=2048 LLR_W=6 SYN_CORES=1``)
missed its input budget by 35.0 ps on tree 41ba59a, from the ``load`` port
through the start-vector select and the ACS into a metric register. The
``nu`` port came next at −33.4 ps and the start vector at +15.1 ps, both
through the ACS as well (worst path from each port on the synthesized
netlist). From commit 7b278b2 the radix-4 recursion registers the load flag,
the allowed candidates and the start vector one tick ahead of the first step,
and keeps a copy of ``nu`` one cycle late, which is safe because ``nu`` holds
through the half-iteration. At RADIX = 4 hk_map_seed therefore gives the seed
and forward start vectors unregistered. At RADIX = 2 they stay registered in
hk_map_seed and the recursion takes its start directly, so the radix-2 engine
is the one that ``make eqv-map-r2`` proves. The LLR unit was synthesized at the
same build (``make synth-unit UNIT=hk_map_llr RADIX=4 NUM_MAP=2 KMAX=2048
LLR_W=6 SYN_CORES=1``). The results are below.

.. list-table:: Radix-4 layout modules of hk_map, layout build
   :header-rows: 1
   :widths: 16 10 10 8 14 14 14 14

   * - Module
     - Tree
     - Cells
     - Flops
     - Input to register, WC (ps)
     - Register to output, WC (ps)
     - Register to register, WC (ps)
     - Hold, BC (ps)
   * - hk_map_recursion
     - 41ba59a
     - 22,435
     - 1,012
     - −35.0
     - +724.9
     - +960.6
     - +33.5
   * - hk_map_recursion
     - 7b278b2
     - 23,606
     - 1,212
     - +240.8
     - +421.6
     - +936.7
     - −6.3
   * - hk_map_llr
     - 7b278b2
     - 49,924
     - 4,338
     - +11.6
     - +764.1
     - +1,011.8
     - −2.1

On commit 7b278b2 the worst input path of the recursion runs from ``parity``
through the branch metric unit, and that of the LLR unit from ``nu`` into a
branch sum register of lane 0. Both hold figures are those of a port straight
into its copy with an ideal clock (``nu`` in the recursion, ``db`` in the LLR
unit), which the hold repair of the layout buffers. The runs took 1 min 51 s
and 3 min 0 s, with peaks of 441 MB and 635 MB.

The couple step of hk_enc_rsc forms both register inputs, the next state and
both parities in one cycle. In the hk_enc netlist above the worst path into a
register of hk_enc_rsc runs from the natural-order filler count of
hk_enc_payload to the output bits (``u_rsc.out_bits``) and keeps +1,165.9 ps,
and the worst path from one of its registers keeps +1,277.0 ps. Both come from
``report_checks`` in OpenROAD on the synthesized netlist (``1_2_yosys.v``) at
WC, from every register to the data pins of the hk_enc_rsc registers and from
their clock pins to every register and output. The path through hk_enc_rsc
therefore meets 480 MHz. The worst register-to-register path of hk_enc lies in
hk_enc_walk. hk_enc had 18,624 cells on an earlier tree without the DB
encoders.

Layout
------

``make pnr`` lays out the layout build (NUM_MAP = 2, KMAX = 2,048,
LLR_W = 6) with the stock OpenROAD flow on ASAP7, from the one
``syn/config.mk`` and ``syn/constraint.sdc``. The whole hk_tdec at this build
is far past 40,000 cells (532,215 in the netlist of ``make gate`` on the RTL
of commit 92635e6), so it is laid out unit by unit, each unit through its
flat lint wrapper as in ``make synth-unit``. The logic of hk_rx and
hk_regs_jobq outside their laid-out sub-modules, and the wiring between units,
is not laid out.

Modules
~~~~~~~

A unit past about 60,000 cells is not laid out whole, because the memory of
a layout grows with its cells (Results) and the machine has 24 GB. Three units
are laid out as their largest sub-modules:

- hk_rx as hk_ratematch_cmb, hk_ratematch_load, hk_softbuf_ctrl and
  hk_softbuf_data
- hk_regs_jobq as hk_job_table, hk_cpl_writer, hk_desc_check, hk_job_issue,
  hk_job_sweep, hk_tag_cam and one hk_ring_ctrl
- hk_map at RADIX = 4 (about 86,000 cells) as its backward recursion
  (hk_map_recursion, 18,358 cells) and its LLR unit (hk_map_llr, 37,895 cells)

A sub-module taken as top gets the sizes that hk_tdec and its parent derive
from NUM_MAP, KMAX and LLR_W (``SYN_UNIT_PARAMS_<module>`` in
``syn/flow.mk``). hk_job_end, the queue of job ends of hk_regs_jobq, is
synthesized alone (``SYN_JOBQ_PARTS``) but is not laid out.

``PNR_MODULES`` in ``syn/flow.mk`` lists the 19 modules of the radix-2 build,
smallest first. With ``RADIX=4``, ``make pnr`` lays out ``PNR_MODULES_R4``
instead: hk_qpp, hk_map_recursion, hk_map_llr and hk_iter, the modules that
RADIX changes at the layout build. The check lane of hk_crc_out stays at
8 bits there, so it is the radix-2 module.

The unit sizes below come from
``make synth-unit UNIT=<unit> NUM_MAP=2 KMAX=2048 LLR_W=6`` on the tree in the
last column. Most units have changed since, so the table is a guide to size.
hk_map_lint takes neither NUM_MAP nor KMAX, so hk_map at one LLR_W and RADIX
is the same design at every build.

.. list-table:: Unit sizes at the layout build
   :header-rows: 1
   :widths: 18 12 10 10 12

   * - Unit
     - Cells
     - Flops
     - Macros
     - Tree
   * - hk_qpp
     - 4,511
     - 377
     - 2
     - 1c81a6d
   * - hk_dma_rd
     - 15,920
     - 2,724
     - 0
     - a3cb623
   * - hk_dma_wr
     - 19,940
     - 3,259
     - 12
     - 1c81a6d
   * - hk_crc_out
     - 24,681
     - 3,478
     - 0
     - 1c81a6d
   * - hk_enc
     - 27,977
     - 5,052
     - 5
     - 1c81a6d
   * - hk_map
     - 43,558
     - 5,896
     - 9
     - 1c81a6d
   * - hk_demap
     - 50,499
     - 4,439
     - 0
     - 1c81a6d
   * - hk_iter
     - 53,148
     - 5,925
     - 28
     - 9105f11
   * - hk_rx
     - 91,271
     - 14,616
     - 28
     - 1c81a6d
   * - hk_regs_jobq
     - 117,560
     - not recorded
     - not recorded
     - 9a9de6f

Flow and constraints
~~~~~~~~~~~~~~~~~~~~

Each module runs in its own work folder
(``build/syn/{results,reports,logs}/asap7/<module>/map2_k2048_llr6``, with
the suffix ``_r4`` at RADIX = 4). ``make pnr`` runs the modules one after
another, ``make pnr-<module>`` runs one of them, and ``make pnr-report``
prints the figures of the finished layouts without running the flow.
``SYN_CORES`` sets the number of flow threads (2 by default).

Every module runs through the finish stage of the flow. The SDC gives every
port of a module the same clock and port delays as the top. The maximum input
and output delays are each half of the 2,083 ps period, so a path from a flop
of one unit to a flop of the next is never given more than one period by the
two layouts together. The minimum input and output delays are zero, so no input
assumes a hold margin that an output does not give.

A port that leaves the sending unit straight from a flop is given a split of
0.2 and 0.8 of the period instead, and the pair still adds up to one period.
The read addresses of the two hard-decision lanes (``chk_rd_addr`` and
``out_rd_addr``) are such ports: they are ``addr_q`` of the lanes of
hk_crc_out, and in hk_iter they run through the bank compare, the offset
subtract and the byte select of hk_iter_hd into its read register. The layout
of hk_crc_out holds those outputs to 0.2 of the period (output delay 0.8), and
the layout of hk_iter takes them at 0.2 (input delay 0.2). Under half a period
each, hk_iter at RADIX = 4 missed setup at WC by 93.2 ps from ``out_rd_addr``
and by 44.7 ps from ``chk_rd_addr`` (tree f14bb7a).

No budget of this kind can share out a path that runs from an input port
straight to an output port of a unit, because that path is the middle of a
path between two other units, and with the two halves above it would have no
time at all. Every unit has such paths (a kill that releases a job in the same
cycle, a ready that follows the unit downstream, an APB read multiplexer), 182
to 905 ps long after synthesis at WC. ``syn/constraint.sdc`` therefore leaves
them out of the layout of a unit, and ``make pnr-block`` times them whole in
the placed block (Placed block). The top keeps its own port-to-port paths.

The layouts before this budget (their trees are in Results) gave 30 % of the
period to each side of a port, so two layouts could together accept a path of
1.4 periods, and a path through a third unit was timed against 40 % of the
period in that unit. ``syn/sta.tcl`` now also gives the worst setup slack of
each kind of port path (input to register, register to output, input to
output) in the header of its report.

A module laid out alone would see its inputs from the ideal clock while its
flops see the insertion delay of the clock tree, so every flop fed from a port
would need that delay again in hold buffers. In the whole block those inputs
come from flops on the same tree. ``syn/constraint.sdc`` therefore counts the
input delays from the clock's arrival at one of the module's own flops
(``-reference_pin``), which is zero before the clock tree exists. OpenSTA
keeps one reference per port and clock, so the setup budget takes the same
reference, which is never looser than the ideal clock. hk_dma_wr, with 2,108
flops fed from its ports, stopped at the hold buffer limit of the flow without
it (4,721 hold buffers on commit 2400bca) and needed 1,577 with it. Layouts on
trees before commit 0edf707 ran with input delays from the ideal clock.

The output delays take the same reference pin. The flops that capture a module's outputs sit on the same
balanced clock tree as the module's own, so an output budget counted from the
ideal clock is short by the insertion delay on every path to an output, and a
path from an input port straight to an output port lost the whole insertion
delay from its budget. Layouts on trees up to commit 6c6e865 ran with output
delays from the ideal clock. That budget is tighter for setup at every
output. For hold it is looser by the insertion delay, so the hold figures of
those layouts at output ports were not timed under the present constraints.

Hold repair works on placement and global-route parasitics, and routed paths
from a flop to a macro came out up to 10 ps short at BC, where the macros'
50 ps hold time does not scale with the cells (−10.0 ps into the read address
pins of a fakeregfile_128x64 in the first layout of hk_enc, commit 65976cc).
``syn/config.mk`` therefore sets ``HOLD_SLACK_MARGIN`` to 25 ps.

Two RTL changes came from layout. hk_softbuf_ctrl reads the spill location of
a refill order a cycle ahead into registers, because its first layout
(commit 665f7e2) left −96.0 ps setup at the ``fill_addr`` output port, where
the location was read through a 64-way multiplexer after the order decision.
hk_dma_wr_intake registers each taken beat and writes it into its macro one
cycle later, to keep the macro's write pins off the input ports. A burst is
read no sooner than three cycles after its last beat is taken, so the extra
cycle is never seen, and ``a_read_after_write`` in hk_dma_intake_chk asserts
that no beat is read in the cycle in which its delayed write lands.

``syn/sta.tcl`` loads ``6_final.odb`` with the extracted SPEF and writes
``sta_final.txt``, and ``scripts/pnr_report.py`` prints one line per module
and corner from it. The report fails on any of the conditions below, on a
missing report or figure, on a header line of ``sta_final.txt`` that it
cannot parse, and on a report older than the layout it describes.

.. list-table::
   :header-rows: 1
   :widths: 22 40 22

   * - Figure
     - Source
     - Fails when
   * - Cells
     - Instances of ``6_final.odb`` without fillers, decaps and taps
     - never on its own
   * - Routed and unrouted nets
     - Signal nets with two or more pins, with or without wires
     - any net is unrouted
   * - Router DRC violations
     - ``detailedroute__route__drc_errors`` of the detailed-route metrics
     - any violation
   * - Setup and hold slack
     - OpenSTA on the routed design with SPEF, at WC and at BC, all paths
       including ports
     - either slack is negative at either corner

Results
~~~~~~~

Under the present constraints the modules in the first table below have been
laid out. Each routed every net with no router DRC violation, and the last
layout of each passes ``make pnr-report``.
hk_ratematch_cmb missed setup at WC by 368.4 ps
in its first layout (tree 644ccd9), on paths from ``rst_n`` through the reset
term of the walk's start into ``nxt_len_q``. With that term taken out (the walk
registers that the start loads are reset at the same edge), its second layout
(tree cf44c20) missed by 133.3 ps on the input path from ``job_perm``, the
permutation register of hk_ratematch that the combiner's own slot selects,
into the walk's ``cur_avail_q``. The combiner now keeps its own copy of the
permutation, loaded with the context answer, and starts its walk without the
kill term, and its third layout (tree 41ba59a) passes.
The first layout of hk_cpl_writer (tree 72475c8) missed by 181.7 ps on the
input path from ``completable``, through the ring pick and the head of the
picked ring, into the read register of the record-field memory. The ring pick
now reads only registers, and the second layout (tree 9879ddf) passes. hk_dma_wr stopped in
the power grid step (PDN-0179, a 0.5 um channel beside a macro that the grid
could not fill with M2 rails) on two runs with the 2 um macro halo, and passes
with the 4 um halo that ``syn/config.mk`` now gives it. The layouts ran with
``make pnr-<module> SYN_CORES=2`` (three threads for hk_ratematch_load and
hk_cpl_writer, four for hk_enc on tree 2c236bb, hk_crc_out, hk_qpp at RADIX = 4
and the third layout of hk_ratematch_cmb, six for hk_enc on tree 41ba59a, eight
for hk_job_table on tree 9879ddf, four for the other modules of that tree, for
hk_ring_ctrl and for hk_map_recursion at RADIX = 4), two to
four at a time beside the placed block, the full-size synthesis and simulation
builds, so the run times are a guide only. The layouts on trees f14bb7a to
48e30c2 ran in two parts: the flow up to global routing on two flow threads,
up to five modules at a time, and then detailed routing and the finish stage
with ``make pnr-<module> SYN_CORES=8`` (four threads for hk_crc_out), one
module at a time or two beside each other, and the run time column gives both
parts. The peak memory is the largest resident size of any process of the run.

The first layout of hk_softbuf_data under this budget (tree f14bb7a) missed
setup at WC by 151.2 ps at the ``sp_code`` output, from the read address
register of a bank through the written-flag select and the slot select, and
by 30.3 ps from ``cmb_addr`` through the hazard compare and ``cmb_fire`` into
the address pins of the macros. The spill read data now leave a register,
hk_softbuf_spill takes them two cycles after the read, and the bank address
no longer waits for ``cmb_fire``. The second layout (tree 48e30c2) passes. The
first layout of hk_iter at RADIX = 4 (tree f14bb7a) missed by 93.2 ps from
``out_rd_addr``, before the read addresses got their budget split (Flow and
constraints). On the same tree hk_iter at RADIX = 2 stopped in global routing
with an overflow of 6 on M5 and M7 between the parity-bank macros
(GRT-0116), and ``syn/config.mk`` now gives hk_iter the 4 µm macro halo at
both radices. The first layout of hk_map_llr at RADIX = 4 under this budget
(tree f14bb7a) missed setup at WC by 64.7 ps, from the ``nu`` input through
the branch-metric select of an LLR lane into ``branch_sum_q``. ``nu`` is
``nu_q`` of hk_map_ctrl and holds through the half-iteration, so from commit
b5b220b the radix-4 LLR unit keeps a copy of it one cycle late, as the
radix-4 recursion does. The second layout (tree c2d380a, one run on six flow
threads beside a gate-level run) passes with +9.2 ps setup at WC, from an
input port into a register, and +455.2 ps register to register.
hk_job_table and hk_softbuf_ctrl were laid out again on commit 75716d0, with
the per-slot abort flags, the registered corrected-word events and the later
post read, in two parts as above but with four flow threads for the routing,
beside the full-size synthesis, the placed block and a gate-level run. Both
pass (table below).

.. list-table:: Layouts under the half-period port budget
   :header-rows: 1
   :widths: 20 10 10 10 12 10 10

   * - Module
     - Cells
     - Setup WC (ps)
     - Register to register, WC (ps)
     - Tree
     - Run time
     - Peak memory
   * - hk_ring_ctrl
     - 1,816
     - +207.0
     - +1,266.7
     - 644ccd9
     - 12 min 5 s
     - 1.6 GB
   * - hk_qpp
     - 4,596
     - +146.6
     - +850.4
     - 644ccd9
     - 13 min 44 s
     - 2.3 GB
   * - hk_tag_cam
     - 6,561
     - +222.2
     - +1,299.7
     - 644ccd9
     - 25 min 30 s
     - 6.7 GB
   * - hk_job_sweep
     - 9,333
     - +40.4
     - +505.6
     - 644ccd9
     - 22 min 16 s
     - 3.6 GB
   * - hk_desc_check
     - 9,644
     - +336.9
     - +871.7
     - 644ccd9
     - 29 min 53 s
     - 4.5 GB
   * - hk_job_issue
     - 14,978
     - +86.1
     - +777.1
     - c5757ea
     - 38 min 35 s
     - 5.1 GB
   * - hk_dma_rd
     - 18,940
     - +36.4
     - +846.7
     - 1c24df4
     - 50 min 53 s
     - 6.5 GB
   * - hk_ratematch_cmb
     - 12,028
     - −368.4
     - +204.7
     - 644ccd9
     - 29 min 52 s
     - 4.3 GB
   * - hk_ratematch_cmb
     - 11,272
     - −133.3
     - +58.5
     - cf44c20
     - 44 min 29 s
     - 4.1 GB
   * - hk_ratematch_cmb
     - 12,127
     - +36.2
     - +109.6
     - 41ba59a
     - 21 min 0 s
     - 5.0 GB
   * - hk_ratematch_load
     - 17,726
     - +187.0
     - +797.5
     - 72475c8
     - 63 min 3 s
     - 6.5 GB
   * - hk_dma_wr
     - 23,842
     - +62.4
     - +815.4
     - 72475c8
     - 66 min 5 s
     - 8.1 GB
   * - hk_cpl_writer
     - 22,800
     - −181.7
     - +611.4
     - 72475c8
     - 82 min 56 s
     - 8.0 GB
   * - hk_enc
     - 28,998
     - +39.2
     - +442.8
     - 2c236bb
     - 36 min 49 s
     - 10.6 GB
   * - hk_enc
     - 29,656
     - +23.6
     - +412.6
     - 41ba59a
     - 32 min 32 s
     - 11.2 GB
   * - hk_crc_out
     - 23,016
     - +80.5
     - +591.3
     - 4ed77c3
     - 36 min 25 s
     - 8.3 GB
   * - hk_qpp, RADIX = 4
     - 6,261
     - +72.7
     - +777.4
     - 4ed77c3
     - 12 min 44 s
     - 3.3 GB
   * - hk_job_sweep
     - 8,577
     - +17.0
     - +605.8
     - 9879ddf
     - 15 min 49 s
     - 4.1 GB
   * - hk_job_issue
     - 15,085
     - +76.9
     - +675.4
     - 9879ddf
     - 23 min 55 s
     - 5.8 GB
   * - hk_cpl_writer
     - 24,147
     - +144.7
     - +418.8
     - 9879ddf
     - 43 min 15 s
     - 8.8 GB
   * - hk_job_table
     - 30,368
     - +57.6
     - +796.7
     - 9879ddf
     - 42 min 39 s
     - 12.5 GB
   * - hk_ring_ctrl
     - 1,810
     - +395.4
     - +1,351.2
     - 0c793ae
     - 5 min 12 s
     - 2.0 GB
   * - hk_map_recursion, RADIX = 4
     - 23,559
     - +37.8
     - +295.1
     - 0c793ae
     - 31 min 12 s
     - 7.9 GB
   * - hk_enc
     - 29,418
     - +71.6
     - +475.2
     - f14bb7a
     - 14 min 30 s + 35 min 0 s
     - 11.0 GB
   * - hk_softbuf_data
     - 28,392
     - −151.2
     - +820.4
     - f14bb7a
     - 18 min 45 s + 34 min 19 s
     - 16.2 GB
   * - hk_iter, RADIX = 4
     - 57,865
     - −93.2
     - +576.2
     - f14bb7a
     - 34 min 19 s + 36 min 0 s
     - 21.6 GB
   * - hk_map
     - 41,776
     - +199.8
     - +673.8
     - f14bb7a
     - 24 min 47 s + 34 min 53 s
     - 14.5 GB
   * - hk_softbuf_data
     - 28,304
     - +41.1
     - +604.4
     - 48e30c2
     - 20 min 55 s + 31 min 16 s
     - 16.0 GB
   * - hk_crc_out
     - 23,122
     - +65.8
     - +536.6
     - 8705b3a
     - 11 min 30 s + 19 min 25 s
     - 7.6 GB
   * - hk_softbuf_ctrl
     - 34,147
     - +34.6
     - +586.7
     - f14bb7a
     - 16 min 27 s + 26 min 38 s
     - 12.0 GB
   * - hk_iter, RADIX = 4
     - 57,520
     - +48.1
     - +443.3
     - 48e30c2
     - 34 min 47 s + 37 min 11 s
     - 21.6 GB
   * - hk_iter
     - 55,098
     - +56.2
     - +437.9
     - 8705b3a
     - 32 min 2 s + 34 min 6 s
     - 20.3 GB
   * - hk_demap
     - 49,032
     - +233.7
     - +233.7
     - 48e30c2
     - 16 min 28 s + 19 min 20 s
     - 15.4 GB
   * - hk_map_llr, RADIX = 4
     - 50,143
     - +9.2
     - +455.2
     - c2d380a
     - 78 min 1 s
     - 16.0 GB
   * - hk_job_table
     - 30,863
     - +81.1
     - +761.9
     - 75716d0
     - 15 min 42 s + 40 min 42 s
     - 12.0 GB
   * - hk_softbuf_ctrl
     - 34,085
     - +22.9
     - +522.4
     - 75716d0
     - 17 min 44 s + 33 min 50 s
     - 11.3 GB

Every module of ``PNR_MODULES`` and ``PNR_MODULES_R4`` passed ``make
pnr-report`` under the former budget of 30 % of the period on each side of a
port, with every net routed and no router DRC violation, on the trees of the
table below. The layouts on tree d0be047 ran with ``make pnr-<module>
SYN_CORES=6``, except hk_map_llr, which ran on two flow threads.

.. list-table:: Layout of each module under the former budget, layout build
   :header-rows: 1
   :widths: 26 12 34 12

   * - Module
     - Cells
     - Result
     - Tree
   * - hk_ring_ctrl
     - 1,814
     - passes
     - 9a9de6f
   * - hk_qpp
     - 4,515
     - passes
     - c9037fe
   * - hk_ratematch_cmb
     - 11,856
     - passes
     - e4cbe7a
   * - hk_tag_cam
     - 6,580
     - passes
     - c933399
   * - hk_job_sweep
     - 9,265
     - passes
     - c933399
   * - hk_job_issue
     - 7,236
     - passes
     - a3cb623
   * - hk_desc_check
     - 9,616
     - passes
     - 9a9de6f
   * - hk_dma_rd
     - 17,395
     - passes
     - a3cb623
   * - hk_dma_wr
     - 23,753
     - passes
     - 0edf707
   * - hk_ratematch_load
     - 18,033
     - passes
     - 03235ad
   * - hk_crc_out
     - 23,750
     - passes
     - 03235ad
   * - hk_softbuf_ctrl
     - 33,707
     - passes
     - d0be047
   * - hk_softbuf_data
     - 27,858
     - passes (third layout)
     - e47813d
   * - hk_enc
     - 28,611
     - passes (third layout)
     - 92635e6
   * - hk_cpl_writer
     - 22,105
     - passes
     - d0be047
   * - hk_job_table
     - 29,697
     - passes (third layout)
     - 92635e6
   * - hk_map
     - 42,087
     - passes
     - 0edf707
   * - hk_demap
     - 48,870
     - passes
     - d0be047
   * - hk_iter
     - 53,037
     - passes (fourth layout)
     - e2daae8
   * - hk_qpp, RADIX = 4
     - 6,210
     - passes (second layout, with the DB mode)
     - 5aad301
   * - hk_map_recursion, RADIX = 4
     - 18,355
     - passes
     - 1c6f526
   * - hk_map_llr, RADIX = 4
     - 36,817
     - passes
     - d0be047
   * - hk_iter, RADIX = 4
     - 57,326
     - passes (second layout)
     - 5aad301

With six flow threads hk_map took 73 min with a peak of 15.0 GB in detail
routing, hk_enc 50.6 min with a peak of 10.8 GB, and hk_dma_wr 42 min.
hk_map_llr took 71 min on two flow threads beside another layout, with a peak
of 11.4 GB. hk_qpp at RADIX = 4 with its DB mode took 18 min 14 s on two flow
threads on tree 5aad301, beside the early steps of another layout, with a peak
of 3.5 GB. It passes with +461.3 ps setup and +87.0 ps hold at WC, +750.2 ps
setup and +15.8 ps hold at BC and +776.2 ps register to register.

Every module of ``PNR_MODULES`` and ``PNR_MODULES_R4`` has been laid out under
the present budget, and all pass.

Placed block
~~~~~~~~~~~~

``make pnr-block`` takes the hierarchical synthesis of ``make gate`` (the whole
hk_tdec at the layout build), runs the floorplan, macro placement and global
and detailed placement of the flow with the buffering of long and high-fanout
nets, and times the placed design with placement parasitics
(``sta_place.txt``). It does no setup repair, global placement is neither
timing- nor routability-driven, and the clock is ideal, so it measures the
paths between units as the RTL builds them rather than what a full flow could
reach. Paths inside one unit that miss here (hk_ratematch_cmb, hk_iter) pass
in that unit's own layout, where setup repair runs.

It has run four times. The first run (tree bbba306) found the worst register path
in the event logic of hk_softbuf_ctrl running into the crossbar of the job-end
queue, and paths from the ``rst_n`` port through the reset terms of the units'
handshakes. The second run (tree 33ff44f) has the units on a register of
``rst_n`` and the job ends staged before the queue. It took 1 h 44 min on four
flow threads beside other layouts, with a peak of 5.1 GB.

.. list-table:: Placed block, WC unless named
   :header-rows: 1
   :widths: 32 17 17 17 17

   * - Figure
     - bbba306
     - 33ff44f
     - f40ac0c
     - 75716d0
   * - Cells, flops, macros
     - 497,534, 69,088, 107
     - 503,070, 70,219, 107
     - 507,253, 70,828, 107
     - 509,054, 70,959, 107
   * - Setup slack, register to register
     - −1,294.7 ps
     - −745.6 ps
     - −1,053.2 ps
     - −944.7 ps
   * - Setup slack, all paths
     - −2,583.7 ps
     - −2,009.8 ps
     - −1,053.2 ps
     - −944.7 ps
   * - Setup slack, input to register
     - −2,583.7 ps
     - −1,595.0 ps
     - +3.7 ps
     - −403.1 ps
   * - Setup slack, register to output port
     - −215.3 ps
     - −172.1 ps
     - −235.6 ps
     - −228.8 ps
   * - Setup slack, input to output port
     - −1,756.2 ps
     - −2,009.8 ps
     - −556.9 ps
     - −699.7 ps
   * - Hold slack at BC, all paths
     - −1.1 ps
     - −1.1 ps
     - −1.2 ps
     - −1.2 ps
   * - Setup slack at BC, all paths
     - −1,160.6 ps
     - −1,162.3 ps
     - −356.9 ps
     - −499.5 ps

The block does not close at 480 MHz. In the second run the worst register
paths run from the abort flag of a ring in hk_ring_ctrl, and from the busy flags
of the job table, into the kill and pending-count registers of hk_job_table
(−745.6 ps and −734.0 ps), and from ``c4_valid_q`` of hk_softbuf_data through
the event port into the kill registers (−714.2 ps). The next ones are inside
hk_ratematch_cmb (−713.0 ps), from the head of the posting list of hk_job_issue
into the read-ahead of the process table of hk_softbuf_ctrl (−467.1 ps), and
inside hk_iter (−367.2 ps). The worst port paths are the APB read and write
decode. ``paddr`` reaches ``prdata`` through the register read multiplexer
(−2,009.8 ps) and the ring registers through the write decode (−1,595.0 ps),
and each has half the period as its port budget on each side. No path from
the ``rst_n`` port is among the twelve worst input paths of either kind, and
the reset register reaches the handshake ports with +202.8 ps or more except
``s_axis_tready`` (−28.4 ps, through the ready logic of hk_demap).

Two changes after the second run address these paths. hk_apb_regs registers
the address decode in the setup phase, where APB4 holds ``paddr`` stable, and
again in every wait state, and ``prdata`` is an AND-OR of the registered
selects over register values, so no APB input reaches ``prdata``. Values are
still sampled at the access edge, so no outcome at the ports changes, and
``a_apb_stable_into_access`` flags a master that changes ``paddr``,
``pwrite``, the write data or ``pstrb`` between setup and access. hk_ring_ctrl takes a
one-hot word select in place of the offset. Synthesized alone
(``make synth-unit UNIT=hk_regs_jobq``, with the port budgets of half a period),
``paddr`` into registers went from −161.5 ps to +742.8 ps and the worst path
from any APB input to a register is +138.3 ps (``pstrb`` into the global
counters). ``paddr`` still drives the read request of the statistics block in
the setup phase, an input-to-register path into hk_stats of hk_crc_out.
``pslverr`` is formed from registers alone. The unmapped offset and the partial
write are registered with the decode in the setup phase, and the refusal of a
ring write comes from the value checks that hk_ring_ctrl registers in the setup
phase and from the ring's lock, its ENABLE bit and job count, in the access
cycle. ``pslverr`` is therefore high only in the last cycle of an access, and
``a_apb_error_in_access`` checks that.
The kill and count registers of hk_job_table are now set from registers. The
kill of an aborted or expired job comes from its end flag, its phase and the
abort flag of the cycle before rather than from the walk of hk_job_sweep, error
events are registered before they kill, and allocations and releases are
registered per ring before they step the counts (see Job queue in the
architecture). Synthesized alone (``make synth-unit UNIT=hk_job_table``), the
module no longer has a path from an input port into its kill or job-count
registers, its worst input to register path went from +188.7 ps to +275.7 ps
and its worst register to register path from +1,117.6 ps to +1,209.6 ps at WC.
The third run (tree f40ac0c, with these changes, the earlier changes of
hk_job_end, hk_dma_rd and hk_enc, and ``pslverr`` from registers) took
1 h 18 min on four flow threads beside two unit layouts, with a peak of
5.2 GB. Every APB input now reaches its registers with +3.7 ps or more, and
no path from a data input port reaches an output port. The input-to-output
figure is that of ``rst_n``, which every handshake port follows as the
specification requires (``m_axis_tvalid`` and ``s_axis_tready`` are the worst,
−356.9 ps and −344.5 ps at BC). The worst register paths now start at the
abort flags of hk_job_table (``aborting_q``), run through the posting test of
the job table and the head of the posting list of hk_job_issue, and end in the
read-ahead address register of the process table of hk_softbuf_ctrl
(−1,053.2 ps). About 1,000 ps of that path is a chain of twenty slew buffers
that the placement step put on the read-ahead select, which no setup repair
shortens in this run. Per unit the worst endpoints are in hk_softbuf_ctrl
(−1,053.2 ps), hk_job_table (−852.2 ps, the abort flag into the end flags),
hk_enc (−502.5 ps, from the unit reset register), hk_dma (−496.4 ps),
hk_ratematch (−400.0 ps) and hk_crc_out (−301.9 ps). After three runs the
block is not closed at 480 MHz.

Later changes take the abort flags off these paths. hk_job_table keeps for
every slot the abort flag of the slot's ring as it was a cycle earlier, so the
kill vector leaves registers through one gate. Its posting test masks with the
registered kill alone, and corrected-word events are registered before they
step the counts. hk_softbuf_ctrl addresses the post read of the process table
with its own request register and decides a post a cycle later (see Job queue
and Soft buffer in the architecture). Both modules were synthesized alone at
the layout build (``make synth-unit`` with NUM_MAP = 2, KMAX = 2,048 and
LLR_W = 6, one flow thread) before and after the change.

.. list-table:: Modules alone at the layout build, setup slack at WC
   :header-rows: 1

   * - Path
     - Before
     - After
   * - hk_job_table, register to register
     - +1,209.6 ps
     - +1,185.8 ps
   * - hk_job_table, input to register
     - +275.7 ps
     - +268.4 ps
   * - hk_job_table, register to output
     - +323.2 ps
     - +293.2 ps
   * - hk_job_table, register to ``kill``
     - +462.4 ps
     - +732.5 ps
   * - hk_job_table, register to ``posted``
     - +699.6 ps
     - +738.4 ps
   * - hk_job_table, event inputs to register
     - +275.7 ps
     - +688.3 ps
   * - hk_softbuf_ctrl, register to register
     - +1,114.6 ps
     - +1,068.1 ps
   * - hk_softbuf_ctrl, input to register
     - +262.0 ps
     - +201.9 ps
   * - hk_softbuf_ctrl, register to output
     - +217.6 ps
     - +189.3 ps
   * - hk_softbuf_ctrl, ``post_valid`` to register
     - +389.7 ps
     - +850.8 ps

The kill outputs now arrive 309.0 ps after the clock instead of 579.1 ps,
from the busy flags through three buffers and one gate, where they came through
a ring select of ``aborting_q``. The worst event input of hk_job_table now ends
in the holder flags and no longer in the ECC counts. The post port of
hk_softbuf_ctrl reaches only the request registers. The worst input path before
the change ran into the post read-ahead. The worst paths of both modules
elsewhere (the pending flags into the registered releases, a phase flag into
``ring_settled``, the operation chain from ``slot_busy`` into the process
table, which was +263.3 ps before, and the bind answer into the event port) run
through logic that the change leaves in place, and they came out up to 61 ps
worse in the new mapping.

The fourth run (tree 75716d0, with these changes) took 1 h 0 min 23 s on four
flow threads beside a unit layout and the full-size synthesis, with a peak of
5.2 GB. No path from the abort flags of hk_job_table is among the worst any
more. The worst register path now lies inside hk_iter, from the lane select of
hk_iter_stop into the check-lane read register of hk_iter_hd (−944.7 ps).
More than 1,000 ps of it is chains of slew buffers on the selects of the
hard-decision flops, which no setup repair shortens in this run, and hk_iter
passes in its own layout, where setup repair runs. Per unit the worst endpoints
are in hk_regs_jobq (−722.1 ps, the abort flag of a ring in hk_ring_ctrl
through the tag lookup and the abort walk of hk_job_sweep into the staged
records of hk_job_end), hk_softbuf (−504.8 ps, from the unit reset register
into the read-ahead address of the process table), hk_ratematch (−492.5 ps,
inside the combiner), hk_dma (−404.7 ps, from the end flags of hk_job_table
into the read addresses of hk_dma_rd), hk_crc_out (−324.5 ps, from its
output stage into the beat buffer of the packer) and hk_enc (−63.6 ps). The worst input path runs from
``m_axi_arready`` through the read slots of hk_dma_rd into its address
register (−403.1 ps), and the input-to-output paths are those of ``rst_n`` to
the handshake ports (−699.7 ps to ``m_axi_arvalid``). After four runs the
block is not closed at 480 MHz.

Modules laid out more than once
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The layout of hk_enc on tree d0be047 misses setup at WC by 3.4 ps, on the
path from the input port ``kill[57]`` straight to the output port
``evt[19]``. The input delay of that path counts from the clock's
arrival at a flop of the module, 257.4 ps after the ideal clock, while its
output delay counts from the ideal clock. In the whole block both ends of the
path are flops on the same tree. Giving the output delays the same reference
pin would close the path but would loosen the budget of every output port, so
the constraints were left as they were and the miss was listed. The output
delays now count from the same reference pin as the input delays. hk_enc,
with the double-binary encoders added, was laid out again on tree 92635e6 and
passes with 28,611 cells, +195.7 ps setup and +65.2 ps hold at WC, +536.2 ps
setup and +8.5 ps hold at BC, and +447.4 ps register to register. It took
34 min 37 s on six flow threads, beside the gate-level run and two simulation
builds, with a peak of 10.7 GB.

hk_job_table missed setup at WC on its first two layouts, by 3.2 ps on tree
d0be047 and by 2.0 ps on tree 383a086, where its setup repair aimed 20 ps
past zero (``SETUP_SLACK_MARGIN`` 20, set for that module alone in
``syn/config.mk``). The second layout has 29,818 cells and its worst path
runs from the input port ``result_handle[1]`` straight to the output port
``result_ecc[14]``, the same port-to-port case as hk_enc. Register to
register it kept +696.7 ps. It took 2 h 10 min on four flow threads beside
another layout, with a peak of 10.8 GB. Its third layout, on tree 92635e6,
was timed with the present output budget and without a setup margin of its
own, and passes with 29,697 cells, +79.1 ps setup and +101.0 ps hold at WC,
+437.8 ps setup and +48.2 ps hold at BC, and +691.7 ps register to register.
It took 38 min 51 s on six flow threads beside two simulation builds, with a
peak of 11.4 GB. The margin has been taken out of ``syn/config.mk``.

hk_softbuf_data passes on tree e47813d, in its third layout, which ran alone
with six flow threads in 44 min 55 s and peaked at 16.6 GB in detail routing.
It has 27,858 cells and 28 macros and keeps +721.5 ps register to register.
Its first layout stopped in detailed placement on tree d0be047 (DPL-0036).
Global placement had put nine TIELO cells of macro pins in the 4.56 µm
channels that the macro placer left between rows of macros at
``MACRO_PLACE_HALO`` 2 2, and they could not be legalized there. Its second
layout (tree 383a086) ran with a halo of 4 4 for that module alone and
passed placement, clock tree synthesis and global routing. Detail routing
was stopped by the kernel for memory after 20 min, at 13.7 GB beside another
layout, in its first pass with 4,596 violations at 80 %.

hk_iter stopped in the flow's final report step on tree d0be047. Its second
layout (tree 383a086) reached detail routing and was stopped there to give
the machine to a CI run. Its third layout (tree 6c6e865) ran alone with six
flow threads in 62 min, peaked at 19.8 GB in detail routing and routed every
net with no router DRC violation, but it stopped in the final report step
again. The power grid check (PSM-0069) found the VSS rails of four
fakeram_512x8 macros of the extrinsic memories unconnected. Those macros are
4.18 µm wide, and the platform's M5 grid repeats its VDD and VSS pair every
5.4 µm, so a macro can sit between two pairs. ``syn/pdn.tcl`` now gives every
macro grid M5 pairs of its own at a 2.16 µm pitch, and at the floorplan of
that layout it left no macro rail unconnected, where the platform grid left
220 M4 rail shapes unconnected. The fourth layout (tree e2daae8), with
``syn/pdn.tcl`` and the present output budget, ran alone with six flow
threads in 66 min 24 s, peaked at 20.0 GB in detail routing and passes, with
every rail connected, 53,037 cells, 28 macros and +532.8 ps register to
register.

The routed hk_iter of tree 6c6e865 was also timed by ``syn/sta.tcl`` from the
parasitics of its fill step, because the final step did not write its SDC.
With the output delays from the ideal clock, as that run was constrained, it
missed setup at WC by 238.0 ps on the path from the input port
``kill_vector[5]`` straight to the output port ``evt_evt[17]``, which loses
the whole 360 ps insertion delay from its budget. With the output delays
from the reference pin, as ``syn/constraint.sdc`` now gives them, the same
layout has 53,428 cells, +45.5 ps setup and +67.1 ps hold at WC, +500.5 ps
setup and +1.6 ps hold at BC, and +576.1 ps register to register.

hk_iter at RADIX = 4, with the double-binary third halves, was laid out
twice. The first layout (tree cee4166, 2 um macro halo, six flow threads, 1 h
28 min, peak 22.9 GB) routed every net with no router DRC violation but missed
hold at BC by 50.5 ps, from ``ld_word_q`` of the channel memories to the
``wen_in`` pin of a 128x64 register file of the parity bank. Its 56 macro clock
pins are those of register files whose 212 pins all sit on one edge, placed
in rows with 4 um channels between them. Global routing took the clock leaf
wires to those pins around the macros, and one leaf wire of 29 um between
buffer and pin came to 295 ps at BC from the global-route parasitics, against
16 ps from placement. The macro clock arrived 285 ps after the flop clock at
BC, and hold repair after global routing ended at -132.7 ps (RSZ-0064). Other
clock tree settings (macro clusters of two within 30 um, of eight within
100 um, smaller register clusters, buffers every 25 um) left the placement
skew at 89 to 253 ps and were not taken. ``syn/config.mk`` now gives hk_iter at
RADIX = 4 a macro halo of 4 um, as hk_softbuf_data has. The second layout
(tree 5aad301, five flow threads, 1 h 16 min 38 s, peak 22.2 GB) found no hold
violation after global routing and passes with 57,326 cells, 6,484 flops, 40
macros, +27.2 ps setup and +63.2 ps hold at WC, +474.2 ps setup and +31.4 ps
hold at BC, and +516.4 ps register to register. It ran alone except for one
layout of hk_qpp and one unit synthesis in its first 20 minutes, and
simulation builds of at most two jobs until detail routing.

Gate-level checks
-----------------

``make gate`` synthesizes the whole hk_tdec at the layout build (flow stage
synth only, ``1_2_yosys.v``) and runs two checks on the netlist. Neither runs
in CI. Both use the standard-cell models of the flow
(``$FLOW_HOME/platforms/asap7/verilog/stdcell``, the RVT files and
``empty.v``) and the macro models of ``rtl/macros``.

This synthesis is hierarchical (``SYNTH_HIERARCHICAL=1``, given on the
``gate-synth`` command line only) and has a flow variant of its own
(``map2_k2048_llr6_hier``), so the layout runs are not affected. A module
above the minimum keep size of the ASAP7 platform keeps its boundary, and a
smaller one is flattened into its parent. Yosys gives every kept module a name
of its own that carries the instance path (for example
``hk_map$hk_tdec.g_map[0].u_map``).

``make gate-sim`` builds the top-level bench with Verilator, with the netlist in
place of ``rtl/hk_tdec.f`` and the bench parameters set to those of synthesis,
and runs ``top_directed`` on one short block, K = 64 on the 4-state code of the
reference tutorial (``+DIRECTED_K=64 +DIRECTED_NU=2``), checked against the
model as at RTL. The target fails unless the run log holds the bench's pass
line for the test. The netlist is split into one file per module, and
``dv/gate/build_units.sh`` builds each module that hk_tdec instantiates into a
Verilator library of its own (``--lib-create``), one after another. The bench
is then built on hk_tdec, its own cells and the library wrappers. The unit
checkers and cover points are left out because the signals that they bind to
are gone. The C++ of the libraries and of the bench is compiled at -O1 and
split into small files (``--output-split 20000`` and
``--output-split-cfuncs 2000``), so that each file compiles in little memory.

In the Verilator builds the PDK's sequential file is replaced by
``dv/gate/hk_gate_flops.v``, which models the positive-edge D flip-flops
(DFFHQNx1 to DFFHQNx3 and DFFHQx4) with a plain ``always @(posedge CLK)``. The
netlist uses DFFHQx4 only, and a netlist with any other sequential cell fails
to build. The PDK models these cells as table primitives. Verilator 5.052 turns
every instance of such a primitive into a process with a trigger of its own on
the unused timing-check notifier and updates its output with a blocking
assignment, so a flop fed straight from another flop can take the new value at
the same clock edge, depending on the order of the generated statements. Two
four-stage shift registers of DFFHQx4 cells, each built into a library of its
own, came out one stage short each. On the netlist the PDK models ran at about
50 cycles per second, with about 70 % of the time in these processes and their
triggers against 3 % in the combinational logic, and after the first burst
``s_axis_tready`` stayed low from cycle 587, where the RTL raises it, and the
job had not completed after 22,000 cycles. Verilator is two-state, so the X
rows of the tables have no effect there. Icarus keeps the PDK models.

The gate-level bench adds ``dv/gate/hk_gate_heartbeat.sv``, which prints the
cycle, ``rst_n``, the interrupt lines, the wall time and the rate of the last
interval every 1,000 cycles (``+HEARTBEAT=<cycles>``, 0 turns it off). The run
is given a watchdog of 40,000 cycles (``GATE_WATCHDOG``), about twelve times
the 3,389 cycles that the RTL bench takes for the same block, so a run that
hangs ends as a failure.

The netlist is built in parts because Verilator 5.052 cannot build it whole
within 8 GB. Its inliner takes time that grows with the square of the number
of instances of one module, and the flat netlist has 76,653 instances of
AO21x1 alone. With the cell types spread over more module names, the build of
the flat netlist still ran out of memory at 8.8 GB. Verilator's own
hierarchical mode does not help, because every block run parses the whole
netlist again, and the first run alone took 5.1 GB.

``make gate-reset`` starts the netlist in Icarus Verilog from X, with every
flop and macro word unknown and the inputs idle at zero. It holds ``rst_n`` low
for one cycle with the clock running, the shortest full reset of the interface
specification (Clock and reset), and releases it. Every output is taken
mid-cycle, from the start until 32 cycles after the first edge at which
``rst_n`` is high (edge n). Up to edge n, ``pready``, ``s_axis_tready``,
``m_axis_tvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``,
``m_axi_arvalid``, ``m_axi_rready`` and ``irq`` must be 0. After it,
``pready`` must be 0 at edge n + 1 and 1 later, ``s_axis_tready``,
``m_axi_rready`` and ``m_axi_bready`` must be 1, and the valid ports and
``irq`` must stay 0. ``pslverr`` must be 0 throughout. The harness is
``dv/gate/hk_gate_reset_tb.sv``.

This harness passes on the netlist of hk_tdec at NUM_MAP = 1 and KMAX = 1,024
on the RTL of commit f7b1f2a (``make gate-reset PNR_NUM_MAP=1 PNR_KMAX=1024``,
24 min 46 s of synthesis beside other jobs, then 1 min 15 s of Icarus compile
and 1 min 5 s of run). With ``rst_n`` never low it fails with 202 wrong or
unknown outputs. At the layout build it passes on the netlist of tree 33ff44f,
the synthesis of the second placed-block run (539,341 cells, 71,631 flops, 107
macros), with the harness of commit b266ace, in 1 min 57 s with a peak of
5.4 GB. The runs in the table below used the former harness, which held
``rst_n`` low for 16 cycles and checked only that the outputs were known after
it.

.. list-table:: Gate-level runs on the RTL of commit 92635e6, wall times beside a layout on six threads and two simulation builds
   :header-rows: 1
   :widths: 40 30 30

   * - Step
     - Time
     - Peak memory
   * - Hierarchical synthesis (``gate-synth``)
     - 14 min 21 s
     - 1.7 GB
   * - Unit libraries (18, one after another)
     - 9 min 26 s
     - 2.4 GB
   * - Bench build
     - 1 min 23 s
     - 1.0 GB
   * - ``top_directed`` run (3,389 cycles)
     - 1.4 s
     - 30 MB
   * - ``make gate-reset`` (Icarus compile and run)
     - 53 s and 32 s
     - 5.3 GB

Both checks pass on that netlist. ``top_directed`` ends after 3,389 cycles with
34 checks, as many cycles as the RTL bench takes at the same build and seed.
The first ``gate-sim`` of this tree failed to build the bench, because the
combiner watch of the ``kill_ctx`` test reads ``hk_ratematch_cmb`` through the
RTL hierarchy, which the netlist does not keep. The gate-level bench is now
built with ``HK_GATE_NETLIST`` defined, which leaves that watch out (commit
943d51c), and the second run, on the same netlist, passed. The run before
this one was on commit 9a9de6f, before the MAP engine and interleaver modules
were regrouped.

``make gate`` on commit 75716d0, with the per-slot abort flags of
hk_job_table and the later post read of hk_softbuf_ctrl (40 min 46 s, peak
5.4 GB), passes both checks, with 34 checks in 3,389 cycles in
``top_directed``. So did the runs on commit c2d380a, the RTL of commit
b5b220b (two flow threads beside a layout, 49 min 53 s, peak 5.4 GB), on
commit f14bb7a (two flow threads beside layouts, 35 min 23 s, peak 5.4 GB)
and on commit 34e59a3 (six flow threads, 34 min 50 s, peak 5.4 GB). On trees f40ac0c and e022b63 ``gate-sim`` passed and
``gate-reset`` failed. On f40ac0c ``m_axi_arvalid`` and ``m_axis_tvalid`` were
unknown from the fifth edge: the front and back job handles of hk_enc had no
reset, and the synthesized kill multiplexer that they select gave X with every
kill low, which reached ``front_q`` and the encoder's event valid and from
there the job table. The handles are reset since. On e022b63 only ``pslverr``
was unknown before the first edge, because its gate inside the job queue
follows the registered unit reset. It is held low by the ``rst_n`` port at
the top, as ``pready`` is.

Double-binary codes in the float model
--------------------------------------

The float model decodes double-binary codes with exact log-MAP over the
four-branch couple trellis, with bit-level extrinsic exchange (one value per
bit, extrinsic L − A, as the radix-4 engine would exchange it) or symbol-level
exchange (three log-ratios per couple). ``make model-db-exchange`` runs both on
the same frames and noise. The workload is the DB accuracy workload: QPSK, rate
1/3, K = 1,024 (512 couples), F = 0, CRC-24, ν = 3 with FB = FB2 = 1011,
FY = 01101 and FW = 11010 (the binary accuracy code read two steps at a time),
the couple QPP f1 = 15, f2 = 32 with SWAP, termination, and at most 16
half-iterations with the CRC stop. Each point has 3,000 frames, seed 1, on
commit 76761d8. The later model commits restructure the model's code, and the
study has not been run again on them.

.. list-table:: DB frame error rates in the float model
   :header-rows: 1
   :widths: 14 20 20 22

   * - Eb/N0
     - Symbol-level exchange
     - Bit-level exchange
     - Bit-level, extrinsic × 0.8
   * - 0.5 dB
     - 7.87 %
     - 37.2 %
     - 37.9 %
   * - 0.6 dB
     - 4.10 %
     - 26.0 %
     - 24.8 %
   * - 0.7 dB
     - 1.97 %
     - 17.3 %
     - 15.2 %
   * - 0.8 dB
     - 0.73 %
     - 11.5 %
     - 8.10 %
   * - 0.9 dB
     - 0.50 %
     - 7.03 %
     - 4.60 %
   * - 1.0 dB
     - 0.10 %
     - 3.60 %
     - 1.97 %
   * - 1.2 dB
     - 0.03 %
     - 1.77 %
     - 0.67 %
   * - 1.3 dB
     - 0.03 %
     - 0.70 %
     - 0.23 %
   * - 1.5 dB
     - 0
     - 0.43 %
     - 0.27 %

The FER reaches 1 % at 0.77 dB with symbol-level exchange and at 1.26 dB with
bit-level exchange, so bit-level exchange alone loses 0.49 dB (at least
0.40 dB within the 95 % bounds of both curves). Scaling the bit-level
extrinsic by 0.8 leaves 0.38 dB. At 0.77 dB the bit-level FER is about 13 %,
above the symbol-level FER 0.3 dB lower (about 9.6 %), so even a float decoder
with bit-level exchange misses the DB accuracy target against a symbol-level
reference. The bit-level curve also flattens near 0.5 % from 1.4 to 1.6 dB,
where most failed frames were still changing their decisions at the last
half-iteration and the symbol-level decoder decoded every frame. With
symbol-level exchange the DB code is within about 0.07 dB of the binary
accuracy code (1 % near 0.70 dB in the same model). The plan was therefore
changed to symbol-level exchange before any DB decoding RTL was written.

Double-binary accuracy
~~~~~~~~~~~~~~~~~~~~~~

The bit-exact model decodes DB jobs with symbol-level exchange as the
specification gives it. ``make model-db-target`` holds it to the DB accuracy
target on the workload above. The float model decodes with exact log-MAP,
symbol-level exchange and no extrinsic scaling. The bit-exact model decodes the
same code as a DB decode job with P = 8, W = 32, SCALE = 11, FRAC = 2 and
LLR_W = 6, from 12-bit QPSK samples through its own demapper, combining and
load. The script first finds the float model's 1 % point E1 on a 0.05 dB grid
(500 frames a point to locate it, then 2,000 frames a point). It then runs
2,000 frames of the bit-exact model at E1 and 2,000 frames of the float model
at E1 − 0.3 dB. Each model draws its own frames and noise, with seed 1.

The target was run twice, once with the CRC stop of the workload and once with
``FER_ARGS="--stop-crc 0"``, which runs every frame in both models to the 16
half-iterations (eight iterations) of the limit. SCALE = 11 was the only
extrinsic scale tried. Both runs found E1 at 0.80 dB, against 0.77 dB in the
exchange study above, which interpolates between points on other frames.

.. list-table:: DB accuracy target, 2,000 frames a row
   :header-rows: 1
   :widths: 14 22 16 12 12 14

   * - Eb/N0
     - Model
     - Stop
     - Errors
     - FER
     - Half-iterations (mean)
   * - 0.70 dB
     - float
     - CRC
     - 40
     - 2.00 %
     - 7.33
   * - 0.75 dB
     - float
     - CRC
     - 28
     - 1.40 %
     - 6.97
   * - 0.80 dB
     - float
     - CRC
     - 16
     - 0.80 %
     - 6.67
   * - 0.50 dB
     - float
     - CRC
     - 166
     - 8.30 %
     - 9.20
   * - 0.80 dB
     - bit-exact
     - CRC
     - 119
     - 5.95 %
     - 9.72
   * - 0.70 dB
     - float
     - limit only
     - 42
     - 2.10 %
     - 16
   * - 0.75 dB
     - float
     - limit only
     - 29
     - 1.45 %
     - 16
   * - 0.80 dB
     - float
     - limit only
     - 16
     - 0.80 %
     - 16
   * - 0.50 dB
     - float
     - limit only
     - 173
     - 8.65 %
     - 16
   * - 0.80 dB
     - bit-exact
     - limit only
     - 135
     - 6.75 %
     - 16

The target holds in both runs. With the CRC stop the bit-exact FER at 0.80 dB
is 5.95 % against 8.30 % for the float model at 0.50 dB, and with every frame
run to the limit it is 6.75 % against 8.65 %. The first run is on commit
be15d18 and took 199 s of wall time, of which the bit-exact model's 2,000
frames took 65 s. The second is on commit b96cb43, which adds only the
``--stop-crc`` option, and took 374 s.

``make accuracy-rtl-db`` runs 200 frames of the workload at 0.80 dB through the
RTL at the r4_map8 build against the bit-exact model. On commit c9a9d0d it took
63 s of wall time, and on the same tree ``top_r4_map8_db_throughput`` and
``top_r4_map8_db_half_iter`` gave the DB throughput and half-iteration figures
on seed 1. A scratch tree with the same RTL, whose accuracy run called the
simulator with the arguments of the target directly, gave the same three
figures.

.. list-table:: DB figures of the RTL, commit c9a9d0d
   :header-rows: 1
   :widths: 34 20 30 16

   * - Figure
     - Required
     - Measured
     - Run
   * - 200 frames at 0.80 dB through the RTL against the bit-exact model
     - every block and record equal
     - 0 mismatches, 12 frame errors in the RTL and 12 in the model
     - ``db_accuracy`` (``make accuracy-rtl-db``)
   * - DB throughput, target 1 workload, NUM_MAP = 8
     - ≥ 0.90 decoded bits per clock
     - 0.988
     - ``top_r4_map8_db_throughput``
   * - DB half-iteration span against the binary radix-4 span, K = 6,144,
       P = 8, W = 64
     - within 2 %
     - 3,568 against 3,546 cycles, a ratio of 1.006
     - ``top_r4_map8_db_half_iter``

Known issues in detail
----------------------

Each row is a line of the Known issues table of the README, with the figures,
history and reasons that the line leaves out. A row that says "No more" has
nothing beyond its README line.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Item
     - Detail
   * - Cells of hk_map at RADIX = 4
     - The syntheses of hk_map at RADIX = 4 with its double-binary inputs
       free (tree 644ccd9 and commits 7b278b2 and f14bb7a), and on tree
       92635e6 without them, are in Synthesis (Double-binary logic).
   * - Timing of the whole block
     - The four runs and the worst paths of each unit are in Placed block,
       with the changes of hk_job_table and hk_softbuf_ctrl that took the
       abort flags off the worst path of the third run.
   * - Size of hk_regs_jobq
     - In the run that gave its cells in the unit sizes of Layout (commit
       9a9de6f), its register-to-register slack was +488.9 ps. Those cells are
       down from about 130,600, against the 60,000 aimed at so that it can be
       laid out whole. Results now pass through the end order queue
       and are stored a second time in the slot table (1,500 more flops), and
       the expiry scan's age table, the eight ring register blocks, the
       completion writer and the two 64-deep hand-over queues took most of the
       rest in that run. hk_job_issue has since replaced those queues by
       linked lists (Area of hk_job_issue).
   * - Size of hk_rx
     - The soft buffer's written flags are 12,672 flops at KMAX = 8,192. The
       spill location table in hk_proc_table is 64 × 57 bits, which is under
       the macro limit. The packed refill's buffer holds 64 beats in two
       fakeregfile_64x64 macros.
   * - ``rst_n`` timed before placement
     - Counted as a data input, ``rst_n`` gives the worst path of the
       full-size netlist (Synthesis) and −76.6 ps in the hk_rx unit synthesis
       at KMAX = 8,192 (``make synth-unit UNIT=hk_rx`` on commit a62411d). On commit 9a9de6f, before the soft buffer's early
       reads, it gave −193.0 ps there, and +56.6 ps at KMAX = 1,024.
   * - Hard-decision buffers of hk_iter
     - They hold HD buffers × KMAX bits, 24,576 flops at NUM_MAP = 16.
   * - hk_iter at NUM_MAP = 16
     - Each systematic channel RAM is then at most 4,096 bits, and the flops
       that they fall to number up to about 49,000. At RADIX = 4 and
       KMAX = 8,192 they are 363,394 of the 401,251 flops of hk_iter
       (Synthesis).
   * - One completion per job
     - The proofs, the record-time bound of ``jobq_live`` and its environment
       limits are in Formal proofs. That every accepted job ends is shown by
       simulation, the recovery tests and ``a_abort_record_in_time`` only.
   * - Release bound of a killed job
     - The release cycle and the bound on the other slot releases are given
       with ``top_enc_kill_slots`` in the table of top-level tests at the
       default build. On seed 1 every deciding read of that test came n + 201
       cycles after an abort that killed n jobs, and that of
       ``top_abort_held_slots`` 8 cycles after the B response of the ring's
       last record. ``hk_job_list_chk`` bounds the
       unlink of a list member that can no longer be offered by 200 cycles
       (``STALE_LIMIT``).
   * - Record of a killed job
     - The units let the job go within 200 cycles. Its record waits for its
       issued reads and writes and for the ring's earlier records, and
       ``top_abort_held_slots`` shows ten ABORTED records of one ring ending
       483 cycles after the abort.
   * - Area of hk_job_issue
     - No more.
   * - Flop array in hk_demap_queue
     - No more.
   * - Closing beat after a complete block
     - No more.
   * - CI time
     - The two-core runs (commits ebaf927, f75d664, 10bd7c2, 1be78da and
       3c4039d), the
       eight-core runs (commits bba5e7e, 56fc5e5, e022b63, 0f0dfcc and
       b5b220b), the savings between them and the saving of the builds
       without coverage counters (commit 8924962) are in CI run. On an
       otherwise idle machine the eight-core runs took 19 min 1 s, 16 min
       43 s, 20 min 19 s and 21 min 59 s, within the half-hour aim, and
       beside a gate-level run and other builds the run on commit e022b63
       took 31 min 45 s.
   * - W channel latency
     - No more.
   * - ECC injection in a double-binary job
     - ``top_r4_map8_db_ecc`` arms single-bit and double-bit errors in both
       extrinsic memories during DB jobs, and mode dbecc of ``dec_r4_m2_db``
       checks that each armed injection lands in a third half. The even and
       odd halves are injected in the binary ECC tests.
   * - Planted faults in the double-binary logic of hk_iter
     - The draw of rows 39 to 44, on commit a661ab9, is in Planted faults.
   * - Check-lane read of the hard decisions
     - The synthesis of hk_iter_hd alone and its figures are in Synthesis.
   * - Prefetch order against a kill
     - It is the worst port path of the hk_rx unit synthesis at KMAX = 8,192
       (Synthesis, commit a62411d), ``kill`` to ``sb_evt_valid``, 621 ps
       after the input delay, with the ports-included slack of that row left,
       just past the 10 % routing margin. On commit 9a9de6f it had +329.1 ps,
       and the bind path to the event port was worse there at −19.9 ps.
   * - Kill during the rate matcher's context read at the top level
     - ``top_kill_ctx_read`` places kills 1 to 4 cycles after the context
       request. The context port answers in the cycle after a request, and the job
       table lifts a kill only when it releases the job's slot, after the
       record is written (11 cycles or more after the rate matcher takes the
       kill in ``top_kill_ctx_read``). ``top_kill_ctx_read`` takes kills with
       the answer and in the cycle after it, and it also passes on the RTL
       without the fix of row R10. The cover point ``c_ctx_kill_lifted`` is
       hit in the tests of the rx bench only (``rx``, ``rx_ctx_kill``,
       ``rx_w5`` and ``rx_w8``).
   * - Process table write of a dropped bind
     - A bind dropped by a kill writes the process table after its context
       answer. No job of the same process can be posted in that time.
   * - TAKE and PASS checks of the rx bench
     - The unit registers the kill one cycle after the job table raises it.
       Prefetch orders are still checked against the raw kill. The bench
       applies every event of a clock edge before it frees a job, and
       ``make run-rx`` passed at seeds 1 to 40 and ``rx_w5`` and ``rx_w8`` at
       seeds 1 to 8, but CI runs seed 1 only.
   * - ECC event counts
     - No more.
   * - Counter clear against a count
     - No more.
   * - ``top_stop_mirror``
     - No more.
   * - ``top_refill_window``
     - No more.
