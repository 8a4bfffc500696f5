Hawkshead-TDEC interface specification
======================================

Hawkshead-TDEC decodes turbo-coded return-link bursts and encodes forward-link
blocks. Software places jobs in eight descriptor rings in memory and learns of
their end from completion records that the block writes to one completion queue
per ring. A decode job is matched to a burst on the symbol stream by a job tag.
The burst is demapped, rate-recovered, combined into a soft buffer, decoded by
up to NUM_MAP lockstep max-log-MAP engines, and the decoded block is written to
memory. An encode job reads its payload from memory and sends symbol labels on
the label stream.

This document defines everything that is seen at the ports and registers. The
arithmetic of every stage is given exactly, so that a bit-exact model can be
written from it alone.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Range
     - Meaning
   * - NUM_MAP
     - 8
     - 1 to 16
     - MAP engines
   * - KMAX
     - 8192
     - 1024 to 8192, a multiple of 1024
     - largest block size K
   * - LLR_W
     - 6
     - 5 to 8
     - channel LLR width in bits
   * - RADIX
     - 2
     - 2 or 4
     - trellis steps per engine and cycle, one at 2 and two at 4

The following values derive from the parameters.

.. list-table::
   :header-rows: 1

   * - Name
     - Value
     - Meaning
   * - EXT_W
     - LLR_W + 1
     - extrinsic width
   * - MET_W
     - LLR_W + 4 at RADIX = 2, LLR_W + 5 at RADIX = 4
     - state metric width
   * - L_MAX
     - KMAX / 2^⌊log2 NUM_MAP⌋
     - largest segment length
   * - LLR_MAX
     - 2^(LLR_W−1) − 1
     - largest channel LLR magnitude (31 at LLR_W = 6)
   * - EXT_MAX
     - 2^(EXT_W−1) − 1
     - largest extrinsic magnitude (63 at LLR_W = 6)
   * - R_MAX
     - 8·⌈(KMAX + 6) / 256⌉
     - largest sub-block interleaver row count (264 at KMAX = 8192)
   * - NCB_MAX
     - 96·R_MAX
     - largest circular buffer (25,344 at KMAX = 8192)
   * - SPILL_MAX
     - NCB_MAX, or 2·NCB_MAX at LLR_W = 8
     - spill memory per process in bytes (25,344 at KMAX = 8192 and
       LLR_W = 6)

Fixed sizes: 8 rings, 64 job slots, 4 soft buffer slots, 64 combining process
IDs, 16-bit tags.

Clock and reset
---------------

The block has one clock, ``clk`` (480 MHz target), and one synchronous
active-low reset, ``rst_n``. Every port is synchronous to ``clk``. There is no
other clock or reset domain.

The logic is reset from a register of ``rst_n``, one edge after the port. Edges
are counted from the first rising edge of ``clk`` at which ``rst_n`` is low.
When ``rst_n`` is low at edges 0 to n − 1 and high at edge n, the logic is
reset at edges 1 to n and runs normally from edge n + 1. A reset of one cycle
(``rst_n`` low at one rising edge, n = 1) is a full reset. The logic still
steps at edge 0, but no handshake port shows that step, and the reset at edge 1
clears it.

Reset clears every register to its reset value, every ring and completion queue
pointer, every job and every counter. AXI transactions outstanding at reset are
abandoned, so the AXI interconnect and slaves must be reset together with the
block. A burst in progress on the symbol stream at reset is forgotten, and the
first beat after reset is taken as the first beat of a burst. Memory contents
inside the block are not cleared, and no word is read before it has been
written since reset. Reset leaves every combining process without an image, so
the first retransmission of a process after reset combines into zeros.

The handshake ports below are gated by ``rst_n`` itself, so each is low as soon
as ``rst_n`` falls, before the edge that samples it, and stays low while
``rst_n`` is low. Each is also low in the first cycle after ``rst_n`` rises
(edge n), in which the logic is still in reset. No transfer therefore completes
on any port at edges 0 to n. The other outputs carry no meaning while the
handshake that qualifies them is low.

.. list-table:: Handshake ports after reset
   :header-rows: 1

   * - Port
     - Low at edges
     - Afterwards
   * - pready
     - 0 to n + 1
     - high until the next reset
   * - s_axis_tready
     - 0 to n
     - high at edge n + 1, then whenever the demapper can take a beat
   * - m_axi_rready, m_axi_bready
     - 0 to n
     - high until the next reset
   * - m_axis_tvalid, m_axi_arvalid, m_axi_awvalid, m_axi_wvalid
     - 0 to n at least
     - raised only for jobs posted after the reset
   * - irq
     - 0 to n at least
     - raised only for events after the reset

An APB access whose setup phase is in the first cycle after ``rst_n`` rises
(``psel`` high and ``penable`` low at edge n) has exactly one wait state.
``pready`` is low at edge n + 1 and high at edge n + 2, where the access
completes normally. An access whose setup phase is at edge n + 1 or later has
no wait state. A symbol beat presented in the first cycle after ``rst_n`` rises
(``s_axis_tvalid`` high at edge n) waits one cycle and is taken at edge n + 1,
as the first beat of a burst.

Ports
-----

.. list-table:: Clock, reset and interrupts
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - clk
     - in
     - 1
     - clock
   * - rst_n
     - in
     - 1
     - synchronous reset, active low
   * - irq
     - out
     - 8
     - one level interrupt per ring

.. list-table:: APB4 register port
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - paddr
     - in
     - 12
     - byte address
   * - psel
     - in
     - 1
     - select
   * - penable
     - in
     - 1
     - access phase
   * - pwrite
     - in
     - 1
     - write when high
   * - pwdata
     - in
     - 32
     - write data
   * - pstrb
     - in
     - 4
     - byte strobes
   * - pprot
     - in
     - 3
     - protection, ignored
   * - pready
     - out
     - 1
     - ready
   * - prdata
     - out
     - 32
     - read data
   * - pslverr
     - out
     - 1
     - error response

.. list-table:: Symbol input stream (AXI4-Stream slave)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - s_axis_tvalid
     - in
     - 1
     - valid
   * - s_axis_tready
     - out
     - 1
     - ready
   * - s_axis_tdata
     - in
     - 48
     - header or symbol
   * - s_axis_tuser
     - in
     - 1
     - header flag
   * - s_axis_tlast
     - in
     - 1
     - last symbol of a burst

.. list-table:: Label output stream (AXI4-Stream master)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - m_axis_tvalid
     - out
     - 1
     - valid
   * - m_axis_tready
     - in
     - 1
     - ready
   * - m_axis_tdata
     - out
     - 8
     - label in bits 3:0, bits 7:4 zero
   * - m_axis_tuser
     - out
     - 1
     - closing beat of a killed encode job
   * - m_axis_tlast
     - out
     - 1
     - last beat of a block

.. list-table:: AXI4 master, 128-bit data, 48-bit address
   :header-rows: 1

   * - Channel
     - Ports
   * - write address
     - m_axi_awid[5:0], m_axi_awaddr[47:0], m_axi_awlen[7:0], m_axi_awsize[2:0],
       m_axi_awburst[1:0], m_axi_awlock, m_axi_awcache[3:0], m_axi_awprot[2:0],
       m_axi_awqos[3:0], m_axi_awvalid, m_axi_awready
   * - write data
     - m_axi_wdata[127:0], m_axi_wstrb[15:0], m_axi_wlast, m_axi_wvalid,
       m_axi_wready
   * - write response
     - m_axi_bid[5:0], m_axi_bresp[1:0], m_axi_bvalid, m_axi_bready
   * - read address
     - m_axi_arid[5:0], m_axi_araddr[47:0], m_axi_arlen[7:0], m_axi_arsize[2:0],
       m_axi_arburst[1:0], m_axi_arlock, m_axi_arcache[3:0], m_axi_arprot[2:0],
       m_axi_arqos[3:0], m_axi_arvalid, m_axi_arready
   * - read data
     - m_axi_rid[5:0], m_axi_rdata[127:0], m_axi_rresp[1:0], m_axi_rlast,
       m_axi_rvalid, m_axi_rready

APB register port
-----------------

Every register is 32 bits wide at a 4-byte aligned offset. An access completes
after zero or more wait states. A read or write of an offset that is not in the
register map, a write with ``pstrb`` other than 4'hF, and a write that the
register refuses (given with the register) complete with ``pslverr`` high and
change nothing. Reads of reserved bits return zero and writes to them are
ignored. A write of a read-only register or bit completes without error and is
ignored.

Access types: RO read only, RW read and write, W1C write one to clear, WC any
write clears the whole register, W1S write one to start (reads zero), WO write
only (reads zero).

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Bits
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - 31:0
     - RO
     - 0x484B5444
     - block identifier
   * - 0x004
     - CONFIG
     - 4:0 NUM_MAP, 11:8 LLR_W, 19:16 KMAX/1024, 27:24 RADIX, 28 DB
     - RO
     - build
     - build parameters
   * - 0x008
     - STATUS
     - 0 RD_IDS_EXHAUSTED, 1 WR_IDS_EXHAUSTED, 2 IDLE
     - RO
     - 0x4
     - bus and activity status
   * - 0x00C
     - DROPPED
     - 31:0
     - WC
     - 0
     - bursts dropped because their tag matched no posted job, saturating
   * - 0x010
     - DMA_TIMEOUT
     - 15:0
     - RW
     - 800
     - AXI transaction time limit in cycles, values below 16 read as 16
   * - 0x014
     - POST_TIMEOUT
     - 15:0
     - RW
     - 1024
     - limit on the time a decode job stays posted, in units of 1,024 cycles,
       0 for no limit
   * - 0x018
     - ECC_INJECT
     - 1:0 MEM, 2 DOUBLE, 8 ARM
     - RW
     - 0
     - error injection, see ECC
   * - 0x01C
     - VERSION
     - 15:8 MAJOR, 7:0 MINOR
     - RO
     - 0x00000100
     - block version, 1.0 for this release
   * - 0x020
     - ECC_SB_CORR
     - 31:0
     - WC
     - 0
     - corrected soft buffer words
   * - 0x024
     - ECC_SB_UNCORR
     - 31:0
     - WC
     - 0
     - uncorrectable soft buffer words
   * - 0x028
     - ECC_EXT_CORR
     - 31:0
     - WC
     - 0
     - corrected extrinsic words
   * - 0x02C
     - ECC_EXT_UNCORR
     - 31:0
     - WC
     - 0
     - uncorrectable extrinsic words
   * - 0x030
     - IRQ_PENDING
     - 7:0
     - RO
     - 0
     - level of each ring's interrupt line

CONFIG.DB reads 1 when the build decodes double-binary jobs, which builds with
RADIX = 4 do, and 0 otherwise.

STATUS.IDLE is high when no job slot is in use and no AXI transaction is
outstanding. A transaction stays outstanding until its last response, also after
it has timed out and its job has ended (a descriptor read whose late response is
still awaited, or a spill write waiting for its B response). IDLE is low in
every cycle in which an address is presented on the bus or a response is owed.
It rises no later than 8 cycles after the last response, or with the release of
the last slot if that comes later. RD_IDS_EXHAUSTED and WR_IDS_EXHAUSTED are
high while every read or write ID is reserved by a transaction that has not
answered (see AXI master).
All counters saturate at 2^32 − 1.

Ring registers
~~~~~~~~~~~~~~

Ring r (0 to 7) has its registers at 0x100 + 0x40·r.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Bits
     - Access
     - Reset
     - Description
   * - 0x00
     - RING_BASE_LO
     - 31:7 (6:0 read zero)
     - RW
     - 0
     - descriptor ring base, bits 31:7
   * - 0x04
     - RING_BASE_HI
     - 15:0
     - RW
     - 0
     - descriptor ring base, bits 47:32
   * - 0x08
     - RING_SIZE
     - 15:0
     - RW
     - 0
     - descriptor ring entries
   * - 0x0C
     - RING_HEAD
     - 15:0
     - RO
     - 0
     - next descriptor the block reads
   * - 0x10
     - RING_TAIL
     - 15:0
     - RW
     - 0
     - next descriptor software writes
   * - 0x14
     - CQ_BASE_LO
     - 31:4 (3:0 read zero)
     - RW
     - 0
     - completion queue base, bits 31:4
   * - 0x18
     - CQ_BASE_HI
     - 15:0
     - RW
     - 0
     - completion queue base, bits 47:32
   * - 0x1C
     - CQ_SIZE
     - 15:0
     - RW
     - 0
     - completion queue entries
   * - 0x20
     - CQ_HEAD
     - 15:0
     - RW
     - 0
     - next record software reads
   * - 0x24
     - CQ_TAIL
     - 15:0
     - RO
     - 0
     - next record the block writes
   * - 0x28
     - RING_CTRL
     - 0 ENABLE (RW), 1 ABORT (W1S), 10:8 CAP (RW)
     - see bits
     - 0x400
     - fetch enable, abort, posting cap
   * - 0x2C
     - RING_STATUS
     - 0 ABORT_DONE (W1C), 1 CPL_ERR (W1C), 2 CQ_FULL (RO), 3 ACTIVE (RO),
       14:8 JOBS (RO)
     - see bits
     - 0
     - ring status
   * - 0x30
     - IRQ_STATUS
     - 0 CPL, 1 ERR, 2 ABORT_DONE
     - W1C
     - 0
     - interrupt causes
   * - 0x34
     - IRQ_ENABLE
     - 0 CPL, 1 ERR, 2 ABORT_DONE
     - RW
     - 0
     - interrupt enables

RING_BASE_LO, RING_BASE_HI, RING_SIZE, CQ_BASE_LO, CQ_BASE_HI and CQ_SIZE are
writable only while RING_CTRL.ENABLE is 0 and RING_STATUS.ACTIVE is 0. A write at
any other time is refused. A write of RING_SIZE sets RING_HEAD and RING_TAIL to
0. A write of CQ_SIZE sets CQ_HEAD and CQ_TAIL to 0 and the completion phase to
1. A write of RING_TAIL or CQ_HEAD with a value not below the matching size is
refused. A write of RING_CTRL with CAP outside 1 to 4 is refused.

RING_STATUS.JOBS counts the ring's jobs that hold a job slot. ACTIVE is high
while JOBS is not zero or a descriptor read of the ring is outstanding. CQ_FULL
is high while the completion queue is full.

The ring's ``irq`` line is high while any bit of IRQ_STATUS & IRQ_ENABLE is one,
from the first cycle in which the bit reads 1. IRQ_STATUS.CPL is set when a
completion record of the ring is written, IRQ_STATUS.ERR when
RING_STATUS.CPL_ERR is set, and IRQ_STATUS.ABORT_DONE when
RING_STATUS.ABORT_DONE is set. A set event in the same cycle as a W1C write of
the same bit leaves the bit set.

Let b be the cycle of the B response of a completion write, or for a write that
exceeds its time limit the last cycle in which its response would have been in
time. The set event of IRQ_STATUS.CPL, or of CPL_ERR and IRQ_STATUS.ERR when the
write fails, is in cycle b + 4, so the bits read 1 and CQ_TAIL reads its new
value from cycle b + 5. When this record is the last one of an abort, ABORT_DONE
and IRQ_STATUS.ABORT_DONE are set one cycle later and read 1 from cycle b + 6.
When no record of the ring is still to be written, an ABORT write in cycle a
sets them in cycle a + 1, so they read 1 from cycle a + 2.

A job holds its slot, and RING_STATUS.JOBS counts it, until its completion
write has ended. Slots are released one per cycle, so a job whose write ended in
cycle b is no longer counted from cycle b + 8 when no other slot is released in
cycles b to b + 7, and from one cycle later for each slot that is.

Statistics registers
~~~~~~~~~~~~~~~~~~~~

Ring r has its statistics at 0x400 + 0x20·r. Every counter is 32 bits, read
only and saturating, and counts completion records written for the ring. A
record whose write fails is not counted.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Counts
   * - 0x00
     - STAT_JOBS_OK
     - records with status OK
   * - 0x04
     - STAT_JOBS_ERR
     - records with any other status
   * - 0x08
     - STAT_CRC_FAIL
     - OK decode records with a CRC configured and CRC_OK = 0
   * - 0x0C
     - STAT_NONCONV
     - OK decode records with NONCONV = 1
   * - 0x10
     - STAT_HALF_ITERS
     - sum of HALF_ITERS over OK decode records
   * - 0x14
     - STAT_BITS
     - sum of K − F over OK decode records
   * - 0x18
     - STAT_CLEAR
     - WO, any write sets all six counters of the ring to 0

Symbol input stream
-------------------

A beat transfers when ``s_axis_tvalid`` and ``s_axis_tready`` are both high. A
burst is a sequence of beats ending with the beat that has ``s_axis_tlast``
high. The first beat of a burst must have ``s_axis_tuser`` high and is the
header. ``s_axis_tuser`` is ignored on every other beat.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - header
     - 15:0
     - job tag
   * - header
     - 39:16
     - NV, noise variance, unsigned
   * - symbol
     - 11:0
     - I, two's complement
   * - symbol
     - 27:16
     - Q, two's complement

Other bits are ignored. NV gives the noise variance per dimension as
σ² = NV/16 in squared input units. NV = 0 is taken as 1.

The header's tag is looked up among the posted decode jobs. When it matches
none, the burst is dropped: every beat up to the one with ``s_axis_tlast`` is
accepted and discarded, and DROPPED is incremented by one. A burst whose first
beat has ``s_axis_tuser`` low is dropped and counted the same way. When the tag
matches a posted job, the job is bound to the burst and leaves the posted state
(the tag no longer matches). The block may then hold ``s_axis_tready`` low for
any number of cycles before and during the burst.

A bound burst must carry exactly E/Qm symbol beats after its header, where E
and Qm are the job's. A header with ``s_axis_tlast`` high carries no symbols. A
burst that ends early, or whose beat E/Qm does not have ``s_axis_tlast`` high,
ends its job with status BURST_LEN, and the rest of the burst is accepted and
discarded. When a job is killed while its burst is arriving, the rest of the
burst is accepted and discarded. Beats discarded in these cases are not
counted in DROPPED.

Label output stream
-------------------

Each beat carries one 4-bit label in ``m_axis_tdata[3:0]``. An encode job sends
E/Qm beats, one per symbol in order, and ``m_axis_tlast`` is high on the last.
``m_axis_tuser`` is low on these beats.

When an encode job is killed after at least one of its beats has been presented,
the beat being presented (if any) stays presented until it is accepted, as
AXI4-Stream requires, and the block then sends one closing beat with
``m_axis_tdata`` = 0, ``m_axis_tlast`` = 1 and ``m_axis_tuser`` = 1. A killed
job that has presented no beat sends nothing. The closing beat is sent even when
the job's own tlast beat had already been presented, so a closing beat can
follow a complete block. A receiver recognizes it by ``m_axis_tuser``. The job
is released at once, so the closing beat does not delay the completion. Blocks
are sent in the order in which the encode jobs were fetched.

AXI master
----------

Every transaction is an INCR burst of 16-byte beats (``axsize`` = 4) of 1 to 16
beats that does not cross a 4 KB boundary. ``axlock`` = 0, ``axcache`` = 4'b0011,
``axprot`` = 3'b000, ``axqos`` = 0. Addresses are 16-byte aligned.

At most 16 read and 8 write transactions are live at a time, and each takes an
ID that no other outstanding transaction holds, from 64 read IDs and 32 write IDs
(write IDs are 0 to 31). Responses may therefore return in any order, and read
data of different IDs may interleave. ``m_axi_rready`` and ``m_axi_bready`` are
high from the second cycle after ``rst_n`` rises until the next reset (Clock
and reset). Write data of a transaction is sent
only after its address has been issued or in the same cycle, and
``m_axi_awvalid`` is raised only when the whole burst's data is held in the
block. While write data is owed for an issued address, ``m_axi_wvalid`` is low
for at most four consecutive cycles, and the beats of one burst follow each
other without gaps.

One of the 16 live reads is reserved for descriptor fetch and one of the 8 live
writes for completion records, so other reads are at most 15 and other writes at
most 7. Completion writes go first when several writes are ready. One job has at
most 8 reads and 4 writes live at a time.

Each transaction has a time limit of DMA_TIMEOUT cycles from its address
handshake to its last response (the RLAST beat or the B response). A response
that arrives exactly DMA_TIMEOUT cycles after the address handshake is in time.
The limit is compared with the count of every outstanding transaction in every
cycle, so a new DMA_TIMEOUT value also applies to transactions already
outstanding. A transaction that exceeds the limit fails, stops counting against
the live limits at once, and keeps its ID reserved until its late response
arrives, which is then accepted and discarded. When several transactions of one
direction exceed the limit in the same cycle, their failures take effect one per
cycle in an order that is free, each counting as if its limit had ended one
cycle after that of the one before. A response of SLVERR or DECERR also fails
the transaction. When every read or every write ID is reserved, STATUS shows it
and requests of that direction wait.

A failed transaction ends the rest of the transfer it belongs to, so the
remaining transactions of that transfer are not issued, and its remaining write
data is taken and discarded. It also fails the job that owns it (see Status
codes), and the job is then killed (see Abort). Let f be the cycle of the
failing response (the last R beat of a read burst with an error response, or the
B response), or for a time limit the last cycle in which the response would have
been in time. A transaction of the same transfer can still be presented up to
cycle f + 3, and it is then issued and ends as usual. Below LLR_W = 8 a refill
read is requested in pieces of at most 16 beats, one piece at a time, so up to
two pieces of a failed refill read can still be presented after cycle f + 3,
once the live limits and the read IDs allow them.

When a job is killed, its transfers that are not yet issued are dropped, except
its completion write, so no other transaction of the job is presented later
than the 200 cycles in which the units release a killed job (see Abort). A
transaction presented before that is issued and ends as usual. Completion writes
and spill writes are not counted as writes of a job, so they neither wait for
nor count against the limit of 4 writes per job. Descriptor reads count against
their job's 8 reads.

Spill writes of the soft buffer belong to a combining process, not a job. They
are not dropped by a job kill and are not counted as writes of a job, and their
failure marks only that process lost. A spill of an image that a job of the
process with NEW_DATA set has since replaced, or that a CRC pass has since
released, does not mark the process lost when it fails.

Job rings and completion queues
-------------------------------

Descriptor ring
~~~~~~~~~~~~~~~

Ring r holds RING_SIZE descriptors of 128 bytes at RING_BASE. Entry i is at
RING_BASE + 128·i. Software writes descriptors at RING_TAIL and then advances
RING_TAIL. The ring is empty when RING_HEAD = RING_TAIL, and software must keep
one entry unused, so at most RING_SIZE − 1 descriptors are pending. A ring with
RING_SIZE below 2 or CQ_SIZE below 2 never fetches. CQ_FULL reads 0 while
CQ_SIZE is 0.

The block fetches from rings with RING_CTRL.ENABLE set, RING_HEAD ≠ RING_TAIL,
no RING_STATUS.CPL_ERR, and a completion queue that is not full, round-robin
among those rings, one 128-byte read per descriptor. RING_HEAD advances by one,
modulo RING_SIZE, when the descriptor is taken for fetch, which is no later
than the handshake of its read address. The read may still be outstanding
then, so software reuses an entry only after the completion record that names
it has been written. Every descriptor that RING_HEAD passes ends in exactly one
completion record, whose RING_SLOT field is the descriptor's index i.

Posting cap
~~~~~~~~~~~

A ring's reserved count is the number of its jobs that are posted, are being
fetched, or have ended and wait to write their completion. A ring fetches only
while its reserved count is below RING_CTRL.CAP. An encode job counts as posted
until the encoder takes it, and a killed one until its record is written. Decode
jobs that are bound to a burst, loading, decoding or writing output do not
count, so a ring keeps CAP descriptors posted ahead of its bursts however many
of its jobs are in the decoder. Because the
caps sum to at most 32 of the 64 job slots, and the units hold at most 16 jobs
between them, a job slot is always free when a ring may fetch.

The reserved counts of all rings follow the jobs one change per cycle. A change
takes effect in the cycle after it occurs when no other change waits, and later
otherwise, and the order in which waiting changes take effect is free. A ring is
skipped by the round-robin while one of its own changes has not taken effect.
For example, a ring held at its cap by a job whose completion write has its B
response in cycle b can be picked from cycle b + 6 when no other change waits.

Validation and posting
~~~~~~~~~~~~~~~~~~~~~~

A fetched descriptor is checked as given under Descriptors. The first failing
check in table order ends the job at once with status INVALID and the check's
code in DETAIL. Then a decode job whose tag equals the tag of a posted decode
job of any ring ends with DUP_TAG. A decode job ends with PROC_BUSY when its
process ID belongs to another decode job that has been posted and whose
completion write has not yet had its response. A descriptor read that
fails ends the job with FETCH_ERR. Otherwise a decode job is posted and an encode
job is queued for the encoder, in fetch order.

Descriptors are validated one at a time in fetch order. A decode job is posted
17 cycles after the last R beat of its descriptor read (the cycle in which
``m_axi_rvalid``, ``m_axi_rready`` and ``m_axi_rlast`` are high), or 9 cycles
after the descriptor fetched before it was posted, queued for the encoder or
ended, whichever is later. An encode job is queued in the same cycle. A job
posted in cycle P is found by a tag lookup, and by the DUP_TAG and PROC_BUSY
checks of later descriptors, from cycle P + 1 on.

A decode job that stays posted without a matching burst header ends with status
NO_BURST. With P the cycle in which the job was posted and T the value of
POST_TIMEOUT, the job expires in one cycle between P + T·1024 + 1 and
P + T·1024 + 64, and it leaves the tag lookup in that cycle. The header of a
burst accepted on the symbol stream in cycle h is looked up in cycle h + 2. A
lookup in the cycle of the expiry or earlier binds the job, which then does not
expire. A later lookup finds no job and the burst is dropped. A header accepted
in cycle P + T·1024 − 1 or earlier therefore always binds the job, and one
accepted in cycle P + T·1024 + 63 or later never does. An expired job is
killed as an aborted job is, but keeps status NO_BURST, so a refill read made
for it ends before its record is written (see Soft buffer).

POST_TIMEOUT is read at every check, so a new value applies to jobs that are
already posted. A job whose new limit has already passed expires within 64
cycles after the write. A job of a ring that is aborting does not expire and
ends with ABORTED.

Completion queue
~~~~~~~~~~~~~~~~

Ring r writes 16-byte completion records into CQ_SIZE entries at CQ_BASE, entry
i at CQ_BASE + 16·i. The block writes at CQ_TAIL and advances it, modulo
CQ_SIZE, after the record's write response. Software reads records at CQ_HEAD
and advances CQ_HEAD. The queue is full when (CQ_TAIL + 1) mod CQ_SIZE =
CQ_HEAD. A completion of a full queue waits until software advances CQ_HEAD.
Meanwhile the ring does not fetch, and the completions of other rings are
written. The PHASE bit of each record is 1 during the first pass through the
queue after CQ_SIZE is written and flips each time CQ_TAIL wraps to 0.

A job's completion record is written only after every write of the job has its
response. Records of one ring are written in the order in which its jobs end,
which need not be fetch order, so software must match records by RING_SLOT.

A completion write that fails sets RING_STATUS.CPL_ERR, and the record is lost.
CQ_TAIL does not advance. The ring stops fetching until software clears
CPL_ERR, and its other jobs run on and write their completions.

Abort
~~~~~

Writing 1 to RING_CTRL.ABORT clears RING_CTRL.ENABLE, stops the ring's fetch and
kills every job of the ring whose status has not been recorded, including
descriptors being fetched. Each killed job ends with status ABORTED. A job whose
status was recorded up to the cycle of the write (it had ended, successfully or
not, and waits to write its completion) keeps that status.
RING_STATUS.ABORT_DONE is set when the last completion record of the ring's jobs
has been written (or has failed), or at once when no record of the ring is
still to be written. The ring stays disabled until software sets
RING_CTRL.ENABLE again, and fetch resumes only after ABORT_DONE is set, even
when ENABLE is set again before then.
RING_HEAD is not moved back, so the descriptors that it has not passed are
fetched then. Other rings are not affected.

The ring's jobs leave the tag lookup with the write. With the write completing
in cycle a (``psel``, ``penable``, ``pwrite`` and ``pready`` high), a lookup in
cycle a or earlier binds a posted job of the ring, and a lookup in cycle a + 1
or later finds none. The header of a burst accepted in cycle h is looked up in
cycle h + 2 (see Validation and posting). A header accepted in cycle a − 2 or
earlier therefore binds the job, which ends ABORTED, and the rest of its burst
is accepted and discarded without a count in DROPPED. A header accepted in
cycle a − 1 or later is dropped and counted in DROPPED, and the job ends
ABORTED without having bound (see Soft buffer for the process image in both
cases). A job of the ring that is posted after the write never matches a tag.

The DUP_TAG check uses the same cut-off. A decode job of another ring with the
tag of one of the ring's posted jobs ends with DUP_TAG when it would be posted
in cycle a or earlier, and is posted when that cycle is a + 1 or later.

The recorded status uses the same cut-off. A job of the ring whose status is
recorded in cycle a or earlier keeps that status. Every other job of the ring
ends ABORTED, also when validation or a unit ends it in cycle a + 1 or later,
before the abort has reached it. A status is recorded in the cycle in which the
job ends. For a descriptor that fails validation or ends with DUP_TAG or
PROC_BUSY this is the cycle in which it would otherwise have been posted. For a
descriptor whose read fails it is 7 cycles before that cycle, a read that
exceeds its time limit counting as if its last R beat came DMA_TIMEOUT cycles
after its address handshake. An encode job ends in the cycle after the
handshake of its tlast beat, so an ABORT write that completes in the cycle of
that handshake ends it ABORTED, and its complete block is followed by a closing
beat.

A job that ends with BURST_LEN, AXI_ERR, ECC_ERR, BUF_LOST or ILV_ERR is killed
in the same way when its status is recorded, and keeps that status. A killed job
releases every resource of the units within 200 cycles: its unissued DMA
requests are dropped and the decoder abandons it. Its job slot holds its record
until its completion write has ended (Ring registers). The rest of its burst is
accepted and discarded up to the burst's last beat, however long the source
takes, and neither the job's record nor its job slot waits for that beat. Its
issued reads and writes end by response or time limit before its completion is
written, and the records of a ring are written in the order in which its jobs
end, so the record can come later than 200 cycles after the kill. With
DMA_TIMEOUT at its reset value or lower and space in the completion queue, the
record of a job that is aborted, fails an AXI transaction, meets a double-bit
error or expires is written within 2,000 cycles of that event, and an abort sets
ABORT_DONE within the same time.

The ring can still be picked for fetch in cycle a, the cycle of the ABORT write,
and RING_HEAD can pass a descriptor after the write, but not after ABORT_DONE is
set. The ring's jobs that have not ended, such a descriptor's job included, are
killed one per cycle from cycle a + 1 (a cycle later for each job of another
ring that expires meanwhile). A descriptor read can still be presented up to the
cycle after its job is killed, that is by cycle a + 2 + n when n jobs of the
ring are killed before it, and a job killed before its read is presented ends
ABORTED without the descriptor being read. A descriptor published by a RING_TAIL
write before the ABORT write is fetched only if the ring is picked by cycle a,
which can happen from the cycle after the RING_TAIL write and is delayed by the
posting cap and by fetches of other rings. It then ends ABORTED, read or not,
and otherwise it is left for the next enable. Software therefore reads RING_HEAD
after ABORT_DONE and matches the records by RING_SLOT before it rewrites the
ring.

Descriptors
-----------

A descriptor is 128 bytes, read as 32 little-endian 32-bit words w0 to w31.
Bits not named below are reserved, are ignored, and should be written as zero.

Decode descriptor
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - w0
     - 7:0
     - TYPE
     - 1 decode
   * - w0
     - 8
     - TERM
     - both constituent codes terminated
   * - w0
     - 9
     - STOP_CRC
     - stop when the CRC passes
   * - w0
     - 10
     - STOP_STAB
     - stop when hard decisions are stable
   * - w0
     - 11
     - NEW_DATA
     - the burst carries a new codeword (else a retransmission)
   * - w0
     - 12
     - DB
     - double-binary constituent codes
   * - w0
     - 13
     - SWAP
     - exchange a and b of encoder 2 at odd couple steps
   * - w0
     - 31:16
     - TAG
     - job tag
   * - w1
     - 13:0
     - K
     - block size in bits
   * - w1
     - 20:16
     - P
     - engines used
   * - w2
     - 13:0
     - L
     - segment length
   * - w2
     - 22:16
     - W
     - window length
   * - w2
     - 26:24
     - NU
     - constituent memory ν
   * - w3
     - 4:0
     - FB
     - feedback polynomial
   * - w3
     - 12:8
     - FF
     - feedforward polynomial
   * - w3
     - 17:16
     - CRC
     - 0 none, 1 16 bits, 2 24 bits, 3 32 bits
   * - w3
     - 29:24
     - MAX_HALF
     - half-iteration limit
   * - w4
     - 31:0
     - CRC_POLY
     - CRC polynomial, low C bits used
   * - w5
     - 12:0
     - F1
     - QPP coefficient f1
   * - w5
     - 28:16
     - F2
     - QPP coefficient f2
   * - w6
     - 13:0
     - F
     - filler bits
   * - w6
     - 20:16
     - SCALE
     - extrinsic scale n, applied as n/16
   * - w6
     - 25:24
     - FRAC
     - fractional bits q of the channel LLRs
   * - w7
     - 17:0
     - E
     - transmitted bits
   * - w8
     - 15:0
     - K0
     - circular buffer start
   * - w9
     - 1:0
     - MOD
     - 0 QPSK, 1 8PSK, 2 16APSK
   * - w9
     - 15:8
     - RR
     - 16APSK inner radius relative to the outer, in 1/256
   * - w9
     - 27:16
     - AMP
     - constellation radius in input units
   * - w10
     - 31:0
     - LABELS[7:0]
     - label of point p in bits 4p+3:4p
   * - w11
     - 31:0
     - LABELS[15:8]
     - label of point 8 + p in bits 4p+3:4p
   * - w12
     - 5:0
     - PROC
     - combining process ID
   * - w13
     - 4:0
     - FB2
     - second feedback polynomial of a DB code
   * - w13
     - 13:8
     - FY
     - parity polynomial of y
   * - w13
     - 21:16
     - FW
     - parity polynomial of w
   * - w14, w15
     - 47:0
     - DATA_ADDR
     - decoded block address (w14 bits 31:0, w15 bits 15:0 give bits 47:32)
   * - w16, w17
     - 47:0
     - SPILL_ADDR
     - spill image address of the process, same layout
   * - w18 to w23
     - 
     - PERM
     - column permutation, entry c in word 18 + ⌊c/6⌋ bits 5(c mod 6)+4 : 5(c mod 6)

A job with DB set (a DB job) uses double-binary constituent codes, as given
under Double-binary code, and a job with DB clear (a binary job) uses binary
ones. FF is ignored for a DB job, and SWAP, FB2, FY and FW are ignored for a
binary job.

Encode descriptor
~~~~~~~~~~~~~~~~~

An encode descriptor has TYPE = 2 and uses TERM, DB, SWAP, TAG (echoed in the
completion only, never looked up), K, NU, FB, FF, FB2, FY, FW, F1, F2, F, E, K0,
MOD, LABELS and PERM at the places above. DATA_ADDR gives the payload, (K − F)/8 bytes in the bit order
of the decoded block. The other fields are ignored.

Validation
~~~~~~~~~~

Qm is 2, 3 or 4 for QPSK, 8PSK and 16APSK, M = 2^Qm is the number of points, and
C is 0, 16, 24 or 32 by the CRC field of a decode job and 0 for an encode
job. A DB job has N = K/2 couples. T is 0 when TERM is clear, and when TERM is
set T = ⌈4ν/3⌉ for a binary job and T = ⌈8⌈ν/2⌉/3⌉ for a DB job (3 at ν = 2,
6 at ν = 3 and 4). D = K + T, R = 8·⌈D/256⌉ and Ncb = 96·R. Checks marked
"decode" apply to decode jobs only.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Check
   * - 1
     - TYPE
     - TYPE is 1 or 2
   * - 2
     - K
     - 64 ≤ K ≤ KMAX and K is a multiple of 8
   * - 3
     - P
     - decode: 1 ≤ P ≤ NUM_MAP
   * - 4
     - L
     - decode: P·L = K, L is a multiple of 8 and L ≤ L_MAX
   * - 5
     - WIN
     - decode: 32 ≤ W ≤ 64 and W is a multiple of 8
   * - 6
     - NU
     - NU is 2, 3 or 4
   * - 7
     - POLY
     - binary: FB and FF are below 2^(ν+1), and FB has bit ν and bit 0 set.
       DB: FB and FB2 are below 2^(ν+1) and each has bit ν and bit 0 set, and
       FY and FW are below 2^(ν+2)
   * - 8
     - ITER
     - decode: 1 ≤ MAX_HALF ≤ 63
   * - 9
     - CRC
     - decode: STOP_CRC is 0 when CRC is 0
   * - 10
     - QPP
     - F1 is odd and F2 is even, both below K for a binary job and below N
       for a DB job, and for every odd prime p that divides K, p does not
       divide F1 and p divides F2
   * - 11
     - FILLER
     - F is a multiple of 8 and F + C + 8 ≤ K
   * - 12
     - SCALE
     - decode: SCALE ≤ 16 and FRAC ≤ 3
   * - 13
     - E
     - E is a multiple of Qm and Qm ≤ E
   * - 14
     - K0
     - K0 < Ncb
   * - 15
     - MOD
     - MOD ≤ 2
   * - 16
     - PERM
     - the 32 PERM entries are a permutation of 0 to 31
   * - 17
     - ADDR
     - DATA_ADDR and (decode) SPILL_ADDR are 16-byte aligned
   * - 18
     - LABEL
     - LABELS of points 0 to M − 1 are a permutation of 0 to M − 1
   * - 19
     - DB
     - decode: DB is 0, or CONFIG.DB is 1

Checks are made in table order, with two exceptions. Check 19 is made right
after check 1, so a DB decode descriptor at a build that does not decode DB
ends with code 19 whatever its other fields hold. Check 15 is made before check
13, because checks 13 and 18 need Qm. The full order is 1, 19, 2 to 12, 15, 13,
14, 16, 17, 18.

Check 10 holds exactly when F1 is coprime to K and F2 is divisible by every
prime factor of K, which makes π a permutation of 0 to K − 1. A K of at most
8,192 has at most three odd prime factors. For a DB job the same conditions
make the couple interleaver a permutation of 0 to N − 1, because N is even and
has the odd prime factors of K.

Checks 2, 4 and 5 are the same for DB jobs, with L and W counted in bits. A DB
segment therefore holds Lc = L/2 couples with P·Lc = N, Lc is a multiple of 4,
and a window holds W/2 couples.

Completion record
-----------------

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 7:0
     - STATUS
     - status code
   * - 0
     - 15:8
     - DETAIL
     - validation code for INVALID, else 0
   * - 0
     - 16
     - CRC_OK
     - decode: the output block passes its CRC (0 when CRC is 0)
   * - 0
     - 17
     - NONCONV
     - decode: stopped at the limit without convergence
   * - 0
     - 18
     - ENCODE
     - the job is an encode job (0 when the descriptor was not read)
   * - 1
     - 15:0
     - TAG
     - descriptor tag (0 when the descriptor was not read)
   * - 1
     - 31:16
     - RING_SLOT
     - descriptor index in the ring
   * - 2
     - 7:0
     - HALF_ITERS
     - half-iterations of the output block
   * - 2
     - 31:16
     - ECC_CORR
     - corrected single-bit errors seen by the job, saturating
   * - 3
     - 31
     - PHASE
     - queue pass phase

Unnamed bits are zero. CRC_OK, NONCONV and HALF_ITERS are zero unless STATUS is
OK and the job is a decode job. A descriptor counts as not read when its read
fails, or when its job is killed before the read address is presented. A read
presented before the kill runs to its end and, when it ends without error, gives
the job's TAG and ENCODE.

Status codes
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Cause
   * - 0
     - OK
     - the decoded block was written (decode) or every label was sent
       (encode)
   * - 1
     - INVALID
     - a validation check failed, the job was not executed
   * - 2
     - FETCH_ERR
     - the descriptor read failed or timed out
   * - 3
     - DUP_TAG
     - the tag is already posted
   * - 4
     - BURST_LEN
     - the burst length differs from E/Qm symbols
   * - 5
     - AXI_ERR
     - a refill, payload or output transfer of the job failed or timed out
   * - 6
     - ECC_ERR
     - a double-bit error in the soft buffer or extrinsic memory
   * - 7
     - BUF_LOST
     - the retransmission's process image was lost by a failed spill
   * - 8
     - ILV_ERR
     - two engines named one bank in a cycle
   * - 9
     - ABORTED
     - the ring was aborted
   * - 10
     - NO_BURST
     - no burst arrived within the posting time limit
   * - 11
     - PROC_BUSY
     - the process ID belongs to an unfinished job

The first error recorded for a job is the one reported.

Code definition
---------------

Constituent code
~~~~~~~~~~~~~~~~

For a job with DB clear, both constituent encoders are the same rate-1/2
recursive systematic code of memory ν with feedback polynomial FB and
feedforward polynomial FF, each of ν + 1 bits. Bit ν − i of a polynomial is its
coefficient of a_{k−i}, so the string written most significant bit first is
(g_0 g_1 … g_ν). At step k with input u_k the register input is a_k and the
outputs are x_k (systematic) and z_k (parity)::

  a_k = u_k ⊕ (⊕ over i = 1..ν of FB[ν−i]·a_{k−i})
  z_k = ⊕ over i = 0..ν of FF[ν−i]·a_{k−i}
  x_k = u_k

The state before step k is s = Σ_{i=1..ν} a_{k−i}·2^(ν−i), so a_{k−1} is its most
significant bit. With m = 2^ν − 1, a_k = u_k ⊕ parity(FB & s & m), z_k =
(FF[ν] & a_k) ⊕ parity(FF & s & m), and the next state is
(a_k << (ν−1)) | (s >> 1).

The tutorial's Example 1 (A Tutorial on Turbo Decoding, section 2.1.1) is
ν = 2, FB = 0b111 and FF = 0b101, and the rule above reproduces its Table 1.

.. list-table::
   :header-rows: 1

   * - u
     - state (a_{k−1} a_{k−2})
     - a_k
     - next state
     - (x, z)
   * - 0
     - 00
     - 0
     - 00
     - (0, 0)
   * - 1
     - 00
     - 1
     - 10
     - (1, 1)
   * - 0
     - 01
     - 1
     - 10
     - (0, 0)
   * - 1
     - 01
     - 0
     - 00
     - (1, 1)
   * - 0
     - 10
     - 1
     - 11
     - (0, 1)
   * - 1
     - 10
     - 0
     - 01
     - (1, 0)
   * - 0
     - 11
     - 0
     - 01
     - (0, 1)
   * - 1
     - 11
     - 1
     - 11
     - (1, 0)

Block, filler and CRC
~~~~~~~~~~~~~~~~~~~~~

The block u_0 … u_{K−1} has F filler bits u_0 … u_{F−1} = 0, then K − F − C
payload bits, then C CRC bits. The CRC is computed over the payload bits
u_F … u_{K−C−1}, most significant first, with the polynomial x^C + CRC_POLY
(CRC_POLY's bit j is the coefficient of x^j), initial value 0, no reflection
and no final inversion. Its remainder r (bit C−1 the coefficient of x^(C−1)) is
placed as u_{K−C+j} = r[C−1−j]. A block passes its CRC when the same division
over u_F … u_{K−1} leaves remainder 0. With C = 0 there is no CRC.

Turbo code and interleaver
~~~~~~~~~~~~~~~~~~~~~~~~~~

Encoder 1 codes u_0 … u_{K−1} and gives x_k and z_k. Encoder 2 codes
u_{π(0)} … u_{π(K−1)} and gives x'_k and z'_k, with::

  π(k) = (F1·k + F2·k²) mod K

Both encoders start in state 0.

When TERM is set each encoder, after step K − 1 in state s, runs ν tail steps
i = 0 … ν−1 with the input u = parity(FB & s & m), which makes a = 0, and
emits x_{K+i} = u and z_{K+i} = parity(FF & s & m), ending in state 0. The 4ν
tail bits are taken in the order::

  t = (x_K, z_K, x_{K+1}, z_{K+1}, …, x_{K+ν−1}, z_{K+ν−1},
       x'_K, z'_K, …, x'_{K+ν−1}, z'_{K+ν−1})

Three streams of length D = K + T are formed::

  d0[k] = x_k,  d1[k] = z_k,  d2[k] = z'_k        for 0 ≤ k < K
  d_s[K + j] = t_{3j+s}                           when 3j + s < 4ν

Every other position of a stream is null: d0[k] and d1[k] for k < F, and the
tail positions of d1 and d2 with 3j + s ≥ 4ν (one for ν = 2, in d2, and one each
in d1 and d2 for ν = 4).

Double-binary code
~~~~~~~~~~~~~~~~~~

A job with DB set codes the block in couples (a_i, b_i) = (u_{2i}, u_{2i+1}),
0 ≤ i < N, and each constituent encoder takes one couple per step. Both
encoders are the same rate-2/4 recursive systematic code of memory ν, with
feedback polynomials FB and FB2 of ν + 1 bits and parity polynomials FY and FW
of ν + 2 bits. The state s and the mask m are those of the binary code, with
the register inputs d in place of a. A step from state s with the couple (a, b)
shifts two register inputs into the state, d1 first and d2 second::

  d1   = a ⊕ parity(FB & s & m)
  s1   = (d1 << (ν−1)) | (s >> 1)
  d2   = b ⊕ parity(FB2 & s1 & m)
  next = (d2 << (ν−1)) | (s1 >> 1)

The two parity bits are taken over the ν + 2 bits v = (d2 << (ν+1)) |
(d1 << ν) | s, in which d2 is bit ν + 1, d1 is bit ν and the state fills bits
ν − 1 to 0::

  y = parity(FY & v)
  w = parity(FW & v)

The step emits a, b, y and w. Given s and the next state, the couple is unique,
and every state has four predecessors.

With FB2 = FB, FY = FF and FW = FF << 1 the DB code is the binary code of FB
and FF read two steps at a time. The DB state after couple i is the binary
state after u_{2i+1}, and y and w are the binary parities z_{2i} and z_{2i+1}.

With ν = 2, FB = 0b111, FB2 = 0b101, FY = 0b1011 and FW = 0b1101 the rules give
the table below. For this code d1 = a ⊕ s[1] ⊕ s[0], d2 = b ⊕ s[1], the next
state is (d2 d1), y = d2 ⊕ s[1] ⊕ s[0] and w = d2 ⊕ d1 ⊕ s[0]. The state is
written (s[1] s[0]) and the couple as ab.

.. list-table::
   :header-rows: 1

   * - state
     - ab
     - d1
     - d2
     - next state
     - (y, w)
   * - 00
     - 00
     - 0
     - 0
     - 00
     - (0, 0)
   * - 00
     - 01
     - 0
     - 1
     - 10
     - (1, 1)
   * - 00
     - 10
     - 1
     - 0
     - 01
     - (0, 1)
   * - 00
     - 11
     - 1
     - 1
     - 11
     - (1, 0)
   * - 01
     - 00
     - 1
     - 0
     - 01
     - (1, 0)
   * - 01
     - 01
     - 1
     - 1
     - 11
     - (0, 1)
   * - 01
     - 10
     - 0
     - 0
     - 00
     - (1, 1)
   * - 01
     - 11
     - 0
     - 1
     - 10
     - (0, 0)
   * - 10
     - 00
     - 1
     - 1
     - 11
     - (0, 0)
   * - 10
     - 01
     - 1
     - 0
     - 01
     - (1, 1)
   * - 10
     - 10
     - 0
     - 1
     - 10
     - (0, 1)
   * - 10
     - 11
     - 0
     - 0
     - 00
     - (1, 0)
   * - 11
     - 00
     - 0
     - 1
     - 10
     - (1, 0)
   * - 11
     - 01
     - 0
     - 0
     - 00
     - (0, 1)
   * - 11
     - 10
     - 1
     - 1
     - 11
     - (1, 1)
   * - 11
     - 11
     - 1
     - 0
     - 01
     - (0, 0)

Encoder 1 codes the couples 0 … N−1 in order and gives y_i and w_i. Encoder 2
codes at step i the couple π(i), with::

  π(i) = (F1·i + F2·i²) mod N

It takes (a_{π(i)}, b_{π(i)}) as its (a, b), except that it takes
(b_{π(i)}, a_{π(i)}) when SWAP is set and i is odd, and gives y'_i and w'_i.
Both encoders start in state 0.

When TERM is set each encoder, after step N − 1 in state s, runs ⌈ν/2⌉ tail
steps i = 0 … ⌈ν/2⌉−1 with d1 = d2 = 0, that is with the input
a = parity(FB & s & m) and then b = parity(FB2 & (s >> 1) & m). Each tail step
emits a_{N+i}, b_{N+i}, y_{N+i} and w_{N+i} (a'_{N+i}, b'_{N+i}, y'_{N+i} and
w'_{N+i} for encoder 2) and moves the state to s >> 2, so the encoder ends in
state 0. In the table above the tail step of each state is its row with
d1 = d2 = 0. The 8⌈ν/2⌉ tail bits are taken in the order::

  t = (a_N, b_N, y_N, w_N, a_{N+1}, …, w_{N+⌈ν/2⌉−1},
       a'_N, b'_N, y'_N, w'_N, a'_{N+1}, …, w'_{N+⌈ν/2⌉−1})

The three streams of length D = K + T are::

  d0[2i] = a_i,   d0[2i+1] = b_i                   for 0 ≤ i < N
  d1[2i] = y_i,   d1[2i+1] = w_i
  d2[2i] = y'_i,  d2[2i+1] = w'_i
  d_s[K + j] = t_{3j+s}                            when 3j + s < 8⌈ν/2⌉

so d0[k] = u_k as for binary codes. The null positions are d0[k] and d1[k] for
k < F, and the tail positions with 3j + s ≥ 8⌈ν/2⌉ (one in stream d2 at ν = 2,
and one each in streams d1 and d2 at ν = 3 and 4). The sub-block interleaver,
the circular buffer and the transmission are those of binary codes.

Sub-block interleaver and circular buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each stream is written row by row into a matrix of 32 columns and R rows,
y_s[32r + c] = d_s[32r + c], where positions 32r + c ≥ D are dummies and are
null. The columns are read in the order PERM[0], PERM[1], … PERM[31]::

  v_s[R·c' + r] = y_s[32r + PERM[c']]      0 ≤ c' < 32, 0 ≤ r < R

The circular buffer is w = v_0 | v_1 | v_2, Ncb = 96R positions, with w[j] null
where its stream position is null. Because the parity of encoder 2 fills the
last third, a transmission that stops before it carries no parity of encoder 2.

Transmission
~~~~~~~~~~~~

The E transmitted bits are read from w starting at position K0, skipping null
positions and wrapping from Ncb − 1 to 0, so bits repeat when E exceeds the
non-null count::

  j = K0
  for e in 0 … E−1:
      while w[j mod Ncb] is null: j = j + 1
      b_e = w[j mod Ncb];  pos_e = j mod Ncb;  j = j + 1

Symbol i carries bits b_{Qm·i} … b_{Qm·i+Qm−1}. Its label is
λ_i = Σ_{q=0..Qm−1} b_{Qm·i+q}·2^(Qm−1−q), so the first bit is the most
significant label bit.

Modulation
----------

Constellations
~~~~~~~~~~~~~~

Points are numbered p = 0 … M−1. Point p has the unit vector (c_p, s_p) from the
table below in units of 2^−14 and the radius ρ_p. Its coordinates, in input
units, are X_p = rnd14(ρ_p·c_p) and Y_p = rnd14(ρ_p·s_p), where rnd14(v) =
sign(v)·⌊(\|v\| + 2^13) / 2^14⌋. The radius is AMP for QPSK, 8PSK and the 16APSK
outer ring (p ≥ 4), and ⌊(AMP·RR + 128)/256⌋ for the 16APSK inner ring (p < 4).
The label sent for point p is LABELS[p].

.. list-table::
   :header-rows: 1

   * - MOD
     - Points
     - Angle of point p
   * - QPSK
     - 4
     - 45° + 90°·p
   * - 8PSK
     - 8
     - 45°·p
   * - 16APSK
     - 4 + 12
     - 45° + 90°·p for p < 4, 15° + 30°·(p − 4) for p ≥ 4

The unit vectors use the constants C0 = 16384, C15 = 15826, C45 = 11585 and
C75 = 4240: an angle of 0°, 15°, 45°, 75°, 90° … is (±C0, 0), (±C15, ±C75),
(±C45, ±C45), (±C75, ±C15), (0, ±C0) with the signs of the quadrant.

A transmitter maps label λ to the point p with LABELS[p] = λ. The encoder sends
only labels, so the geometry matters to the demapper alone.

Demapper
~~~~~~~~

For symbol (I, Q) the demapper forms for every point the metric::

  m_p = X_p² + Y_p² − 2·(I·X_p + Q·Y_p)

which is the squared distance less I² + Q². For label bit q (q = 0 is the
most significant), the max-log difference is::

  Δ_q = min over p with bit q of LABELS[p] = 1 of m_p
      − min over p with bit q of LABELS[p] = 0 of m_p

so positive values favour 0. The LLR in units of 2^−FRAC is
Δ_q·8·2^FRAC/NV, computed without division from the header's NV as follows.
Let h be the index of the highest set bit of NV (after NV = 0 is taken as 1),
N = NV·2^(23−h), μ = ⌊2^39/N⌋ (17 bits) and σ = h + 13 − FRAC. Then::

  LLR_q = sat( sign(Δ_q·μ)·⌊(|Δ_q·μ| + 2^(σ−1)) / 2^σ⌋ )

where sat() limits symmetrically to ±LLR_MAX. The LLR for transmitted bit
b_{Qm·i+q} is LLR_q of symbol i.

Rate recovery and combining
---------------------------

Soft buffer
~~~~~~~~~~~

Every decode job names a combining process (PROC). A process has one soft
image of Ncb LLRs, one per circular buffer position. A decode job with NEW_DATA
set starts from an image of zeros. A retransmission (NEW_DATA clear) starts
from the image left by the process's last job, or from zeros when the process
has no image (it was never used, its last job passed its CRC, or its image was
invalidated by a double-bit error). A retransmission whose process image was
lost by a failed spill ends with BUF_LOST when its burst binds.

The received LLR of bit e is added to position pos_e of the image, in order of
e, with saturation to ±LLR_MAX after each addition. The result never wraps.

A retransmission must use the K, F, NU, TERM, DB, CRC and PERM of the process's
first job. With other values the result is undefined, but only that job and
its process are affected.

A process keeps its image after its job ends, unless the job passed its CRC,
which releases the image, or the image had a double-bit error, which
invalidates it. A job that ends with an error after its burst has bound and
before its load pass has ended (BURST_LEN, ABORTED, AXI_ERR of a refill) also
invalidates the image, because it may hold part of a burst. A job that never
binds leaves the image untouched. The job that ends with BUF_LOST clears the
lost mark, and the process then has no image. A job with NEW_DATA set whose
burst binds also clears the lost mark.

An image is kept on chip or spilled to the SPILL_ADDR of the latest job of the
process whose burst has bound, as the block needs room. A spilled image of Ncb
positions occupies Ncb bytes from SPILL_ADDR, or 2·Ncb bytes at LLR_W = 8. A
spill writes every byte of that range with all strobes set, and neither a spill
nor a refill touches memory outside it. Software provides SPILL_MAX bytes at
SPILL_ADDR for every process that may be spilled. A spill can still write the
spill area after the record of the job that released the image, so software
keeps the SPILL_MAX bytes at each SPILL_ADDR of a process reserved while the
process is in use. Which image is spilled, and when, is left to the block (the
soft buffer spills the least recently bound or closed image, as given in the
architecture document, Soft buffer, Slot choice), so software and a model must
accept a spill of any image that is not in use.

The layout of the image belongs to the block, except that bits 1:0 of every
16-byte beat lie in one SECDED-protected word. A fault in memory that inverts
one or both of these bits is therefore found when the refilled word is first
read, as given under ECC.

A spilled image is brought back by one refill read from the spill location,
made for the retransmission that needs it, either while the job is posted or
when its burst binds. The read belongs to that job and to no other. Its bursts
count against the job's 8 live reads, and a failure of the read (SLVERR,
DECERR or time limit) ends that job with AXI_ERR.

When a job is killed or expires during its refill, the bursts of the read not
yet issued are dropped and the issued bursts run to their end, as for any read of a
killed job. A failure of these bursts is not reported, and the job keeps the
status it was killed or expired with. The job's completion record is written only after
the read has ended, that is, after every issued burst has had its last
response or reached its time limit and no burst remains to be issued. Until
then the job slot is not given to a new job, so no later job is charged with
the read. A job killed before its burst bound leaves the image in memory, and
the next retransmission of the process refills it again.

Load into the decoder
~~~~~~~~~~~~~~~~~~~~~

After the burst, the decoder receives for each stream s and position n < D the
LLR of y_s[n] from the image (inverse of the sub-block interleaver):

* a null position reads as 0, except that d0[k] for k < F reads as +LLR_MAX;
* positions n < K are the channel LLRs of the trellis steps;
* tail positions n ≥ K give the tail LLRs: Lt[m] for t_m.

Decoder arithmetic
------------------

The decoder is defined on integers. Ls_k (systematic), Lp1_k (parity 1) and
Lp2_k (parity 2) are the loaded LLRs of d0[k], d1[k] and d2[k] for 0 ≤ k < K.
The rules below are those of binary codes, and Double-binary decoding gives
where a DB job differs.

Half-iterations
~~~~~~~~~~~~~~~

Half-iterations are numbered h = 1, 2, …. Odd h runs decoder 1 and even h runs
decoder 2. Extrinsic values are stored at natural positions in two arrays,
A and B. Decoder 1 reads its a priori values from A and writes B. Decoder 2
reads B and writes A. In half-iteration 1 every a priori value is 0.

For step k of a half-iteration the inputs are:

.. list-table::
   :header-rows: 1

   * - Decoder
     - Ls
     - La
     - Lp
     - outputs written at
   * - 1
     - Ls_k
     - A[k]
     - Lp1_k
     - k
   * - 2
     - Ls_{π(k)}
     - B[π(k)]
     - Lp2_k
     - π(k)

Tail steps i = 0 … ν−1 (when TERM is set) use Ls = Lt[2i], Lp = Lt[2i+1] for
decoder 1, Ls = Lt[2ν+2i], Lp = Lt[2ν+2i+1] for decoder 2, and La = 0.

Branch metrics
~~~~~~~~~~~~~~

For each step, A_k = clip(Ls + La) to ±(2^LLR_W − 1). The transition from state
s with input u has the systematic bit u and the parity bit z(s, u) of the
constituent code, and the branch metric::

  γ_k(s, u) = [u = 0]·A_k + [z(s, u) = 0]·Lp

Segments, windows and recursions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The K steps are split into P segments of L steps, and segment j covers steps
jL … jL + L − 1 with local steps x = 0 … L−1. Each segment is split into
n_w = ⌈L/W⌉ windows, window w covering local steps wW to min((w+1)W, L) − 1.

In step x of a half-iteration, segment j (engine j) reads the position
q = jL + x of decoder 1, or q = π(jL + x) of decoder 2, from bank ⌊q/L⌋.
Decoder 2 ends the job with ILV_ERR in the first step in which two segments
name one bank. Validation accepts only coefficients that make π a permutation,
and for those no two segments ever name one bank, so an accepted job never ends
with ILV_ERR. The check stays in place as a guard on the address generators.
At RADIX = 4 an engine reads two steps in one cycle, and each bank is split into
a half for even and a half for odd positions, so the guard also ends the job in
the first cycle in which two reads name one half of one bank, the two reads of
one engine included.

Metrics are vectors over the 2^ν states. A state is either reachable with an
integer value or unreachable. Forward recursion over local steps::

  α_{x+1}(s') = max over the two (s, u) with next(s, u) = s', s reachable,
                of α_x(s) + γ(s, u)

and backward recursion::

  β_x(s) = max over u in {0, 1} with next(s, u) reachable
           of γ(s, u) + β_{x+1}(next(s, u))

A state is unreachable when it has no reachable candidate. Metric vectors are
defined up to a common offset. The hardware keeps them modulo 2^MET_W and every
output depends only on differences within one vector, so the model may use
unbounded integers.

Start and seed vectors, for half-iteration h of decoder d, engine j:

* α_0 of segment 0 is state 0 reachable with value 0 and every other state
  unreachable. α_0 of segment j > 0 is the vector α_L that segment j − 1
  reached in the previous half-iteration of decoder d, or all zeros (every state
  reachable) in the first half-iteration of decoder d (h = 1 or 2).
* The forward recursion runs through the whole segment without restart.
* The backward recursion of window w starts at its end e = min((w+1)W, L) from
  the seed β_e:

  - for w < n_w − 1, the vector β_{(w+1)W} that the backward recursion of window
    w + 1 of the same segment reached in the previous half-iteration of decoder
    d;
  - for the last window of segment j < P − 1, the vector β_0 that segment j + 1
    reached in the previous half-iteration of decoder d;
  - for the last window of segment P − 1, the vector β_K from the tail steps of
    the current half-iteration when TERM is set, computed backward from
    state 0 reachable with value 0 and every other state unreachable; when TERM
    is clear, all zeros.

  In the first half-iteration of decoder d every seed from a previous
  half-iteration is all zeros.

LLR, extrinsic and hard decision
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For each local step x, with α_x, γ and β_{x+1}::

  M_u = max over s with α_x(s) reachable and β_{x+1}(next(s, u)) reachable
        of α_x(s) + [z(s, u) = 0]·Lp + β_{x+1}(next(s, u))
  Le_raw = M_0 − M_1
  LLR    = A + Le_raw

The extrinsic value written is::

  t  = Le_raw·SCALE
  Le = sat( sign(t)·⌊(|t| + 8) / 16⌋ )      to ±EXT_MAX

and the hard decision is 1 when LLR < 0, else 0. Both are written at the
position given in the table under Half-iterations, Le into B (decoder 1) or A
(decoder 2), and the hard decision into the half-iteration's hard-decision
vector HD_h.

Double-binary decoding
~~~~~~~~~~~~~~~~~~~~~~

A job with DB set is decoded over the N couple steps of its double-binary
trellis. Half-iterations, decoders and the arrays A and B are those of binary
codes, but A and B hold three extrinsic values per couple at natural couple
positions, X(10), X(01) and X(11). X(u) stands for log P(ab = 00)/P(ab = u),
so a positive value favours 00 as a positive LLR favours 0, and X(00) = 0. In
half-iteration 1 every a priori value is 0, and from half-iteration 2 on each
decoder takes the values that the other decoder wrote in the half-iteration
before.

For couple step i of a half-iteration the inputs are:

.. list-table::
   :header-rows: 1

   * - Decoder
     - Ls_a, Ls_b
     - La(10), La(01), La(11)
     - Ly, Lw
     - outputs written at
   * - 1
     - Ls_{2i}, Ls_{2i+1}
     - X(10), X(01), X(11) of A[i]
     - Lp1_{2i}, Lp1_{2i+1}
     - couple i
   * - 2
     - Ls_{2π(i)}, Ls_{2π(i)+1}
     - X(10), X(01), X(11) of B[π(i)]
     - Lp2_{2i}, Lp2_{2i+1}
     - couple π(i)

When SWAP is set, decoder 2 exchanges a and b at every odd step i (i = jLc + x
in segment j) in each value it reads or writes at couple π(i). It then takes Ls_a = Ls_{2π(i)+1},
Ls_b = Ls_{2π(i)}, La(10) = X(01) and La(01) = X(10) of B[π(i)], writes its
X(10) as X(01) of A[π(i)] and its X(01) as X(10) of A[π(i)], and writes its
hard decision of a at position 2π(i) + 1 and that of b at 2π(i). X(11) is
never exchanged.

Tail steps i = 0 … ⌈ν/2⌉−1 (when TERM is set) use Ls_a = Lt[4i],
Ls_b = Lt[4i+1], Ly = Lt[4i+2] and Lw = Lt[4i+3] for decoder 1, the same
from Lt[4⌈ν/2⌉ + 4i] on for decoder 2, and La = 0. A tail step has one branch
per state, the one with d1 = d2 = 0, which leads from s to s >> 2. At odd ν the
first tail step also has branches with d1 = 1 that end in a reachable state,
and they are not taken.

The branch from state s with input u = ab, whose parity bits are y(s, u) and
w(s, u), has the metric::

  A(u)    = [a = 1]·Ls_a + [b = 1]·Ls_b + La(u)          La(00) = 0
  γ(s, u) = −A(u) + [y(s, u) = 0]·Ly + [w(s, u) = 0]·Lw

A(u) is not clipped, and \|A(u)\| ≤ 2^(LLR_W+1) − 3 (125 at LLR_W = 6).

Segments, windows and recursions apply to couple steps, with N, Lc = L/2 and
W/2 in place of K, L and W. Segment j covers couples jLc … jLc + Lc − 1, window
w covers local couple steps w·W/2 to min((w+1)·W/2, Lc) − 1, and in local step
x engine j reads couple q = jLc + x of decoder 1, or q = π(jLc + x) of decoder
2, from bank ⌊q/Lc⌋. Both bits of a couple and its three extrinsic values are
in that bank. Decoder 2 ends the job with ILV_ERR in the first step in which
two segments name one bank. Start vectors, seeds, segment-end vectors and β_N
from the tail steps follow the binary rules at couple boundaries. The forward
recursion takes the maximum over the four (s, u) with next(s, u) = s', and the
backward recursion over the four inputs u.

For each local couple step x, with α_x, γ and β_{x+1}, and each of the four
inputs u::

  M(u) = max over s with α_x(s) reachable and β_{x+1}(next(s, u)) reachable
         of α_x(s) + γ(s, u) + β_{x+1}(next(s, u))

The raw extrinsic value of u = 10, 01 and 11 is::

  E(u) = (M(00) − M(u)) − A(u)

Because A(u) does not depend on s, E(u) is also the difference of the two
maxima formed without the term −A(u). Each E(u) is scaled and rounded as for
binary codes, without saturation, and E'(00) = 0::

  t(u)  = E(u)·SCALE
  E'(u) = sign(t(u))·⌊(|t(u)| + 8) / 16⌋

The three values are saturated together, against the most likely input and not
against 00, so that a couple far from 00 keeps its lead. With λ(u) = −E'(u)
for the four inputs, the extrinsic values written are::

  D(u) = min(EXT_MAX, max over v of λ(v) − λ(u))
  X(u) = D(u) − D(00)                                 u = 10, 01, 11

Each X(u) lies within ±EXT_MAX, and X(u) = E'(u) when λ(u) and λ(00) both lie
within EXT_MAX of the largest λ.

The hard decision of a is 1 when max(M(10), M(11)) > max(M(00), M(01)), and
that of b is 1 when max(M(01), M(11)) > max(M(00), M(10)). Otherwise each is
0, so a tie gives 0. Decoder 1 writes the decisions of couple i at positions
2i (a) and 2i + 1 (b) of HD_h, and decoder 2 those of step i at 2π(i) and
2π(i) + 1, exchanged as given above. HD_h holds K bits as for binary codes, and
the stop rules and the decoded block are the same.

Stop rules
~~~~~~~~~~

After half-iteration h, with HD_h its K hard decisions:

* crc(h) holds when C > 0 and HD_h passes its CRC;
* stable(h) holds when h ≥ 2 and HD_h = HD_{h−1} at all K positions.

Decoding stops after the first h at which STOP_CRC and crc(h) hold, or STOP_STAB
and stable(h) hold, or h = MAX_HALF. The output block is HD_h, HALF_ITERS = h,
CRC_OK = crc(h), and NONCONV = 1 when neither crc(h) nor stable(h) holds and h =
MAX_HALF.

A process image whose job's output passes its CRC (CRC_OK = 1) is released.

Decoded block
-------------

The output is bits u_F … u_{K−1} of HD_h, (K − F)/8 bytes written from DATA_ADDR.
Bit b of byte i (b = 7 the most significant) is u_{F+8i+7−b}, and byte i is at
address DATA_ADDR + i, so it travels in byte lane i mod 16 of the AXI beat. A
final partial beat has WSTRB set for its valid bytes only.

Encoder
-------

An encode job reads (K − F)/8 payload bytes from DATA_ADDR, which give
u_F … u_{K−1} in the bit order of the decoded block, prepends F zero filler
bits, forms the three streams with TERM as defined above, reads E bits from K0,
and sends the E/Qm labels λ_i on the label stream. The block attaches no CRC.
Any CRC is carried in the payload that software supplies. A payload read that
fails ends the job with AXI_ERR. A block that has presented labels is then
closed as given under Label output stream. A killed encode job, or one whose
payload read fails, leaves the encoder within the release time of a killed job
(see Abort), and the encoder takes the next encode job while that read ends.

An encode job with DB set codes its block with two double-binary encoders over
couples, the couple interleaver with SWAP and the DB tails, as defined under
Double-binary code. Its streams have the length K + T of the DB tail count,
and from the streams on it is sent as a binary job is, with the same labels and
E/Qm symbols. Every build encodes DB jobs, whatever CONFIG.DB reads, because
check 19 applies to decode jobs only.

ECC
---

Soft buffer words and extrinsic words carry a SECDED code. A read that finds a
single-bit error uses the corrected value and counts one corrected word in
ECC_SB_CORR or ECC_EXT_CORR and in the ECC_CORR field of the job that made the
read. A read that finds a double-bit error counts one uncorrectable word in
ECC_SB_UNCORR or ECC_EXT_UNCORR and ends the job with ECC_ERR. A double-bit
error in the soft buffer also invalidates the process image. A soft buffer word
corrected on a read is written back corrected, and an extrinsic word is
rewritten before it is read again, so each corrupted word is counted once, by
the first read that finds it.

ECC_INJECT corrupts one stored word for test. Writing ARM = 1 with MEM = 0
(soft buffer), 1 (extrinsic A) or 2 (extrinsic B) and DOUBLE = 0 or 1 arms that
memory. The first word written to it from the second cycle after the access
phase of the write on is stored with data bit 0 inverted, or data bits 0 and 1
inverted when DOUBLE is 1. A word written in the cycle of the access phase or
in the cycle after it still belongs to the earlier arming, or is stored
unchanged. ARM reads 1 until the corrupted word has been written and 0 from
the next cycle on. A corrupted word stays corrupted until it is written again.

Every write of ECC_INJECT replaces an arming whose word has not been written
yet, so two writes close together corrupt one word, and a write with ARM = 0 or
MEM = 3 disarms. A write whose access phase is in the cycle before the corrupted
word is written, or later, arms again for a further word. When several words of
the armed memory are written in one cycle, the corrupted one is the extrinsic
word of the lowest bank, or in the soft buffer a combining write before the
write-back of a corrected word, and that before a refill write. At RADIX = 4 a
bank can be written three words in one cycle: X(11) of a double-binary couple,
and the words of the even and the odd position. X(11) is then corrupted first,
the word of the even position second and that of the odd position last, so an
arming reaches the even and odd words only in a cycle without an X(11) write to
that bank, as in every binary job.

Ordering and collisions
-----------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - two posted jobs with one tag
     - the later ends with DUP_TAG, the earlier is unaffected
   * - a tag posted again after its job was bound
     - accepted, the new job waits for the next burst with that tag
   * - two unfinished jobs with one process ID
     - the later ends with PROC_BUSY
   * - burst header and posting time limit in one cycle
     - the burst binds the job
   * - abort and a job that has already ended
     - the ended job keeps its status
   * - abort while a burst of the ring is arriving
     - the job ends ABORTED and the rest of the burst is discarded
   * - an ABORT write and the lookup of a header with the tag of one of the
       ring's posted jobs in one cycle
     - the burst binds the job, which ends ABORTED (see Abort)
   * - an ABORT write and the posting of a decode job of another ring with the
       tag of one of the ring's posted jobs in one cycle
     - the new job ends with DUP_TAG
   * - an ABORT write and the end of one of the ring's jobs in one cycle
     - the job keeps the status of its end (see Abort)
   * - completion queue full
     - the ring's records wait in order of job end, the ring stops fetching,
       other rings go on
   * - completions of several rings ready at once
     - written round-robin among rings
   * - two rings with descriptors ready
     - fetched round-robin
   * - an APB write and a hardware update of one W1C bit in one cycle
     - the bit is set
   * - an APB write of DROPPED, a counter or STAT_CLEAR in the cycle a count
       occurs
     - the counter reads 0 afterwards, and that count is lost
   * - spill of a process and a retransmission of the same process
     - the refill starts after the last spill write response
   * - reset during traffic
     - every job is forgotten without a completion, see Clock and reset
