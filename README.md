# Hawkshead-TDEC

Hawkshead-TDEC is a turbo codec subsystem in SystemVerilog for the return-link
line card of a satellite hub. It decodes turbo-coded bursts on up to NUM_MAP
lockstep max-log-MAP engines, demaps QPSK, 8PSK and 16APSK symbols, combines
retransmissions in an ECC-protected soft buffer, and encodes forward-link
blocks. All work comes from descriptor rings in memory, through an APB4
register port and a 128-bit AXI4 master.

This is release 1.0 (the VERSION register at offset 0x01C reads 0x00000100,
`HK_VERSION_RESET`). Radix-4 engines (RADIX = 4), the first feature after the
release, are built and tested, and every unit that RADIX changes has been
synthesized alone at full size and laid out at the layout build under the
present port budget. The cell count of the radix-4 engine still misses its
target (Known issues). The default build stays at RADIX = 2.
Double-binary constituent codes, the next feature, are built and tested. The
encoder encodes them at every build, and every RADIX = 4 build decodes them,
where CONFIG.DB reads 1. At RADIX = 2 a double-binary decode descriptor ends
INVALID with code 19. The specification is
`doc/interface.rst`, the microarchitecture `doc/architecture.rst` and the
design review `doc/design_review.rst`. `doc/verification.rst` describes the
tests, proofs and planted faults and gives the details behind every figure
below. Software uses the register header `sw/include/hk_tdec_regs.h`.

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

Every feature is built. "Tested" means unit-tested and tested at the top level.

| Feature | State |
| --- | --- |
| Eight job rings, descriptor fetch and validation, tag lookup, completions, interrupts, abort, posting limit to within 64 cycles | tested, with one-completion and record-time proofs |
| AXI4 master, 16 reads and 8 writes live, 4 KB splits, time limits, errors charged to jobs | tested |
| Demapper for QPSK, 8PSK and 4+12 16APSK with programmable labels and ring ratio | tested |
| Rate recovery with programmable sub-block permutation, K0, filler and tails | tested |
| Soft combining with saturation in four SECDED-protected slot banks, process table | tested |
| Spill and refill of soft buffer images over DMA, two code words per beat (one at LLR_W = 8) | tested |
| Validation of the QPP coefficients as a permutation (F1 coprime to K, F2 divisible by every prime factor of K) | tested |
| QPP address generators for all engines, bank conflict check | unit-tested, with bounded proofs at 2 and 4 engines |
| Max-log-MAP engine for 4, 8 or 16 states, windows of 32 to 64, NII seeds, termination | tested |
| Half-iteration scheduler, extrinsic memories with SECDED, stop rules | tested, also in the decoder-core bench at NUM_MAP 1, 2, 4, 8, 12 and 16 |
| CRC check lane of 8, 16 or 32 bits per cycle by build, output lane, output packing, per-ring statistics | tested at each check width |
| Radix-4 engines (RADIX = 4): two trellis steps per engine and cycle, two QPP generators per engine, decoder memories split by position parity | tested bit-exact against the model at five builds, but not closed (see Known issues) |
| Forward-link encoder and label stream | tested, and looped back through AWGN into the decoder |
| Double-binary constituent codes (descriptor flag DB): encoding at every build, decoding with symbol-level exchange at every RADIX = 4 build (third extrinsic halves with SECDED, SWAP multiplexers, couple segments, windows and tails) | tested bit-exact against the model at the unit and top level at five radix-4 builds, encoding looped back through AWGN into the decoder, the QPP mode with bounded proofs at 2 and 4 engines, but not closed (see Known issues) |

Parameters: NUM_MAP (1 to 16, default 8), KMAX (1,024 to 8,192, default
8,192), LLR_W (5 to 8, default 6) and RADIX (2 or 4, default 2). A job decodes
to the same hard decisions, extrinsic values, half-iteration count and record
at both radices. The top-level tests run at eleven builds.

| Build | NUM_MAP | KMAX | LLR_W | RADIX | Top-level tests in CI | Also in `make regress` |
| --- | --- | --- | --- | --- | --- | --- |
| default | 8 | 8,192 | 6 | 2 | every top-level test of the default build, db_config among them | the long forms of the rings tests, of three abort and expiry sweeps and of four kill and abort tests, and the three soak tests |
| small (the layout build) | 2 | 2,048 | 6 | 2 | directed, random, db_encode, db_invalid, db_config | |
| map1 | 1 | 1,024 | 8 | 2 | directed, random, db_config, spill_width | saturate, global_regs |
| map3 | 3 | 4,096 | 7 | 2 | directed, random, db_config, spill_width | kmax, saturate |
| map12 | 12 | 2,048 | 6 | 2 | directed, random, db_config | kmax |
| map16 | 16 | 8,192 | 5 | 2 | directed, random, db_config, crc_cost, spill_width | short, crc_first, saturate, global_regs, crc_cost_full |
| r4_map8 | 8 | 8,192 | 6 | 4 | directed, random, rings, short, crc_first, saturate, kmax, stop_rules, stop_mirror, stop_limit, qpp, qpp_cases, ecc, recover_ecc_ext, reset, crc_cost, radix_throughput, half_iter, binary_couple, and the DB tests directed, random, loopback, mixed, short, crc_first, puncture, saturate, abort_writes, refill_ecc, ecc, throughput and half_iter | the long forms of rings and db_random |
| r4_map4 | 4 | 8,192 | 6 | 4 | directed, random, radix_throughput, db_directed | |
| r4_map16 | 16 | 8,192 | 8 | 4 | directed, random, crc_cost, db_directed | short, crc_first, saturate, db_saturate, crc_cost_full |
| r4_map1 | 1 | 1,024 | 5 | 4 | directed, random, db_directed, db_random | saturate, db_saturate |
| r4_small | 2 | 2,048 | 6 | 4 | directed, random, db_encode, db_invalid, global_regs, db_directed, db_random | short, crc_first, saturate, db_short, db_saturate |

## Build and test

Every command runs from the repository root. CI runs `.ci/run`, which calls

    make ci RUN_JOBS=N MUTANT_JOBS=N TOP_BUILD_JOBS=M

with N the number of cores, at most eight, and M half of N, rounded up.

| Target | Runs |
| --- | --- |
| `lint` | Verilator `-Wall` and slang on every lint configuration |
| `test` | every unit test, the model self-tests and the top-level tests, with one PASS, FAIL or KNOWN FAIL line per test and a PASS or FAIL line per shared build, each simulation of a counted build recording coverage. Each test starts once its shared build is made |
| `elab` | Yosys elaboration of every lint configuration, failing on a latch, a combinational loop, or an undriven or multiply driven net |
| `mutants` | the rows of `dv/mutants/mutants.tsv`, each on its own copy of the tree |
| `ci` | the items of `lint`, `test`, `elab`, `mutants` and `formal` in one pool of `RUN_JOBS`, each test once its shared build is made and each mutant after the run of its test, and then `coverage`. Each kind prints its own lines and summary and fails on its own failures |
| `coverage` | merges the coverage of the counted builds (listed in `doc/verification.rst`, Coverage) and fails below 90 % of RTL lines or branches or on a cover point of the test plan that was never hit |
| `regress` | everything that `ci` runs, and beside it the tests of `REGRESS_TESTS`, outside CI: the long forms of the tests that CI runs short (the 200-job rings tests and the full decoder benches among them), the tests of the smaller top-level builds that CI leaves out, and the soak of ring traffic with aborts, bus errors, expiry and resets (`top_soak_1` to `_3`). The last whole run on record passed on commit f75d664, before the soak was added, and the three soak tests passed on commit 4e39cdc |
| `formal` | every SymbiYosys task of `$(FORMAL)`, failing on a failed, undecided or timed-out proof or an unreached cover |
| `model-target2` | the accuracy target with the float and bit-exact models, outside CI |
| `model-db-target` | the double-binary accuracy target with the float and bit-exact models, outside CI |
| `accuracy-rtl` | 200 frames of target 2 through the RTL against the bit-exact model, outside CI (`RADIX=4` on the r4_map8 build) |
| `accuracy-rtl-db` | 200 frames of the double-binary accuracy workload through the r4_map8 build against the bit-exact model, outside CI |
| `eqv-map-r2` | proof that hk_map at RADIX = 2 equals the released engine, at LLR_W = 5, 6 and 8, outside CI |
| `soak` | `top_rings` on `SOAK_SEEDS` with `SOAK_JOBS` jobs each (default 10 seeds of 2,000 jobs), outside CI |
| `synth-unit UNIT=<module>` | synthesis and a post-synthesis timing report of one unit (`hk_rx` for the receive path, `hk_dma_rd` and `hk_dma_wr` for the DMA halves), `RADIX=4` for the radix-4 engine |
| `synth` | full-size synthesis and its timing report (`RADIX=4` for the radix-4 build) |
| `pnr`, `pnr-<module>`, `pnr-report` | layout of the layout build (NUM_MAP = 2, KMAX = 2,048, LLR_W = 6) module by module, one module, or the report of the finished layouts (`RADIX=4` for the modules that RADIX changes) |
| `pnr-block` | placement of the whole block at the layout build from the synthesis of `gate`, timed with placement parasitics, so that paths between units are timed whole |
| `gate` | `top_directed` on the synthesized netlist of the layout build, and a reset from X in Icarus |
| `clean` | removes `build/` |

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
eqy, Python 3 with NumPy, gcc, ccache, Icarus Verilog and the OpenROAD flow for ASAP7.
`synth`, `pnr` and `gate` need `FLOW_HOME` to point at the flow.

A test that fails and is listed in `dv/known_failures.tsv` prints KNOWN FAIL
and does not fail the run. Every such test is also listed under Known issues.
The list is empty on this tree.

## Measured results

Figures from `make test`, `lint`, `elab`, `mutants`, `coverage` and `formal`
are from seed 1 of one run of `.ci/run` on a clean clone of commit 3c4039d
with an empty HOME, pinned to two cores (`taskset -c 0,1`) on an otherwise
idle machine, unless a row says otherwise. Later commits change documents only.
The recovery cases and the figures without a target of their own are in
`doc/verification.rst`.

| Target | Figure | Measured | Make target |
| --- | --- | --- | --- |
| Throughput (target 1), default build, W = 64 and a 24-bit CRC without STOP_CRC | ≥ 0.58 decoded bits per clock | 0.594, between the first and last of six completion records, DROPPED = 0 | `test` (top_throughput) |
| Accuracy (target 2), bit-exact model against the float model | fixed-point FER at the 1 % point ≤ float FER 0.3 dB lower | 7.20 % at 0.70 dB against 14.5 % at 0.40 dB, 2,000 frames each, with the float model's 1 % point at 0.70 dB (0.80 %), on commit d623bc7. With every frame run to 16 half-iterations (`FER_ARGS="--stop-crc 0"`) 7.45 % against 14.55 % | `model-target2` |
| Double-binary accuracy, bit-exact model against the float model with symbol-level exchange (QPSK, rate 1/3, K = 1,024, ν = 3, eight iterations) | fixed-point FER at the float model's 1 % point ≤ float FER 0.3 dB lower | 5.95 % at 0.80 dB against 8.30 % at 0.50 dB, 2,000 frames each, with the float model's 1 % point at 0.80 dB, SCALE 11 and a CRC stop within 16 half-iterations (6.75 % against 8.65 % with the limit only), commits be15d18 and b96cb43 | `model-db-target` |
| Double-binary accuracy through the RTL: 200 of its frames (0.80 dB) on r4_map8 against the bit-exact model | every block and record equal | 0 mismatches, 12 frame errors in both, on commit c9a9d0d | `accuracy-rtl-db` |
| Double-binary throughput, target 1 workload with a DB code, NUM_MAP = 8, RADIX = 4 | ≥ 0.90 decoded bits per clock | 0.988, on commit c9a9d0d | `test` (top_r4_map8_db_throughput) |
| Double-binary half-iteration at K = 6,144, P = 8, W = 64, against the binary radix-4 one | within 2 % | 3,568 against 3,546 cycles (+0.6 %), on commit c9a9d0d | `test` (top_r4_map8_db_half_iter) |
| Radix-4 ACS with DB labels, and hk_map at RADIX = 4 with DB against 86,060 cells without | one cycle at 480 MHz with ≥ 10 % slack (208.3 ps), about 15 % more cells at most | +906.4 ps register to register, met. 113,812 cells (+32.2 %), missed, with the double-binary inputs free, commit f14bb7a | `synth-unit UNIT=hk_map RADIX=4` |
| Target 2 through the RTL: 200 of its frames (0.70 dB) against the bit-exact model | every block and record equal | 0 mismatches, 10 frame errors in both, at RADIX = 2 and on r4_map8 at RADIX = 4, on commit cee4166 | `accuracy-rtl`, `accuracy-rtl RADIX=4` |
| Recovery (target 3), cycles from the event to the error record | ≤ 2,000, other rings continue | 562 at worst (extrinsic ECC), with every case in `doc/verification.rst` | `test` (top_recover_* and others) |
| Radix-4 throughput, target 1 workload, NUM_MAP = 8 | ≥ 0.90 decoded bits per clock | 0.987 | `test` (top_r4_map8_radix_throughput) |
| Radix-4 throughput, target 1 workload, NUM_MAP = 4 | ≥ 0.58 decoded bits per clock | 0.617 | `test` (top_r4_map4_radix_throughput) |
| Radix-4 half-iteration at K = 6,144, P = 8, W = 64, against RADIX = 2 | ≤ 55 % | 51.7 % at the top level (decode-time difference of 4 and 12 half-iterations, 6,872 cycles over 8 half-iterations at RADIX = 2), and 442 against 857 cycles (51.6 %) in the decoder-core bench | `test` (top_r4_map8_half_iter, dec_r4_m8_basic) |
| hk_iter at RADIX = 4 with the double-binary third halves, full size | cells, macros and register-to-register slack given, no negative setup slack | 220,067 cells, 160 macros, +773.8 ps register to register, +198.8 ps over all paths but `rst_n` at WC, tree 5aad301 | `synth-unit UNIT=hk_iter RADIX=4` |
| Full-size synthesis at RADIX = 4, hierarchy kept | synthesized and timed at 480 MHz | 1,760,969 cells, 183,540 flops, 349 macros, 313,266 µm², +331.4 ps register to register at WC, +376.7 ps input to register, +201.0 ps register to output, no input-to-output path, on commit 75716d0 | `synth RADIX=4 SYNTH_HIERARCHICAL=1` |
| Radix-4 ACS on LLR_W + 5 bit metrics, after synthesis at the slow corner | one cycle at 480 MHz with ≥ 10 % slack (208.3 ps) | met at LLR_W = 6 with the couple path (tree 644ccd9), and at LLR_W = 8 and in the backward recursion alone on the engine before the couple path (commit 03235ad), with the slacks in `doc/verification.rst`, Synthesis | `synth-unit UNIT=hk_map RADIX=4`, `UNIT=hk_map_recursion` |
| Line and branch coverage of `rtl/` | ≥ 90 % each, every test-plan cover point hit | lines 99.2 % (3,410 of 3,438), branches 98.4 % (2,746 of 2,791), all 88 cover points hit, no exclusions | `coverage` |
| hk_map at RADIX = 2 against the released engine (commit 1c81a6d) | sequentially equivalent | proved at LLR_W = 5, 6 and 8 on commit b5b220b, the last change to the engine (6 min 45 s), and before it on commits f14bb7a, 7b278b2 and d14af43 | `eqv-map-r2` |
| Planted faults | every row killed, proved equivalent or waived (at most two) | 43 rows: 35 killed, 6 proved equivalent, 2 waived | `mutants` |
| Proofs | every entry passes | 25 entries pass | `formal` |
| Tests | every test passes | 253 of 253, no known failures, and lint and elab 73 of 73 configurations | `test`, `lint`, `elab` |
| CPU and wall time of `.ci/run`, clean clone, empty HOME | < 110 min CPU time, < 60 min on two cores | 59 min 26 s on two cores (`taskset -c 0,1`), met, and 118.3 min CPU time (111.7 user, 6.6 system), missed, on commit 3c4039d | `.ci/run` |

## Layout

`make pnr` lays out the layout build (NUM_MAP = 2, KMAX = 2,048, LLR_W = 6)
unit by unit, because the whole block is far past 40,000 cells. hk_rx and
hk_regs_jobq are laid out as their largest sub-modules, and so is hk_map at
RADIX = 4. Each port of a unit is given half the period
(`syn/constraint.sdc`), so two layouts never accept more than one period
between two units. The read addresses of the hard-decision lanes leave
hk_crc_out straight from a flop, so hk_crc_out is held to 0.2 of the period on
them and hk_iter is given the other 0.8 ("read addresses split"). A path from
an input port straight to an output port is left to `make pnr-block`, which
places the whole block and times it. That run does not close (Known issues).
Every row was laid out under these constraints on the tree in the last column
and routed every net with no router DRC violation, and every row passed
`make pnr-report`.
Slack is over all paths that the constraints time, ports included. The
method, the unit sizes, the runs that failed and the figures behind this table
are in `doc/verification.rst` (Layout).

| Module | Cells | Setup WC | Hold WC | Setup BC | Hold BC | Port budget | Tree |
| --- | --- | --- | --- | --- | --- | --- | --- |
| hk_ring_ctrl | 1,810 | +395.4 ps | +52.9 ps | +744.9 ps | +24.3 ps | half | 0c793ae |
| hk_qpp | 4,596 | +146.6 ps | +60.5 ps | +630.0 ps | +23.1 ps | half | 644ccd9 |
| hk_desc_check | 9,644 | +336.9 ps | +49.2 ps | +726.9 ps | +22.2 ps | half | 644ccd9 |
| hk_tag_cam | 6,561 | +222.2 ps | +47.2 ps | +646.0 ps | +18.4 ps | half | 644ccd9 |
| hk_job_issue | 15,085 | +76.9 ps | +64.1 ps | +585.8 ps | +29.5 ps | half | 9879ddf |
| hk_job_sweep | 8,577 | +17.0 ps | +83.7 ps | +553.0 ps | +37.6 ps | half | 9879ddf |
| hk_dma_rd | 18,940 | +36.4 ps | +59.4 ps | +570.0 ps | +25.6 ps | half | 1c24df4 |
| hk_ratematch_cmb | 12,127 | +36.2 ps | +57.7 ps | +559.0 ps | +26.7 ps | half | 41ba59a |
| hk_ratematch_load | 17,726 | +187.0 ps | +60.2 ps | +612.0 ps | +29.1 ps | half | 72475c8 |
| hk_crc_out | 23,122 | +65.8 ps | +57.8 ps | +327.0 ps | +26.1 ps | half, read addresses split | 8705b3a |
| hk_dma_wr | 23,842 | +62.4 ps | +42.5 ps | +537.3 ps | +18.9 ps | half | 72475c8 |
| hk_map | 41,776 | +199.8 ps | +68.2 ps | +572.8 ps | +24.8 ps | half | f14bb7a |
| hk_softbuf_ctrl | 34,085 | +22.9 ps | +52.9 ps | +530.5 ps | +22.2 ps | half | 75716d0 |
| hk_cpl_writer | 24,147 | +144.7 ps | +62.0 ps | +606.2 ps | +26.9 ps | half | 9879ddf |
| hk_demap | 49,032 | +233.7 ps | +50.5 ps | +674.0 ps | +18.8 ps | half | 48e30c2 |
| hk_softbuf_data | 28,304 | +41.1 ps | +38.6 ps | +517.1 ps | +18.7 ps | half | 48e30c2 |
| hk_enc | 29,418 | +71.6 ps | +56.0 ps | +593.0 ps | +7.3 ps | half | f14bb7a |
| hk_job_table | 30,863 | +81.1 ps | +55.1 ps | +605.4 ps | +23.1 ps | half | 75716d0 |
| hk_iter | 55,098 | +56.2 ps | +44.3 ps | +573.1 ps | +22.7 ps | half, read addresses split | 8705b3a |
| hk_map_recursion (RADIX = 4) | 23,559 | +37.8 ps | +48.8 ps | +566.0 ps | +21.9 ps | half | 0c793ae |
| hk_qpp (RADIX = 4) | 6,261 | +72.7 ps | +55.9 ps | +599.6 ps | +17.9 ps | half | 4ed77c3 |
| hk_map_llr (RADIX = 4) | 50,143 | +9.2 ps | +55.3 ps | +508.5 ps | +24.6 ps | half | c2d380a |
| hk_iter (RADIX = 4) | 57,520 | +48.1 ps | +32.4 ps | +559.3 ps | +9.2 ps | half, read addresses split | 48e30c2 |

## Gate-level checks

`make gate` synthesizes hk_tdec at the layout build with its hierarchy kept and
checks the netlist, outside CI. Both checks pass on the netlist of commit
75716d0 (40 min 46 s, peak 5.4 GB), the last change to the RTL, as they did on
commit c2d380a, whose RTL is that of commit b5b220b. The runs on earlier trees
are recorded in `doc/verification.rst` (Gate-level checks).

| Step | Result |
| --- | --- |
| `gate-sim`, `top_directed`, commit 75716d0 | PASS, 34 checks in 3,389 cycles, as many as at RTL |
| `gate-reset`, Icarus from X, commit 75716d0 | PASS, the 10 control outputs as specified from X through a reset of one cycle, the first cycle after it and 32 cycles more |

## Known issues

Each line is a missing feature, a failing test, an unmet target or a known
weakness, with its reason. The details are in `doc/verification.rst` (Known
issues in detail).

| Item | Reason |
| --- | --- |
| Cells of hk_map at RADIX = 4 | with its double-binary inputs free the engine has 113,812 cells on commit f14bb7a, 32.2 % more than its 86,060 cells without the couple path, against a target of about 15 % |
| Timing of the whole block | the placed block (`make pnr-block`, commit 75716d0, fourth run) misses setup at WC by 944.7 ps register to register, inside hk_iter from the lane select of hk_iter_stop into the check-lane read of hk_iter_hd, more than 1,000 ps of it slew buffers that this run does not repair (hk_iter passes in its own layout). Between units the worst are the abort flag of hk_ring_ctrl through the tag lookup and the abort walk into the staged records of hk_job_end (−722.1 ps) and the end flags of hk_job_table into the read addresses of hk_dma (−404.7 ps). `m_axi_arready` misses into the read address register of hk_dma (−403.1 ps), and `rst_n` reaches the handshake ports with −699.7 ps. The path from the abort flags of hk_job_table that ended the third run (−1,053.2 ps) is gone. After four runs the block is not closed at 480 MHz (`doc/verification.rst`, Placed block) |
| Size of hk_regs_jobq | still past the size aimed at so that it can be laid out whole, so it is laid out as its sub-modules |
| Size of hk_rx | most flops are the soft buffer's written flags and the spill location table, and the packed refill adds a buffer in two macros |
| `rst_n` timed before placement | it fans out unbuffered until placement, so the synthesis figures leave it out (as a data input it has negative slack there), and the layouts time it |
| Hard-decision buffers of hk_iter | kept in flops, because engines write single bits at interleaved offsets and the RAM wrappers write whole words only |
| hk_iter at NUM_MAP = 16 | its bank RAMs fall to flops in the wrapper at KMAX ≤ 4,096, and at RADIX = 4 at every KMAX, so that build of hk_iter has not been timed |
| One completion per job | at most one record per job, no early slot reuse and a bounded record time are proved, but that every accepted job ends is shown in simulation only |
| Release bound of a killed job | the top-level tests read RING_STATUS in exactly the cycle from which the specification stops counting the aborted ring's jobs, but they bound the other slot releases of those cycles from the completion writes that they see, a bound that can exceed the true count when writes of several rings end together, and a completion write that exceeds its time limit is not covered |
| Record of a killed job | it waits for the job's issued reads and writes and for the records of its ring that are written before it, so it can come well after the 200 cycles in which the units let the job go, and the job keeps its slot until then, as specified |
| Area of hk_job_issue | its two hand-over lists keep next and previous links for every job slot, so its layout on tree 9879ddf has 15,085 cells against 7,236 with the former queues (tree a3cb623) |
| Flop array in hk_demap_queue | written without a RAM wrapper, so it carries no reset-quiet assertion, and a write in reset does no harm there |
| Closing beat after a complete block | a killed encode job whose tlast beat was already presented still gets a closing beat, as the specification states |
| CI time | `.ci/run` on a clean clone of commit 3c4039d, pinned to two cores (`taskset -c 0,1`), empty HOME, passed in 59 min 26 s with 118.3 min of CPU time (111.7 user, 6.6 system) on an otherwise idle machine, 8.3 min over the 110 min budget. The wall time is within its 60 min here, but a machine up to 1.8 times slower would not keep it. By kind the pool took 43.0 min for the shared builds, 40.4 min for the tests, 14.4 min for the mutants, 10.0 min for the proofs, 6.1 min for elaboration and 4.0 min for lint (`doc/verification.rst`, CI run) |
| W channel latency | hk_dma presents the first W beat three cycles after its address handshake, where the specification allows four |
| ECC injection in a double-binary job | it always reaches the third half when a DB couple writes it, so the even and odd halves are injected in binary jobs only |
| Planted faults in the double-binary logic of hk_iter | no mutant row lies on it, because rows 39 to 44 were drawn before hk_iter took double-binary jobs |
| Check-lane read of the hard decisions | at CHK_W = 16 and 32 it is CHK_W/8 byte multiplexers over every HD buffer flop, timed in hk_iter_hd alone at NUM_MAP = 16 but not in the whole hk_iter |
| Prefetch order against a kill | the soft buffer orders a prefetch refill only while the job's kill is low in that cycle, so the kill reaches the event port without a register |
| Kill during the rate matcher's context read at the top level | the case of design-review row R10 cannot occur at the top level, where a kill is held until the job's record is written, so it is tested in the rx bench only |
| Process table write of a dropped bind | it can come after the killed job's record, which is safe because the context port answers within a few cycles |
| TAKE and PASS checks of the rx bench | the bench judges them for bound jobs against the kill as the unit registers it, as the architecture states, so one in the cycle of a raw kill is not flagged |
| ECC event counts | counted from the soft buffer and decoder ports only, because those units own the ECC memories, and `a_ecc_from_memory_units` checks that no other unit reports one |
| Counter clear against a count | the specification gives the outcome of a write of DROPPED, a counter or STAT_CLEAR in the cycle of a count but not the cycle in which a count occurs, so `top_meet_count` checks that outcome only to within a cycle |
| `top_stop_mirror` | the mirror case is found by a model search that only succeeds often enough at K = 512, so it is tested at that size only |
| `top_refill_window` | kills by ring abort only, because the specification gives expiry a window of 64 cycles that a test cannot place on one cycle, and `top_refill_expire` covers expiry |
