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
   * - ``test``
     - Unit and top-level tests, directed and random on fixed seeds, against
       the bit-exact model, with every bound checker asserting.
   * - ``coverage``
     - Line and branch coverage of ``rtl/`` over the runs of ``test``, and
       every cover point of the test plan below.
   * - ``formal``
     - Every SymbiYosys task of the interleaver and one-completion proofs.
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

Coverage
--------

Every RTL simulation of ``test`` is built with Verilator line, branch and
user coverage, and each run writes its own data file next to its log
(``build/<test>/coverage_<run>.dat``). ``make coverage`` does not simulate.
It merges the files of the tests that passed with ``verilator_coverage``,
writes annotated sources to ``build/coverage/annotated`` and the report to
``build/coverage/report.txt``, and lists every missed line and branch in
``build/coverage/missed.txt``. It fails when a test of ``TESTS`` has not run,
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

The counters slow simulation by about a quarter. The top-level throughput run
took 18.9 s of CPU time instrumented against 15.4 s without, and the
instrumented top-level simulation is 7.1 MB against 4.2 MB, which lengthens its
C++ build. ``COVERAGE=0`` builds without the counters, and the mutant runs use
it.

A run of every test of ``make test`` in CI gave these figures. Every cover
point of the test plan was hit, and no line or branch is excluded.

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
     - 220 of 220, 100.0 %
     - 146 of 146, 100.0 %
   * - enc
     - 232 of 243, 95.5 %
     - 207 of 220, 94.1 %
   * - iter
     - 248 of 251, 98.8 %
     - 213 of 228, 93.4 %
   * - map
     - 197 of 197, 100.0 %
     - 133 of 133, 100.0 %
   * - qpp
     - 97 of 98, 99.0 %
     - 99 of 100, 99.0 %
   * - ratematch
     - 273 of 277, 98.6 %
     - 203 of 210, 96.7 %
   * - regs_jobq
     - 464 of 470, 98.7 %
     - 334 of 336, 99.4 %
   * - softbuf
     - 389 of 389, 100.0 %
     - 233 of 240, 97.1 %
   * - all of ``rtl/``
     - 2,496 of 2,526, 98.8 %
     - 1,939 of 1,996, 97.1 %

The 90 % figures apply to the whole of ``rtl/``, and every unit is above them
on its own too.

Test plan
---------

The cover points are ``cover property`` statements in the checkers of
``dv/coverage``, one folder per unit. Each checker binds to its module, and a
build takes the checkers of every unit that its file lists name, so unit
benches and the top-level bench count the same points.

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
   * - ``c_mod_qpsk``
     - hk_demap
     - A QPSK burst starts.
   * - ``c_mod_8psk``
     - hk_demap
     - An 8PSK burst starts.
   * - ``c_mod_16apsk``
     - hk_demap
     - A 16APSK burst starts.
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
     - A spill ends with a failed write, so its process is lost.
   * - ``c_refill_done``
     - hk_softbuf
     - A refill writes its last word into the slot.
   * - ``c_refill_failed``
     - hk_softbuf
     - A refill read fails.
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
     - The record write of every ended job ends within 18 cycles, with the
       environment limits given below
     - 2 slots, 2 rings
     - 28, bounded
     - 205

In the interleaver harness f1, f2, the two positions that are compared and
the half-iteration (natural or interleaved) are free, with f1 and f2 limited
to valid QPP coefficients. Two different positions never read one address,
so the interleaver is a permutation. The write addresses are the read
addresses of the same step, given back by the window address buffer, so its
proof and the distinct read banks give distinct write banks too. The times are
the wall-clock seconds of each entry in one run of ``make formal RUN_JOBS=2``,
which took 488 s on a shared machine while other builds ran.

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
   * - ``a_no_conflict``
     - ``a_no_conflict_when_valid`` in hk_qpp_chk
   * - ``a_read_address``
     - ``a_polynomial`` in hk_qpp_chk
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
next record of the ring waits one cycle for the ring to clear and one for queue
space, which gives 2 + 7 + 1 + 1 + 7 = 18 cycles. A record of the other ring
can be written first only when no job of the measured job's ring is ahead, and
it costs less. The cover ``c_whole_bound`` reaches 18 cycles at step 25, so the
bound is exact, and the bounded proof checks every step up to 27.

That a job ends at all is left to the units and to software. A unit error
kills the job, an abort or the posting time limit ends it, and a decode or
encode that runs on ends it by its own result. In simulation the specification's
limit is checked instead: while a ring aborts, every job of the ring has its
record within 2,000 cycles in which its completion queue has space
(``a_abort_record_in_time``). The recovery tests and the completion time limits
of the top-level bench check the rest.

Mutant equivalence
------------------

A surviving mutant listed in ``dv/mutants/equivalent.tsv`` counts only when
its proof passes again in the mutant run. A combinational equivalence is
proved by eqy. A mutant that differs only in states that cannot be reached has
a SymbiYosys harness, ``formal/mutants/mutant<ID>.sby``, which
``scripts/mutant_sby.sh`` runs against a copy of the row's file with the
mutation applied and the module renamed. The original and the mutated design
run side by side on the same inputs from the same power-up state, take reset
together, and must give the same outputs in every cycle. The proved module is
connected once, in a wrapper (``formal/mutants/hk_mutant<ID>_side.sv``), and
the script writes a renamed twin of the wrapper around the mutated copy. Mutant
26 changes a constant input instead, so its harness places the wrapper of the
job table and completion writer that the one-completion proofs use
(``formal/jobq/hk_jobq_core.sv``) twice.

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

The harnesses run at small sizes (NUM_MAP = 2 with segments of 16 for mutant
28, two slots and two rings for mutant 26). The rule that hk_regs_jobq answers
a context request in the next cycle, and only then, is assumed in the proof for
mutant 20 and asserted in simulation by ``a_ctx_response`` and
``a_ctx_no_stray_response`` in hk_regs_jobq_chk. The two rules proved on
hk_crc_out and hk_desc_check have no concurrent assertion in the checkers.

Layout
------

``make pnr`` lays out the layout build (NUM_MAP = 2, KMAX = 2,048,
LLR_W = 6) with the stock OpenROAD flow on ASAP7, from the one
``syn/config.mk`` and ``syn/constraint.sdc``. The whole hk_tdec at this build
is far past 40,000 cells, so it is laid out unit by unit. Each unit is taken
through its flat lint wrapper, as in ``make synth-unit``. A layout of 60,000
cells takes about 18 GB, so the two units past that size are laid out as their
largest sub-modules:

- hk_rx as hk_ratematch_cmb, hk_ratematch_load, hk_softbuf_ctrl and
  hk_softbuf_data;
- hk_regs_jobq as hk_job_table, hk_cpl_writer, hk_desc_check, hk_job_issue,
  hk_job_sweep, hk_tag_cam and one hk_ring_ctrl.

The cell counts at the layout build come from
``make synth-unit UNIT=<unit> NUM_MAP=2 KMAX=2048 LLR_W=6``.

.. list-table::
   :header-rows: 1
   :widths: 18 12 10 10

   * - Unit
     - Cells
     - Flops
     - Macros
   * - hk_qpp
     - 4,511
     - 377
     - 2
   * - hk_dma_rd
     - 16,062
     - 2,724
     - 0
   * - hk_dma_wr
     - 19,940
     - 3,259
     - 12
   * - hk_crc_out
     - 24,681
     - 3,478
     - 0
   * - hk_enc
     - 27,977
     - 5,052
     - 5
   * - hk_map
     - 43,558
     - 5,896
     - 9
   * - hk_demap
     - 50,499
     - 4,439
     - 0
   * - hk_iter
     - 55,124
     - 6,313
     - 28
   * - hk_rx
     - 91,271
     - 14,616
     - 28
   * - hk_regs_jobq
     - 132,292
     - 15,960
     - 12

The logic of hk_rx and hk_regs_jobq outside the named sub-modules, and the
wiring between units, is not laid out. A sub-module taken as top gets the sizes that
hk_tdec and its parent derive from NUM_MAP and KMAX as top parameters
(``SYN_UNIT_PARAMS_<module>`` in ``syn/flow.mk``).

The modules are listed in ``PNR_MODULES`` in ``syn/flow.mk``, smallest first,
and run one after another, each in its own work folder
(``build/syn/{results,reports,logs}/asap7/<module>/map2_k2048_llr6``).
``make pnr-<module>`` runs one of them, and ``make pnr-report`` prints the
figures of the layouts that have finished without running the flow.

Every module runs through the finish stage of the flow. The SDC gives every
port of the module the same clock and port delays as the top, so a path that
crosses from one unit into the next is budgeted 30 % of the period on each
side. ``syn/sta.tcl`` then loads ``6_final.odb`` with the extracted SPEF and
writes ``sta_final.txt``, and ``scripts/pnr_report.py`` prints one line per
module and corner from it. The report fails on any of the conditions below, on
a missing report or figure, on a header line of ``sta_final.txt`` that it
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

The layouts that have finished gave these figures (``make pnr-report``). Slack
is over all paths, ports included, and every finished layout has every net
routed and no router DRC violation. The other modules of ``PNR_MODULES`` have
not been laid out yet.

.. list-table::
   :header-rows: 1
   :widths: 14 10 10 12 12 12 12

   * - Module
     - Cells
     - Routed nets
     - Setup, WC (ps)
     - Hold, BC (ps)
     - Setup, BC (ps)
     - Hold, WC (ps)
   * - hk_qpp
     - 4,655
     - 4,786
     - +623.5
     - +6.5
     - +771.9
     - +16.9
   * - hk_dma_rd
     - 17,371
     - 17,709
     - +389.2
     - +40.9
     - +615.1
     - +29.1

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
and runs ``top_directed`` against the model. The netlist is split into one file
per module, and ``dv/gate/build_units.sh`` builds each module that hk_tdec
instantiates into a Verilator library of its own (``--lib-create``), one after
another. The bench is then built on hk_tdec, its own cells and the library
wrappers. The unit checkers and cover points are left out because the signals
that they bind to are gone.

The netlist is built in parts because Verilator 5.052 cannot build it whole
within 8 GB. Its inliner takes time that grows with the square of the number
of instances of one module, and the flat netlist has 76,653 instances of
AO21x1 alone. With the cell types spread over more module names, the build of
the flat netlist still ran out of memory at 8.8 GB. Verilator's own
hierarchical mode does not help, because every block run parses the whole
netlist again, and the first run alone took 5.1 GB.

``make gate-reset`` starts the netlist in Icarus Verilog from X, with every
flop and macro word unknown and the inputs idle at zero. It holds ``rst_n`` low
for 16 cycles with the clock running, releases it, and checks in each of the
next 32 cycles that ``pready``, ``pslverr``, ``s_axis_tready``,
``m_axis_tvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``,
``m_axi_arvalid``, ``m_axi_rready`` and ``irq`` are known. The harness is
``dv/gate/hk_gate_reset_tb.sv``.

The figures below are wall times on a shared machine.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Step
     - Time
     - Peak memory
   * - Hierarchical synthesis (536,499 cells, 197 modules)
     - 21 min
     - 1.7 GB
   * - Unit libraries, 18 Verilator runs one after another
     - 31 min (hk_regs_jobq alone 10.4 min)
     - 3.4 GB (hk_regs_jobq)
   * - Bench build on the libraries
     - 51 s
     - 0.65 GB
   * - ``make gate-reset`` (Icarus compile and run)
     - 67 s and 50 s
     - 5.3 GB

``make gate-reset`` passed on the hierarchical netlist. The first
``top_directed`` run on the netlist had not finished when this was written.
Every flip-flop model of the PDK is a table primitive with its own trigger on
an unused timing-check notifier, so each evaluation of a unit library checks up
to about 15,000 triggers (hk_regs_jobq), and the libraries are compiled without
optimisation.
