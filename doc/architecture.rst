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
       lookup, stage holders, posting limit, kill, completions, interrupts,
       abort
     - descriptor staging, job contexts, job table, per-ring completion
       order
   * - hk_dma
     - AXI4 master for every client, splits, IDs, live limits, time limits,
       error charging
     - read and write tracking tables, write data buffer
   * - hk_demap
     - burst framing, tag lookup, reciprocal of the noise variance, max-log
       LLRs, saturation
     - 16-entry LLR queue in flops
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
     - window address buffer of three windows
   * - hk_map
     - max-log-MAP engine of one or two trellis steps per cycle (RADIX),
       windowed forward and backward recursions, LLR and extrinsic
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

Units are connected by SystemVerilog interfaces with modports (rtl/if). A job is
named everywhere by its handle, the index of its job slot. Each unit reports on
the jobs it holds through its own event port. A unit takes a job no later than
the cycle in which the previous unit passes it on, so a live job always has a
holder, and after a kill every holder reports the job released. A holder
reports the corrected words of a job before it passes or releases it, also
after a kill, so that the job's record counts every corrected read. A handle is
reused only when every holder has released it, its reads and writes have
drained and its completion has been written.

hk_ratematch and hk_softbuf register the kill vector before they use it, so
that no input port reaches their walkers, queues or event ports. Both act on a
kill one cycle after the job table raises it, in the same cycle, so a combine
request is never sent for a job that the soft buffer already treats as killed.
A kill is lifted only when its handle is released, and the handle comes back
to these units only with a new descriptor and burst, long after the lifted
kill has reached their registers.

hk_ratematch_cmb takes a job only with the first beat of its burst, after it
has read the job's context, so the soft buffer can release a job that is
killed while that read is out, and its kill can be lifted and its handle
reused before the answer arrives. The combiner therefore keeps a kill seen
during the read until it is idle again and drops the answer.

hk_demap holds a job from its tag hit until the job passes or is released.
Every job that binds at the tag lookup reads its context and makes its slot
request, also when it is killed before then or its header carries no symbols,
because the request is the only way in which the soft buffer learns that the
burst has bound and must invalidate the process image. The soft buffer answers
every request it takes on ``ack_valid``, exactly once and with the request's
handle, before it takes the next. The answer gives the slot, or fails the job
with BUF_LOST or AXI_ERR, or, once the soft buffer has seen the job's kill,
sets ``ack_dropped`` to say that the request was dropped. A dropped request
binds no slot and sends no event. It invalidates the process image, except
that the dropped request of a retransmission leaves a LOST process LOST, so
that the next retransmission still ends with BUF_LOST. hk_demap ends its
request on the answer and never on ``req_ready``, and it releases a killed
job, and drains the rest of its burst, only after the answer. The handle
therefore cannot be given to a new job while the request is in flight. The
wait adds a context read (granted within six cycles by the round robin) and
the drop to the release of a killed job. With its random stub delays, the unit
testbench saw up to 22 cycles from the kill to the release (demap_llr5,
demap_llr6 and demap_llr8 of ``make test`` at seed 1, commit a600484).

Interfaces
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Interface
     - Modports
     - Carries
   * - hk_ctx_if
     - unit, jobq
     - context reads of one unit, answered from the job context memory
   * - hk_evt_if
     - unit, jobq
     - job events of one unit (take, pass, done, error, released, corrected
       words)
   * - hk_kill_if
     - unit, jobq
     - the kill bit of every job slot, to every unit and hk_dma
   * - hk_csr_if
     - jobq, dma, softbuf, iter
     - DMA_TIMEOUT and ECC_INJECT settings out, status and counts back
   * - hk_stat_if
     - jobq, stats
     - one update per completion record, and the statistics register reads
   * - hk_tag_if
     - demap, jobq
     - burst header lookup and the bound handle
   * - hk_post_if
     - jobq, softbuf
     - posted decode jobs, and process images released by a CRC pass
   * - hk_job_if
     - src, dst
     - encode jobs from hk_regs_jobq to hk_enc
   * - hk_dma_rd_if
     - client, dma
     - descriptor, refill and payload reads
   * - hk_dma_wr_if
     - client, dma
     - completion, output and spill writes
   * - hk_llr_if
     - src, dst
     - the LLRs of one symbol per beat, hk_demap to hk_ratematch
   * - hk_bind_if
     - demap, softbuf
     - the slot request of a burst whose header has bound its job, and its
       answer
   * - hk_cmb_if
     - src, dst
     - combine requests, one word and lane mask each
   * - hk_sbrd_if
     - src, dst
     - word reads of the load pass, answered in order
   * - hk_load_if
     - src, dst
     - natural-order words of 8 LLRs into a channel set of hk_iter
   * - hk_engine_if
     - iter, map
     - half-iteration settings, step inputs and outputs of one engine
   * - hk_addr_if
     - iter, qpp
     - interleaver settings and the per-step bank and offset of every engine
   * - hk_hd_if
     - iter, crc
     - hard-decision reads of the check and output lanes

Modules
~~~~~~~

Each unit is one directory of ``rtl`` with its own file list. The parent
column names the module that instantiates each one.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Module
     - Parent
     - Function
   * - hk_tdec
     - none
     - top level with flat ports, one instance of every unit and NUM_MAP
       instances of hk_map
   * - hk_regs_jobq
     - hk_tdec
     - job queue unit
   * - hk_apb_regs
     - hk_regs_jobq
     - APB4 access, address decode, global registers and counters
   * - hk_ring_ctrl
     - hk_regs_jobq
     - registers, fetch condition and interrupt of one ring (one per ring)
   * - hk_desc_fetch
     - hk_regs_jobq
     - round-robin descriptor reads into eight staging buffers
   * - hk_desc_check
     - hk_regs_jobq
     - validation in three stages and two wait stages, derived sizes, context
       write
   * - hk_desc_qpp
     - hk_desc_check
     - remainders of F1 and F2 by the odd primes of K for check 10
   * - hk_prime_table
     - hk_desc_qpp
     - odd prime factors of every odd number below 1,024 (generated)
   * - hk_tag_cam
     - hk_regs_jobq
     - tags of posted decode jobs, header lookup and duplicate check
   * - hk_job_table
     - hk_regs_jobq
     - slot allocation, phase, stage holders, kill, end and result of every
       job slot, ring counts, process check
   * - hk_job_end
     - hk_regs_jobq
     - first end of each handle, queue of job ends with their results
   * - hk_job_sweep
     - hk_regs_jobq
     - abort walk and posting-limit scan
   * - hk_job_issue
     - hk_regs_jobq
     - encode jobs to hk_enc and posting notices to hk_softbuf, in fetch order
   * - hk_job_list
     - hk_job_issue
     - ordered list of the jobs waiting for hk_enc or for a posting notice to
       hk_softbuf, linked through the job slots
   * - hk_ctx_port
     - hk_regs_jobq
     - job context memory and the read ports of the units
   * - hk_cpl_writer
     - hk_regs_jobq
     - per-ring lists of ended jobs and completion record writes
   * - hk_dma
     - hk_tdec
     - DMA unit, time limit with its floor, fixed AXI attributes
   * - hk_dma_rd
     - hk_dma
     - read half, client requests, reserved descriptor read, beat routing
   * - hk_dma_wr
     - hk_dma
     - write half, completion priority, W channel order, output queue
   * - hk_dma_wr_intake
     - hk_dma_wr
     - write buffer of one client and its complete bursts in fill order
   * - hk_dma_ctx
     - hk_dma_rd, hk_dma_wr
     - request contexts, bursts created and ended, per-job request counts
   * - hk_dma_slots
     - hk_dma_rd, hk_dma_wr
     - transaction slots, live and per-job limits, arbitration, address
       channel, response match, time-outs
   * - hk_dma_ids
     - hk_dma_slots
     - free list of AXI IDs
   * - hk_dma_timer
     - hk_dma_slots
     - time limit of one transaction slot
   * - hk_demap
     - hk_tdec
     - demapper unit, burst framing, header, tag lookup, slot request, events
   * - hk_demap_recip
     - hk_demap
     - reciprocal of the noise variance, one quotient bit per cycle
   * - hk_demap_points
     - hk_demap
     - constellation points of the job on one shared multiplier
   * - hk_demap_llr
     - hk_demap
     - LLR pipeline of 14 stages (metrics, minima, scaling, saturation)
   * - hk_demap_queue
     - hk_demap_llr
     - LLR output queue in flops
   * - hk_ratematch
     - hk_tdec
     - rate recovery unit, one job record per soft buffer slot, events
   * - hk_ratematch_cmb
     - hk_ratematch
     - combine engine with input skid, walker and request queue
   * - hk_ratematch_cols
     - hk_ratematch_cmb
     - column table and the start position K0, by restoring division by R
   * - hk_ratematch_walk
     - hk_ratematch_cmb
     - received positions to word requests, up to four positions per cycle
   * - hk_ratematch_load
     - hk_ratematch
     - load pass, soft buffer reads by column, natural-order words and tail
       positions to hk_iter
   * - hk_ratematch_xpose
     - hk_ratematch_load
     - two transpose buffers of 32 columns by 8 rows
   * - hk_softbuf
     - hk_tdec
     - soft buffer unit
   * - hk_softbuf_ctrl
     - hk_softbuf
     - table operations, refill hold, engine orders
   * - hk_softbuf_slots
     - hk_softbuf_ctrl
     - slot records, slot clear, combine discard
   * - hk_softbuf_bind
     - hk_softbuf_ctrl
     - slot requests of bound bursts
   * - hk_softbuf_post
     - hk_softbuf_ctrl
     - prefetch decisions for posted jobs
   * - hk_softbuf_victim
     - hk_softbuf_ctrl
     - slot classes, recency, free slot, prefetch to take over, spill victim
   * - hk_softbuf_evt
     - hk_softbuf_ctrl
     - slot close, job events and ECC counts
   * - hk_proc_table
     - hk_softbuf_ctrl
     - process states, slots and spill locations
   * - hk_softbuf_data
     - hk_softbuf
     - combine and load pipelines, SECDED, bank port selection, injection
   * - hk_softbuf_bank
     - hk_softbuf_data
     - one slot bank with its written flags
   * - hk_softbuf_spill
     - hk_softbuf
     - spill engine
   * - hk_softbuf_refill
     - hk_softbuf
     - refill engine and its beat buffer
   * - hk_qpp
     - hk_tdec
     - interleaver unit, per-engine generators, write address replay, bank
       conflict check
   * - hk_qpp_setup
     - hk_qpp
     - residues and per-engine start values, one bit per step
   * - hk_qpp_setup_pair
     - hk_qpp
     - radix-4 start values of the odd-step generators and of h, one engine
       per cycle
   * - hk_qpp_mod_add
     - hk_qpp_setup, hk_qpp_setup_pair
     - modular add of two residues below the modulus
   * - hk_qpp_add
     - hk_qpp, hk_qpp_lane, hk_qpp_setup_pair
     - mixed-radix add with both wrap candidates formed at once
   * - hk_qpp_wrbuf
     - hk_qpp
     - window address buffer, which gives back the read addresses of a
       window in reverse
   * - hk_qpp_lane
     - hk_enc_payload
     - one interleaver address generator for the encoder
   * - hk_map
     - hk_tdec
     - MAP engine, forward and backward units, window buffers
   * - hk_map_ctrl
     - hk_map
     - half-iteration control, window schedule, tail steps
   * - hk_map_trellis
     - hk_map_ctrl
     - trellis labels from the polynomials
   * - hk_map_recursion
     - hk_map, hk_map_llr
     - branch metrics and add-compare-select of one recursion, radix-2 or
       radix-4 by parameter
   * - hk_map_bmu
     - hk_map_recursion
     - branch metrics of one step (forward and backward at RADIX = 2, middle
       steps at RADIX = 4)
   * - hk_map_db_trellis
     - hk_map_ctrl
     - double-binary branch labels a, b, y and w from FB, FB2, FY and FW
   * - hk_map_bmu4
     - hk_map_recursion
     - two-step branch metrics of a step pair or a couple (one forward, one
       backward)
   * - hk_map_acs
     - hk_map_recursion, hk_map
     - radix-2 add-compare-select on modulo metrics (forward and backward
       recursions at RADIX = 2, middle steps and the odd tail step at
       RADIX = 4)
   * - hk_map_acs4
     - hk_map_recursion
     - radix-4 add-compare-select on modulo metrics (one forward, one
       backward)
   * - hk_map_candidates
     - hk_map_acs, hk_map_acs4
     - the candidates of one state, neighbour metric plus branch metric
   * - hk_map_neighbour
     - hk_map_candidates, hk_map_llr, hk_map_llr_lane, hk_map_ctrl
     - value of the trellis neighbour of a state along a path, by ν
   * - hk_map_llr
     - hk_map
     - LLR, extrinsic and hard decision in nine stages, ten at RADIX = 4 and
       twelve for a couple
   * - hk_map_llr_lane
     - hk_map_llr
     - the LLR stages of one step, from metrics relative to state 0 to the
       saturated extrinsic value, and the maxima of two couple values
   * - hk_map_llr_couple
     - hk_map_llr
     - couple extrinsics X(u), their saturation and the two decisions
   * - hk_map_seed
     - hk_map
     - start vectors, NII seed store, segment boundary metrics
   * - hk_iter
     - hk_tdec
     - scheduler unit, read and write pipelines, engine ports
   * - hk_iter_jobs
     - hk_iter
     - job intake, channel set states, context reads
   * - hk_iter_chan
     - hk_iter
     - channel RAMs of both sets
   * - hk_iter_sched
     - hk_iter
     - job pick, half-iteration schedule, engine settings
   * - hk_iter_read
     - hk_iter
     - step read path, address capture and data delay line
   * - hk_iter_write
     - hk_iter
     - write path, output capture at the replayed addresses
   * - hk_iter_xbar
     - hk_iter_read, hk_iter_write
     - bank crossbar (one for reads, one for writes)
   * - hk_iter_gather
     - hk_iter_read
     - bank data into engine order
   * - hk_iter_ext
     - hk_iter
     - extrinsic memories A and B with SECDED and error injection
   * - hk_iter_hd
     - hk_iter
     - hard-decision buffers, stability compare, byte reads
   * - hk_iter_stop
     - hk_iter
     - stop rules, buffer allocation, hand-over to the check and output lanes
   * - hk_iter_evt
     - hk_iter
     - job events and ECC counts
   * - hk_crc_out
     - hk_tdec
     - CRC and output unit, context port shared by the lanes
   * - hk_crc_lane
     - hk_crc_out
     - check lane, CRC of the buffer of a finished half-iteration
   * - hk_out_lane
     - hk_crc_out
     - output lane, final buffer read-out with its CRC, job events
   * - hk_crc_engine
     - hk_crc_lane, hk_out_lane
     - 16-, 24- or 32-bit CRC, 8, 16 or 32 bits per cycle
   * - hk_out_pack
     - hk_crc_out
     - output beats and the write request to hk_dma
   * - hk_stats
     - hk_crc_out
     - per-ring statistics counters and their register reads
   * - hk_enc
     - hk_tdec
     - encoder unit, job intake, coded bit buffer, events
   * - hk_enc_payload
     - hk_enc
     - payload memory, bits or couples in natural and interleaved order
   * - hk_enc_rsc
     - hk_enc
     - two constituent encoders and their tail bits
   * - hk_enc_write
     - hk_enc
     - coded bits into the coded bit buffer
   * - hk_enc_cols
     - hk_enc
     - column table and the start position K0
   * - hk_enc_walk
     - hk_enc
     - coded bit buffer read in transmission order
   * - hk_enc_label
     - hk_enc
     - bit packer, label queue, output register, closing beat

The shared modules are in ``rtl/common``: the RAM wrappers hk_ram_sp and
hk_ram_1r1w with the macro instances hk_ram_sp_macro and hk_ram_1r1w_macro,
hk_fifo (in flops, or in hk_ram_1r1w above 4,096 bits), hk_skid, the
SECDED coder hk_secded_enc and hk_secded_dec, the kill register hk_kill_reg of
hk_ratematch, hk_ratematch_cmb, hk_ratematch_load and hk_softbuf_ctrl, and
hk_ecc_arm, which holds an ECC_INJECT arming for hk_softbuf_data and
hk_iter_ext. The lowest-set-bit pick of hk_job_table and hk_job_list,
hk_lowest_set, is there too. It finds the lowest group of eight bits with a
bit set before the lowest bit inside it, to keep the carry chains short.
``rtl/macros`` holds the
simulation models of the platform macros, built on hk_macro_sp_model and
hk_macro_rf_model.

Memories
--------

Sizes are for the default build (NUM_MAP = 8, KMAX = 8192, LLR_W = 6), where
L_MAX = 1,024 and the longest circular buffer is 25,344 positions. Arrays above
4,096 bits are built from the platform's RAM macros by the wrappers hk_ram_sp
and hk_ram_1r1w, and smaller ones are kept in flops. For each shape the wrapper
picks the macro whose tiling takes the least area, placement halo included.
Every unit gates its RAM enables with its reset, because the addresses come
from control state that is unknown until reset has been seen. The wrappers take
the reset as well, and their checkers assert that no RAM is read or written in
reset.

hk_tdec registers ``rst_n`` once and gives the register to every unit, so the
reset terms of the units' handshakes and RAM enables are timed from a flop
rather than from the port, which has half the period of input delay. The
handshake ports of hk_tdec are held low by ``rst_n`` itself as well, so no port
completes a transfer in the cycle before the units see the reset. At power-up
the register holds an unknown value until the first edge, so the units make one
step from their power-up state there. No port shows it, and the reset at the
next edge clears it.

.. list-table::
   :header-rows: 1

   * - Memory
     - Organization
     - Bits
     - Macros
   * - soft buffer
     - 4 slots × 3,168 words × (48 + 7)
     - 696,960
     - 52 fakeram_256x64
   * - refill beat buffer
     - 64 beats × (2 · 55 + 11)
     - 7,744
     - 2 fakeregfile_64x64
   * - channel sets
     - 8 engines × (256 + 512) words × 48
     - 294,912
     - 48 fakeregfile_128x64
   * - extrinsic A and B
     - 2 × 8 engines × 1,024 words × (7 + 5)
     - 196,608
     - 64 fakeram_512x8
   * - hard-decision buffers
     - 2 × 8 × 1,024
     - 16,384
     - none, in flops
   * - α window buffers
     - 8 engines × 128 × 160
     - 163,840
     - 24 fakeregfile_128x64
   * - NII seed stores
     - 8 engines × 64 × 160
     - 81,920
     - 48 fakeram7_64x28
   * - window address buffer
     - 192 × 104
     - 19,968
     - 4 fakeregfile_128x64

At RADIX = 4 a window buffer word holds one step pair, so an engine's α
buffer is 64 × 176 bits (11-bit metrics) and its step buffer 64 × 26 bits. The
extrinsic memories gain a third half of L_MAX/2 words per engine for the X(11)
values of double-binary couples, half as much again as at RADIX = 2.

Every engine has two channel RAMs with one read and one write port, one for
systematic and one for parity LLRs. A word holds 8 consecutive positions of one
set. The set, and for parity the constituent stream, are the low address bits,
so both sets share each RAM and the load of one set never takes a port from the
decoding of the other. At KMAX = 8192 and RADIX = 2 every channel RAM is above
4,096 bits up to NUM_MAP = 16, so the channel memory is built from macros at
every engine count. At RADIX = 4 and NUM_MAP = 16 the systematic RAMs and the
extrinsic RAMs hold 3,072 bits each and fall to flops in the wrapper, while the
parity RAMs stay macros. The hard-decision buffers stay in flops, because the
engines write single bits at interleaved offsets and the RAM wrappers write
whole words only. They hold HD_BUFS × NUM_MAP × L_MAX bits, which is HD_BUFS ×
KMAX when NUM_MAP is a power of two.

Job queue
---------

hk_desc_fetch picks a ring round-robin among those that hk_ring_ctrl lets
fetch, takes the lowest free job slot and reads the descriptor into one of
eight staging buffers. Buffers go to hk_desc_check in fetch order once their
read has ended. hk_desc_check validates one descriptor at a time in three
stages, writes the job context into hk_ctx_port and reports the outcome. When
a decode job is posted, its tag enters hk_tag_cam and hk_job_issue sends a
posting notice to hk_softbuf. An encode job is queued for hk_enc. Any other
outcome ends the job.

hk_job_issue keeps the queued encode jobs and the posting notices in fetch
order, each in an hk_job_list, a doubly linked list through the job slots. The
head is offered while its job is queued or posted. An offer holds until it is
taken, except that it ends when the job's kill rises, and the notice of a job
that bound after it was offered stays offered. A member that can no longer be
offered is unlinked from any position, one per cycle, in a cycle without a push
or a take, so a killed job leaves its list within a few cycles however long a
busy unit keeps the job ahead of it waiting. Every take needs the job queued,
posted or held in its own cycle, and a job whose record may be picked is none of
these, so no unit takes a job whose completion record is being written.

Check 10 needs F1 and F2 modulo every odd prime of K. Once the first two beats
of a descriptor are in, hk_desc_qpp strips the factors of two from K/8, looks
up its odd primes in hk_prime_table (at most three, zero in unused fields) and
reduces both coefficients by all three primes at once by restoring division,
two dividend bits per cycle over seven cycles. The result joins the descriptor
two stages after the third, so the outcome is given 12 cycles after
hk_desc_check takes the buffer. The next descriptor starts its remainders no
earlier than nine cycles later, after the unit is free. hk_prime_table is
written by scripts/qpp_primes.py and must be regenerated rather than edited.

The job table keeps for every slot its phase (fetch, posted or queued), the
units that hold the job, the end, kill and record flags, the result and the
count of corrected words. A unit takes a job with a take event and lets it go
with a pass, done or released event. Each request that reaches the table is
decoded once into a vector over the slots, and every slot reads its own bits of
those vectors. hk_tag_cam registers the header tag and compares it with every
posted tag in the next cycle. A hit binds the job to hk_demap.

Ends come from validation, the six units and hk_job_sweep. In the cycle in
which they arrive, hk_job_end takes the first end of each live handle that has
not ended, and the job table sets the slot's end flag, and its kill flag where
the end kills. Which end wins, and when a status counts as recorded, are
therefore decided on arrival. hk_job_end queues each winning end with its
result (status, detail, CRC_OK, NONCONV and HALF_ITERS). The ends of one cycle
go in source order: validation, the units in port order, then hk_job_sweep.
The queue has one entry per job slot and holds a handle at most once, so it
never overflows. Its entries are interleaved over eight banks, and the ends of
one cycle take consecutive entries, so each bank is written by at most one end
per cycle. An elaboration check stops a build in which the ends of one cycle
could outnumber the banks, and ``a_one_end_per_bank`` asserts the rule in
simulation. The winning ends are registered before they take queue entries,
so that the event logic of the units ends at that register, and an end
registered while the queue is empty leaves it at once, so the register adds no
cycle to a record. One entry leaves the queue per cycle. The job table then
writes the result into the slot, which is the only write of a slot's result,
and hk_cpl_writer takes the job for its ring's list in the same cycle.

Only hk_softbuf and hk_iter report corrected words, and the job table counts
corrected-word events from those two ports alone. An event is registered, as an
error event is, and adds one to the slot's counter in the next cycle, so a
counter steps by up to two, and it saturates at 65,535. A unit reports corrected
words only while it holds the job and lets the job go in a later event, so the
job becomes completable two cycles after its last corrected-word event at the
earliest, when its count is already complete. ``a_ecc_counted_before_record``
checks this order.

Each ring has three counts. The job count steps up a cycle after a slot of the
ring is allocated and down a cycle after it is released. Slots are released one
per cycle, the lowest ready slot first, so the count steps by one. The pending
count steps up a cycle after allocation and down when the job's record write
ends, for the ring that hk_cpl_writer names by the write's tag. Allocations and
releases are registered per ring before they reach the counters, to keep the
fetch and release picks off the adders. RING_STATUS.JOBS
comes from the job count. ACTIVE and the end of an abort come from the job and
pending counts together with the registered allocation, so that they see a job
from the cycle after its allocation.
The reserved count follows the slots one change per cycle. For every slot the
job table keeps the reserved bit as it was last counted, takes the lowest slot
whose bit has changed since, and steps the count of that slot's ring. A ring
does not fetch while one of its own slots has an uncounted change, so the
posting cap is always applied to an exact count, and a slot is not allocated
again until its last job has left the count.

hk_job_sweep keeps an age for every slot in rounds of 64 cycles. A scan visits
one slot per cycle and never pauses, so it sees each slot once per round. The
age is cleared at posting and stepped at each visit, and a posted job expires
at the visit at which its age has reached POST_TIMEOUT · 16 rounds. The first
visit comes 1 to 64 cycles after posting, so a job expires between 1 and 64
cycles after its limit, as the specification requires. A lookup hit on the
scanned slot in the same cycle binds the job instead, and jobs of an aborting
ring do not expire. The same module walks the jobs of an aborting ring and ends
one per cycle with ABORTED. An expiry takes the end port first and the walk
waits a cycle.

The job table kills a job that ends while its ring is aborting (every end of
the abort walk, and the encoder's end of a job whose tlast handshake was in the
cycle of the ABORT write, so that the encoder closes the block it has sent) and
a job that ends while still posted, both from the cycle after the end. An
expired job is therefore killed as an aborted one is, and keeps NO_BURST. An
error event of a unit kills its job two cycles after the event. Each kill is
set from registers (the end and phase flags, a register of the error events,
and a register per slot that holds the abort flag of the slot's ring as it was
a cycle earlier), so no priority pick, no ring select and no event logic of a
unit reaches the kill bits. The per-slot abort flag is loaded through the ring
that the slot holds after the same clock edge, the new ring on an allocation,
so it always equals the delayed flag of the slot's ring. The posting test masks
a slot with its registered kill alone, because every other kill needs the end
flag, which the test excludes anyway. The kill bit stays set until the slot is
released. A slot is released once its record is written, no unit holds it, no
read or write of it is pending and it is on neither hand-over list. hk_dma_rd
keeps a pending bit for each job from the cycle after the handshake of a read
request (descriptor, refill or payload) to the done of the request, which
follows the last R beat or the time limit of every burst it issued.

hk_cpl_writer lists the ended jobs of each ring through the slots, in the order
in which they leave the end queue, which is the order in which they ended. A
job is registered with its ring when it leaves the end queue and is linked in
the next cycle. One link is written per cycle, behind the tail of the ring that
gains a job, and one is followed when a record write ends, because each ring
keeps the job behind its head in a register of its own. The head of a ring is
written once no unit holds its job, its reads and writes have drained and the
ring's completion queue has room. Records of different rings are written one at
a time, round-robin, each as one 16-byte write on the completion client of
hk_dma.

The ring pick works from flags registered in the cycle before, so that the
ports of the writer reach a register through little logic. Each ring registers
whether its head can be written in the next cycle, counting a job that leaves
the end queue for an empty list, and whether the job behind the head can be
written if the head's record ends in this cycle. The first record of a ring and
the record after a record end are therefore picked in the same cycles as from
the ports directly. A job released, or a queue freed, is seen one cycle later.
The flags cannot see the step of the queue tail that a record end causes, so the
picked ring's queue is checked again at the pick, and a full one waits while the
other rings are picked in the next cycle.

Soft buffer
-----------

hk_softbuf holds SB_SLOTS slot banks, each one maximum image of NCB_MAX / 8
words in its own single-port RAM. A word holds 8 consecutive circular buffer
positions, lane 0 in the low bits, followed by its SECDED check bits
(8·LLR_W + 7 bits at LLR_W = 5 to 7, 72 bits at LLR_W = 8). A
word not written since its slot was last cleared reads as the all-zero code
word. Every bank enable is held low while rst_n is low.

A slot serves one client at a time. Combine and load reach only a bound slot,
a spill reads only a slot in SPILL, and a refill writes only a slot in FILL.

hk_softbuf_ctrl keeps the slot records in hk_softbuf_slots and the process
table in hk_proc_table. hk_softbuf_bind serves the slot requests of bound bursts and
hk_softbuf_post the prefetches of posted jobs. hk_softbuf_victim sorts the
slots into their states, keeps their recency and names the free slot, the
prefetch to take over and the spill victim. hk_softbuf_evt closes slots whose reads
have drained and whose corrected words have been reported, and sends the job events and ECC counts. The control makes at most one change
to the process table per cycle. An image release by a CRC pass has no ready and
comes first, then the release of a failed prefetch, a close, a bind, and the
engine ends, spill and post. A refill order sends its TAKE event in its own
cycle, ahead of error and corrected-word events. Kills and image releases are
taken one cycle late, so that no input port reaches the event port through this
chain. The one exception is the kill that drops a prefetch order (see Refill).
The process table entries that a bind or a post acts on, and the spill
location of each, are read into registers, with a write of the same cycle
passed through. The bind read is addressed by the process that the bind request
register takes next. The post read is addressed by the post request register
itself, so that no input of the post port reaches the read select, and a post
is decided from the second cycle after its handshake. A refill order therefore
sends its spill address through a two-way select on the order alone. Each
slot, and the refill, keeps the kill of its job in a register that is loaded
with the handle. The operation
chain therefore starts at flops.
hk_softbuf_spill and hk_softbuf_refill move images on slots that no other
client uses.

hk_softbuf_data holds the four hk_softbuf_bank instances and two pipelines of
four stages that never stall. A combine reads the word, registers it, corrects
it and adds the new LLRs with symmetric saturation, and writes it back. A word
with a double-bit error is not written back. A load read returns the corrected
word to hk_ratematch and writes it back when a single-bit error was corrected.
A bank port takes a write first, then a combine read, then a load read. A word
is combined again only after its last write has left the pipeline, and combine
and load never have the same slot in flight. The read address of a port is
that of a pending combine request on its slot, unless a load is in flight
there, so it does not wait for the hazard compare. A load cannot be accepted
on that slot in any other case where the combine request is refused. Spill
reads and refill writes use the port of their own slot, which neither pipeline
uses then. Spill read data leave hk_softbuf_data from a register, two cycles
after the read.

After a double-bit word the load pass makes no new read. A read that waits for
the bank port when the error returns (behind the write-back of a corrected word,
for example) stays presented until it is taken or the job's kill is seen, as
every request port of the block does.

.. list-table:: Slot states
   :header-rows: 1

   * - State
     - Meaning
   * - FREE
     - holds nothing
   * - IMAGE
     - holds the image of a process whose job has ended
   * - PREP
     - prefetched for a posted job: cleared at bind, or holding the image of
       the job's process
   * - BOUND
     - held by a bound burst, which combines and then loads
   * - CLOSE
     - load pass ended or job killed, waiting for accesses and events to drain
   * - SPILL
     - being read out to memory
   * - FILL
     - being written from memory

The process table keeps one entry per process ID.

.. list-table:: Process states
   :header-rows: 1

   * - State
     - Meaning
   * - EMPTY
     - no image, a retransmission starts from zeros
   * - RESIDENT
     - image in the named slot
   * - SPILLING
     - spill started, last write response not yet received
   * - SPILLED
     - image in memory at the recorded spill location
   * - FILLING
     - refill into the named slot in progress
   * - LOST
     - the spill failed, the next retransmission ends with BUF_LOST

Slot choice
~~~~~~~~~~~

A bound burst takes the slot of its own process image or its own prefetch.
Otherwise it takes a free slot, then a prefetched slot of another job that
holds no image. When no slot is left, the least recently used IMAGE slot is
spilled and the burst waits for it to drain. Slots that are bound, closing,
prefetched or being refilled are never spilled. Recency is updated when a
burst binds a slot and when a slot closes.

A posted job prefetches while fewer than SB_SLOTS − 2 slots are prefetched
(refills for posted jobs included). It takes its resident image, a free slot
(to be cleared at bind), or a free slot refilled from memory when its process
is spilled. When no slot is free it starts a spill of the least recently used
image instead and leaves the slot to its bind. A post never waits.

Spill
~~~~~

One spill runs at a time. The slot goes to SPILL and its process to SPILLING,
and the spill location (the SPILL_ADDR of the job that last bound the image,
and the image size W = Ncb/8 words) is recorded for the process. One write
request of the whole image is made on the spill client of hk_dma, with the
process ID in place of a job handle, so a job kill never drops it and it is not
counted as a write of any job. Words are read out at one per cycle and paired
into beats, through a buffer of four words. Words are counted against the
buffer from their read, a beat with one word counting as full, and a word is
read only when the count leaves room for it. An even word other than the last
is read whatever the count, because it waits for its pair and fills no beat of
its own. This keeps the rate at one word per cycle. The slot becomes FREE in
the cycle after its last word is read. The process becomes SPILLED on the write
response, or LOST when the response reports an error or the transfer timed
out. A process that has meanwhile been bound with new data or released keeps
its new state.

.. list-table:: Spill image in memory
   :header-rows: 1

   * - Address
     - Bits
     - Content
   * - SPILL_ADDR + 16·i
     - CODE_W − 1 : 0
     - code word 2i of the image, raw, check bits included
   * - SPILL_ADDR + 16·i
     - 2·CODE_W − 1 : CODE_W
     - code word 2i + 1, or zero in the last beat of an odd image
   * - SPILL_ADDR + 16·i
     - 127 : 2·CODE_W
     - zero

The layout holds where two code words fit in a beat (LLR_W = 5 to 7). At
LLR_W = 8 a code word is 72 bits, so beat i holds word i alone in bits 71:0.
An image therefore takes ⌈W/2⌉ beats, or W beats at LLR_W = 8, which is the
Ncb or 2·Ncb bytes of the specification. Because W is a multiple of 96, the
odd case never arises from a valid descriptor, but both engines handle it.
Spill and refill run at one word per cycle, the rate of the single bank port.
A maximum image at KMAX = 8192 (3,168 words) takes 1,584 beats, so either
transfer holds the bus for one cycle in two.

Refill
~~~~~~

One refill runs at a time, on the job handle of the retransmission that needs
it. The slot is cleared and goes to FILL, the process goes to FILLING, and the
image is read from the recorded location in order of offset. Read beats carry
their beat offset and may arrive in any order.

With two words to a beat, beats can arrive twice as fast as the bank port
takes their words, so they pass through a 64-beat buffer (a register file
macro) and each beat is written as two words in consecutive cycles. Reads are
made in pieces of at most 16 beats, and a piece is requested only while the
beats requested and not yet written leave room for all of it, so the buffer
never overflows. At most 8 reads are open at once. This keeps the refill at one
word per cycle for read latencies up to about 90 cycles. At LLR_W = 8 one read
of the whole image is made and each beat is written one cycle after it arrives.

No read is started after the job is killed or after a read reports an error.
The refill ends when every open read has returned its status and the last word
is in the bank, and it reports an error if a read failed or if part of the
image was never read. After a good end the slot becomes a prefetched slot of
that job holding the image, and the bind takes it as a resident image. The
combine stream, and so tready, waits until then.

Every refill holds its job through the job event port, as any unit holds a job
it works on, from the cycle of the order until the read has ended. The job
queue writes a record only for a job that no unit holds, so the record of a
job that is aborted or expires during its refill waits for the end of the read,
and the handle is never given to a new job under a live read. This holds for
any delay between a kill and the record. The soft buffer is the only unit that
holds a posted job, and only while its prefetch refill runs.

A prefetch is ordered only in a cycle in which the kill of its job is low. The
order and its TAKE event are dropped in a cycle in which the kill is high, and
the post is then consumed without a refill. A job whose kill rose before the
order therefore gets no refill, and a kill in any later cycle finds the job
held. For this check the kill input reaches the event port without the
one-cycle register, through one multiplexer on the registered post handle. A
refill for a bound burst needs no such check, because the demapper already
holds the job. The job table kills a posted job that expires, so an expiry
during a prefetch refill takes the same path as an abort.

.. list-table:: Refill hold events
   :header-rows: 1

   * - Refill
     - At the order
     - At the end of the read
   * - for a bound burst
     - TAKE
     - PASS, or RELEASED when the job is killed
   * - prefetch
     - TAKE, or no event and no refill when the kill is high in that cycle
     - PASS, or RELEASED when the job is killed, or ERROR with AXI_ERR when a
       read failed, followed by RELEASED once the kill is seen

After the ERROR of a failed prefetch no refill is ordered until the hold has
been released.

A retransmission whose process is SPILLING waits until the last spill response
before its refill is started, so a refill never reads an image still being
written. A refill is never started for any other process state, and the
bound checker asserts it.

Errors
~~~~~~

Refilled words are not checked on arrival. A single-bit error is corrected by
the combine or load read that first meets the word, the corrected word is
written back, and the count goes to ECC_SB_CORR and to the job. A double-bit
error ends the job with ECC_ERR through the same path as any stored word, and
the process has no image afterwards.

.. list-table:: Spill and refill failures
   :header-rows: 1

   * - Failure
     - Job
     - Process afterwards
   * - spill write error or time-out
     - none
     - LOST, the next retransmission ends with BUF_LOST and leaves EMPTY
   * - refill read error, burst bound
     - AXI_ERR, at the bind
     - EMPTY
   * - refill read error, prefetch before the burst bound
     - AXI_ERR, as an error event of the posted job
     - SPILLED, image untouched
   * - job killed during its refill
     - as killed
     - EMPTY when its burst had bound, else SPILLED

Decoder datapath
----------------

hk_ratematch loads a job into the free channel set of hk_iter, eight LLRs per
cycle, while the job in the other set decodes. hk_iter_sched runs the
half-iterations of the oldest loaded set. In every step hk_qpp gives each
engine a bank and an offset. The read path of hk_iter (hk_iter_read) registers
them, routes them through
hk_iter_xbar to the banks, reads the channel RAMs and the extrinsic memory of
the half-iteration, decodes SECDED and puts the data back in engine order in
hk_iter_gather. Step data reaches the engines five cycles after the read
advance.

Each hk_map runs its segment in windows of W steps. The forward unit takes one
step per cycle in four stages (step inputs, Ls + La clipped, branch metrics,
ACS) and writes the step inputs and α into window buffers that hold two
windows. The backward unit reads window w from tick (w + 1)·W + 2, runs through
it in reverse in four stages and feeds hk_map_llr, which gives the LLR, the
extrinsic value and the hard decision nine stages later. β at every window
start goes into the NII seed store of hk_map_seed and seeds the next iteration,
and the engines exchange their boundary metrics at segment ends.

Outputs come in the reverse order of each window. hk_qpp_wrbuf keeps the read
addresses of three windows (four at RADIX = 4) and gives them back in that
order, so every output is written where its step was read. Engine 0 paces the
writes. The write path (hk_iter_write) captures the outputs, routes them through a
second hk_iter_xbar, encodes SECDED and writes the extrinsic memory, and the hard
decision goes into the buffer of the half-iteration in hk_iter_hd, which
compares it with the previous buffer. After each half-iteration hk_iter_stop
applies the stop rules, offers the buffer to the check lane of hk_crc_out when
its CRC is needed, and hands the final buffer to the output lane.

At RADIX = 4 every rd_adv and every wr_adv moves a pair of steps, and each
engine has two generators. Lane 0 of rd_bank and rd_ofs gives position 2s of the
segment and lane 1 position 2s + 1, in the same cycle and with the same timing
as the single lane at RADIX = 2. Each generator steps by two with π(x + 2) =
π(x) + h(x) and h(x + 2) = h(x) + 8·F2 mod K, where h(x) = 2·F1 + 4·F2·(x + 1)
mod K. For accepted coefficients π(x) has the parity of x, so the low bit of the
offset names the half of the bank, even steps in one half and odd steps in the
other. A window of W steps is W/2 cycles. The write addresses replay the read
pairs of each window from its last pair to its first, lane 0 still the even
step. The first pair of a window is ready three cycles after the rd_adv of the
window's last pair, the following pairs one per cycle, and reads may run at most
three windows ahead of the writes (two at RADIX = 2), because the engine
pipeline is longer than a window of W/2 cycles. conflict is asserted in a cycle
with rd_adv in which two of the 2P reads, or with wr_adv in which two of the 2P
writes, name one bank and one half, the two lanes of one engine included.
setup_done rises NUM_MAP + 3 cycles later than at RADIX = 2, because
hk_qpp_setup_pair sweeps the engines once more.

A double-binary job sets cfg_db with setup, and hk_qpp then gives each cycle the
two bits of one couple. The couple interleaver is π(i) = (F1·i + F2·i²) mod N
over the N = K/2 couples, and engine j runs couples jLc to jLc + Lc − 1 with
Lc = L/2. Both lanes stay in bit positions over (P, L), so the crossbar, the
bank check and hk_qpp_wrbuf work as for a binary job. Lane 0 carries 2π(i)
mod K. It is the radix-2 recursion over couples with every value doubled, so it
starts at 2π(jLc), adds the increment 2g(i) mod K in every cycle, and the
increment grows by 4·F2 mod K, where g(i) = F1 + F2·(2i + 1). Lane 1 starts one
above lane 0 with the same increment and step, and stays at 2π(i) + 1. Both
bits of couple π(i) are therefore read and written in bank ⌊π(i)/Lc⌋ at
address π(i) mod Lc of its even and its odd half, and the QPP over N with Lc
couples per bank keeps the 2P accesses of a cycle on distinct (bank, half)
pairs. The natural order is the radix-4 one, because couple jLc + s
holds positions jL + 2s and jL + 2s + 1.

The start value 2π(jLc) = L·((F1·j + F2·Lc·j²) mod P) is a multiple of L, so
the start offsets are 0 and 1 and only the banks differ between engines.
hk_qpp_setup forms them in the radix-2 sweep, with Lc mod P in place of L mod P,
and takes 2·F1 and 2·F2 in place of F1 and F2 for the increment and its step.
The doubled values are reduced by one subtraction, so F1 and F2 must be below
N, as validation requires of a DB job. setup_done rises in the same cycle as
for a binary job of the build. The mode is taken at setup, and every restart
loads both lanes of every engine from the values of that mode, so no job
inherits a generator value of the job before it, binary or double-binary.
cfg_db is ignored at RADIX = 2, where DB jobs are not decoded.

hk_iter_stop decides the half-iterations in order. Half-iteration h is decided
once it has ended and, when its CRC is needed, once its check result is in.
Later half-iterations keep running into free HD buffers in the meantime, but
their stability and the iteration limit are acted on only after h is decided,
so the record never depends on how long a check takes.

Radix-4 decoder core
~~~~~~~~~~~~~~~~~~~~

With RADIX = 4 every engine takes a step pair per cycle, and hk_iter_sched
issues L/2 read advances per half-iteration. hk_qpp gives one address per engine
and lane, lane 0 for the even step. Because π keeps the parity of its argument
and L is even, every memory read or written at interleaved positions is split by
the low offset bit into an even and an odd half per bank. The halves are the
bank ports of both crossbars, which therefore connect 2·NUM_MAP engine lanes to
2·NUM_MAP ports. Port 2b + i is half i of bank b and is addressed with the
offset shifted right by one bit. hk_iter_xbar, hk_iter_gather and hk_iter_ext
are the radix-2 modules instantiated with 2·NUM_MAP ports of half depth, and at
RADIX = 2 every port is a whole bank.

.. list-table::
   :header-rows: 1

   * - Memory
     - RADIX = 2, per bank
     - RADIX = 4, per bank
   * - systematic channel
     - one RAM, words of 8 positions
     - two RAMs, words of the 4 even or the 4 odd positions of a load word
   * - parity channel
     - one RAM, words of 8 positions
     - unchanged, both lanes read from one word
   * - extrinsic A and B
     - one single-port RAM each, L_MAX words
     - two single-port RAMs each, L_MAX/2 words
   * - hard decisions
     - one write per cycle
     - two writes per cycle, one per half

A load word writes one word of both systematic halves, so loading keeps its
rate of 8 LLRs per cycle. The bank check over (bank, half) is made in hk_qpp,
and hk_iter ends the job on its conflict flag as at RADIX = 2. The check lane
reads CHK_W bits per cycle (hk_pkg::check_w). Such a word is read as CHK_W/8
bytes, each from the bank that holds it, because a word of 16 or 32 bits
crosses a bank boundary when L is not a multiple of its width.

A half-iteration takes (⌈L/W⌉ + 1)·W/2 cycles plus the pipeline. The
decoder-core testbench measures it from hi_begin to hi_end at K = 6,144, P = 8
and W = 64 (test mode halfcycles). The figures below are from ``dec_m8``
(RADIX = 2) and ``dec_r4_m8_basic`` (RADIX = 4) of ``make test`` on commit
9a9de6f, and a CI run on commit 00cd56e gave the same. The
radix-4 figure is 51.6 % of the radix-2 one, against the 55 % target. At the
top level ``top_r4_map8_half_iter`` measures 51.7 % (README, Measured
results).

.. list-table::
   :header-rows: 1

   * - RADIX
     - Engine schedule
     - Measured half-iteration
   * - 2
     - 832 cycles
     - 857 cycles
   * - 4
     - 416 cycles
     - 442 cycles

The same tests decode six iterations of K = 6,144 at P = 8 and W = 32 back to
back (test mode rate, commit 9a9de6f) in 5,491 cycles per job at RADIX = 4,
1.12 decoded bits per clock, with the loader at one word per cycle (9,952
cycles and 0.62 at RADIX = 2).

Radix-4 engines
~~~~~~~~~~~~~~~

At RADIX = 4 every hk_map takes two trellis steps per cycle. Step pair n holds
steps 2n and 2n + 1 in lanes 0 and 1 of the engine port, and every count of the
schedule is in pairs. A window of W steps takes W/2 cycles, a window buffer
word holds a pair, and the backward unit reads window w from tick
(w + 1)·W/2 + 2. Window ends, NII seeds and segment-end metrics fall on even
steps, because L and W are multiples of 8.

The forward and backward units each run one radix-4 add-compare-select per
state (hk_map_acs4). hk_map_bmu4 forms the four two-step branch metrics of
every state one stage ahead, and the ACS adds them to the metrics of the four
states two steps away and keeps the largest by the signs of the six pairwise
differences, a tie going to the lower candidate. A candidate whose start state
is unreachable takes no part in any compare. The recursions skip the odd
steps, so hk_map_llr first rebuilds α at step 2n + 1 and β at step 2n + 1 with
one radix-2 step each, in a stage of its own, and then runs both lanes through
the stages of hk_map_llr_lane. A max-log recursion over two steps is the
composition of two radix-2 steps, so every metric at an even step, every
extrinsic value and every hard decision equals its value at RADIX = 2. No
metric is ever normalized, so the boundary metrics and NII seeds hold the
RADIX = 2 values with one bit more.

The tail steps of the last engine run as pairs from the top. An odd ν ends with
step 0 alone, which a radix-2 ACS outside the recursion loop takes from the
pair result, so the tail takes ⌈ν/2⌉ cycles.

The engine port keeps its handshake at both radices. The engine takes
``hi_start`` whether ``en`` is high or not. Ticks are the enabled cycles
(``en`` high) after the cycle of ``hi_start``, and W' is min(W, L).
``step_valid`` must be high in exactly the ticks of the first row, which
hk_map_chk asserts, and a cycle with ``en`` low holds every pipeline stage.

.. list-table::
   :header-rows: 1

   * - Event
     - RADIX = 2
     - RADIX = 4
   * - step inputs taken (``step_valid`` high)
     - ticks 0 to L − 1, step x at tick x
     - ticks 0 to L/2 − 1, steps 2n and 2n + 1 at tick n
   * - first ``out_valid``
     - tick W' + 13
     - tick W'/2 + 14
   * - outputs
     - L ticks in a row, one step each
     - L/2 ticks in a row, one pair each, ``out_step`` even
   * - ``hi_done``
     - tick L + W' + 13
     - tick L/2 + W'/2 + 14

At RADIX = 4 lane 1 of an output belongs to step ``out_step`` + 1, and the
pairs of a window come in reverse order. ``alpha_out`` and ``beta_out`` hold
their values from ``hi_done`` to the next ``hi_start``.

Double-binary couples
~~~~~~~~~~~~~~~~~~~~~

A build with RADIX = 4 decodes double-binary (DB) constituent codes when
``cfg_db`` is high for the half-iteration. Couple i takes the place of step
pair i, so every count of the schedule, the window buffers, the seeds and the
boundary metrics are those of a binary job. Every DB state has the same four
neighbours two steps away as a radix-4 state, so the ACS, its wiring and
MET_W serve couples unchanged. The port carries a couple as follows.

.. list-table::
   :header-rows: 1

   * - Signal
     - Lane 0
     - Lane 1
   * - ``step_ls``
     - Ls of a
     - Ls of b
   * - ``step_la``, ``out_le``
     - X(10)
     - X(01)
   * - ``step_la_third``, ``out_le_third``
     - X(11)
     -
   * - ``step_lp``
     - Ly
     - Lw
   * - ``out_hd``
     - a
     - b
   * - ``cfg_tail_ls[2i]``, ``cfg_tail_lp[2i]``
     - Ls of a, Ls of b of tail couple i
     -
   * - ``cfg_tail_ls[2i+1]``, ``cfg_tail_lp[2i+1]``
     - Ly, Lw of tail couple i
     -

``out_le_third`` is 0 for binary steps. hk_iter sets ``cfg_db`` from the job at
RADIX = 4 builds and holds it low at RADIX = 2.

At ``hi_start`` hk_map_db_trellis forms the labels a, b, y and w of the four
branches d1 d2 of every state, and hk_map_ctrl turns them into registered
tables. For each state and each of the four candidates of the forward and the
backward ACS, the table holds two 2-bit codes, and hk_map_bmu4 adds the values
they select. A binary job fills the same table with the branch codes of the two
steps, so the bmu no longer looks up neighbours by ν and a couple costs it only
a wider choice of values. For a couple the near code {a, b} picks −A(u), and the
far code {y, w} picks [y = 0]·Ly + [w = 0]·Lw. The forward unit forms −A(10),
−A(01) and −A(11) from Ls and X(u) in the stage that clips Ls + La for binary
steps, in LLR_W + 2 bits and without a clip, and the window buffer keeps them
with Ly and Lw, so its word is 5·LLR_W + 6 bits at RADIX = 4.

The LLR unit shares the relative metrics, the branch sums and the maximum trees
of its two lanes. For a couple both lanes take α at the start and β at the end
of the couple, and lane b sums, for every state, the two couples u = 2a + b
with β after the branch that carries u and the parity term of that branch. The
four maxima M'(u) leave the lanes one stage before the binary raw extrinsic,
and hk_map_llr_couple forms the rest in six stages.

.. list-table::
   :header-rows: 1

   * - Stage after the maxima
     - Work
   * - 1
     - E(u) = M'(00) − M'(u), and M(u) = M'(u) − A(u)
   * - 2
     - E(u)·SCALE, and both hard decisions, ties to 0
   * - 3
     - E'(u) = ⌊(t + 8 − [t < 0])/16⌋, the rounding of binary extrinsics
   * - 4
     - the least E'(u) over the four couples, by six compares side by side
   * - 5
     - D(u) = min(EXT_MAX, E'(u) − least)
   * - 6
     - X(u) = D(u) − D(00)

A couple output therefore leaves two ticks after a binary one, so the first
``out_valid`` and ``hi_done`` of a DB half-iteration come at ticks W'/2 + 16
and L/2 + W'/2 + 16. The two extra stages of the token carry nothing during a
binary half-iteration, so a DB half-iteration that starts right after one
never takes a stale token.

A DB tail runs ⌈ν/2⌉ couples from the top, with no single step. Each tail
couple takes only the branch d1 = d2 = 0, which the backward ACS enforces by
marking the other three candidates unreachable. At ν = 3 this matters in the
first tail couple, where reachability alone would allow d1 = 1. The mask acts on
the reach inputs of the ACS, so the metric path of the ACS keeps its depth.

At RADIX = 4 builds each extrinsic memory, A and B, has a third half beside the
even and odd halves of every bank: one RAM of L_MAX/2 words of EXT_W bits and
SECDED, behind hk_ram_sp. A DB couple keeps X(10) in the even half, X(01) in the
odd half and X(11) in the third half, all at the couple's bank and address. The
third half is read and written at the (bank, address) of lane 0 through a
NUM_MAP × NUM_MAP selection of its own, registered as the main crossbar is, so
it adds no term to the bank check. Binary jobs leave it unused, and RADIX = 2
builds do not have it. In the ECC stage the memories of a bank are ordered
third half, even half, odd half, which gives the order of the injected word
that the specification states.

SWAP is applied in hk_iter on the odd interleaved couple steps of decoder 2,
ahead of the crossbar. On the read side a 2:1 multiplexer between hk_qpp's
output registers and the first capture stage exchanges the two lanes'
addresses, so the systematic values of a and b and X(10) and X(01) arrive
exchanged. On the write side a multiplexer between hk_map's output registers
and the first write stage exchanges the two lanes' extrinsic values and hard
decisions. X(11) is never exchanged. Decoder 2 of a DB job takes its tail LLRs
from position 4⌈ν/2⌉ of the tail set, after the 4⌈ν/2⌉ of decoder 1.

CRC check
---------

The check lane of hk_crc_out takes CHK_W hard decisions per cycle, CHK_W being
the smallest of 8, 16 and 32 that is at least NUM_MAP·RADIX/2 (8 at the default
build, 16 at NUM_MAP = 16 and 32 at NUM_MAP = 16 with RADIX = 4). A check then
keeps pace with the half-iterations at every NUM_MAP. The output lane stays at
8 bits per cycle. Both lanes use hk_crc_engine, which keeps the remainder r
left-aligned in 32 bits, so a 16- or 24-bit CRC sits in its top bits, and
advances it by a step of s bits (s a multiple of 8, at most CHK_W) per cycle::

   r' = (r << s) ⊕ T·(r[31:32−s] ⊕ d)

Here d holds the s bits of the step, first bit highest, and row i of T is
x^(C+i) modulo the polynomial, left-aligned like r. The polynomial comes with
the job, so T is built after the context response in eight cycles, each adding
CHK_W/8 rows through at most four chained single-bit steps. The table takes
32·CHK_W flip-flops. The remainder loop is one AND-XOR tree of CHK_W + 1 terms
per bit behind a multiplexer on the step length.

The lane reads word addresses ⌊F/CHK_W⌋ to ⌊(K − 1)/CHK_W⌋ of the buffer, one
per cycle, in increasing order and without a gap, on chk_rd_en and
chk_rd_addr of hk_hd_if. hk_iter must place the hard decisions of positions
CHK_W·a to CHK_W·a + CHK_W − 1 on chk_rd_data, bit b being position
CHK_W·a + b, in the cycle after chk_rd_en, and the lane samples them in that
cycle only. The lane has no way to wait for data. The bits below F in the first
word are cleared, which leaves the remainder unchanged because it starts at zero,
and the last step takes only the K mod CHK_W bits of the last word when K is
not a multiple of CHK_W. hk_crc_out stops elaboration when the CHK_W of its
hk_hd_if differs from its own.

A check takes one cycle per word and 12 more from the context response to
chk_done, eight of them for the table. The tests ``crc_out``,
``crc_out_chk16`` and ``crc_out_chk32`` of ``make test`` measured the
following checks of K = 8,192 and F = 0 on commit 9a9de6f, and a CI run on
commit 00cd56e gave the same.

.. list-table::
   :header-rows: 1

   * - CHK_W
     - Build
     - Words
     - Cycles, context response to chk_done
   * - 8
     - default
     - 1,024
     - 1,036
   * - 16
     - NUM_MAP = 16
     - 512
     - 524
   * - 32
     - NUM_MAP = 16, RADIX = 4
     - 256
     - 268

Encoder
-------

hk_enc holds two jobs, one in its front end and one in its back end. The front
end reads the payload into hk_enc_payload, steps both constituent encoders in
hk_enc_rsc and writes the three streams into one bank of the coded bit buffer
through hk_enc_write, at one stream position per cycle. The back end reads the
other bank in transmission order (hk_enc_cols and hk_enc_walk) and packs and
sends the labels (hk_enc_label). The payload memory has one read port, which
gives the interleaved bits one per cycle from a single hk_qpp_lane and the
natural order one word in 128 cycles.

A job that is killed or whose payload read fails leaves the front end at once,
and the front end takes the next job while that read ends. Beats and the done
of the old read still arrive and are dropped, because their handle and tag do
not match the job in the front end. The job table gives that handle to no later
job until the read has ended, so a beat of the old read can never be taken for
a new job.

A double-binary job takes the same path. hk_enc_payload runs hk_qpp_lane
unchanged with N = K/2 as its modulus, so the lane steps through π(i) over
couples. F and 2π(i) are both even, so the two bits of couple π(i) lie in one
payload word and one read gives a and b. They are exchanged at odd i when SWAP
is set, before they enter the step queue, and the natural order is taken two
bits at a time. hk_enc_rsc takes one couple every other cycle and writes its
two stream positions, (a, y, y') and then (b, w, w'), in consecutive cycles.
The coded bit buffer is therefore filled at one position per cycle at both
codes. A couple step chains two
feedback parities of up to four taps and two output parities of up to six taps,
a few gate levels. With TERM each encoder runs ⌈ν/2⌉ tail steps. Their 8 or 16
tail bits are laid out as the tail of a binary code of memory 2 or 4, which has
as many bits, so the tail order of hk_enc_rsc and the null tail positions of
hk_enc_cols follow that memory (hk_enc_pkg::tail_memory). D and R come from the
job context, as for binary jobs, so validation must derive them from the DB
tail count.

The enc bench compares the two codes on the same block shapes (test mode db).
Each shape is sent once as a binary and once as a DB job, back to back with the
label stream always ready, at ν = 2 or 4, where both codes have the same tail
layout. The bench fails when the DB rate is below the binary one. The overall
rate counts every cycle from the first job offered to the last label, payload
reads included. The runs of ``enc_kmax1024`` and ``enc_kmax8192`` on commit
5d6e194 gave the rates below.

.. list-table::
   :header-rows: 1

   * - Test
     - Labels per code
     - Binary, while sending
     - DB, while sending
     - Binary, overall
     - DB, overall
   * - ``enc_kmax1024``
     - 5,648
     - 0.989
     - 0.989
     - 0.735
     - 0.736
   * - ``enc_kmax8192``
     - 10,828
     - 0.998
     - 0.998
     - 0.486
     - 0.487

Budgets
-------

Clock. At 480 MHz the period is 2,083 ps. The only single-cycle loops are the
radix-2 add-compare-select on MET_W-bit modulo metrics, whose branch metrics
are selected one stage earlier, and the QPP step, a mixed-radix add whose two
wrap candidates are formed in parallel. Every other datapath is cut to about one
32-bit add per stage. At RADIX = 4 the recursion loop is the radix-4 ACS, an
add and a compare of MET_W-bit metrics in series, with the two-step branch
metrics formed one stage earlier. The radix-2 steps that rebuild the odd-step
metrics for the LLR unit sit outside the loop, in a stage of their own.

Throughput. At K = 6,144, P = 8, L = 768 and W = 32 a half-iteration takes
25·32 = 800 cycles plus about 25 of pipeline, so six iterations take about
9,900 cycles, 0.62 decoded bits per clock against the 0.58 target. An 8PSK
burst of 6,148 symbols combines in 6,148 cycles and loads in 2,400 more, both
within the decode time of the previous job.

Recovery. A kill drops the job's unissued writes at once, every holder releases
it within 200 cycles, its issued writes end by response or by the 800-cycle
time limit, and the completion write, which has a live write of its own and
priority, ends within another 800 cycles. The record therefore comes about
1,650 cycles after the kill, against the 2,000-cycle bound.

Metric range. With symmetric saturation and Ls + La clipped to
±(2^LLR_W − 1), the branch metric spread per step is at most 94 at LLR_W = 6.
The two candidates of one ACS then differ by at most (ν + 1)·94 = 470 at ν = 4,
below the 512 that half of the 10-bit range allows (230 < 256 at LLR_W = 5 and
1,910 < 2,048 at LLR_W = 8). The four candidates of a radix-4 ACS differ by up
to (ν + 2)·94 = 564, so MET_W is LLR_W + 5 at RADIX = 4, and 564 < 1,024
(276 < 512 at LLR_W = 5, 2,292 < 4,096 at LLR_W = 8).
