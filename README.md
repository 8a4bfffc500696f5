# Hawkshead-TDEC

Hawkshead-TDEC is a turbo codec subsystem in SystemVerilog for the return-link
line card of a satellite hub. It decodes turbo-coded bursts on up to NUM_MAP
lockstep max-log-MAP engines, demaps QPSK, 8PSK and 16APSK symbols, combines
retransmissions in an ECC-protected soft buffer, and encodes forward-link
blocks. All work comes from descriptor rings in memory, through an APB4
register port and a 128-bit AXI4 master.

This is release 1.0 of the block. Its VERSION register (offset 0x01C) reads
0x00000100, the value that `sw/include/hk_tdec_regs.h` gives as
`HK_VERSION_RESET`.

The ports, registers, descriptors and the bit-exact code and decoder arithmetic
are specified in `doc/interface.rst`. The microarchitecture is described in
`doc/architecture.rst`, the design review and its covering tests in
`doc/design_review.rst`, and the test plan, cover points, proofs and planted
faults in `doc/verification.rst`. Software uses `sw/include/hk_tdec_regs.h`.

## Block diagram

```
 APB ──► hk_regs_jobq ◄──────── job events from every unit
          │  rings, job table, tag lookup, completions, irq[7:0]
          ▼
 AXI4 ◄─► hk_dma ◄── output (hk_crc_out), payload (hk_enc), spill and
                     refill (hk_softbuf), descriptors and completions

 AXI-S in ─► hk_demap ─► hk_ratematch ◄─► hk_softbuf (4 slot banks, SECDED)
                              │ load pass, 8 LLRs per cycle
                              ▼
                          hk_iter (2 channel sets, extrinsic A/B, HD buffers)
                           │   ▲            ▲
                           ▼   │            │ π addresses
                     NUM_MAP × hk_map    hk_qpp
                              │ HD buffer
                              ▼
                          hk_crc_out ─► decoded block to hk_dma, statistics

 hk_enc ─► AXI-S labels out
```

## Features

| Feature | State |
| --- | --- |
| Eight job rings, descriptor fetch and validation, tag lookup, completions, interrupts, abort, posting limit to within 64 cycles | built, unit-tested, tested at the top level, one-completion and record-time proofs |
| AXI4 master, 16 reads and 8 writes live, 4 KB splits, time limits, errors charged to jobs | built, unit-tested, tested at the top level |
| Demapper for QPSK, 8PSK and 4+12 16APSK with programmable labels and ring ratio | built, unit-tested, tested at the top level |
| Rate recovery with programmable sub-block permutation, K0, filler and tails | built, unit-tested, tested at the top level |
| Soft combining with saturation in four SECDED-protected slot banks, process table | built, unit-tested, tested at the top level |
| Spill and refill of soft buffer images over DMA, two code words per beat (one at LLR_W = 8) | built, unit-tested, tested at the top level |
| QPP address generators for all engines, bank conflict check | built, unit-tested, bounded proofs at 2 and 4 engines |
| Max-log-MAP engine for 4, 8 or 16 states, windows of 32 to 64, NII seeds, termination | built, unit-tested, tested at the top level |
| Half-iteration scheduler, extrinsic memories with SECDED, stop rules | built, decoder-core bench at NUM_MAP 1, 2, 4, 8, 12 and 16, tested at the top level |
| CRC check and output lanes, output packing, per-ring statistics | built, unit-tested, tested at the top level |
| Forward-link encoder and label stream | built, unit-tested, looped back through AWGN into the decoder at the top level |

Parameters: NUM_MAP (1 to 16, default 8), KMAX (1,024 to 8,192, default
8,192) and LLR_W (5 to 8, default 6). The top-level tests run at six builds.

| Build | NUM_MAP | KMAX | LLR_W | Top-level tests |
| --- | --- | --- | --- | --- |
| default | 8 | 8,192 | 6 | every top-level test |
| small (the layout build) | 2 | 2,048 | 6 | directed, random |
| map1 | 1 | 1,024 | 8 | directed, random, saturate, global_regs |
| map3 | 3 | 4,096 | 7 | directed, random, kmax, saturate |
| map12 | 12 | 2,048 | 6 | directed, random, kmax |
| map16 | 16 | 8,192 | 5 | directed, random, short, crc_first, saturate, global_regs |

## Build and test

Every command runs from the repository root. CI runs `.ci/run`, which calls

    make lint test elab mutants coverage formal RUN_JOBS=N MUTANT_JOBS=N

with N the number of cores, at most eight. The seeds of one test run side by
side.

| Target | Runs |
| --- | --- |
| `lint` | Verilator `-Wall` and slang on every lint configuration |
| `test` | every unit test, the model self-tests and the top-level tests, with one PASS, FAIL or KNOWN FAIL line per test, each simulation recording coverage |
| `elab` | Yosys elaboration of every lint configuration, failing on a latch, a combinational loop, or an undriven or multiply driven net |
| `mutants` | the rows of `dv/mutants/mutants.tsv`, each on its own copy of the tree |
| `coverage` | merges the coverage of `make test` and fails below 90 % of RTL lines or branches or on a cover point of the test plan that was never hit |
| `formal` | every SymbiYosys task of `$(FORMAL)`, failing on a failed, undecided or timed-out proof or an unreached cover |
| `model-target2` | the accuracy target with the float and bit-exact models, outside CI |
| `accuracy-rtl` | 200 frames of target 2 through the RTL against the bit-exact model, outside CI |
| `soak` | `top_rings` on `SOAK_SEEDS` with `SOAK_JOBS` jobs each (default 10 seeds of 2,000 jobs), outside CI |
| `synth-unit UNIT=<module>` | synthesis and a post-synthesis timing report of one unit (`hk_rx` for the receive path, `hk_dma_rd` and `hk_dma_wr` for the DMA halves) |
| `synth` | full-size synthesis and its timing report |
| `pnr`, `pnr-<module>`, `pnr-report` | layout of the layout build (NUM_MAP = 2, KMAX = 2,048, LLR_W = 6) module by module, one module, or the report of the finished layouts |
| `gate` | `top_directed` on the synthesized netlist of the layout build, and a reset from X in Icarus |
| `clean` | removes `build/` |

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
eqy, Python 3 with NumPy, gcc, Icarus Verilog and the OpenROAD flow for ASAP7.
`synth`, `pnr` and `gate` need `FLOW_HOME` to point at the flow.

A test that fails and is listed in `dv/known_failures.tsv` prints KNOWN FAIL
and does not fail the run. Every such test is also listed below.

## Measured results

The RTL and tests of this release are those of commit a3cb623, and later
commits change documents and the gate-level flow only. Figures from `make test`,
`coverage`, `mutants` and `formal` are from seed 1 of one run of `.ci/run` on a
clean clone of commit 359057b with an empty HOME, unless a row says otherwise.
The long runs outside CI (`soak`, `accuracy-rtl`, `model-target2`) were run on
commit a3cb623.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Throughput (target 1): 8PSK, K = 6,144, rate 1/3, six fixed iterations, back-to-back jobs, default build | ≥ 0.58 decoded bits per clock | 0.594, between the first and last of six completion records, DROPPED = 0 | `test` (top_throughput) |
| Accuracy (target 2), bit-exact model against the float model | fixed-point FER at the 1 % point ≤ float FER 0.3 dB lower | 7.2 % at 0.70 dB against 14.5 % at 0.40 dB, 2,000 frames each, with the float model's 1 % point at 0.70 dB (0.8 %) | `model-target2` |
| RTL against the bit-exact model on 200 of the target 2 frames (0.70 dB) | every block and record equal | 200 frames, 0 mismatches, 10 frame errors in both | `accuracy-rtl` |
| Recovery (target 3), cycles from the event to the error record | ≤ 2,000, other rings continue | read SLVERR 43, read DECERR 43, write time-out 17, soft buffer ECC 293, extrinsic ECC 560, abort 495 | `test` (top_recover_*) |
| Recovery after a tag mismatch, cycles from posting plus the posting limit to the NO_BURST record | ≤ 2,000 | 76 (top_recover_tag_mismatch, records 26 to 72 cycles after the limit), 167 with 28 jobs of seven rings expiring together while the eighth decodes | `test` (top_recover_tag_mismatch, top_recover_expiry_burst) |
| Recovery after a refill with an uncorrectable word, and after a failed refill read | ≤ 2,000 | 414 and 121 | `test` (top_refill_ecc, top_refill_err) |
| Abort done after a ring abort during outstanding output writes | ≤ 2,000 | 492, the ABORTED record after the job's last B response | `test` (top_abort_writes) |
| ABORTED record of an encode job aborted while the modulator holds a label | ≤ 2,000 | 13 cycles after the abort write, the held label kept, the block closed by a tlast beat with tuser set | `test` (top_enc_abort) |
| 8PSK combining at K = 6,144 | one symbol per cycle | 6,148 symbols in 6,148 cycles | `test` (rx) |
| Spill and refill of a maximum-size image (K = 8,192, LLR_W = 6, memory always ready) | | 3,168 words in 1,584 beats, spill 3,171 cycles, refill 3,175 cycles | `test` (rx, spill_time) |
| Label rate while a block is sent | | 1.000 labels per cycle at KMAX = 8,192 | `test` (enc_kmax8192) |
| ACS candidate gap with every LLR saturated, 16 states, from the model on the test stimulus | < half the metric range | 153 of 256 (LLR_W 5), 313 of 512 (6), 1,273 of 2,048 (8) | `test` (top_*saturate) |
| Line and branch coverage of `rtl/` over `make test` | ≥ 90 % each, every test-plan cover point hit | lines 98.8 % (2,500 of 2,530), branches 97.2 % (1,957 of 2,013), all 57 cover points hit, no exclusions | `coverage` |
| Planted faults | every row killed, proved equivalent or waived (at most two) | 30 rows: 24 killed, 4 proved equivalent (20, 26 and 28 by SymbiYosys, 24 by eqy), 2 waived (3 and 10) | `mutants` |
| Proofs | every entry passes | 13 entries pass, among them the one-completion proofs and `jobq_live` (record within 18 cycles of a job's end, depth 28) | `formal` |
| Tests | every test passes | 120 of 120, no known failures; lint and elab 51 of 51 configurations | `test`, `lint`, `elab` |
| Random soak, eight rings, decode and encode jobs, errors and retransmissions | every job ends in one correct record | 10 seeds (101 to 110) of 2,000 jobs each, 20,000 records, 1,914,131 checks in 20,685,506 cycles, all pass | `soak` |
| Wall time of `.ci/run` | half an hour on eight cores | 26 min 51 s on eight cores with two layouts, a full-size synthesis and a gate-level synthesis running beside it (lint 0.3 min, test 15.1, elab 0.8, mutants 9.1, coverage under 0.1, formal 1.5) | `.ci/run` |

### Synthesis at the slow corner (2,083 ps clock)

`make synth` (NUM_MAP = 8, KMAX = 8,192, LLR_W = 6) on commit a3cb623, the
release tree. The ports-included figure leaves out `rst_n`, which fans out
unbuffered until placement. Counted as a data input at the 30 % port budget,
`rst_n` gives the worst path of the netlist at −62.9 ps.

| Figure | Measured |
| --- | --- |
| Cells, flops, macros | 894,940, 123,721, 284 |
| Area | 197,251 µm² |
| Worst setup slack, register to register | +208.5 ps (hk_regs_jobq, a ring's CQ_TAIL to the completion writer's info RAM output register) |
| Worst setup slack, ports included | +188.2 ps (`paddr` to `prdata`) |
| Worst hold slack at the fast corner, before clock tree and hold repair | −2.0 ps (completion data into a DMA write buffer macro) |

Worst register-to-register slack of each unit inside that netlist: hk_regs_jobq
+208.5 ps, hk_ratematch +291.9, hk_crc_out +311.9, hk_demap +364.2, hk_enc
+449.0, hk_iter +452.4, hk_dma +481.1, hk_softbuf +538.3, hk_map +675.6,
hk_qpp +768.0. The 10 % routing margin is 208.3 ps, so hk_regs_jobq keeps it
by 0.2 ps.

Each unit alone (`make synth-unit UNIT=<module>`, default parameters unless
named). These runs came before some of the release changes, so each row gives
its tree. The hk_rx rows are from commit 00444c0 (with the registered kill,
before the load-pass read hold in hk_ratematch_load), the hk_iter, hk_regs_jobq
and hk_dma rows from commit c933399 or an earlier tree with the same RTL of that
unit (before the per-write ECC injection arming,
the VERSION register and the DMA idle term), and the others from earlier trees
on which the RTL of that unit was as released. The full-size run above is the
figure of the release tree.

| Unit | Cells | Flops | Macros | Register-to-register slack |
| --- | --- | --- | --- | --- |
| hk_map | 42,278 | 5,896 | 9 | +1,032.8 ps |
| hk_demap | 50,499 | 4,439 | 0 | +587.5 ps |
| hk_crc_out | 24,681 | 3,478 | 0 | +1,173.6 ps |
| hk_enc | 18,624 | 3,059 | 19 | +749.3 ps |
| hk_iter | 193,216 | 21,979 | 112 | +931.6 ps |
| hk_iter, NUM_MAP = 16 | 293,692 | 35,466 | 112 | +826.3 ps (ports included +210.9 ps) |
| hk_qpp | 11,064 | 884 | 4 | +1,035.3 ps |
| hk_rx (hk_ratematch and hk_softbuf), KMAX = 1,024 | 83,416 | 13,500 | 10 | +498.4 ps (ports included +204.3 ps) |
| hk_rx, KMAX = 8,192 | 150,030 | 24,396 | 54 | +294.9 ps (ports included +211.9 ps, `rst_n` left out, see Known issues) |
| hk_dma_rd | 16,062 | 2,724 | 0 | +1,005.1 ps |
| hk_dma_wr | 19,940 | 3,259 | 12 | +1,192.2 ps |
| hk_regs_jobq | 130,614 | 15,553 | 12 | +511.6 ps (all paths, `rst_n` included, +89.6 ps) |

## Layout

`make pnr` lays out the layout build (NUM_MAP = 2, KMAX = 2,048, LLR_W = 6)
module by module from `syn/config.mk` and `syn/constraint.sdc`, because the
whole block is far past 40,000 cells (474,853 cells after synthesis at that
build). hk_rx and hk_regs_jobq are past the 60,000 cells that this machine
can lay out, so they are laid out as their largest sub-modules, named in
`PNR_MODULES` of `syn/flow.mk`. `make pnr-report` reads the flow's reports
and fails on an unrouted net, a router DRC violation, negative setup or hold
slack at either corner, or a missing or unreadable report. The method and the
unit sizes at the layout build are in the Layout section of
`doc/verification.rst`.

| Module | Cells | Routed nets, unrouted | Router DRC | Setup WC | Hold WC | Setup BC | Hold BC | Tree |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| hk_ring_ctrl | 1,847 | 1,892, 0 | 0 | +202.0 ps | +26.0 ps | +545.7 ps | +54.8 ps | c933399 |
| hk_qpp | 4,655 | 4,786, 0 | 0 | +623.5 ps | +16.9 ps | +771.9 ps | +6.5 ps | c933399 |
| hk_desc_check | 6,181 | 6,365, 0 | 0 | +420.0 ps | +23.9 ps | +644.3 ps | +45.5 ps | c933399 |
| hk_tag_cam | 6,580 | 6,656, 0 | 0 | +171.4 ps | +26.0 ps | +523.4 ps | +53.0 ps | c933399 |
| hk_job_issue | 7,236 | 7,322, 0 | 0 | +173.3 ps | +36.4 ps | +637.3 ps | +48.5 ps | a3cb623 |
| hk_job_sweep | 9,265 | 9,681, 0 | 0 | +82.5 ps | +29.8 ps | +485.7 ps | +53.1 ps | c933399 |
| hk_dma_rd | 17,395 | 17,733, 0 | 0 | +397.9 ps | +33.3 ps | +667.9 ps | +49.7 ps | a3cb623 |
| hk_ratematch_cmb | 11,578 | 12,019, 0 | 0 | +89.0 ps | +20.4 ps | +547.0 ps | +47.8 ps | a3cb623 |
| hk_ratematch_load | 17,914 | 18,087, 0 | 0 | +517.2 ps | +37.2 ps | +687.9 ps | +50.2 ps | a3cb623 |

Every module in the table passes `make pnr-report`. A module laid out on commit
c933399 has the same RTL in the release tree, because only packages gained
constants since. hk_dma_wr did not close: clock tree synthesis stopped at the
hold buffer limit (4,381 buffers inserted) with −68.5 ps hold at the write data
pins of a fakeregfile_32x46 macro in a client write buffer. The other modules
of `PNR_MODULES` (hk_crc_out, hk_softbuf_ctrl, hk_softbuf_data, hk_enc,
hk_cpl_writer, hk_job_table, hk_map, hk_demap, hk_iter) were not laid out,
because at about 30,000 cells an hour on this machine their layouts did not fit
in the time given to them. Their synthesis figures at the layout build, from
the first stage of the same flow, are in the Layout section of
`doc/verification.rst`.

`make gate` on the release tree synthesizes hk_tdec at the layout build with
its hierarchy kept (535,567 cells). `make gate-reset` passes on that netlist
(Icarus, from X, all 10 control outputs known for the 32 cycles after 16 reset
cycles). `make gate-sim` builds the unit libraries of that netlist in 31 minutes
(3.3 GB at most), but its `top_directed` run on the netlist was stopped after
48 minutes without a result (see Known issues).

## Known issues

Each line is a missing feature, a failing test, an unmet target or a known
weakness, with its reason.

| Item | Reason |
| --- | --- |
| Layout (`make pnr`) | after two attempts, 9 of the 19 modules of `PNR_MODULES` are laid out and pass `make pnr-report`; hk_dma_wr did not close (−68.5 ps hold at a write buffer macro's data pins when clock tree synthesis reached its hold buffer limit), and the other 9 were not laid out for lack of machine time (their synthesis figures at the layout build are in `doc/verification.rst`); the logic of hk_rx and hk_regs_jobq outside their named sub-modules, and the wiring between units, is not laid out by this method |
| Gate-level `top_directed` (`make gate-sim`) | after two attempts the run has no result: the flat netlist could not be built within 8 GB, and the hierarchical build finishes, but its run at -O0, where every flop of the cell models carries its own timing-check notifier, was stopped after 48 minutes of wall time without a result on the release tree |
| Size of hk_regs_jobq | about 130,000 cells at every build, the largest unit at the layout build: every per-slot table is at most 64 × 57 bits, under the 4,096 bits from which the RAM wrapper uses macros, so moving the tables into wrappers saves nothing; result capture from eight writers per slot, 64 ECC counters and 16 ring popcounts take most of the logic |
| Size of hk_rx | most flops are the soft buffer's written flags (12,672 at KMAX = 8,192) and the 64 × 57-bit spill location table in hk_proc_table, which is under the macro limit; the packed refill adds a 64-beat buffer in two fakeregfile_64x64 macros |
| `rst_n` timed before placement | counted as a data input at the 30 % port budget, `rst_n` gives −62.9 ps in the full-size netlist (`make synth` on commit a3cb623) and −73.7 ps in the `hk_rx` unit synthesis at KMAX = 8,192, through `walk_start` to `u_cmb.u_walk.nxt_len_q` (`make synth-unit UNIT=hk_rx KMAX=8192` on commit 00444c0); the reset fans out unbuffered until placement, so the synthesis figures leave it out, and the layouts time it |
| Hard-decision buffers of hk_iter | HD buffers × KMAX bits are kept in flops (24,576 at NUM_MAP = 16), because engines write single bits at interleaved offsets and the RAM wrappers write whole words only |
| hk_iter at NUM_MAP = 16 and KMAX ≤ 4,096 | each systematic channel RAM is then at most 4,096 bits and falls to flops in the wrapper (up to about 49,000 flops) |
| One completion per job | the proofs show at most one record per job, no early slot reuse, and a record within 18 cycles of a job's end at two slots (`jobq_live`, depth 28, under the environment limits stated in `doc/verification.rst`); that every accepted job ends is shown by simulation, the recovery tests and `a_abort_record_in_time` only |
| Kill of a job with a prefetch refill | when a posted job whose prefetch refill is open is aborted or expires, the soft buffer takes the job one cycle after the kill, and the job can complete from the cycle before; a record is still never written under the live read, only because the completion writer lists an ended job one cycle later, so any change to the kill or end timing of the job queue must keep `top_refill_expire` and `top_refill_kill` passing |
| Record of a killed job | a killed job's record waits for its issued reads and writes, so it can come up to DMA_TIMEOUT cycles after the 200 cycles in which its other resources are released, as the specification states |
| Flop array in hk_demap_queue | written without a RAM wrapper, so it carries no reset-quiet assertion; a write in reset does no harm there |
| Closing beat after a complete block | a killed encode job whose tlast beat was already presented still gets a closing beat, as the specification states |
| W channel latency | hk_dma presents the first W beat three cycles after its address handshake; the specification allows four |
