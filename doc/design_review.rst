Design review
=============

The plan was given an independent review before design work. Each row is a
failing case the review could show, the change made to the plan, and
the test or run that covers it in this repository. "Not yet covered" means the
feature or the test does not exist yet.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Priming in two slots: with two references, 300 cycles of read
       latency and 40% of the bus taken, the 1,088 beats for macroblock 0 need
       about 2,100 cycles, so every frame ends at macroblock 0 with a late read
     - high
     - Priming fetches what macroblocks 0 and 1 need in PRIME_SLOTS (5)
       slots. Read deadlines apply from macroblock 0 on
     - ``make test-top``, every case (two references in
       ``shapes_2ref_qp24``, 0 to 300 cycles of latency, 40% withheld)
   * - The I_PCM escape and rate control follow the real FIFO level, so the
       same input gives different streams on an idle and a stalled bus
     - high
     - The escape uses a virtual backlog updated once per slot from token
       counts. Rate control uses bit counts of macroblocks that left S4
     - ``make test-top``. Every case, the Main-profile, escape and ``cbr_``
       cases included, runs at 0 to 300 cycles of read latency with 40% of
       bus cycles withheld and must equal the model byte for byte. The
       Main-profile cases also compare every macroblock's bins and coder
       cycles with the model. ``make test-slot`` checks the backlog against
       the model
   * - The escape checked before a macroblock's tokens exist cannot bound the
       row latency of dense last macroblocks
     - high
     - S3 decides the escape after its own work from the backlog, the
       macroblock in S4 and its own bins
     - ``make test-slot`` (decision in S3's slot against the model),
       ``make test-top`` cases ``cabac_escape_mid_slice`` and
       ``cabac_escape_default_ramp``. The latter and
       ``cabac_strip_1920x32_rows`` measure the row latency with the escape
       at its reset watermark
   * - A mode change at a non-IDR frame leaves the SPS and PPS stale
     - high
     - A change of any SPS or PPS field forces an IDR with new parameter sets
     - ``make test-ctl`` (IDR flag on a changed field), ``make test-top``
       case ``mode_change_cqp`` (CHROMA_QP_OFFSET changed while rows arrive)
   * - AXI responses issued before a reset match new requests with the same ID
     - high
     - A quiet period after reset drops every R beat and B response
     - ``make test-mem`` (reset in mid-traffic), ``make test-top`` case
       ``mid_reset``
   * - A bitstream write error publishes a damaged NAL unit
     - high
     - The write pointer moves only when every burst of a NAL unit returned
       OKAY; the unfinished unit is dropped and the next frame is IDR
     - ``make test-nal`` (error injection), ``make test-top`` case
       ``err_bs_write``
   * - pv_syn's neighbour row written from S3's record misses values that only
       S4 knows (coded mvd, skip fallbacks)
     - high
     - pv_syn writes its own row from what it coded
     - ``make test-top`` (P frames with motion, case ``shapes_2ref_qp24``,
       and under CABAC ``cabac_sprites_2ref_qp20``)
   * - One toggle per 16 lines loses the last partial row of a 1080-line
       picture
     - high
     - One toggle per macroblock row including a partial last row
     - ``make test-top`` case ``shapes_cropped_176x136``
   * - One CABAC token per syntax element overruns S4 on dense macroblocks
     - high
     - One residual token per non-zero coefficient
     - ``make test-syn`` (the CABAC syntax of the densest stimulus ends by
       cycle 521 of 780)
   * - The skip repair covered only an intra left neighbour
     - high
     - S3 recomputes the exact skip vector from the final left record whatever
       changed it and falls back to P_L0_16x16 with coded_block_pattern 0
     - ``make test-intra`` (skip repairs and promotions against the model,
       also after an escaped left neighbour), and the forced skip in
       ``make test-top`` cases ``cbr_guard_cut_176`` and
       ``cabac_cbr_guard_cut_176``
   * - Source bursts cross 4 KB with a 176-byte stride
     - medium
     - Source bases and stride are multiples of 128 bytes, buffers and ring of
       4 KB. Others are an invalid configuration
     - ``make test-ctl`` (configuration check), 4 KB assertion in every AXI
       model
   * - A toggle line high at reset release gives a false credit, and nothing
       realigns the count
     - medium
     - The synchronizer samples the level at reset release; software can
       write the credit
     - ``make test-ctl``, ``make test-top`` case ``mid_reset`` (line high
       at reset)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A NAL unit larger than the ring can never be committed, so software
       frees nothing and the encoder hangs
     - high
     - The frame is abandoned as soon as one uncommitted NAL unit fills the
       ring. Filler data, when rate control adds it, is split into NAL units
       far below the smallest ring
     - ``make test-nal`` (small ring, long NAL unit), ``make test-top`` case
       ``ring_abandon``
   * - QP and I_PCM decisions depend on when ISP rows arrive, because a
       bubble lets another macroblock leave S4 first
     - high
     - Rate-control and escape feedback are defined by macroblock index, and
       bubbles do not update the backlog (algorithm specification)
     - ``make test-slot`` (escapes at the largest watermark with late rows),
       ``make test-slot_rc`` (QP, forced skips and filler against the model
       with random bubbles and delayed commits), ``make test-top`` case
       ``cabac_err_src_slverr_row_wait`` (whole-slot row waits with the
       escape on)
   * - The latency from a row's arrival to its slice varies with bus load,
       because macroblock 0 waited for priming data
     - high
     - Macroblock 0 enters S1 a fixed PRIME_SLOTS after the frame starts.
       Priming data that lands later is a missed deadline. The next frame
       does not wait for the coder to drain
     - ``make test-top``, which checks in every case that macroblock 0
       enters S1 exactly PRIME_SLOTS slots after the frame starts
   * - Reconstruction writes stalled for several slots must either be dropped
       silently or stretch a slot
     - high
     - pv_dbf has a write buffer of stated depth. A macroblock that finds no
       room is a reconstruction write error, so the next frame is IDR
     - ``make test-dbf`` (stalled write responder)
   * - A CABAC slice whose last macroblock passed S4 before a row wait cannot
       be closed after a later read error
     - high
     - The slice end is coded only on the S4 strobe's close_slice, raised in
       the slot after the slice's last macroblock or on an error
     - close_slice in ``make test-slot``, and ``make test-top`` case
       ``cabac_err_src_slverr_row_wait``, which must take whole-slot row
       waits in frame 1 before the SLVERR in row 7 and close the CABAC slice
       after macroblock 76, and ``cabac_err_src_slverr_long_wait``, in which
       macroblock 76 has left S4 before that read fails
   * - Rolling intra refresh leaves decoder errors alive, because refreshed
       columns can predict from damaged ones
     - medium
     - During a sweep, prediction of refreshed columns stays inside the
       refreshed area and constrained_intra_pred_flag is set
     - ``make test-top`` cases ``refresh_pan_176``, ``cabac_refresh_pan_176``
       and ``high_refresh_pan_176``, which remove one slice after the sweep
       starts and require every picture after the next whole sweep to decode
       equal to the complete stream

S3 schedule review
------------------

The S3 schedule with the shared transform engines was reviewed against the
algorithm specification and the microarchitecture document alone, after the
Intra 4x4 and Intra 8x8 loops moved onto the engines of pv_xfm.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The code request was bounded only by cycle 600, but in the schedule
       reviewed then the 8x8 pass wrote its last level 45 cycles after the
       request and the bin counter took levels only up to cycle 627. A
       request at cycle 590 put the levels of 8x8 block 3 at cycles 632 to
       635, so the bin count and the escape decision missed them. In the
       present schedule (``rtl/pv_s3_pkg.sv``) the last level comes 39
       cycles after the request and the bin counter takes levels up to
       cycle 621
     - medium
     - pv_intra asserts that the code request leaves at cycle 580. pv_xfm
       asserts that it comes no later than cycle 582 and that no level
       reaches the coefficient buffer after the last counted cycle (627
       then, 621 now)
     - ``make test-intra`` and every top-level case (assertions), with the
       8x8 pass in ``high_i8_stripes_qp40`` and ``high_escape_w900``
   * - The 4x4 and 8x8 loops share the request and response fields and miss
       each other by one cycle (4x4 block 3 returns at cycle 217, the first
       8x8 beat at 218). With the 8x8 latency bounded only from above, a
       20-cycle engine would overwrite the 4x4 reconstruction at cycles 217,
       325, 433 and 541 and no check would fail
     - medium
     - pv_intra_i8 asserts that every reconstruction beat returns exactly 21
       cycles after its input beat, and pv_xfm that ``loop4_valid`` and
       ``loop8_valid`` are never both high on the request or on the
       response. The stand-in engine of the Intra 8x8 testbench returns
       after 21 cycles
     - ``make test-intra``, ``make test-intra8``, ``make test-xfm8`` (engine
       latency), and the top-level case ``high_i8_stripes_qp40``
   * - The end of the Intra 8x8 loop was given as both cycle 542 and cycle
       545
     - low
     - The loop ends at cycle 546, after the last reconstruction beat of
       block 3 at cycle 545, and pv_intra asserts it. The check at cycle 542
       covers the 4x4 loop and the 8x8 cost read by the choice
     - ``make test-intra``, top-level case ``high_i8_stripes_qp40``
   * - The coding pass was described as using an 8x8 engine of its own,
       against the single instance in pv_xfm
     - low
     - The document names the shared pv_xfm_blk8
     - document only (``rtl/pv_xfm_engine8.sv`` holds the only instance)
   * - The prediction rows of the S3 schedule listed Intra16x16 rows and the
       kept Intra 4x4 prediction only
     - low
     - The row lists the kept Intra 8x8 prediction as well
     - document only. Top-level case ``high_i8_stripes_qp40`` codes Intra
       8x8 from the kept prediction, bit-exact against the model
   * - Checks that held: the 4x4 loop timing, the 8x8 mode windows and parity
       buffers, the 8x8 engine against the loop period (3 cycles of margin),
       the cost timing, the loop and pass windows, the 8x8 pass levels (2
       cycles inside cycle 627 in the schedule reviewed then, and inside
       cycle 621 now) and reconstruction, the coefficient buffer, the QP,
       the recoding equal to the loop, the I_PCM escape, the budget (record
       at cycle 690 against 780 then, at cycle 684 now), the store sizes and
       the engine width of 16 samples per cycle
     - none
     - none
     - the assertions and tests listed under "S3 schedule" and "Transform
       engines" in the microarchitecture document

S3 RTL read
-----------

The S3 modules built for the shared engines (pv_intra, pv_intra_nbr,
pv_intra_rec, pv_intra_i4, pv_intra_i8, pv_xfm, pv_xfm_engine8 and
pv_xfm_recon) and the formal invariants of pv_slot and pv_mem_rd were given
an independent review, line by line against the microarchitecture document.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Intra 8x8 took p[-1,-1] as missing whenever the upper or left
       macroblock was hidden by constrained intra prediction, while clause
       8.3.2.2 takes it from the upper-left macroblock alone. With REFRESH_EN,
       an inter upper neighbour and an intra upper-left one, the reference
       filter and so the prediction, levels and reconstruction differed from
       the model and the decoder. The pv_intra vectors had the same rule as
       the RTL
     - high
     - pv_intra_nbr gives the availability of the upper-left macroblock on
       its own (``o_upper_left_intra_avail``) to the Intra 8x8 loop. The
       Intra16x16, chroma and Intra 4x4 corner keeps needing both sides
     - ``make test-intra``, whose vectors now take the model's rule and give
       S2 no inter candidate where the two rules differ (4 Intra 8x8
       macroblocks in the default seed, 5 mismatches with the earlier rule);
       ``make test-intra8`` draws the corner with a side missing
   * - The Intra 4x4 reconstruction check passed when a block's
       reconstruction never came, and the done-cycle checks of the 4x4 loop
       and the 8x8 cost passed when the done pulse never came
     - medium
     - The checks are equalities, so a missing response or pulse fails
     - ``make test-intra`` and every top-level case (assertions)
   * - The count of levels taken by the bin counter left out the Cr DC write,
       I_PCM rows could be dropped on a clash without a check, and nothing
       checked that a loop result and a pass row never share the
       reconstruction field
     - low
     - pv_xfm and pv_xfm_recon assert all three
     - ``make test-xfm``, ``make test-intra`` and every top-level case
       (assertions)
   * - Checks that held: the formal invariants of pv_slot and pv_mem_rd are
       all asserted, with environment rules assumed only in the harnesses
     - none
     - none
     - ``make formal``

Loop chroma schedule review
---------------------------

The S3 schedule that codes the chroma of both alternatives in the Intra 4x4
loop and copies the chosen one out in the 93-cycle pass was reviewed against
the algorithm specification and the microarchitecture document alone. Each
finding was then checked against the RTL and the unit tests.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The timing of the source and prediction row reads of the loop chroma
       was not given, nor why they never meet the prediction row writes or
       the chroma compensation. The steps of a chroma request listed the
       reads 1 and 5 cycles after the request and left out the prediction
       reads of the inverse path 18 and 22 cycles after it
     - medium
     - The document lists every write and read of the prediction store with
       its cycles. The inter request reads rows 16 to 23 at cycles 155 to
       176, after the last compensated row at cycle 57. The intra request
       reads rows 24 to 31 at cycles 236 to 257, after the last intra chroma
       row at cycle 217. The pass writes rows 0 to 23 from cycle 550. The
       RTL is unchanged
     - ``a_chroma_after_mc`` and ``a_local_single_writer`` of pv_xfm in
       ``make test-intra``, ``make test-xfm`` and every top-level case. The
       open point was settled later by two more assertions of pv_xfm.
       ``a_chroma_rows_steady`` checks that no write reaches the rows of the
       alternative while its chroma request runs, and
       ``a_chroma_after_fetch`` that a chroma request comes only after the
       source fetch of the slot has landed
   * - It was not stated whether the inter chroma request is made in IDR
       pictures and in macroblocks without an inter candidate, nor what the
       loop does then
     - low
     - Both requests are made in every macroblock. Without compensation the
       inter request codes whatever rows 16 to 23 hold, and its results are
       never read, because such a macroblock is always coded intra
     - ``make test-intra`` (IDR pictures and 166 macroblocks without an
       inter candidate in the default seed, against the model), ``make
       test-xfm`` (the unused alternative coded from rows left by the case
       before). The open point was settled later by ``a_inter_after_mc`` of
       pv_xfm, which checks that an inter or skip pass comes only in a slot
       whose compensation was started
   * - The order of the I_PCM escape and the fallback decisions relative to
       the chroma replay was not stated
     - low
     - The document gives the order. The skip repair is settled at cycle
       106, before the requests. The replayed levels are written by cycle
       615 (596 with the 8x8 transform), and the bin counter settles the
       fallback and the promotion at cycle 626. The escape decision follows
       at cycle 636 and the fallback of pv_xfm at cycle 637. An escaped
       macroblock writes its samples from cycle 652, after the last replayed
       chroma row at cycle 639
     - ``a_levels_counted`` of pv_xfm, ``a_fallback_agrees`` and
       ``a_xfm_before_escape`` of pv_intra_rec in ``make test-intra`` (with
       escaped and fallback macroblocks) and every top-level case
   * - The bound of the chroma request cycle (cycle 581) was not given with
       its reason or the check that keeps it
     - low
     - Against the RTL the latest request is at cycle 549, because a request
       holds the chroma sequencer for 30 cycles and the sequencer must be
       idle at the code request at cycle 580. The document gives this bound
       with the earliest requests (cycle 58 for inter, 217 for intra) and the
       rule that the blocks miss the loop block on every engine stage
     - ``a_pass_outside_chroma``, ``a_chroma_after_mc`` and the one-client
       assertions of pv_xfm, and the elaboration check of pv_intra, in
       ``make test-intra``, ``make test-xfm`` and every top-level case. The
       open point was settled later by ``a_chroma_request_cycle`` of
       pv_intra, which checks that chroma requests come in every macroblock
       exactly at cycles 154 and 235 and at no other cycle, so both come
       before the pass at cycle 580, and by ``a_chroma_request_kind``,
       which checks that the request at cycle 235 is the intra one and the
       request at cycle 154 the inter one
   * - The S3 schedule listed 8 chroma rows among the prediction rows sent
       before the pass of every macroblock, although the pass takes its
       chroma from the stores, rows 16 to 23 hold the compensated inter
       chroma and rows 24 to 31 the intra chroma of the loop
     - low
     - The S3 schedule sends the rows for an intra macroblock only and says
       that its chroma rows are never used. A table gives every row group of
       the prediction store with its writers and readers
     - document only
   * - The pv_slot and pv_slot_rc schedules named PROFILE 1 alone for the
       escape exchange and for the counts taken after ``o_coder_final``. The
       exchange runs in every profile, and the escape and those counts apply
       with PROFILE 1 or 2
     - low
     - The two rows say so. The other places that name a profile (the
       CABAC layer of pv_syn, the Intra 8x8 loop, the interface and the
       algorithm specification) hold as written
     - document only (pv_slot_escape and pv_slot_rc compare PROFILE with
       0)

Rate control of refresh runs
----------------------------

The rate control was reviewed against the requirement that the bits of every
30 pictures at constant bit rate lie within 5% of 30 times RC_TARGET, for runs
with rolling intra refresh, in which no IDR picture follows the first one.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A large first picture breaks the first window. At 176x144 with
       refresh, RC_CPB 100,000 and RC_INIT 50,000, a first IDR picture of
       3.75 times RC_TARGET leaves its excess in the working level, so
       pictures 0 to 29 come out about 9% over their target
     - high
     - The working level is at most Top, which is RC_INIT plus one picture's
       target when the run starts at Mid, and the IDR picture that begins a
       refresh run takes QP_MAX from Top on. The first P picture of the run
       starts no lower than the rounded mean QP of that IDR picture less
       ``QP_I - QP_P``, so it does not win back the detail of the capped
       picture in one go and leave an excess that the later pictures repay
       (algorithm specification, Rate control)
     - ``make test-slot_rc`` (refresh runs under PROFILE 0, 1 and 2, with
       the floor above and below the stepped QP) and ``make test-top`` case
       ``cbr_refresh_detailed_176``, whose worst window is +3.78%, the one
       from picture 0
   * - A small first picture empties the buffer. At 1080p60 with refresh and
       a buffer of two pictures' target, a flat first picture of 20 kbit
       leaves a working level so low that the QP never steps down far enough
       to reach it, and the bucket underflows at every cheap P picture (the
       decoder buffer overflows)
     - medium
     - The working level is at least Mid, which is RC_INIT when the run
       starts half full. The floor of the first P picture follows the low
       mean QP of a flat IDR picture, so it does not hold the QP up
     - ``make test-slot_rc`` (refresh runs) and ``make test-top`` case
       ``cbr_refresh_grain_176``, a flat first picture in a buffer of two
       pictures at 176x144, whose floor lies below the stepped QP, with no
       overflow or underflow and a decoder buffer between 28,464 and 263,912
       of its 300,000 bits

QP map review
-------------

The QP map was given an independent review before design work, against the
requirements, the plan and the interface and algorithm specifications, with
no RTL.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Negative offsets defeat the overflow guard. At constant bit rate with
       rolling intra refresh and a map of -51 over most rows, the macroblocks
       of the refresh column, which are never forced to P_Skip, take QP 0,
       fall back to I_PCM and overflow the buffer in every picture
     - high
     - While the bucket level is at or above its guard level (High), a
       negative offset counts as 0 (algorithm specification, Rate control)
     - ``make test-slot_rc`` (negative offsets at and above High) and
       ``make test-top`` case ``cbr_refresh_map_neg_176``, which must not
       overflow
   * - The enable and the map address are bound at different times. When
       the enable is a shadowed register, pictures already queued without a
       map address start after it is set and read a map at address 0 or
       stale data
     - medium
     - MAP_EN is a bit of DESC_PUSH, and the map address is queued with the
       descriptor, so both belong to one picture
     - ``make test-ctl`` (MAP_EN and the map address per queued
       descriptor) and ``make test-top`` case ``map_queue_rows`` (maps on
       some queued descriptors and not on others, pushed while rows arrive)
   * - Checks that held: the map adds at most 128 bytes per macroblock row,
       one more burst in the first slot of a row (about 12.8 of the 16 read
       credits at 300 cycles of latency). A map burst never crosses 4 KB.
       Two map rows cover the prefetch stage to S3 in pictures at least four
       macroblocks wide. An entry is first needed when the first macroblock
       of its row enters S1, the deadline of the source. The row latency and
       the largest escape watermark are unchanged
     - none
     - none
     - the read budget under "Memory clients" in the microarchitecture
       document
