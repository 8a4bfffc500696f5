Design review
=============

The microarchitecture was reviewed before design work by reviewers who had no
part in it and worked from the requirements and the plan alone. Each finding
below was shown with a concrete failing case, and the plan was changed as given.
Findings 1 to 12 come from that review and S1 to S5 from a second review of the
plan. A review of the finished RTL and tests added R1 to R4, and a reading of
the specification against the RTL before the release added R5 and R6. A review
of the released RTL added R7 to R9, and a reading of the receive path added
R10. The review of the radix-4 plan added 13 to 17. A reading of the abort path
added R11, and a reading of the soft buffer added R12 and R13. A check of the
process image release against the recorded status added R14, which showed no
fault. Two reviews of the double-binary plan added 18 to 20 and, after the
float study of finding 21 changed the plan to symbol-level exchange, 21 to
23. Tests written from the specification against the released design added
R15 to R19.

The last column names the tests that cover each finding. Each of them runs in
``make test``, in ``make formal`` where it is a proof (the jobq_big,
jobq_small, jobq_live and qpp_* entries of that target), or in
``make regress`` where the column says so. A test that still fails is listed
in the known issues of the README. The make targets of finding 21 run outside
CI.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - 1
     - Four new-process jobs of ring 0 took all soft buffer slots at posting.
       A fifth job's burst, on ring 1, arrived first, was bound, and waited
       with tready low for a slot that only the four later bursts could free.
     - hang
     - A slot is bound at the burst header and held only to the end of that
       job's load pass. Prefetch at posting is limited to SB_SLOTS − 2 slots
       and a bound burst takes a prefetched slot over.
     - rx (binds in the reverse of posting order at the receive-path
       bench) and top_reverse at the top level
   * - 2
     - An abort at symbol 1,000 of a 12,294-symbol burst released the job,
       and its handle was reused while the rest of the old burst arrived
       labelled with it.
     - data corruption
     - On a kill the demapper drains the burst in a state tied to no handle
       and releases the job at once, or, while its slot request is still
       unanswered, once the soft buffer answers it (R13). A handle is reused
       only when every stage has released it.
     - demap_llr6 (kill mid-burst, rest drained, no LLR after the kill) and
       top_abort_reuse at the top level
   * - 3
     - A refill from a slave that never answers held all read IDs, stopping
       descriptor fetch on every ring. A write issued just before a kill timed
       out late and the completion write took as long again.
     - hang, missed recovery bound
     - 16 reads and 8 writes live out of 64 and 32 IDs, timed-out
       transactions leave the live count, per-job caps of 8 reads and 4
       writes, one read kept for descriptor fetch and one write with priority
       for completions, unissued requests of a killed job dropped, AW only
       with the burst's data held, default time limit 800 cycles.
     - dma_hung (a region that never answers, other clients keep moving,
       804 cycles from kill to the last write's end on commit 7914353) and
       top_silent at the top level
   * - 4
     - A retransmission posted right after its process was chosen for spill
       refilled an image that was still being written.
     - data corruption
     - The process is marked spilling until the last write response of its
       spill and its refill waits. A failed spill marks the process lost.
     - top_spill_race (the retransmission is posted as its process starts
       spilling, with write responses 250 to 450 cycles late, and the bus
       watcher fails any read of a spill area before its last write
       response) and top_spill_err (a spill into SLVERR memory and one into
       memory that never answers, each process ending with BUF_LOST)
   * - 5
     - At LLR_W = 6 and 16 states with every LLR saturated, the two ACS
       candidates differed by up to 625, beyond half the 10-bit range.
     - data corruption
     - Symmetric saturation everywhere, Ls + La clipped to ±(2^LLR_W − 1), so
       the candidate difference stays below half the range at every LLR_W,
       and known states held by reachable flags.
     - map_llr5, map_llr6 and map_llr8 (saturated section, 16 states at the
       engine), with the candidate-gap, spread and modulo assertions of
       hk_map_chk, and top_map16_saturate, top_saturate, top_map3_saturate
       and top_map1_saturate (LLR_W 5, 6, 7 and 8 at the top level, all but
       top_saturate in ``make regress``)
   * - 6
     - Job N's final hard-decision buffer waited on a stalled output write
       while job N + 2's first half-iteration wrote the same buffer.
     - data corruption
     - Every half-iteration, the first included, starts only when its target
       buffer is free.
     - dec_m2 and dec_m8 (back-to-back jobs with the output lane held off,
       bit-exact) and top_short_b2b at the top level
   * - 7
     - K = 64 QPSK touched 96 words in 102 cycles and 16APSK at K = 1,024
       needed 792 accesses in 771 cycles, more than one port can serve.
     - data corruption
     - The combine path keeps an access credit and holds tready low when a
       cycle needs more words than the port serves.
     - rx (K = 64 QPSK and 16APSK K = 1,024 against the model) with the
       one-access-per-slot assertion of hk_softbuf_chk
   * - 8
     - At NUM_MAP = 16 a half-iteration took 569 cycles and a CRC check
       1,024, so no check ever finished and no job stopped on a CRC pass.
     - missed requirement
     - Three hard-decision buffers above NUM_MAP = 8, and separate check and
       output lanes.
     - dec_m16 (NUM_MAP = 16 decoder core with every stop rule) and
       top_map16_crc_first (K = 8,192 at P = 16 stops after half-iteration 1,
       in ``make regress``)
   * - 9
     - With a cap of four jobs in flight per ring, the seventh burst of the
       throughput case found its descriptor unfetched and was dropped.
     - hang, missed target
     - The cap counts only jobs not yet bound to a burst.
     - jobq_cap (a bound job frees its place under the cap) and
       top_cap_bound (bursts back to back on rings at CAP 4 and 1, some
       coming before the record of the job CAP places ahead, DROPPED = 0)
   * - 10
     - NUM_MAP = 12 gave a bank depth of 688, too small for K = 8,192 at any
       power-of-two engine count.
     - missed requirement
     - L_MAX = KMAX / 2^⌊log2 NUM_MAP⌋.
     - dec_m12 (NUM_MAP = 12 decoder core decoding K = 8,192 at P = 8),
       top_map12_kmax and top_map3_kmax (K = KMAX at the top level, in
       ``make regress``)
   * - 11
     - Decoder 2's first half-iteration ignored decoder 1's extrinsic values.
     - lost half-iteration
     - La = 0 in half-iteration 1 only.
     - every dec test, bit-exact against the model from half-iteration 1
   * - 12
     - The load pass at K = 6,144 is 2,400 words, not 2,304.
     - budget error
     - Figure corrected. The budget still holds.
     - rx (load pass of 2,518 cycles at K = 6,144 on commit 7914353) and
       top_throughput
   * - S1
     - Eight rings with four posted jobs each filled 32 job slots. Ring 0's
       bursts then found its next descriptors unfetched while its earlier jobs
       decoded, and were dropped. A paused modulator let encode jobs take every
       slot.
     - dropped bursts
     - 64 job slots. A ring's cap counts posted jobs, descriptor reads and
       ended jobs waiting for completion space, and encode jobs until the
       encoder takes them, so the caps reserve at most 32 slots and the units
       hold the rest.
     - jobq_review_fill
   * - S2
     - Four posted jobs whose bursts never came held the ring at its cap
       forever, so every later burst was dropped.
     - hang
     - A posted job ends with NO_BURST after POST_TIMEOUT·1024 cycles. Its tag
       leaves the lookup at expiry, and a header in the same cycle wins.
     - jobq_expiry
   * - S3
     - With more jobs than process IDs, job A's CRC pass released the process
       buffer that job B, on the same process, was filling.
     - data corruption
     - 64 process IDs, and a decode job whose process belongs to an
       unfinished job ends with PROC_BUSY.
     - jobq_dup_proc
   * - S4
     - A spill carried the handle of the job that caused it. Aborting that
       job's ring dropped the rest of another ring's spill, and that ring's
       retransmission failed with BUF_LOST.
     - data loss
     - Spill writes carry the process ID, are not dropped by a job kill, do
       not count as the job's writes, and a spill error marks only that
       process lost.
     - top_spill_abort (the ring whose job caused a spill is aborted, the
       spill completes and the spilled process decodes bit-exact)
   * - S5
     - An abort while the modulator held tready low could neither withdraw the
       presented label nor wait for it within the bound, and the next block's
       labels followed the truncated one without a marker.
     - misframed output
     - The presented beat stays until accepted and is detached from the job,
       which is released at once. Blocks end with tlast, and a killed block is
       closed by a tlast beat with tuser set.
     - enc_kmax1024 and enc_kmax8192 (kills with tready held low, closing
       beat rule in hk_enc_chk), and top_enc_abort at the top level (a label
       held in mid-block and one on the tlast beat, the next block framed and
       exact)
   * - R1
     - A retransmission was killed while its refill request waited for
       hk_dma. The soft buffer released the job, the kill cleared, and the
       refill read was then issued under the freed handle, which a job of
       another ring had taken. The read counted against that job's limits and
       its SLVERR ended that job with AXI_ERR.
     - error charged to the wrong job
     - The soft buffer holds a job until its refill read has ended or been
       dropped, so the handle is reused only after the read. A kill drops the
       unissued bursts, the issued ones run to their end, and their failure
       is not reported.
     - rx_softbuf (refill of a killed job) and top_refill_kill at the top
       level
   * - R2
     - A job whose burst never came expired up to 2,048 cycles after its
       posting limit, so the NO_BURST record after a tag mismatch could come
       later than the 2,000 cycles of the recovery target.
     - missed target
     - Each job slot counts the 64-cycle rounds of a scan that visits one
       slot per cycle and never pauses, so a job expires between 1 and 64
       cycles after its limit.
     - jobq_expiry, top_recover_tag_mismatch (measured from posting plus
       the limit) and top_recover_expiry_burst (seven rings expire together
       while the eighth decodes)
   * - R3
     - A spill wrote one 55-bit code word per 128-bit beat, so a
       maximum-size image took 3,074 beats and 49 KB where 1,537 beats would
       do.
     - wasted bandwidth and memory
     - Two code words per beat up to LLR_W = 7, each with its check bits, and
       SPILL_MAX bytes of spill memory per process.
     - rx (spill, spill_errors, spill_random) and the top-level spill tests,
       whose bus watcher fails any access outside the image
   * - R4
     - A retransmission expired with NO_BURST while its prefetched refill was
       outstanding. Expiry raised no kill, so the record was written and the
       handle reused under the live read, and the prefetched slot stayed tied
       to the handle, where a later job on that handle could bind it and
       combine into another process's image.
     - data corruption
     - A posted job that expires is killed as an aborted job is and keeps
       status NO_BURST, so the prefetched slot is dropped and the refill holds
       the job until its read ends.
     - top_refill_expire (four expiries during held refill reads, two of them
       answered with SLVERR, other rings decoding meanwhile, the image
       refilled again later)
   * - R5
     - A descriptor read timed out and its job ended with FETCH_ERR while the
       response was still owed. STATUS.IDLE read 1 because it looked at the
       job slots only, and so did a spill write waiting for its response
       after its job had ended.
     - wrong status
     - hk_dma reports a registered idle state (no request presented, no
       context busy, every AXI ID free), and IDLE is that state with no job
       slot in use. A timed-out transaction keeps its ID until its late
       response.
     - jobq_idle, the idle checks of every DMA test, top_idle
   * - R6
     - An ECC_INJECT write that came in the cycle after an armed word was
       written left ARM at 1 while the memory's own injection flag stayed
       set, so nothing more was injected. A write in the cycle of the
       injection was cleared by the injection and lost.
     - test register stuck
     - Every ECC_INJECT write is sent to the memories as a one-cycle request,
       the memories keep the armed state, and ARM reads their state back.
       The specification gives the rule for a write that meets a word
       write.
     - jobq_ecc_arm, rx_softbuf, the ECC spacing mode of the dec tests,
       top_inject
   * - R7
     - A posted decode job whose prefetch refill read was open was aborted
       or expired. The soft buffer took the job one cycle after the kill, and
       the job could end in the cycle before, so no record was written under
       the live read only because the completion writer listed an ended job
       one cycle later.
     - data corruption (a record and a reused handle under a live read) on
       any change of the kill or end timing
     - The soft buffer takes the job in the cycle the refill is ordered,
       orders no refill for a job whose kill is set, and releases the job
       only when the refill has ended, every issued read having answered or
       timed out. The record waits for that hold.
     - rx (a kill in each of 41 cycles around the refill order),
       ``a_refill_held`` of the soft buffer checker, top_refill_window (an
       abort in each cycle from 4 before to 12 after the refill's first read
       address, with answered and timed-out reads), top_refill_post_window
       (an abort in each cycle from 6 before to 8 after the job's posting, so
       on both sides of the refill order), top_refill_kill,
       top_refill_expire, jobq_big (the proof environment lets the soft
       buffer take a posted job)
   * - R8
     - hk_regs_jobq took about 130,000 cells at every build, three times one
       hk_map engine, and could not be laid out whole. Result capture from
       eight writers per slot, 64 ECC counters that added eight units' counts
       in one cycle and 16 ring popcounts over the slots took most of it.
     - layout
     - Every end carries its result through the end order queue, whose
       entries are spread over eight banks, so the job table writes a slot's
       result from one port. Ring job counts are counters that step on
       allocation, release and record write, slots are released one per
       cycle, and the completion writer follows one list link per cycle. ECC
       events are counted from the soft buffer and decoder ports only, the
       units that own ECC memories. The unit is 117,560 cells at the layout
       build (``make synth-unit UNIT=hk_regs_jobq NUM_MAP=2 KMAX=2048 LLR_W=6``
       on commit 9a9de6f), still above the 60,000 aimed at (README, Known
       issues).
     - jobq_* unit tests with checks of every ring count against a count of
       the slots, jobq_big, jobq_small, jobq_live, top_recover_* (figures
       unchanged or lower), top_rings_1 to top_rings_3
   * - R9
     - K = 96, F1 = 1, F2 = 2 passed validation (F1 odd, F2 even), although
       π(x) mod 3 never takes the value 2, so π is not a permutation.
     - wrong block, or ILV_ERR, from an accepted descriptor
     - Check 10 requires F1 coprime to K and F2 divisible by every prime
       factor of K, for decode and encode jobs. The odd primes of K come from
       a generated table indexed by the odd part of K/8, the remainders from
       a two-bit-per-cycle shift-and-subtract, and validation takes two
       cycles more.
     - desc_check_m8, desc_check_m1_k1024, model_core (check 10 against a
       brute-force permutation test), top_qpp (K with one, two and three odd
       primes, decode and encode, each condition failing alone), top_qpp_cases
       (this case on decode and encode jobs, ending INVALID with code 10)
   * - R10
     - The first beat of a burst is offered, the rate matcher's context
       request is taken, and the job is killed in the next cycle. The soft
       buffer releases the job, which no unit holds yet, and its kill is
       lifted three cycles later, before the context answer arrives.
       hk_ratematch_cmb looked at the kill only with the answer, set up the
       dead handle and waited for its beats.
     - hang of every later burst, and data corruption when the handle is
       reused by a new job before the answer (the old burst combined with the
       new job's context)
     - A kill seen from the context request until the combiner is idle is
       held, and the answer of a killed job is dropped without a setup.
     - rx (the case above, with and without a reused handle, failing before
       the fix), rx_ctx_kill, ``a_ctx_kill_held`` of the rate matcher checker,
       top_abort_burst_window, top_abort_retx_window and
       top_expiry_burst_window (kills around the header at the top level,
       which did not reach the case before the fix). top_kill_ctx_read aborts
       new-data jobs and retransmissions so that the rate matcher takes the
       kill 1 to 4 cycles after the context request is taken. At the top
       level the kill cannot be lifted before the answer, because the context
       port answers in the cycle after the request and a kill is held until
       the job's record is written, so the case itself
       (``c_ctx_kill_lifted``) is reached in the rx bench only (rx,
       rx_ctx_kill, rx_w5 and rx_w8).
   * - 13
     - K = 8,192, P = 16, W = 64, CRC stop on, a block that never passes. A
       radix-4 half-iteration takes about 313 cycles and an 8-bit check
       1,024, so every half-iteration waits on the check lane, and at
       RADIX = 2 a check (1,024) is also longer than a half-iteration
       (about 600).
     - missed target
     - The check lane takes CHK_W bits per cycle, the smallest of 8, 16 and
       32 that is at least NUM_MAP·RADIX/2, with a shorter last step, from a
       table built from the job's polynomial in eight cycles. The last
       half-iteration of a job does not wait for its check when the stop is
       on, because the output lane finds CRC_OK itself.
     - crc_out, crc_out_chk16, crc_out_chk32, top_crc_cost,
       top_map16_crc_cost, top_r4_map8_crc_cost, top_r4_map16_crc_cost
       (decode cycles with the CRC stop on and off within 5 %)
   * - 14
     - K = 6,144, P = 8, buffer n passes its CRC and n + 1 equals it. At
       RADIX = 2 the CRC result of n arrives before n + 1 ends, at RADIX = 4
       after, so a decoder that stops on the first result to arrive reports
       different records at the two radices.
     - bit-exact mismatch
     - hk_iter_stop decides the half-iterations in order, each once its
       check result is in, and acts on stability or the iteration limit of
       later ones only after that. The RADIX = 2 logic already did so.
     - dec_m2_late and dec_r4_m2_late (CRC results held back past the next
       stable half-iteration), top_stop_rules and top_stop_mirror at
       RADIX = 2 and in the radix-4 build, against the model, and
       top_stop_limit and top_r4_map8_stop_limit (a first CRC pass at n with
       MAX_HALF at n − 1, n and n + 1, at K = 6,144, 512 and 256)
   * - 15
     - K = 6,144, 8PSK, P = 8, RADIX = 4. The decode takes about 5,300
       cycles, but combining (6,149) and loading (about 2,400) take 8,549 in
       series, which would cap the job rate at 0.72 bits per clock.
     - missed target
     - None needed. The combine and load paths of hk_ratematch are
       independent and the soft buffer serves a combine and a load on
       different slots in one cycle, so burst n + 1 combines while burst n
       loads (887 shared cycles for two bursts at K = 6,144, measured by rx
       in a CI run on commit 00cd56e).
     - rx (overlap of combine and load asserted), top_r4_map8_radix_throughput
       (at least 0.90 bits per clock)
   * - 16
     - K = 96, P = 2, F1 = 1, F2 = 2 passed validation, so π was not a
       permutation, and the bank check at RADIX = 4 sees other pairs than at
       RADIX = 2, so the two records could differ.
     - bit-exact mismatch, wrong block
     - Check 10 as in R9. The bank check at RADIX = 4 compares (bank, half)
       over all 2P reads and all 2P writes of a cycle, an engine's own pair
       included.
     - the tests of R9, top_r4_map8_qpp and top_r4_map8_qpp_cases (the same
       at RADIX = 4), qpp_r4_m8, qpp_r4_m4, qpp_r4_m16, qpp_r4_m1_k1024,
       formal qpp_r4_p2_* and qpp_r4_p4_* (permutation and (bank, half)
       freedom at two and four engines)
   * - 17
     - K = 64, F1 = 7, F2 = 16, x = 1. The three-operand two-step update
       gave 23 + 110 + 32 = 165, and neither wrap candidate (165, 101) is
       π(3) = 37.
     - data corruption
     - Each generator carries h(x) = (2F1 + 4F2·(x + 1)) mod K, and steps as
       π(x + 2) = π(x) + h(x) and h(x + 2) = h(x) + 8F2 mod K, two-operand
       mixed-radix adds with both wrap candidates formed in parallel.
     - qpp_r4_m8, qpp_r4_m1_k1024, qpp_r4_m4 and qpp_r4_m16 (this case at
       P = 1, 2, 4 and 8 against the polynomial), formal qpp_r4_p2_* and
       qpp_r4_p4_*, ``a_polynomial`` of the hk_qpp checker, and
       top_r4_map8_qpp_cases (this case decoded at P = 1, 2, 4 and 8 and
       encoded, against the model)
   * - R11
     - Ring 0 was aborted in cycle a with eight of its jobs bound in lower
       slots. In cycle a + 1 the output unit reported another job of the ring
       done, or a descriptor of the ring failed validation. The abort walk
       ends one job per cycle from the lowest slot and had not reached that
       job, and the end of validation or a unit takes precedence over the
       walk, so the record said OK or INVALID instead of ABORTED.
     - wrong status
     - An end that arrives while its ring is aborting, that is from the cycle
       after the write until ABORT_DONE, is queued with status ABORTED and a
       zero result, whatever its source. An end up to the cycle of the write
       keeps its status, and the specification gives this cut-off.
     - jobq_abort_end (unit ends in the cycle of the write and one, four and
       six cycles after it, and validation ends in the cycle of the write and
       one cycle after it, failing before the fix), ``a_abort_records_aborted``
       and ``a_aborted_only_after_abort`` of the hk_regs_jobq checker, the
       exact cut-off for unit ends in the scoreboard of jobq_abort and
       jobq_random
   * - R12
     - Four processes end with their images on chip, a new-data job spills
       process 1 and the spill write fails, so process 1 is LOST. A
       retransmission of process 1 is aborted after its burst has bound,
       while the soft buffer holds its slot request. The dropped request
       wrote EMPTY over LOST, so the next retransmission of process 1 was
       answered OK and combined into a cleared image.
     - data corruption (a lost image not reported)
     - A dropped slot request of a retransmission whose process is LOST
       leaves the process table entry unchanged, so only the BUF_LOST answer
       or a new-data bind clears the lost mark. In every other process state
       the drop invalidates the image as before.
     - rx_softbuf_lost (the case above at the soft buffer ports, failing
       before the fix)
   * - R13
     - A retransmission bound at the tag lookup and was aborted 2 to 4 cycles
       after its header was accepted, before its slot request. hk_demap went
       to drain without the request, so the soft buffer kept the process
       image, and the next retransmission combined into it instead of into
       zeros.
     - wrong result (the specification invalidates the image)
     - hk_demap reads the context and makes the slot request of every bound
       job, killed or not and with or without symbols, and releases a killed
       job only once the soft buffer has answered. The soft buffer drops the
       request of a killed job and invalidates the image.
     - top_abort_retx_window (aborts from 4 cycles before to 24 cycles after
       the header is accepted),
       ``a_request_before_release`` of the hk_demap checker
   * - 18
     - K = 64, ν = 2, FB = FB2 = 111, a noiseless all-zero block with every
       channel LLR at +31. In half-iteration 1 the plan's
       L(a) = max(M(10), M(11)) − max(M(00), M(01)) was −31 or less, so
       every hard decision was 1. With Ls = +31, La = +63 and a raw extrinsic
       value of +20, L − La − Ls gave −11 where the binary rule gives +20.
     - wrong result on every DB job
     - The DB rules use the sign convention of the specification, in which
       a positive value favours 0, and 00 for couples. The symbol-level
       rules that replaced the plan's bit-level formulas keep it: the branch
       metric −A(u) + [y = 0]·Ly + [w = 0]·Lw, the extrinsic value
       (M(00) − M(u)) − A(u) with A(u) unclipped, and a hard decision of 1
       only when the maxima with that bit at 1 are larger.
     - noiseless DB decode and the DB saturation corner against the model,
       in model_core (the model's self-test), the hk_map couple test
       (map_r4_*), dec_r4_m2_db (mode dbbasic), top_r4_map8_db_directed (the
       case above) and top_r4_map8_db_saturate
   * - 19
     - K = 64, N = 32, F1 = 3, F2 = 2, SWAP = 1. At step 1, π(1) = 5 and
       couple 5 is (1, 0). Decoder 2 decoded (0, 1) and exchanged its
       extrinsic values back, but wrote the hard decisions (0, 1) at
       positions 10 and 11, so about a quarter of the couples of every even
       half-iteration's decisions were exchanged. The CRC failed, stability
       never held and the decoded block was corrupt.
     - wrong result or silent corruption
     - SWAP applies ahead of the crossbar to every value read or written at
       an odd interleaved step, the two hard decisions included, and leaves
       X(11) alone.
     - SWAP = 1 with an even MAX_HALF alone, with a stability-only stop and
       with a CRC stop, against the model, in dec_r4_m2_db (mode dbstop) and
       top_r4_map8_db_random, which also runs the case above
   * - 20
     - K = 64, P = 2, L = 32, Lc = 16, F1 = 3, F2 = 2. A couple recursion
       mod N in lane 0 alone gave engine 1 the value π(16) = 16, which the
       lane reads as bank 0, even half, address 8, where engine 0 also was,
       so a valid job ended ILV_ERR. Lane 1 kept the values of the previous
       binary job.
     - false ILV_ERR or data corruption on every DB decode
     - Both lanes stay in bit units over (P, L). Lane 0 carries 2π(i) mod K
       from 2π(jLc), with increment 2g(i) mod K and step constant 4F2 mod K,
       and lane 1 carries 2π(i) + 1, so both reach address π(i) mod Lc of
       bank ⌊π(i)/Lc⌋ in the two halves. The crossbar, bank check and write
       replay are unchanged.
     - qpp_r4_m8, qpp_r4_m16 and the other RADIX = 4 hk_qpp benches
       against the couple polynomial at P = 1, 2, 4 and 8, with binary and DB
       jobs mixed and the case above between binary jobs, and the
       qpp_db_* proofs of permutation and (bank, half) freedom in DB mode at
       two and four engines
   * - 21
     - The DB accuracy workload (QPSK, rate 1/3, K = 1,024, ν = 3, 3,000
       frames a point) in the float model with exact log-MAP reached FER 1 %
       at 0.77 dB with symbol-level exchange and at 1.26 dB with bit-level
       exchange, more than the 0.3 dB margin of the target. An extrinsic
       scale of 0.8 still left 0.38 dB.
     - missed target
     - Symbol-level exchange of X(10), X(01) and X(11) per couple, held in
       the even, odd and a new third half of each extrinsic memory, which
       grows by half at RADIX = 4 builds. SWAP exchanges X(10) and X(01).
     - ``make model-db-exchange`` (the study, on commit 76761d8), and
       ``make model-db-target``, the DB accuracy target of the bit-exact
       model against the float model (met on commit be15d18), and
       ``make accuracy-rtl-db``, 200 of its frames through the RTL at the
       r4_map8 build against the model
   * - 22
     - LLR_W = 6, a couple 11 with scaled raw extrinsic values (X(10), X(01),
       X(11)) = (−70, −70, −140). Saturated one by one to (−63, −63, −63),
       the a priori said only that the couple is not 00, so a flipped
       systematic b (Ls_b = +20) turned the decision to 10, while a 00 couple
       at (+70, +70, +140) kept 63 on both bits.
     - accuracy loss that depends on the data
     - The values are saturated against the most likely input and
       re-referenced to 00, X(u) = D(u) − D(00) with
       D(u) = min(EXT_MAX, max over v of λ(v) − λ(u)) and λ(u) = −E'(u).
       The case then stores (0, 0, −63), which keeps 11 ahead of 10 and 01.
     - model_core at the saturation corner, with raw values past EXT_MAX for
       each of the four inputs most likely, against a direct computation in
       the test, the hk_map couple test (map_r4_*, cover points
       c_couple_sat_00 to c_couple_sat_11), and top_r4_map8_db_saturate,
       whose inverted systematic bits at full strength make the saturation
       rule reach the decisions
   * - 23
     - Any DB job at half-iteration 2. The decoder core gave decoder 2 the
       extrinsic values of half-iteration 1 as a priori and the DB text gave
       it 0, so a model and an RTL written from the two sentences differ on
       every frame from half-iteration 2 on.
     - model mismatch or accuracy loss
     - La = 0 in half-iteration 1 only, as for binary codes.
     - DB random decodes against the model with fixed counts of two to six
       half-iterations, in dec_r4_m2_db (mode dbrandom) and
       top_r4_map8_db_random
   * - R14
     - A decode job's CRC pass is reported in the cycle after its ring's
       ABORT write, while the abort walk is still busy with lower slots. The
       job is recorded ABORTED with CRC_OK 0, and the concern was that the
       pass would still release the process image, so that a retransmission
       of the process would start from zeros.
     - none (no fault)
     - None needed. hk_cpl_writer decides the release from the record it
       writes (status OK, a decode job and CRC_OK set) and sends it when
       that record write ends. An end that arrives while the ring is aborting
       is queued with a zero result (R11), so a pass after the cut-off can
       neither set CRC_OK nor release the image.
     - jobq_crc_abort (passes reported from 3 cycles before to 12 after the
       write, so before it, between it and the walk's kill, or dropped at the
       kill, and passing jobs that end with AXI_ERR or ECC_ERR),
       ``a_release_on_pass`` and ``a_release_proc`` of the hk_regs_jobq
       checker, and top_abort_crc_pass at the top level
   * - R15
     - Ring 0's encode job waits 3,000 cycles for its payload read while three
       encode jobs of ring 1 queue behind it, and ring 1 is aborted. The
       killed jobs stay in the encoder's queue until the encoder reaches them,
       so ring 1 reads JOBS 3 and ACTIVE 1 for 1,392 cycles, and with an
       unanswered read 63 killed jobs of rings 1 to 6 fill every job slot and
       ring 7 cannot fetch.
     - hang of other rings
     - hk_job_issue keeps its encode queue and posting notices in linked lists
       through the job slots (hk_job_list). An offer ends when its job is
       killed, and a member that can no longer be offered is unlinked from any
       position, one per cycle.
     - jobq_kill_release, top_enc_kill_slots
   * - R16
     - An encode job offered to the busy encoder is killed by an abort. The
       kept offer lets the encoder take it three cycles later, in the cycle
       after the completion writer presents the job's record.
     - a record while a unit holds the job (a_cpl_when_released)
     - A take needs the job queued, posted or held in its own cycle, and a
       completable job is none of these. a_no_take_at_record and
       a_job_offer_not_completable assert it.
     - jobq_kill_take, top_enc_kill_take
   * - R17
     - An encode job whose payload read is split at a 4 KB boundary answers
       SLVERR on its first burst, or is aborted while the read is open. The
       encoder released the job at once, so its record was written while the
       read was outstanding and its job slot was given to a new job.
     - record before the job's reads end, beats of a killed read at a later
       job
     - hk_dma_rd keeps a pending bit per job for its open reads, and the job
       table writes no record and releases no slot while it is set. The
       encoder lets the job go at once and drops the late beats and done of
       its read by handle and tag, so the next encode job of any ring does
       not wait for that read.
     - enc_kmax1024 (read_end, stale), jobq (kill_release),
       top_enc_kill_read, top_enc_ring_abort, top_enc_ring_error,
       top_enc_ring_reuse
   * - R18
     - A single-bit error is corrected by a soft buffer or extrinsic read a
       few cycles before the job is killed. The correction was counted in
       ECC_SB_CORR or ECC_EXT_CORR, but the unit dropped its queued report at
       the kill, so the record's ECC_CORR was 0.
     - wrong record
     - The soft buffer and the decoder report a killed job's corrected reads
       before they release it.
     - rx_softbuf_cases, rx (ecc_kill), dec_m2_ecckill, top_ecc_corr_kill
   * - R19
     - An encode job's ring is aborted in the cycle in which the modulator
       takes the job's tlast beat. The encoder reports the end one cycle
       later, the end is recorded ABORTED, and no closing beat follows the
       block, where the specification requires one after every killed block.
     - record and label stream disagree
     - An end of the encoder that is recorded ABORTED kills the job, and the
       encoder closes the block of a job killed in the cycle after its end.
     - enc_kmax1024 (done_kill), top_enc_kill_take
