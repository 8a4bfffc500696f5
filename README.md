# Hawkshead-TDEC

Hawkshead-TDEC is a turbo codec subsystem in SystemVerilog for the return-link
line card of a satellite hub. It decodes turbo-coded bursts on up to NUM_MAP
lockstep max-log-MAP engines, demaps QPSK, 8PSK and 16APSK symbols, combines
retransmissions in an ECC-protected soft buffer, and encodes forward-link
blocks. All work comes from descriptor rings in memory, through an APB4
register port and a 128-bit AXI4 master.

This is release 1.0 of the block. Its VERSION register (offset 0x01C) reads
0x00000100, the value that `sw/include/hk_tdec_regs.h` gives as
`HK_VERSION_RESET`. The first feature after the release, radix-4 engines
(build parameter RADIX = 4), is built and tested but not yet closed, because
only part of its layout and none of its full-size synthesis have run (see
Known issues). The
default build stays at RADIX = 2.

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
| Validation of the QPP coefficients as a permutation (F1 coprime to K, F2 divisible by every prime factor of K) | built, unit-tested, tested at the top level |
| QPP address generators for all engines, bank conflict check | built, unit-tested, bounded proofs at 2 and 4 engines |
| Max-log-MAP engine for 4, 8 or 16 states, windows of 32 to 64, NII seeds, termination | built, unit-tested, tested at the top level |
| Half-iteration scheduler, extrinsic memories with SECDED, stop rules | built, decoder-core bench at NUM_MAP 1, 2, 4, 8, 12 and 16, tested at the top level |
| CRC check lane of 8, 16 or 32 bits per cycle by build, output lane, output packing, per-ring statistics | built, unit-tested at each check width, tested at the top level |
| Radix-4 engines (RADIX = 4): two trellis steps per engine and cycle, two QPP generators per engine, decoder memories split by position parity | built, unit-tested, decoder-core bench and top-level tests at five builds bit-exact against the model, bounded proofs of the interleaver at 2 and 4 engines, engine synthesis with its ACS inside one cycle; of its layout only the backward recursion has run, and full-size synthesis has not |
| Forward-link encoder and label stream | built, unit-tested, looped back through AWGN into the decoder at the top level |

Parameters: NUM_MAP (1 to 16, default 8), KMAX (1,024 to 8,192, default
8,192), LLR_W (5 to 8, default 6) and RADIX (2 or 4, default 2). A job decodes
to the same hard decisions, extrinsic values, half-iteration count and record
at both radices. The top-level tests run at eleven builds.

| Build | NUM_MAP | KMAX | LLR_W | RADIX | Top-level tests |
| --- | --- | --- | --- | --- | --- |
| default | 8 | 8,192 | 6 | 2 | every top-level test |
| small (the layout build) | 2 | 2,048 | 6 | 2 | directed, random |
| map1 | 1 | 1,024 | 8 | 2 | directed, random, saturate, global_regs |
| map3 | 3 | 4,096 | 7 | 2 | directed, random, kmax, saturate |
| map12 | 12 | 2,048 | 6 | 2 | directed, random, kmax |
| map16 | 16 | 8,192 | 5 | 2 | directed, random, short, crc_first, saturate, global_regs, crc_cost |
| r4_map8 | 8 | 8,192 | 6 | 4 | directed, random, rings, short, crc_first, saturate, kmax, stop_rules, stop_mirror, stop_limit, qpp, qpp_cases, ecc, recover_ecc_ext, reset, crc_cost, radix_throughput, half_iter |
| r4_map4 | 4 | 8,192 | 6 | 4 | directed, random, radix_throughput |
| r4_map16 | 16 | 8,192 | 8 | 4 | directed, random, short, crc_first, saturate, crc_cost |
| r4_map1 | 1 | 1,024 | 5 | 4 | directed, random, saturate |
| r4_small | 2 | 2,048 | 6 | 4 | directed, random, short, crc_first, saturate |

## Build and test

Every command runs from the repository root. CI runs `.ci/run`, which calls

    make ci RUN_JOBS=N MUTANT_JOBS=N TOP_BUILD_JOBS=M

with N the number of cores, at most eight, and M half of N. The seeds of one test run side by
side, except those of `top_rings` and of `top_r4_map8_rings`, which CI runs as one test per
seed. When ccache is installed (`.ci/run` installs it), the C++ of every Verilator build goes
through it, with the cache in `build/ccache`.

| Target | Runs |
| --- | --- |
| `lint` | Verilator `-Wall` and slang on every lint configuration |
| `test` | every unit test, the model self-tests and the top-level tests, with one PASS, FAIL or KNOWN FAIL line per test and a PASS or FAIL line per shared build, each simulation recording coverage; each test starts once its shared build is made |
| `elab` | Yosys elaboration of every lint configuration, failing on a latch, a combinational loop, or an undriven or multiply driven net |
| `mutants` | the rows of `dv/mutants/mutants.tsv`, each on its own copy of the tree |
| `ci` | the items of `lint`, `test`, `elab`, `mutants` and `formal` in one pool of `RUN_JOBS`, each test once its shared build is made and each mutant after the run of its test, and then `coverage`; each kind prints its own lines and summary and fails on its own failures |
| `coverage` | merges the coverage of `make test` and fails below 90 % of RTL lines or branches or on a cover point of the test plan that was never hit |
| `formal` | every SymbiYosys task of `$(FORMAL)`, failing on a failed, undecided or timed-out proof or an unreached cover |
| `model-target2` | the accuracy target with the float and bit-exact models, outside CI |
| `accuracy-rtl` | 200 frames of target 2 through the RTL against the bit-exact model, outside CI (`RADIX=4` on the r4_map8 build) |
| `soak` | `top_rings` on `SOAK_SEEDS` with `SOAK_JOBS` jobs each (default 10 seeds of 2,000 jobs), outside CI |
| `synth-unit UNIT=<module>` | synthesis and a post-synthesis timing report of one unit (`hk_rx` for the receive path, `hk_dma_rd` and `hk_dma_wr` for the DMA halves), `RADIX=4` for the radix-4 engine |
| `synth` | full-size synthesis and its timing report (`RADIX=4` for the radix-4 build) |
| `pnr`, `pnr-<module>`, `pnr-report` | layout of the layout build (NUM_MAP = 2, KMAX = 2,048, LLR_W = 6) module by module, one module, or the report of the finished layouts (`RADIX=4` for the modules that RADIX changes) |
| `gate` | `top_directed` on the synthesized netlist of the layout build, and a reset from X in Icarus |
| `clean` | removes `build/` |

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
eqy, Python 3 with NumPy, gcc, ccache, Icarus Verilog and the OpenROAD flow for ASAP7.
`synth`, `pnr` and `gate` need `FLOW_HOME` to point at the flow.

A test that fails and is listed in `dv/known_failures.tsv` prints KNOWN FAIL
and does not fail the run. Every such test is also listed below.

## Measured results

Figures from `make test`, `lint`, `elab`, `mutants`, `coverage` and `formal`
are from seed 1 of one run of `.ci/run` on a clean clone of commit a62411d
with an empty HOME, unless a row says otherwise. Later commits change
documents and comments only. `model-target2` and
`soak` were run on commit a3cb623, the release tree, and were not run again on
this tree. The model's decoder has not changed since, while the RTL has (the
job queue, the refill hold, the CRC check lane and the radix-4 work), so the
soak figure describes the release RTL only.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Throughput (target 1): 8PSK, K = 6,144, rate 1/3, six fixed iterations, back-to-back jobs, default build | ≥ 0.58 decoded bits per clock | 0.594, between the first and last of six completion records, DROPPED = 0 | `test` (top_throughput) |
| Accuracy (target 2), bit-exact model against the float model | fixed-point FER at the 1 % point ≤ float FER 0.3 dB lower | 7.2 % at 0.70 dB against 14.5 % at 0.40 dB, 2,000 frames each, with the float model's 1 % point at 0.70 dB (0.8 %) | `model-target2` |
| RTL against the bit-exact model on 200 of the target 2 frames (0.70 dB) | every block and record equal | 200 frames, 0 mismatches, 10 frame errors in both | `accuracy-rtl` |
| The same 200 frames on the r4_map8 build (RADIX = 4), run before the MAP engine and interleaver modules were regrouped (a Yosys equivalence run outside the repository found the regrouped hk_map equal at four builds), not run again on this tree | every block and record equal | 200 frames, 0 mismatches, 10 frame errors in both | `accuracy-rtl RADIX=4` |
| Recovery (target 3), cycles from the event to the error record | ≤ 2,000, other rings continue | read SLVERR 47, read DECERR 47, write time-out 17, soft buffer ECC 293, extrinsic ECC 560, abort 514 | `test` (top_recover_*) |
| Recovery after a tag mismatch, cycles from posting plus the posting limit to the NO_BURST record | ≤ 2,000 | 73 (top_recover_tag_mismatch, records 26 to 72 cycles after the limit), 167 with 28 jobs of seven rings expiring together while the eighth decodes | `test` (top_recover_tag_mismatch, top_recover_expiry_burst) |
| Recovery after a refill with an uncorrectable word, and after a failed refill read | ≤ 2,000 | 414 and 120 | `test` (top_refill_ecc, top_refill_err) |
| Abort done after a ring abort during outstanding output writes | ≤ 2,000 | 438, the ABORTED record after the job's last B response | `test` (top_abort_writes) |
| ABORTED record of an encode job aborted while the modulator holds a label | ≤ 2,000 | 15 cycles after the abort write, the held label kept, the block closed by a tlast beat with tuser set | `test` (top_enc_abort) |
| Throughput, target 1 workload at NUM_MAP = 8, RADIX = 4 | ≥ 0.90 decoded bits per clock | 0.987 | `test` (top_r4_map8_radix_throughput) |
| Throughput, target 1 workload at NUM_MAP = 4, RADIX = 4 | ≥ 0.58 decoded bits per clock | 0.617 | `test` (top_r4_map4_radix_throughput) |
| Half-iteration at K = 6,144, P = 8, W = 64, RADIX = 4 against RADIX = 2 | ≤ 55 % | 51.7 % at the top level (decode-time difference of 4 and 12 half-iterations, 6,872 cycles over 8 half-iterations at RADIX = 2); 442 against 857 cycles (51.6 %) in the decoder-core bench | `test` (top_r4_map8_half_iter, dec_r4_m8_basic) |
| Decode cycles with the CRC stop on against off, block that never passes, K = 8,192 | within 5 % | +0.00 % at P = 8 (RADIX 2 and 4) and at P = 16 (RADIX 2 and 4) | `test` (top_crc_cost, top_map16_crc_cost, top_r4_map8_crc_cost, top_r4_map16_crc_cost) |
| CRC check of K = 8,192 from the context response | keeps pace with a half-iteration | 1,036 cycles at CHK_W = 8, 524 at 16, 268 at 32 | `test` (crc_out, crc_out_chk16, crc_out_chk32) |
| Combine of burst n + 1 while burst n loads, 8PSK, K = 6,144 | the two overlap | 887 cycles with a combine and a load access of different slots together, the second burst at one symbol per cycle | `test` (rx) |
| 8PSK combining at K = 6,144 | one symbol per cycle | 6,148 symbols in 6,148 cycles | `test` (rx) |
| Spill and refill of a maximum-size image (K = 8,192, LLR_W = 6, memory always ready) | | 3,168 words in 1,584 beats, spill 3,171 cycles, refill 3,175 cycles | `test` (rx, spill_time) |
| Label rate while a block is sent | | 1.000 labels per cycle at KMAX = 8,192 | `test` (enc_kmax8192) |
| Radix-4 ACS on LLR_W + 5 bit metrics, after synthesis at the slow corner | one cycle at 480 MHz with ≥ 10 % slack (208.3 ps) | hk_map at RADIX = 4 and the default sizes: register to register +864.4 ps (an LLR lane's scaling product), ports included +471.1 ps; at LLR_W = 8 +827.9 ps, into the forward unit's ACS; the backward recursion alone at the layout build +986.7 ps into its ACS (commit 03235ad, hk_map unchanged since) | `synth-unit UNIT=hk_map RADIX=4`, `UNIT=hk_map_recursion` |
| ACS candidate gap with every LLR saturated, 16 states, from the model on the test stimulus | < half the metric range | 153 of 256 (LLR_W 5), 313 of 512 (6), 1,273 of 2,048 (8) | `test` (top_*saturate) |
| Line and branch coverage of `rtl/` over `make test` | ≥ 90 % each, every test-plan cover point hit | lines 99.0 % (3,208 of 3,240), branches 97.9 % (2,573 of 2,627), all 66 cover points of the test plan hit, no exclusions | `coverage` |
| Planted faults | every row killed, proved equivalent or waived (at most two) | 36 rows: 30 killed (among them the six radix-4 rows 33 to 38), 4 proved equivalent (20, 26 and 28 by SymbiYosys, 24 by eqy), 2 waived (3 and 10) | `mutants` |
| Proofs | every entry passes | 19 entries pass, among them the one-completion proofs, `jobq_live` (record within 18 cycles of a job's end, depth 28) and the radix-4 interleaver proofs at two and four engines | `formal` |
| Tests | every test passes | 197 of 197, no known failures; lint and elab 77 of 77 configurations | `test`, `lint`, `elab` |
| Random soak, eight rings, decode and encode jobs, errors and retransmissions, release tree a3cb623 | every job ends in one correct record | 10 seeds (101 to 110) of 2,000 jobs each, 20,000 records, 1,914,131 checks in 20,685,506 cycles, all pass | `soak` |
| Wall time of `.ci/run` | half an hour on eight cores | 65 min 19 s on a clean clone of commit d88b0b5 with an empty HOME (404 min of user and 14 min of system CPU time), on eight cores shared for its first 44 min with two layouts and a full-size synthesis; the shared builds took most of that time (top_r4_map8 30.6 min); not met, see Known issues. The previous tree's CI run (commit e4cbe7a, phases one after another) took 45 min 29 s | `.ci/run` |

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
its tree. The hk_rx and radix-4 hk_map rows name their commits. The hk_iter,
hk_regs_jobq and hk_dma rows are from commit c933399 or an earlier tree with the same RTL of that
unit (before the per-write ECC injection arming,
the VERSION register and the DMA idle term), and the others from earlier trees
on which the RTL of that unit was as released. The full-size run above is the
figure of the release tree.

| Unit | Cells | Flops | Macros | Register-to-register slack |
| --- | --- | --- | --- | --- |
| hk_map, commit 7914353 | 42,278 | 5,896 | 9 | +1,032.8 ps |
| hk_demap | 50,499 | 4,439 | 0 | +587.5 ps |
| hk_crc_out | 24,681 | 3,478 | 0 | +1,173.6 ps |
| hk_enc | 18,624 | 3,059 | 19 | +749.3 ps |
| hk_iter | 193,216 | 21,979 | 112 | +931.6 ps |
| hk_iter, NUM_MAP = 16 | 293,692 | 35,466 | 112 | +826.3 ps (ports included +210.9 ps) |
| hk_qpp | 11,064 | 884 | 4 | +1,035.3 ps |
| hk_map, RADIX = 4, commit 03235ad | 86,060 | 9,641 | 11 | +864.4 ps (ports included +471.1 ps) |
| hk_map, RADIX = 4, LLR_W = 8, commit 03235ad | 110,774 | 11,577 | 14 | +827.9 ps (ports included +438.5 ps) |
| hk_rx (hk_ratematch and hk_softbuf), KMAX = 1,024, commit 9a9de6f | 84,189 | 13,508 | 10 | +475.3 ps (ports included +241.7 ps) |
| hk_rx, KMAX = 8,192, commit a62411d | 150,096 | 24,420 | 54 | +307.0 ps (ports included +212.3 ps, `rst_n` left out, see Known issues) |
| hk_dma_rd | 16,062 | 2,724 | 0 | +1,005.1 ps |
| hk_dma_wr | 19,940 | 3,259 | 12 | +1,192.2 ps |
| hk_regs_jobq | 130,614 | 15,553 | 12 | +511.6 ps (all paths, `rst_n` included, +89.6 ps) |

## Layout

`make pnr` lays out the layout build (NUM_MAP = 2, KMAX = 2,048, LLR_W = 6)
module by module from `syn/config.mk` and `syn/constraint.sdc`, because the
whole block is far past 40,000 cells (474,853 cells after synthesis at that
build). hk_rx and hk_regs_jobq are past the 60,000 cells that a 24 GB machine
can lay out, so they are laid out as their largest sub-modules, named in
`PNR_MODULES` of `syn/flow.mk`. `make pnr-report` reads the flow's reports
and fails on an unrouted net, a router DRC violation, negative setup or hold
slack at either corner, or a missing or unreadable report. The method and the
unit sizes at the layout build are in the Layout section of
`doc/verification.rst`.

| Module | Cells | Routed nets, unrouted | Router DRC | Setup WC | Hold WC | Setup BC | Hold BC | Tree |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| hk_ring_ctrl | 1,814 | 1,860, 0 | 0 | +285.9 ps | +47.6 ps | +584.8 ps | +59.8 ps | 9a9de6f |
| hk_qpp | 4,515 | 4,646, 0 | 0 | +672.6 ps | +44.8 ps | +766.2 ps | +15.2 ps | c9037fe |
| hk_desc_check | 9,616 | 9,792, 0 | 0 | +394.7 ps | +39.2 ps | +630.3 ps | +50.0 ps | 9a9de6f |
| hk_tag_cam | 6,580 | 6,656, 0 | 0 | +171.4 ps | +26.0 ps | +523.4 ps | +53.0 ps | c933399 |
| hk_job_issue | 7,236 | 7,322, 0 | 0 | +173.3 ps | +36.4 ps | +637.3 ps | +48.5 ps | a3cb623 |
| hk_job_sweep | 9,265 | 9,681, 0 | 0 | +82.5 ps | +29.8 ps | +485.7 ps | +53.1 ps | c933399 |
| hk_dma_rd | 17,395 | 17,733, 0 | 0 | +397.9 ps | +33.3 ps | +667.9 ps | +49.7 ps | a3cb623 |
| hk_ratematch_cmb | 11,856 | 12,305, 0 | 0 | +41.0 ps | +53.6 ps | +526.6 ps | +48.1 ps | e4cbe7a |
| hk_ratematch_load | 18,033 | 18,211, 0 | 0 | +525.1 ps | +57.2 ps | +694.5 ps | +49.5 ps | 03235ad |
| hk_crc_out | 23,750 | 23,829, 0 | 0 | +51.4 ps | +78.7 ps | +475.8 ps | +43.5 ps | 03235ad |

Every module in the table passes `make pnr-report` on the tree in its last
column.

`make pnr RADIX=4` lays out the modules that RADIX changes at the layout build
(`PNR_MODULES_R4`: hk_qpp, hk_map_recursion, hk_map_llr and hk_iter), hk_map
as its backward recursion and its LLR unit because the whole engine is 86,060
cells. Only the recursion has been laid out.

| Module, RADIX = 4 | Cells | Routed nets, unrouted | Router DRC | Setup WC | Hold WC | Setup BC | Hold BC | Tree |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| hk_map_recursion | 18,355 | 18,591, 0 | 0 | +228.6 ps | +67.3 ps | +528.0 ps | +50.8 ps | 1c6f526 |
 The files of hk_tag_cam, hk_job_issue, hk_job_sweep and hk_dma_rd are
unchanged since. hk_ratematch_cmb has changed since (it holds a kill seen during
its context read, one register and its gating). 
hk_enc was laid out on commit 65976cc (32,400 cells, every net routed, no
router DRC violation, setup +114.1 ps at WC and +504.2 ps at BC, hold +43.1 ps
at WC) and fails `make pnr-report` on −10.0 ps hold at BC, from a flop to the
read address pins of a fakeregfile_128x64 macro, whose 50 ps hold time does
not scale with the cells. Hold repair had found no violation on global-route
parasitics, so `syn/config.mk` now gives it a 25 ps margin, and hk_enc has not
been laid out again since. hk_dma_wr did not close in two attempts. The
first stopped at the hold buffer limit of clock tree synthesis with −68.5 ps
hold at the write data pins of a fakeregfile_32x46 macro, which were driven
straight from the module's input ports. Client write data is now registered
ahead of the macros, and the second attempt (hk_dma_wr as in commit 2400bca, with the 25 ps
hold margin) stopped at the same limit after 4,721 hold buffers with −68.9 ps
left at the D pins of those input registers. The module has 2,108 flops fed
from its ports, and each of them needs about 190 ps of delay, because the
clock reaches the flops through the tree's insertion delay while the minimum
input delay of the ports (5 % of the period) is counted from the ideal clock.
In the whole block these inputs come from flops on the same clock tree.
hk_softbuf_ctrl's first layout had not ended when this was written (see Known
issues). The other modules of `PNR_MODULES` (hk_softbuf_data, hk_cpl_writer,
hk_job_table, hk_map, hk_demap, hk_iter) were not laid out, because at about 30,000 cells an
hour on a machine with eight cores, and far less while other builds share it, their layouts
did not fit in the time given to them. Their synthesis figures at the layout
build, from the first stage of the same flow, are in the Layout section of
`doc/verification.rst`.

`make gate` synthesizes hk_tdec at the layout build with its hierarchy kept
and runs two checks on the netlist, outside CI. The figures below are from
commit 9a9de6f, before the MAP engine and interleaver modules were regrouped,
with three cores on a machine shared with CI and a layout run.

| Step | Result | Wall time | Peak memory |
| --- | --- | --- | --- |
| `gate-synth` | 520,620 cells, 70,199 flops, 107 macros, 200 modules | 33 min 55 s | 1.7 GB |
| `gate-sim`, 18 unit libraries at -O1 | built | 21 min 7 s | 2.2 GB (hk_regs_jobq) |
| `gate-sim`, bench | built | 1 min 38 s | 0.7 GB |
| `gate-sim`, `top_directed` on one K = 64 block of the 4-state code | PASS, 34 checks in 3,389 cycles, as many as at RTL | 3.7 s, about 1,000 cycles per second | 29 MB |
| `gate-reset`, Icarus from X | PASS, all 10 control outputs known for the 32 cycles after 16 reset cycles | 70 s compile, 50 s run | 5.2 GB |

Verilator takes its flip-flop models from `dv/gate/hk_gate_flops.v`. With the
PDK's models, which are table primitives, the netlist ran at about 50 cycles
per second and its job had not completed after 22,000 cycles, because
Verilator updates each such flop with a blocking assignment (see the
gate-level section of `doc/verification.rst`).

## Known issues

Each line is a missing feature, a failing test, an unmet target or a known
weakness, with its reason.

| Item | Reason |
| --- | --- |
| Layout (`make pnr`) | 10 of the 19 modules of `PNR_MODULES` pass `make pnr-report` (the table above); hk_enc fails it on −10.0 ps hold at BC (a flop to a macro's address pins, commit 65976cc), and hold repair now has a 25 ps margin; its second layout (commit 02e5323) was stopped in global routing by the memory guard when the builds of a CI run started beside it, and its restart was stopped in detail routing to give that CI run the machine; hk_dma_wr did not close after two attempts, best −68.5 ps hold when clock tree synthesis reached its hold buffer limit (the second attempt −68.9 ps at the input registers' D pins, because 2,108 port-fed flops each need about 190 ps of hold delay against the clock insertion delay); the first layout of hk_softbuf_ctrl (commit 665f7e2) left −96.0 ps setup at the `fill_addr` output port after clock tree synthesis, where the spill location of a refill order was read through a 64-way multiplexer after the order decision; the location is now read a cycle ahead into registers (`make synth-unit UNIT=hk_softbuf_ctrl NUM_MAP=2 KMAX=2048 LLR_W=6`: +440.5 ps at `fill_addr` on commit ee0ec74 against +176.9 ps before, 35,457 cells against 26,643, the worst port path now `evt` at +196.6 ps), and the module has not been laid out again; hk_softbuf_data, hk_cpl_writer, hk_job_table, hk_map, hk_demap and hk_iter have no finished layout for lack of machine time (a layout of about 20,000 cells took 80 min beside CI and another layout, and the layout of hk_cpl_writer on commit ee0ec74 was stopped in global routing to give a CI run the machine); the logic of hk_rx and hk_regs_jobq outside their named sub-modules, and the wiring between units, is not laid out by this method |
| Size of hk_regs_jobq | 117,560 cells at the layout build (`make synth-unit UNIT=hk_regs_jobq NUM_MAP=2 KMAX=2048 LLR_W=6` on commit 9a9de6f, register-to-register slack +488.9 ps), down from about 130,600, against the 60,000 aimed at so that it can be laid out whole; results now pass through the end order queue and are stored a second time in the slot table (1,500 more flops), and the expiry scan's age table, the eight ring register blocks, the completion writer and the two 64-deep hand-over queues take most of the rest, so it is still laid out as its sub-modules |
| Size of hk_rx | most flops are the soft buffer's written flags (12,672 at KMAX = 8,192) and the 64 × 57-bit spill location table in hk_proc_table, which is under the macro limit; the packed refill adds a 64-beat buffer in two fakeregfile_64x64 macros |
| `rst_n` timed before placement | counted as a data input at the 30 % port budget, `rst_n` gives −62.9 ps in the full-size netlist (`make synth` on commit a3cb623) and −76.6 ps in the `hk_rx` unit synthesis at KMAX = 8,192 (`make synth-unit UNIT=hk_rx` on commit a62411d; −193.0 ps on commit 9a9de6f, before the soft buffer's early reads, and +56.6 ps at KMAX = 1,024 there); the reset fans out unbuffered until placement, so the synthesis figures leave it out, and the layouts time it |
| Hard-decision buffers of hk_iter | HD buffers × KMAX bits are kept in flops (24,576 at NUM_MAP = 16), because engines write single bits at interleaved offsets and the RAM wrappers write whole words only |
| hk_iter at NUM_MAP = 16 and KMAX ≤ 4,096 | each systematic channel RAM is then at most 4,096 bits and falls to flops in the wrapper (up to about 49,000 flops) |
| One completion per job | the proofs show at most one record per job, no early slot reuse, and a record within 18 cycles of a job's end at two slots (`jobq_live`, depth 28, under the environment limits stated in `doc/verification.rst`); that every accepted job ends is shown by simulation, the recovery tests and `a_abort_record_in_time` only |
| Record of a killed job | a killed job's record waits for its issued reads and writes, so it can come up to DMA_TIMEOUT cycles after the 200 cycles in which its other resources are released, as the specification states |
| Flop array in hk_demap_queue | written without a RAM wrapper, so it carries no reset-quiet assertion; a write in reset does no harm there |
| Closing beat after a complete block | a killed encode job whose tlast beat was already presented still gets a closing beat, as the specification states |
| CI wall time | `.ci/run` is past the half-hour aim. It now runs one pool (`make ci`) with ccache, and its run on commit d88b0b5 took 65 min 19 s and 418 min of CPU time on a machine shared for its first 44 min with two layouts and a synthesis, against 69 min 59 s and 338 min on commit a62411d under a similar load and 45 min 29 s on commit e4cbe7a. The CPU time went up, not down as estimated from single targets (about 259 min): the cache starts empty on a clean clone, the mutant copies now count coverage, four tests were added, and eight pool jobs that each compile with two or more jobs overload eight cores, so the top_r4_map8 build, which its runs wait for, took 30.6 min. No quiet-machine figure of the pool has been measured. Shared builds at -Os with short runs are a further saving (top_small took 423 s of CPU time to build at -Os and 163 s at -O0), and four lint and elab configurations repeat others exactly (tdec_r4_m8, tdec_r4_m16_llr8, tdec_r4_m1_llr5 and tdec_r4_m2 are top_r4_map8, top_r4_map16, top_r4_map1 and top_r4_small) |
| W channel latency | hk_dma presents the first W beat three cycles after its address handshake; the specification allows four |
| Radix-4 closure | `make synth RADIX=4` (full size) has no result after two runs: the first (commit 03235ad) was stopped by the memory guard at 6.7 GB in its Yosys optimisation passes beside two layouts, and the second (commit e4cbe7a, six cores, started alone) was stopped by the memory guard after 2 h 5 min in ABC technology mapping at about 7 GB, when the builds of a CI run started beside it. hk_map at RADIX = 4 is 86,060 cells at the layout build, past the 60,000 that a 24 GB machine lays out, so `make pnr RADIX=4` lays it out as its backward recursion and its LLR unit (37,895 cells after synthesis); the recursion passes `make pnr-report` (Layout section). The layout of hk_qpp at RADIX = 4 (commit ee0ec74) was stopped in detail routing by the same memory guard and has not been run again; the LLR unit and hk_iter at RADIX = 4 have not been laid out |
| hk_map at RADIX = 2 | the radix-4 work moved the LLR unit into per-lane modules; the radix-2 engine keeps its flops, macros and cycle timing and every test is bit-exact against the model, but it synthesized to 41,380 cells on commit 9a9de6f against 43,558 as released (commit 1c81a6d), an eqy run to prove the two equivalent did not finish, and the regrouped engine of this tree has not been synthesized at RADIX = 2 |
| Trellis neighbour in the MAP checker | the shadow recursion of `hk_map_chk` takes the trellis neighbour of a state from the same package function as the RTL, so a fault in that function is caught by the comparison with the model and by the MAP bench, which checks the function at ν = 2, 3 and 4 against a shift register written in the bench and against the model's trellis, not by the checker |
| Check-lane read of the hard decisions | at CHK_W = 16 and 32 the read is CHK_W/8 byte multiplexers over every HD buffer flop; its timing and area at NUM_MAP = 16 have not been synthesized |
| Prefetch order against a kill | the soft buffer orders a prefetch refill only while the job's kill is low in that cycle, so the kill input reaches the event port without a register. It is the worst port path of `make synth-unit UNIT=hk_rx` at KMAX = 8,192 on commit a62411d, `kill` to `sb_evt_valid`, 621 ps after the input delay with +212.3 ps left, just past the 208.3 ps routing margin (+329.1 ps on commit 9a9de6f, where the bind path to the event port was worse at −19.9 ps) |
| Kill during the rate matcher's context read at the top level | the hang and data corruption of design-review row R10 are shown and fixed in the rx bench; top_abort_burst_window, top_abort_retx_window and top_expiry_burst_window sweep kills around a burst header and pass, but their killed jobs' records come 12 or more cycles after the kill, so none of them lifts a kill before the context answer, and the fix is tested at the unit level only |
| Abort cut-off without a test | the DUP_TAG check of a job of another ring posted in the cycle of an ABORT write, and a job of the aborting ring posted after the write, follow the cut-off of the specification in the RTL and in `a_dup_until_abort` and `a_abort_leaves_lookup`, but no test places such a job at the write |
| Late CRC pass of an aborted job | a decode job whose decoder reports a passing CRC after its ring's abort write is recorded ABORTED with CRC_OK 0, as the specification states, but the pass has already released the process image, so a retransmission of that process starts from zeros; this has been read in the RTL and seen in the job queue bench only |
| ECC_ERR of a late combine read | the soft buffer reports a double-bit error of a combine read only while the slot is bound, so an error in a read taken 0 to 2 cycles before the slot's end would close the slot with no ECC_ERR event (the image is still dropped and ECC_SB_UNCORR counts the word); the rate matcher's load pass makes at least 96 reads after the last combine, so this cannot happen in the block, and no assertion holds that gap |
| Process table write of a dropped bind | a bind dropped by a kill writes the process table after its context answer, which can come after the killed job's record; no job of the same process can be posted in that time, because the context port answers within a few cycles |
| ECC_CORR of a killed job | corrections still queued in the soft buffer when a job is killed are dropped, so the ECC_CORR field of an ABORTED or other killed job's record can count fewer corrected words than the job met |
| End of a dropped slot request | the soft buffer drops a killed job's slot request without an ack, so hk_demap takes the return of `req_ready` after its request as the end of the request and only then releases the job; this holds because the soft buffer serves one request at a time (stated in `hk_bind_if`, held by `a_request_before_release`), and a soft buffer that took a second request before ending the first would break it |
| Soft buffer checks without a test that reaches them | no test arms the soft buffer's ECC injection in the cycle of a scrub or refill write, so only the clean-word half of `a_inject_ld` and `a_inject_fill` has been seen to fire on a planted fault, and no test makes a spill pick a different victim under recency kept at bind alone and recency kept at bind and close |
| TAKE and PASS checks of the rx bench | the bench judges the soft buffer's TAKE of a bound job and its PASS against the kill as the unit registers it, one cycle after the job table raises it, as the architecture states; a TAKE or PASS in the cycle of a raw kill is therefore not flagged for bound jobs (prefetch orders are still checked against the raw kill). The bench applies every event of a clock edge before it frees a job, and `make run-rx` passed at seeds 1 to 40 and `rx_w5` and `rx_w8` at seeds 1 to 8, but CI runs seed 1 only |
| ECC event counts | ECC events are counted from the soft buffer and decoder ports only, because those units own the ECC memories; an assertion (`a_ecc_from_memory_units`) checks that no other unit reports one |
| RING_STATUS.JOBS | slots are released one per cycle, lowest first, so when several slots of a ring become free in one cycle the count steps down over a few cycles |
| `top_stop_mirror` | the case with stability at n and a CRC pass at n + 1 is found by a search with the model, which only succeeds often enough at K = 512, so the mirror case is tested at that size only |
| `top_refill_window` | kills the job by ring abort only, because the specification gives expiry a window of 64 cycles that a test cannot place on one cycle; `top_refill_expire` covers expiry |
