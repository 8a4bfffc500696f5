# Hawkshead-TDEC

Hawkshead-TDEC is a turbo codec subsystem in SystemVerilog for the return-link
line card of a satellite hub. It decodes turbo-coded bursts on up to NUM_MAP
lockstep max-log-MAP engines, demaps QPSK, 8PSK and 16APSK symbols, combines
retransmissions in an ECC-protected soft buffer, and encodes forward-link
blocks. All work comes from descriptor rings in memory, through an APB4
register port and a 128-bit AXI4 master.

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
| Eight job rings, descriptor fetch and validation, tag lookup, completions, interrupts, abort | built, unit-tested, tested at the top level, one-completion proof |
| AXI4 master, 16 reads and 8 writes live, 4 KB splits, time limits, errors charged to jobs | built, unit-tested, tested at the top level |
| Demapper for QPSK, 8PSK and 4+12 16APSK with programmable labels and ring ratio | built, unit-tested, tested at the top level |
| Rate recovery with programmable sub-block permutation, K0, filler and tails | built, unit-tested, tested at the top level |
| Soft combining with saturation in four SECDED-protected slot banks, process table | built, unit-tested, tested at the top level |
| Spill and refill of soft buffer images over DMA | built, unit-tested, tested at the top level |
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
| small (the layout build) | 2 | 2,048 | 5 | directed, random |
| map1 | 1 | 1,024 | 8 | directed, random, saturate |
| map3 | 3 | 4,096 | 7 | directed, random, kmax, saturate |
| map12 | 12 | 2,048 | 6 | directed, random, kmax |
| map16 | 16 | 8,192 | 5 | directed, random, short, crc_first, saturate |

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
| `synth`, `pnr` | full-size synthesis, and layout at NUM_MAP = 2, KMAX = 2,048 |
| `clean` | removes `build/` |

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
eqy, Python 3 with NumPy, gcc and the OpenROAD flow for ASAP7.

A test that fails and is listed in `dv/known_failures.tsv` prints KNOWN FAIL
and does not fail the run. Every such test is also listed below.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Throughput (target 1): 8PSK, K = 6,144, rate 1/3, six fixed iterations, back-to-back jobs, default build | ≥ 0.58 decoded bits per clock | 0.594, between the first and last of six completion records, DROPPED = 0 | `test` (top_throughput) |
| Accuracy (target 2), bit-exact model against the float model | fixed-point FER at the 1 % point ≤ float FER 0.3 dB lower | 7.2 % at 0.70 dB against 14.5 % at 0.40 dB, 2,000 frames each | `model-target2` |
| RTL against the bit-exact model on 200 of the target 2 frames (0.70 dB) | every block and record equal | 200 frames, 0 mismatches, 10 frame errors in both | `accuracy-rtl` |
| Recovery (target 3), cycles from the event to the error record, worst of seeds 1 and 2 | ≤ 2,000, other rings continue | read SLVERR 45, read DECERR 45, write time-out 17, soft buffer ECC 293, extrinsic ECC 560, tag mismatch 1,078, abort 433 | `test` (top_recover_*) |
| Recovery after a refill with an uncorrectable word, and after a failed refill read | ≤ 2,000 | 494 and 184 | `test` (top_refill_ecc, top_refill_err) |
| Abort done after a ring abort during outstanding output writes | ≤ 2,000 | 492, the ABORTED record after the job's last B response | `test` (top_abort_writes) |
| 8PSK combining at K = 6,144 | one symbol per cycle | 6,148 symbols in 6,148 cycles | `test` (rx) |
| Label rate while a block is sent | | 1.000 labels per cycle at KMAX = 8,192 | `test` (enc_kmax8192) |
| ACS candidate gap with every LLR saturated, 16 states, from the model on the test stimulus | < half the metric range | 153 of 256 (LLR_W 5), 313 of 512 (6), 1,273 of 2,048 (8) | `test` (top_*saturate) |
| Line and branch coverage of `rtl/` over `make test` | ≥ 90 % each, every test-plan cover point hit | lines 98.8 % (2,434 of 2,464), branches 97.0 % (1,912 of 1,972), all 51 cover points hit, no exclusions | `coverage` |
| Planted faults | every row killed, proved equivalent or waived (at most two) | 30 rows: 24 killed, 4 proved equivalent (20, 26 and 28 by SymbiYosys, 24 by eqy), 2 waived (3 and 10) | `mutants` |

### Synthesis at the slow corner (2,083 ps clock)

The full-size figures come from `make synth` (NUM_MAP = 8, KMAX = 8,192,
LLR_W = 6) on the tree before spill and refill and before the fix of the
ring register write checks. It has not been rerun since.

| Figure | Measured |
| --- | --- |
| Cells, flops, macros | 857,691, 120,051, 282 |
| Area | 196,086 µm² |
| Worst setup slack, register to register | +126.9 ps (hk_softbuf, bank address to `read_written_q`) |
| Worst setup slack, all paths | −280.0 ps (`pwdata` to `pslverr` in hk_regs_jobq, since fixed in the RTL, see below) |

Worst register-to-register slack of each unit inside the full-size netlist:
hk_softbuf +126.9 ps, hk_regs_jobq +221.6, hk_ratematch +254.1, hk_enc +270.1,
hk_crc_out +308.8, hk_demap +314.1, hk_iter +554.9, hk_dma +651.7,
hk_map +651.8, hk_qpp +770.2 (`make synth`).

Each unit alone (`make synth-unit UNIT=<module>`, default parameters unless
named):

| Unit | Cells | Flops | Macros | Register-to-register slack |
| --- | --- | --- | --- | --- |
| hk_map | 42,278 | 5,896 | 9 | +1,032.8 ps |
| hk_demap | 50,499 | 4,439 | 0 | +587.5 ps |
| hk_crc_out | 24,681 | 3,478 | 0 | +1,173.6 ps |
| hk_enc | 18,624 | 3,059 | 19 | +749.3 ps |
| hk_iter | 195,475 | 23,545 | 112 | +968.9 ps |
| hk_iter, NUM_MAP = 16 | 1,598,011 | 333,433 | 64 | +818.4 ps |
| hk_qpp | 11,064 | 884 | 4 | +1,035.3 ps |
| hk_rx (hk_ratematch and hk_softbuf, KMAX = 1,024, with spill and refill) | 111,305 | 19,494 | 52 | +429.9 ps (all paths −218.5 ps, see Known issues) |
| hk_dma_rd | 16,062 | 2,724 | 0 | +1,005.1 ps |
| hk_dma_wr | 19,940 | 3,259 | 12 | +1,192.2 ps |
| hk_regs_jobq, with the ring register fix | 131,499 | 15,960 | 12 | +462.3 ps (all paths +120.4 ps) |

## Known issues

Each line is a missing feature, a failing test, an unmet target or a known
weakness, with its reason.

| Item | Reason |
| --- | --- |
| Layout (`make pnr`) and the gate-level check of its netlist | not run |
| Full-size synthesis after spill, refill and the ring register fix | not rerun; the figures above are from the tree before them |
| hk_softbuf register-to-register slack at full size | +126.9 ps, under the 10 % of the period kept for routing: the bank address selects one bit of the 3,168-bit `written_q` vector through one wide multiplexer in the cycle of the RAM read; registering the address or splitting the select over two cycles is the fix, not made yet |
| `kill` to `sb_evt` in the `hk_rx` unit synthesis | −218.5 ps from input port to output port through the soft buffer's event priority chain, under the 30 % port delay budgets of unit synthesis; inside hk_tdec both ends are internal, and the full-size run that would time it has not been rerun |
| hk_iter at NUM_MAP = 16 | 333,433 flops and 64 macros after unit synthesis; some arrays fall to flops at that size, which costs area and was not examined |
| Refill after a kill that has already cleared | if a job is killed and its kill bit clears before hk_dma accepts the refill request, the refill read runs in full under that handle, which may by then belong to a new job; the data always goes to the right slot, but the read counts against the new job's limits and a read error would be charged to it |
| Target 3 after a tag mismatch | a burst with an unknown tag has no completion, so the figure is the NO_BURST record of the job whose burst never came; the specification lets that expiry come up to 2,048 cycles after POST_TIMEOUT·1024, so the bound is met by the measured 1,078 cycles but not guaranteed by the specification |
| One completion per job | the proof shows at most one record per job and no early slot reuse; that every accepted job ends is shown only by simulation and the recovery tests |
| Reset with spill traffic (`top_reset_spill`) | the test runs enough weak first transmissions that 45 spills and 12 refills happen in its run, but it does not check that a spill is in flight at the reset cycle itself |
| Design review S5 at the top level | the kill of an encode job with the modulator holding tready low is tested in the encoder bench only |
| Flop arrays in hk_demap_queue and hk_ratematch_xpose | written without a RAM wrapper, so they carry no reset-quiet assertion; a write in reset does no harm there |
| Closing beat after a complete block | a killed encode job whose tlast beat was already presented still gets a closing beat, as the specification states |
| W channel latency | hk_dma presents the first W beat three cycles after its address handshake; the specification allows four |
