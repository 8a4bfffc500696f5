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

hk_ratematch and hk_softbuf register the kill vector before they use it, so
that no input port reaches their walkers, queues or event ports. Both act on a
kill one cycle after the job table raises it, in the same cycle, so a combine
request is never sent for a job that the soft buffer already treats as killed.
A kill is lifted only when its handle is released, and the handle comes back
to these units only with a new descriptor and burst, long after the lifted
kill has reached their registers.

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
   * - refill beat buffer
     - 64 beats × (2 · 55 + 11)
     - 7,744
   * - channel sets
     - 8 engines × (256 + 512) words × 48
     - 294,912
   * - extrinsic A and B
     - 2 × 8 engines × 1,024 words × (7 + 5)
     - 196,608
   * - hard-decision buffers
     - 2 × 8 × 1,024, in flops
     - 16,384

Every engine has two channel RAMs with one read and one write port, one for
systematic and one for parity LLRs. A word holds 8 consecutive positions of one
set. The set, and for parity the constituent stream, are the low address bits,
so both sets share each RAM and the load of one set never takes a port from the
decoding of the other. At KMAX = 8192 every channel RAM is above 4,096 bits up
to NUM_MAP = 16, so the channel memory is built from macros at every engine
count. The hard-decision buffers stay in flops, because the engines write single
bits at interleaved offsets and the RAM wrappers write whole words only. They
hold HD_BUFS × KMAX bits at any engine count.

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
into beats, through a buffer of four words whose free space gates every read.
The slot becomes FREE in the cycle after its last word is read. The process
becomes SPILLED on the write response, or LOST when the response reports an
error or the transfer timed out. A process that has meanwhile been bound with
new data or released keeps its new state.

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
A job whose refill is outstanding is held by the soft buffer from the cycle in
which it is seen bound or killed until the refill has ended, so its handle is
never reused under a live read. The job table kills a posted job that expires,
so an expiry during a prefetch refill takes the same path as an abort.
The refill ends when every open read has returned its status and the last word
is in the bank, and it reports an error if a read failed or if part of the
image was never read. After a good end the slot becomes a prefetched slot of
that job holding the image, and the bind takes it as a resident image. The
combine stream, and so tready, waits until then.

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
