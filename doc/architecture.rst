Hawkshead-TDEC microarchitecture
================================

The block is ten units on one clock. Jobs enter through hk_regs_jobq, which
fetches descriptors from the rings in memory, validates them and owns the job
table. A decode job waits in the tag lookup until its burst header arrives. The
burst then flows through hk_demap, hk_ratematch and hk_softbuf into a channel
set of hk_iter, which runs the half-iterations on NUM_MAP hk_map engines with
addresses from hk_qpp. hk_crc_out checks and writes the decoded block, and
hk_regs_jobq writes the completion record. An encode job goes from validation to
hk_enc, which reads its payload and drives the label stream. Every memory
transfer goes through hk_dma.

.. code-block:: text

   APB ──► hk_regs_jobq ◄──────── job events from every unit
            │  rings, job table, tag lookup, completions, irq[7:0]
            ▼
   AXI4 ◄─► hk_dma ◄── refill, spill (hk_softbuf), output (hk_crc_out),
                       payload (hk_enc), descriptors and completions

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

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Function
     - Main storage
   * - hk_regs_jobq
     - APB registers, rings, descriptor fetch and validation, job table, tag
       lookup, stage holders, kill, completions, interrupts, abort
     - job table, per-ring completion order
   * - hk_dma
     - AXI4 master for every client, splits, IDs, live limits, time limits,
       error charging
     - read and write tracking tables, write data buffer
   * - hk_demap
     - burst framing, tag lookup, reciprocal of the noise variance, max-log
       LLRs, saturation
     - none
   * - hk_ratematch
     - received index to circular position, combine requests, load pass with
       transpose, filler and tails
     - two 256-LLR transpose buffers
   * - hk_softbuf
     - slot banks, SECDED, process table, combining, clear, spill, refill
     - 4 slots of one maximum codeword
   * - hk_qpp
     - per-engine interleaver addresses in bank and offset form, replayed
       write addresses, conflict check
     - window address buffers
   * - hk_map
     - radix-2 max-log-MAP engine, windowed forward and backward recursions,
       LLR and extrinsic
     - α and step window buffers, NII seed store
   * - hk_iter
     - half-iteration schedule, channel sets, extrinsic memories, hard
       decision buffers, crossbar, stop rules, kill
     - channel, extrinsic, hard decisions
   * - hk_crc_out
     - CRC check and output lanes, output packing, per-ring statistics
     - output beat buffer
   * - hk_enc
     - payload buffer, two constituent encoders, sub-block interleaving, rate
       matching, label stream
     - payload and coded-bit buffers

Units are connected by SystemVerilog interfaces with modports (rtl/if). A job
is named everywhere by its handle, the index of its job slot. Each unit reports
on the jobs it holds through its own event port: it takes a job no later than
the cycle in which the previous unit passes it on, so a live job always has a
holder, and after a kill every holder reports the job released. A handle is
reused only when every holder has released it, its writes have drained and its
completion has been written.

Memories
--------

Sizes are for the default build (NUM_MAP = 8, KMAX = 8192, LLR_W = 6), where
L_MAX = 1,024 and the longest circular buffer is 25,344 positions. Arrays above
4,096 bits are built from the platform's RAM macros by the wrappers hk_ram_sp
and hk_ram_1r1w. Every unit gates its RAM enables with ``rst_n``, because the
addresses come from control state that is unknown until reset has been seen.
The wrappers take ``rst_n`` as well, and their checkers assert that no RAM is
read or written in reset.

.. list-table::
   :header-rows: 1

   * - Memory
     - Organization
     - Bits
   * - soft buffer
     - 4 slots × 3,168 words × (48 + 7)
     - 696,960
   * - channel sets
     - 2 sets × 8 engines × 3 streams × 128 words × 48
     - 294,912
   * - extrinsic A and B
     - 2 × 8 engines × 1,024 words × (7 + 5)
     - 196,608
   * - hard-decision buffers
     - 2 × 8 × 1,024, in flops
     - 16,384

Budgets
-------

Clock. At 480 MHz the period is 2,083 ps. The only single-cycle loops are the
radix-2 add-compare-select on MET_W-bit modulo metrics, whose branch metrics
are selected one stage earlier, and the QPP step, a mixed-radix add whose two
wrap candidates are formed in parallel. Every other datapath is cut to about one
32-bit add per stage.

Throughput. At K = 6,144, P = 8, L = 768 and W = 32 a half-iteration takes
25·32 = 800 cycles plus about 25 of pipeline, so six iterations take about
9,900 cycles, 0.62 decoded bits per clock against the 0.58 target. An 8PSK
burst of 6,148 symbols combines in 6,148 cycles and loads in 2,400 more, both
within the decode time of the previous job.

Recovery. A kill drops the job's unissued writes at once, every holder releases
it within 200 cycles, its issued writes end by response or by the 800-cycle
time limit, and the completion write, which has a live write of its own and
priority, ends within another 800 cycles: about 1,650 cycles against the
2,000-cycle bound.

Metric range. With symmetric saturation and Ls + La clipped to
±(2^LLR_W − 1), the branch metric spread per step is at most 94 at LLR_W = 6.
The two candidates of one ACS then differ by at most (ν + 1)·94 = 470 at ν = 4,
below the 512 that half of the 10-bit range allows (230 < 256 at LLR_W = 5 and
1,910 < 2,048 at LLR_W = 8).
