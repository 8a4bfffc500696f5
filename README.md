# Hawkshead-TDEC

Hawkshead-TDEC is a turbo codec subsystem in SystemVerilog for the return-link
line card of a satellite hub. It decodes turbo-coded bursts on up to NUM_MAP
lockstep max-log-MAP engines, demaps QPSK, 8PSK and 16APSK symbols, combines
retransmissions in an ECC-protected soft buffer, and encodes forward-link
blocks. All work comes from descriptor rings in memory, through an APB4
register port and a 128-bit AXI4 master.

The ports, registers, descriptors and the bit-exact code and decoder arithmetic
are specified in `doc/interface.rst`. The microarchitecture is described in
`doc/architecture.rst`, and the design review and its covering tests in
`doc/design_review.rst`. Software uses `sw/include/hk_tdec_regs.h`.

## Block diagram

```
 APB ──► hk_regs_jobq ◄──────── job events from every unit
          │  rings, job table, tag lookup, completions, irq[7:0]
          ▼
 AXI4 ◄─► hk_dma ◄── output (hk_crc_out), payload (hk_enc),
                     descriptors and completions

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
| Eight job rings, descriptor fetch and validation, tag lookup, completions, interrupts, abort | built, unit-tested, one-completion proof at 2 slots |
| AXI4 master, 16 reads and 8 writes live, 4 KB splits, time limits, errors charged to jobs | built, unit-tested |
| Demapper for QPSK, 8PSK and 4+12 16APSK with programmable labels and ring ratio | built, unit-tested |
| Rate recovery with programmable sub-block permutation, K0, filler and tails | built, unit-tested |
| Soft combining with saturation in four SECDED-protected slot banks, process table | built, unit-tested |
| Spill and refill of soft buffer images over DMA | not built |
| QPP address generators for all engines, bank conflict check | built, unit-tested, bounded proofs |
| Max-log-MAP engine for 4, 8 or 16 states, windows of 32 to 64, NII seeds, termination | built, unit-tested |
| Half-iteration scheduler, extrinsic memories with SECDED, stop rules | built, tested in the decoder-core bench at NUM_MAP 1, 2, 4, 8, 12 and 16 |
| CRC check and output lanes, output packing, per-ring statistics | built, unit-tested |
| Forward-link encoder and label stream | built, unit-tested |
| Decode and encode jobs end to end at the top level, bit-exact against the model | every top-level test passes |

Parameters: NUM_MAP (1 to 16, default 8), KMAX (1,024 to 8,192, default
8,192) and LLR_W (5 to 8, default 6).

## Build and test

Every command runs from the repository root. CI runs `.ci/run`, which calls

    make lint test elab mutants RUN_JOBS=4

| Target | Runs |
| --- | --- |
| `lint` | Verilator `-Wall` and slang on every lint configuration |
| `test` | every unit test, the model self-tests and the top-level tests, with one PASS, FAIL or KNOWN FAIL line per test |
| `elab` | Yosys elaboration of every lint configuration, failing on a latch, a combinational loop, or an undriven or multiply driven net |
| `mutants` | the rows of `dv/mutants/mutants.tsv`, each on its own copy of the tree |
| `formal-<name>` | one SymbiYosys task of `$(FORMAL)` (interleaver proofs in `formal/qpp`) |
| `model-target2` | the accuracy target with the float and bit-exact models, outside CI |
| `synth-unit UNIT=<module>` | synthesis and a post-synthesis timing report of one unit |
| `synth`, `pnr` | full-size synthesis, and layout at NUM_MAP = 2, KMAX = 2,048 (not yet run) |
| `clean` | removes `build/` |

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
eqy, Python 3 with NumPy, gcc and the OpenROAD flow for ASAP7.

A test that fails and is listed in `dv/known_failures.tsv` prints KNOWN FAIL
and does not fail the run. Every such test is also listed below.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| ACS loop at the slow corner, hk_map alone after synthesis | one cycle at 2,083 ps | arrives at 970 ps, slack +1,093 ps | `synth-unit UNIT=hk_map` |
| hk_map worst register-to-register setup slack, slow corner, after synthesis | ≥ 0 | +1,033 ps (42,278 cells, 5,896 flops, 9 macros) | `synth-unit UNIT=hk_map` |
| Accuracy (target 2), bit-exact model against the float model | fixed-point FER at the 1 % point ≤ float FER 0.3 dB lower | 7.2 % at 0.70 dB against 14.5 % at 0.40 dB, 2,000 frames each | `model-target2` |
| 8PSK combining at K = 6,144 | one symbol per cycle | 6,148 symbols in 6,148 cycles | `test` (rx) |
| Label rate while a block is sent | | 1.000 labels per cycle at KMAX = 8,192 | `test` (enc_kmax8192) |
| Throughput (target 1): 8PSK, K = 6,144, rate 1/3, six fixed iterations, back-to-back jobs, default build | ≥ 0.58 decoded bits per clock | 0.594, between the first and last of six completion records, DROPPED = 0 | `test` (top_throughput) |
| Recovery (target 3) after an AXI write time-out | error completion within 2,000 cycles | AXI_ERR record 17 cycles after the write timed out | `test` (top_silent) |
| Abort done after a ring abort with jobs in every state | within 2,000 cycles | 570 and 609 cycles | `test` (jobq_abort) |

The accuracy figure was measured on the bit-exact model, not on the RTL; the
comparison of the RTL with the model on 200 of those frames is not yet run.
Recovery after an uncorrectable ECC error and after a tag mismatch is not yet
measured at the top level.

## Known issues

Each line is a missing feature, a failing test, an unmet target or a known
weakness, with its reason.

| Item | Reason |
| --- | --- |
| Spill and refill of soft buffer images | not built; when every slot holds an image, the least recently used image is dropped and its process becomes empty, and SPILL_ADDR is not recorded |
| Target 3 after an ECC error or a tag mismatch | not measured at the top level |
| RTL against the model on 200 of the target 2 frames | not run |
| Layout (`make pnr`) and full-size synthesis (`make synth`) | not run |
| Coverage target | not built |
| Formal proofs in CI | the interleaver and one-completion proofs run by hand (`make formal-<name>`, `sby -f formal/jobq/jobq.sby`), not in CI |
| Mutants 20 (hk_crc_out), 26 (hk_regs_jobq) and 28 (hk_iter) | survive and are listed in `dv/known_failures.tsv`: each changes a value that is never observed in a reachable state (a context response to a lane that is not waiting, CRC_OK of a validation failure, the reset value of a register written before it is read); each needs a sequential equivalence proof or a test, and two waivers are already used (mutants 3 and 10) |
| Closing beat after a complete block | a killed encode job whose tlast beat was already presented still gets a closing beat, as the specification states |
| W channel latency | hk_dma presents the first W beat three cycles after its address handshake; the specification allows four |
