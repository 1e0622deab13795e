Microarchitecture
=================

This page fixes what passes between the units of Paisley-VENC: the slot strobes,
the inter-stage buffers, the window and source read ports, the memory client
protocol and the entropy tokens. The types named here are declared in
``rtl/pv_pkg.sv`` and the connections are made in ``rtl/pv_top.sv``. What the
block shows at its own ports is specified in the interface document, and the
decisions that shape the bitstream are in the algorithm specification.

Units and stages
----------------

Every macroblock spends exactly one slot of ``SLOT_CYCLES`` clocks in each stage.

.. list-table::
   :header-rows: 1

   * - Stage
     - Unit
     - Macroblock in the slot
     - Work
   * - Prefetch
     - pv_win, pv_mem
     - n+2
     - luma window column and source group for n+2, chroma window column for n
   * - S1
     - pv_ime
     - n
     - coarse and fine integer search, 41 partitions, both references
   * - S2
     - pv_fme
     - n-1
     - refinement, inter mode choice, P_Skip, luma compensation
   * - S3
     - pv_intra, pv_xfm
     - n-2
     - intra modes, intra or inter choice, transform, quantization,
       reconstruction, chroma compensation
   * - S4
     - pv_syn, pv_dbf
     - n-3
     - syntax and tokens, deblocking and reconstruction writes
   * - decoupled
     - pv_cabac
     - any
     - token FIFO, coder or bit writer, NAL packer, ring writes

pv_ctl holds the registers and issues frames. pv_slot counts the slot, raises the
strobes, runs the rate control and reads the QP map. pv_mem is the only AXI
manager.

Slot strobes
------------

pv_slot drives one ``pv_strobe_t`` per stage (``o_pre``, ``o_s1`` to ``o_s4``).
``start`` is high for exactly one cycle, the first cycle of the slot. All other
fields are valid in that cycle and are held until the next ``start``. A unit
that needs them later registers them. ``bubble`` marks a slot that carries no
macroblock, in which the unit does no work that is visible outside it and
writes nothing into a buffer or neighbour row.

``o_slot_cycle`` is 0 in the cycle of ``start`` and counts up to
``SLOT_CYCLES - 1``. ``o_slot_num`` increments at every slot start and wraps.
``o_bank`` toggles at every slot start.

.. list-table:: Strobe fields
   :header-rows: 1

   * - Field
     - Meaning
   * - ``mb_idx``, ``mb_col``, ``mb_row``
     - macroblock address in raster order, and its column and row
   * - ``slice_first``
     - first macroblock of a slice
   * - ``slice_top``
     - macroblock lies in the top row of its slice, so its upper neighbours are
       unavailable. Slices start at row boundaries, so the left neighbour is
       available whenever ``mb_col`` is not 0
   * - ``slice_last``, ``frame_last``
     - last macroblock of its slice, of its picture
   * - ``close_slice``
     - S4 only: the open slice ends before the macroblock of this slot. It is
       raised at the slot where the next slice starts, at frame end, and when
       an error discards the rest of the slice. pv_syn codes the end of a slice
       only on this flag, so a slice is never closed early
   * - ``qp``
     - QP of the macroblock. S3 gets the final QP ``QP(n)``, S4 the same
       value one slot later, S1 gets ``Qs(n)`` and S2 the same value one
       slot later (algorithm specification, Rate control)

Every unit pulses ``o_done`` once per non-bubble slot when its work for the
slot is complete. It must come before cycle ``STAGE_DONE_CYCLE`` (780). pv_slot
flags a slot overrun if a stage has not reported by the next ``start``, and the
units assert the same. The cycle count of every unit depends only on the
configuration.

A frame begins with ``o_frame_start``, a one-cycle pulse at the start of the
first priming slot, in the cycle in which ``i_cfg`` and ``i_frame`` take their
new values. They hold until the next frame start. Priming takes exactly
``PRIME_SLOTS`` slots, then macroblock 0 is in S1. A frame ends when its last
macroblock leaves S4, which pv_slot marks with ``o_frame_end``. The next frame
starts no earlier than ``DRAIN_SLOTS`` slots later.

Double buffers
--------------

Each buffer between two stages is double-buffered and sits in the reading
unit. In every slot the writer writes bank ``o_bank`` and the reader reads bank
``~o_bank``, so at each slot boundary ownership moves from writer to reader and
no bank is ever owned by two stages. Buffers carried as a struct with a
``valid`` pulse are captured by the reader into a next-slot register.

.. list-table::
   :header-rows: 1

   * - Buffer
     - Writer to reader
     - Type and layout
   * - Integer search result
     - pv_ime to pv_fme
     - ``pv_ime_result_t``, one ``valid`` pulse per macroblock. Partition
       order: 0 is 16x16, 1 and 2 are 16x8 top and bottom, 3 and 4 are 8x16
       left and right, 5 to 8 are 8x8 in raster order, 9 to 16 are 8x4 (two per
       8x8, top first), 17 to 24 are 4x8 (two per 8x8, left first), 25 to 40 are
       4x4 in raster order over the macroblock. ``mvp`` is the modified
       predictor of each reference
   * - Inter decision
     - pv_fme to pv_intra
     - ``pv_inter_t``, one ``valid`` pulse per macroblock
   * - Luma prediction
     - pv_fme to pv_xfm
     - ``pv_pred_wr_t``, 16 rows of 16 samples
   * - Coefficients
     - pv_xfm to pv_syn (pv_intra for an escaped macroblock)
     - ``pv_coef_wr_t``, 32 entries of 16 levels (see below)
   * - Unfiltered reconstruction
     - pv_xfm to pv_dbf (pv_intra for an escaped macroblock)
     - ``pv_recon_wr_t``, rows 0 to 15 luma (16 samples), rows 16 to 23 chroma
       as interleaved Cb and Cr pairs, as in the memory tile
   * - Final macroblock record
     - pv_intra through pv_slot to every unit
     - ``pv_mb_rec_t``, one ``valid`` pulse at the end of S3. pv_syn and pv_dbf
       use it in the next slot. pv_ime, pv_fme, pv_intra and pv_dbf update their
       neighbour rows from it. pv_slot replaces ``qp`` of a macroblock that
       codes no mb_qp_delta by the predicted QP on the way, without a register,
       and leaves 0 for I_PCM

Blocks in the record are in raster order inside the macroblock (block
``4*y + x`` for luma 4x4, Cb 0 to 3 then Cr 0 to 3 for chroma). Motion vectors
are in quarter samples. ``i4_modes`` holds the Intra 4x4 mode of every block
in the same raster order. An Intra 8x8 macroblock has the kind ``MB_I8`` and
``transform_8x8`` set, and each entry of ``i4_modes`` holds the mode of the
8x8 block that contains the 4x4 block, so the Intra 4x4 neighbour rules read
it unchanged. ``luma_nz`` and ``chroma_nz`` are the CAVLC
``TotalCoeff`` of each coded 4x4 block (AC only for Intra16x16 and chroma).
In a macroblock coded with the 8x8 transform, the four ``luma_nz`` entries
of an 8x8 block all hold the number of non-zero levels of the 8x8 block,
limited to 16. A test for a non-zero ``luma_nz`` therefore gives the 8x8
block's coded_block_pattern bit, which is what the coded_block_flag
increments and the bS 2 test of the deblocking filter need for such a
neighbour. ``transform_8x8`` is transform_size_8x8_flag as the decoder
derives it, so it is 0 for an inter macroblock whose luma coded_block_pattern
is 0.

Coefficient buffer entries hold levels in zig-zag scan order:

.. list-table::
   :header-rows: 1

   * - Entry
     - Contents
   * - 0 to 15
     - luma 4x4 blocks in raster order. For Intra16x16 position 0 is 0 and
       positions 1 to 15 hold the AC levels
   * - 0 to 15, 8x8 transform
     - entry ``4 * b + k`` holds positions ``16 k`` to ``16 k + 15`` of
       the 64 levels of 8x8 block ``b`` (raster order of the 8x8 blocks), in
       the 8x8 frame zig-zag scan. The 64 levels of a block are therefore
       entries ``4 b`` to ``4 b + 3`` read in turn
   * - 16
     - Intra16x16 luma DC levels in zig-zag order
   * - 17, 18
     - Cb DC, Cr DC, positions 0 to 3 in raster order of the 2x2 array
   * - 19 to 22, 23 to 26
     - Cb AC blocks, Cr AC blocks in raster order, position 0 unused
   * - I_PCM
     - entries 0 to 15 hold luma rows, 16 to 23 Cb rows, 24 to 31 Cr rows,
       one sample per position

Window and source reads
-----------------------

pv_win answers every read with a fixed latency and never stalls. All
coordinates are picture coordinates. Reads return samples of the coded
reference picture with every coordinate clamped into the picture, which is the
standard's edge replication. A request may touch only what the window holds for
the requesting stage's macroblock at column ``c`` and row ``r``.

.. list-table::
   :header-rows: 1

   * - Port
     - Request
     - Response
   * - Full-resolution luma (``pv_win_req_t`` to ``pv_lwin_rsp_t``)
     - ``x`` a multiple of 16 in ``[16c-96, 16c+80]``, ``y`` in
       ``[16r-48, 16r+48]``; owned by pv_fme while ``o_slot_cycle`` is below
       ``PHASE_B_CYCLE`` (610) and by pv_ime from then on. A request from the
       other unit is an error
     - after ``LWIN_LATENCY`` cycles, 16 rows by 32 samples, ``pix[i][j]`` is
       the sample at ``(x+j, y+i)``
   * - Decimated luma (``pv_win_req_t`` to ``pv_dwin_rsp_t``)
     - ``x`` a multiple of 8 in decimated samples, in ``[8c-48, 8c+40]``,
       ``y`` in ``[8r-24, 8r+31]``
     - after ``DWIN_LATENCY`` cycles, one row of 32 decimated samples from
       ``(x, y)``; the decimated picture is defined in the algorithm
       specification. Samples right of ``8c+55`` are undefined
   * - Chroma (``pv_win_req_t`` to ``pv_cwin_rsp_t``)
     - for the S3 macroblock: ``x`` a multiple of 8 in chroma samples in
       ``[8c-48, 8c+40]``, ``y`` in ``[8r-24, 8r+31]``
     - after ``CWIN_LATENCY`` cycles, 16 Cb and 16 Cr samples of row ``y``
   * - Source (``pv_src_req_t`` to ``pv_src_rsp_t``), one port each for S1,
       S2, S3 (pv_intra) and S3 (pv_xfm)
     - the stage's own macroblock: luma row 0 to 15, or chroma row 0 to 7
     - after ``SRC_LATENCY`` cycles, 16 luma samples, or 8 interleaved Cb and Cr
       pairs. Samples beyond the visible picture repeat the last visible
       column or line

The luma window holds 16 column slots of 16 by 112 samples per reference,
allocated by a rotating base. The macroblock in S1 at column ``c`` needs
columns ``c-6`` to ``c+6``, the one in S2 needs ``c-7`` to ``c+5``, and the
prefetch slot fills column ``c+8``.

Memory clients
--------------

Read clients are the luma window (ARID 0), the chroma window (ARID 1), the
source (ARID 2) and the QP map rows of pv_slot (ARID 3). Write clients are the reconstruction (AWID 0) and the
bitstream (AWID 1).

A read client raises ``pv_rd_req_t.valid`` with a 16-byte aligned address, a
length of ``len + 1`` beats (1 to 16), the slot number by whose start the data
must have landed (``deadline``) and the first macroblock that uses the data
(``mb_idx``). The request is taken in a cycle with ``valid`` and ``ready``.
A client raises a request only when it has room for every beat, so beats
(``pv_rd_beat_t``) are delivered without back-pressure, in request order per
client. ``err`` is set on every beat of a burst that returned SLVERR or
DECERR. pv_mem reports a failed or late burst once on ``o_rd_err``.

With two references a slot issues 31 read bursts: 14 luma window bursts of 16
beats and 14 chroma window and 3 source bursts of 8 beats. At 300 cycles of
read latency a burst holds its tracking entry for about 320 cycles, two
fifths of an 800-cycle slot, so these reads keep about 12.4 of the 16 entries
of pv_mem busy. The map row adds one burst of at most 8 beats in the first
slot of a macroblock row, which gives about 12.8 entries.

A write client raises ``pv_wr_req_t`` (address, ``len + 1`` beats) and then
supplies the beats on ``pv_wr_beat_t`` with a valid and ready handshake, in
request order, with ``last`` on the final beat. ``pv_wr_rsp_t`` pulses once per
burst in request order, with ``err`` set for SLVERR or DECERR. No burst crosses
a 4 KB boundary.

Entropy tokens
--------------

pv_syn writes at most one ``pv_token_t`` per cycle. pv_cabac never applies
back-pressure. If its FIFO is full the token is lost and pv_cabac abandons the
frame.

.. list-table::
   :header-rows: 1

   * - Kind
     - Fields
   * - ``TOK_NAL_START``
     - ``value[6:5]`` nal_ref_idc, ``value[4:0]`` nal_unit_type. pv_cabac
       writes the start code 00 00 00 01 and the NAL header byte
   * - ``TOK_RAW``
     - ``nbits`` (1 to 32) bits of ``value``, right aligned, written most
       significant first
   * - ``TOK_NAL_END``
     - ``value[NAL_END_TRAILING]`` appends rbsp_trailing_bits;
       ``value[NAL_END_SLICE]`` marks the last NAL unit of a slice and
       ``value[NAL_END_FRAME]`` the last of a picture. The NAL unit is then padded with zero bits
       to the byte boundary, which also completes the byte after a CABAC
       flush
   * - ``TOK_PCM_ALIGN``
     - zero bits up to the next byte boundary (pcm_alignment_zero_bit)
   * - ``TOK_CABAC_INIT``
     - ``value[5:0]`` SliceQPY, ``value[7:6]`` cabac_init_idc, ``value[8]`` 1
       for an I slice, ``value[9]`` engine only. Without engine only, pv_cabac
       writes cabac_alignment_one_bit up to the byte boundary, initializes
       every context from SliceQPY and cabac_init_idc, then the arithmetic
       engine. With engine only (after I_PCM samples) it initializes the
       engine alone
   * - ``TOK_CABAC_SE``
     - one syntax element, ``aux[3:0]`` its kind (``cabac_se_e``),
       ``value[15:0]`` its value and ``value[31:16]`` its context increments,
       as listed under CABAC syntax elements
   * - ``TOK_CABAC_BLOCK``
     - start of a residual block: ``value[2:0]`` ctxBlockCat
       (``cabac_cat_e``), ``value[3]`` coded_block_flag, ``value[5:4]`` its
       ctxIdxInc, ``value[6]`` 1 when coded_block_flag is coded (it is not for
       ``CAT_LUMA_8X8``), ``value[14:8]`` the number of ``TOK_CABAC_COEF``
       tokens that follow (0 when coded_block_flag is 0)
   * - ``TOK_CABAC_COEF``
     - one non-zero coefficient: ``value[15:0]`` its signed level,
       ``value[21:16]`` its scanning position inside the block's coefficient
       list (0 to maxNumCoeff - 1), ``aux[0]`` set on the last non-zero
       coefficient. Positions rise strictly within a block. pv_cabac derives
       significant_coeff_flag, last_significant_coeff_flag,
       coeff_abs_level_minus1 and coeff_sign_flag, and codes the levels in
       reverse order as the standard requires
   * - ``TOK_CABAC_TERM``
     - end_of_slice_flag in ``value[0]``, coded as a terminate bin. When it is
       1 the engine is flushed (clause 9.3.4.5), which writes the
       rbsp_stop_one_bit, so the following ``TOK_NAL_END`` does not ask for
       trailing bits
   * - ``TOK_FRAME_END``
     - end of a picture whose last NAL unit was dropped

pv_syn sends no token for cabac_zero_words. pv_cabac counts them from the
tokens of the picture by the rule of the algorithm specification and appends
them to the NAL unit of the ``TOK_NAL_END`` that carries ``NAL_END_FRAME``,
before that NAL unit is committed to the ring. Its coder counts the bins and
the end_of_slice_flag bins, and its packer counts the bytes of the NAL units
whose ``TOK_NAL_START`` gives nal_unit_type 1 or 5. Every count starts again
from zero after each ``TOK_NAL_END`` with ``NAL_END_FRAME``, after each
``TOK_FRAME_END`` and after an abandon.

CABAC syntax elements
---------------------

Each ``TOK_CABAC_SE`` carries one element with the context increments that
need neighbour state. pv_syn derives them from its own neighbour row and from
the elements of the same macroblock already coded. pv_cabac adds the fixed
increments of the later bins (clause 9.3.3.1.2), so a context increment below
is that of the first bin unless a field says otherwise. Field positions are
bits of ``value``.

.. list-table::
   :header-rows: 1

   * - Kind
     - Value
     - Context increments
   * - ``SE_MB_SKIP``
     - ``[0]`` mb_skip_flag
     - ``[17:16]`` 0 to 2
   * - ``SE_MB_TYPE_I``
     - ``[4:0]`` mb_type of an I slice (0 I_NxN, 1 to 24 I_16x16, 25 I_PCM)
     - ``[17:16]`` 0 to 2. For I_PCM the second bin is the terminate bin, and
       the engine is flushed after it
   * - ``SE_MB_TYPE_P``
     - ``[4:0]`` mb_type of a P slice (0 to 3 inter, 5 to 30 intra, whose
       suffix is coded with the P-slice contexts; 30 is I_PCM, flushed as
       above)
     - none
   * - ``SE_SUB_MB_TYPE``
     - ``[1:0]`` sub_mb_type of a P slice
     - none
   * - ``SE_REF_IDX``
     - ``[1:0]`` ref_idx_l0
     - ``[17:16]`` 0 to 3
   * - ``SE_MVD_X``, ``SE_MVD_Y``
     - ``[15:0]`` mvd_l0 component, signed
     - ``[17:16]`` 0 to 2, from the sum of the neighbours' absolute mvd
   * - ``SE_INTRA_MODE``
     - ``[0]`` prev_intra_pred_mode_flag, ``[3:1]`` rem_intra_pred_mode, coded
       only when the flag is 0 (4x4 and 8x8 alike)
     - none
   * - ``SE_CHROMA_MODE``
     - ``[1:0]`` intra_chroma_pred_mode
     - ``[17:16]`` 0 to 2
   * - ``SE_CBP``
     - ``[5:0]`` coded_block_pattern, luma in ``[3:0]``, chroma in ``[5:4]``
     - ``[17:16]``, ``[19:18]``, ``[21:20]``, ``[23:22]`` the increments of
       the four luma bins (0 to 3), ``[25:24]`` of the first chroma bin (0 to
       3) and ``[27:26]`` of the second chroma bin (0 to 3, added to 4)
   * - ``SE_QP_DELTA``
     - ``[7:0]`` mb_qp_delta, signed
     - ``[16]`` 0 or 1
   * - ``SE_TRANSFORM_8X8``
     - ``[0]`` transform_size_8x8_flag
     - ``[17:16]`` 0 to 2

Unit schedules
--------------

Each unit's cycle count depends only on the configuration, and its testbench
checks it.

.. list-table::
   :header-rows: 1

   * - Unit
     - Schedule in a slot
   * - pv_win
     - The window column of macroblock row ``r`` and column ``c`` sits in column
       slot ``(r * MB_COLS + c) mod 16``. The prefetch macroblock ``p`` fetches
       luma column ``p+6``, the S1 macroblock ``n`` fetches chroma column
       ``n+6``, and priming fetches columns 0 to 7. The source store holds 16
       macroblocks, and the next 8-macroblock group is fetched when the prefetch
       macroblock is within 4 of its first macroblock, never before the prefetch
       stage enters its row
   * - pv_fme
     - Source rows are read at cycles 1 to 16. One luma window read is made
       per cycle: the 16 P_Skip blocks at cycles 7 to 22, the four passes of
       112 blocks at cycles 23 to 470 (half samples on reference 0, then on
       reference 1, then quarter samples in the same order) and the 16
       compensation blocks at cycles 502 to 517. The reads of reference 1 are
       left out with one active reference, which gives 256 reads per
       macroblock instead of 480. The mode choice starts at cycle 488,
       prediction rows are written at cycles 528 to 543, and ``o_inter`` and
       ``o_done`` come at cycle 544, in IDR pictures as well
   * - pv_intra, pv_xfm
     - chroma compensation request at cycle 2, then 48 chroma window reads at
       cycles 5 to 52 (three support rows of each 2x2 block, blocks in raster
       order). There are no reads in IDR pictures or when S2 has no inter
       candidate. The Intra16x16 and chroma SAD walk runs at cycles 4 to 105.
       The Intra 4x4 loop runs at cycles 110 to 541, one block every 27
       cycles in decoding order, in every picture, and ends at cycle 542.
       The chroma of both alternatives is coded in the loop (inter chroma
       requested at cycle 154, intra chroma at cycle 235). Intra prediction
       rows follow from cycle 550 and the code request at cycle 580. The
       coding pass takes 93 cycles with its summary at cycle 673. The final
       record is built at cycle 684 and leaves on ``o_rec`` with ``o_done``
       at cycle 685. The bin counter
       (pv_intra_bins) takes the macroblock as chosen at cycle 579, counts the
       levels on their way to the coefficient buffer up to cycle 621, and runs
       its own vector predictors from cycle 590. It keeps the decoder's QP_Y
       from each final record, so the bins of mb_qp_delta are known at cycle
       3 from the record of the slot before. ``o_coder_cost`` carries
       ``C(n)`` at cycle 634 and the escape decision returns at cycle 636. An
       escaped macroblock reads its source rows from cycle 649 and writes them
       into the coefficient buffer and the reconstruction rows at cycles 652
       to 683, after the last row from pv_xfm. ``o_coder_final`` carries the
       final bins and coder cycles at cycle 685 with the record
   * - pv_slot
     - The strobes start every slot at cycle 0. In every profile,
       pv_slot_escape takes ``C(n)`` of the S3 macroblock at cycle 634 and
       returns the escape decision, tagged with the macroblock index, at
       cycle 636. The decision escapes a macroblock only with PROFILE 1 or
       2. The final cost at cycle 685 moves the virtual backlog on by
       one macroblock, and ``mb_bins`` (``pv_mb_bins_t``) carries ``B(n)`` and
       ``C(n)`` with the index one cycle later. Bubbles send nothing and
       change nothing, and the backlog is cleared at frame start
   * - pv_slot_rc
     - The picture start takes six cycles after ``o_frame_start``: the exact
       size of the picture two back, the start level, the working level, the
       step of the base QP, the base QP, then the picture QP (see "Rate
       controller" below). The
       macroblock QP is recomputed every cycle in a pipeline of
       seven registers from the macroblock held in S2, so it is settled eight
       cycles after the last count and is taken at the slot boundary. Counts
       arrive at cycle 777 (PROFILE 0, from pv_syn) or one cycle after
       ``o_coder_final`` (PROFILE 1 or 2), both inside the slot before the
       boundary that uses them. The forced skip is registered with the S2 strobe as
       ``o_s2_force_skip``, and pv_fme applies it to the mode it chose at cycle
       488. The filler byte count is settled before the frame-end boundary
       and pv_syn takes it with ``o_frame_end``
   * - pv_syn
     - The upper neighbour entries are read in cycles 1 and 2. The vector
       predictors are formed in 16 partition steps, one per cycle whatever the
       partitioning, and are ready in cycle 24. The macroblock layer waits for
       them before the first mvd_l0. ``o_done`` is high in cycle 777 for every
       macroblock. The latest end of the syntax in the unit testbench is cycle
       703, for P_8x8 with 4x4 sub-partitions and a full residual after a slice
       end and a slice header (``make test-syn``). With PROFILE 1 or 2 the CABAC
       layer writes at most one token per cycle and reads each residual block in
       three cycles before its block token. A block of ``CAT_LUMA_8X8`` is
       scanned first, its four entries in six cycles, for the level count of
       its block token, and each entry that holds levels is then read in two
       cycles before its coefficients. The end_of_slice_flag of a
       macroblock is written at the start of the next macroblock of the slice,
       or by the slice close. The latest end of the CABAC syntax in the unit
       testbench is cycle 521 with PROFILE 1 and cycle 503 with PROFILE 2
       (``make test-syn``). Filler data NAL units follow
       the close of a picture's last slice at 32 bits a cycle, so 4,096 bytes
       take about 1,040 cycles, which ends well before the next picture's
       first macroblock reaches S4
   * - pv_dbf
     - one line filtered per cycle, 192 lines per macroblock, done at cycle
       266. 24 beats in 4 bursts per macroblock through a write buffer of 128
       beats and 32 requests
   * - pv_cabac
     - Decoupled from the slots by the token FIFO. The coder takes one bin
       per cycle and the NAL packer writes one byte per cycle, as described
       below

Rate controller
---------------

pv_slot_rc holds the bucket of the rate control and starts each picture in
six cycles. In the table below, cycle 0 is the cycle in which
``o_frame_start`` is high, and a register takes its new value at the end of
the cycle given. The configuration is the picture's own from cycle 0.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Register
     - Cycle
     - Contents
   * - ``idr_r``
     - 0
     - The picture is an IDR picture
   * - ``refresh_idr_r``
     - 0
     - The picture is an IDR picture coded with REFRESH_EN set, which takes
       the guard at Top
   * - ``refresh_open_r``
     - 0
     - A refresh run is open. It opens at an IDR picture with REFRESH_EN set
       and closes at the next IDR picture, at a picture with REFRESH_EN or
       RC_CBR clear, or at a restart of the run
   * - ``refresh_run_r``, ``refresh_first_r``
     - 0
     - The picture is a P picture of the open run, and the first one
   * - ``mark_top_r``
     - 1
     - Top, registered every cycle two cycles behind ``i_cfg`` through
       ``top_reach_r`` (Mid + T) and ``top_half_r`` ((Mid + High) >> 1)
   * - ``level_exact_r``
     - 1
     - Exact level after the picture before the previous one
   * - ``level_start_r``
     - 2
     - Start level ``P(k)``
   * - ``anchor_r``
     - 3
     - Start level of the first P picture of the refresh run, loaded in that
       picture and kept for the rest of the run
   * - ``aim_r``
     - 3
     - Working level ``Aim(k)``: ``anchor_r`` clamped between Mid and Top in
       a P picture of a refresh run, otherwise Mid
   * - ``qp_floor_r``
     - 3
     - Floor of the base QP in the first P picture of a refresh run, the
       mean QP of the IDR picture less QP_I - QP_P, clipped to the QP limits
   * - ``qp_step_r``
     - 4
     - Step of the base QP, from -2 to +2, by the distance of the start level
       from ``aim_r``
   * - ``qp_base_r``
     - 5
     - Base QP, stepped by ``qp_step_r`` and raised to ``qp_floor_r`` in the
       first P picture of a refresh run
   * - ``qp_pic_r``
     - 6
     - Picture QP

The working level takes a cycle of its own after the start level, and the
step of the base QP another, so that no step of the picture start holds more
than one wide add or compare and its clip. ``aim_r`` then stays fixed until
the next picture starts, so the macroblock QP, which takes ``v(n) - aim_r``,
and the fill mark of the filler, which takes ``aim_r - (T >> 1)``, start from
a register. In the macroblock pipeline ``over_top_r`` compares the level with
``mark_top_r`` in the same stage as the compare with High, and an IDR picture
with REFRESH_EN set takes QP_MAX when either is set. With REFRESH_EN clear,
``aim_r`` equals Mid in every picture and the floor is never applied, so the
QP, forced skips and filler of a run without intra refresh do not depend on
the working level.

The mean QP of a picture is formed after the picture ends. ``qp_sum_r`` and
``qp_count_r`` add up the base QP ``Qr(n)`` and the number of every
macroblock that enters S3, and ``o_frame_end`` starts a restoring divide of
``qp_sum_r`` plus half of ``qp_count_r`` by ``qp_count_r``, which gives one
bit of ``mean_qp_r`` per cycle for six cycles. The next picture cannot start
within six cycles of the frame end, because at least the drain slots lie
between them, and an assertion checks that the divide has ended when
``qp_floor_r`` takes it. The floor uses the mean of the picture before the
first P picture of a refresh run, which is always the IDR picture that
opened the run.

QP map rows
-----------

pv_slot reads the QP map of a picture whose ``pv_frame_t`` has ``map_en``
set, as read client ``RD_MAP`` of pv_mem (``o_map_req``, ``i_map_ready``
and ``i_map_beat``), in its module pv_slot_map. Map row ``r`` is one request
of ``ceil(MB_COLS / 16)`` beats from ``map_addr + 128 r``, with ``mb_idx``
set to ``r * MB_COLS``. A picture without ``map_en`` makes no request and
gives every macroblock an offset of 0.

.. list-table::
   :header-rows: 1

   * - Row
     - Requested in
     - Deadline
   * - 0
     - the slot in which priming starts
     - that slot plus PRIME_SLOTS, as ``prime_slot_r`` of pv_win_srcfetch
   * - ``r`` from 1 on
     - the slot in which macroblock ``(r, 0)`` is in the prefetch stage
     - that slot plus 2, the slot in which ``(r, 0)`` enters S1, as the first
       source group of the row (``anchor_slot_r``)

The map and the first source group of a row share their deadline, so pv_mem
grants the source first.

pv_slot keeps two map rows of up to 120 offsets of type ``map_offset_t``,
and the parity of the row selects the buffer. Each byte is limited to
``[-MAP_OFFSET_MAX, MAP_OFFSET_MAX]`` as its beat lands. A register loaded in
every cycle holds the offset of the macroblock that enters S1 at the next
boundary, and pv_slot_rc takes it on ``i_s1_offset`` in the boundary cycle.
From S1 on the offset moves with its macroblock, and pv_slot_rc takes the
offset of the S3 candidate on ``i_cand_offset``, which is stable while
``i_cand_valid`` is high. Two rows are enough, because an entry is read only
as its macroblock enters S1, and the request for row ``r + 1`` comes when S1
already holds a macroblock of row ``r``. A frame cut by a read error can leave
map bursts in flight when the next frame starts. pv_slot_map counts them at
the frame start and drops their beats, so they never land in a row of the
new frame.

The register needs the whole row one cycle before the boundary, so a map row
must be complete in pv_slot in cycle ``SLOT_CYCLES - 2`` of the slot before
the one in which ``(r, 0)`` enters S1, so its last beat must reach pv_slot by
cycle ``SLOT_CYCLES - 3``. pv_mem passes a beat on one cycle after R, so the
last R beat must be accepted at least four cycles before that slot starts. pv_mem would pass a later
beat up to the slot start, so pv_slot checks the row itself. A row that is
not complete in that cycle is reported as a read error with kind
``ERR_LATE``, client ``RD_MAP`` and ``mb_idx`` ``r * MB_COLS``, merged with
``i_rd_err`` by the lower ``mb_idx``, and it cuts the frame and sets the
events as a late source read does. pv_mem can report the same burst late
too, but both reports name the same macroblock, so the outcome is one.

pv_slot_rc gives ``Qs(n)`` on ``o_qp_s1`` and the final QP ``QP(n)`` on
``o_qp_s3``. It holds a negative ``i_cand_offset`` at 0 when the level of the
candidate is at or above High, the compare that forces QP_MAX and P_Skip,
and gives QP_MAX to a macroblock that the guard of an IDR picture forces,
whatever its offset. The offset is added and clipped after the registered
base QP, in the boundary cycle, so the level pipeline and the cycles at
which counts are taken do not move. The S1 history (``hist_qp_r``) and
``qp_sum_r`` take the base QP. With both offsets 0 every output is the same
as without a map.

Token FIFO and coder
--------------------

The token FIFO holds 32,768 entries of 50 bits. Two macroblock rows of
1080p60 at 60 Mb/s are 240 macroblocks of 122.5 bits, about 29,400 bits, and
the FIFO holds them when tokens carry one coded bit or more on average (a
CAVLC token carries up to 32). A denser mix fills it sooner and ends in the
overflow abandon. The full flag and the fill level count every entry from its
push to its pop.

The entries are spread over 16 groups of 2,048, each behind its own RAM
wrapper of 16 register-file macros. A write is registered, copied into one of
4 branch registers and then into the register of its group, so no net drives
more than one group, and it reaches its macro in the third cycle after the
push. Each copy loads only for the groups below it, which also keeps
synthesis from merging the copies back into one register. A read is issued
only for an entry whose write has completed. It passes an equal tree, and the
word comes back through a registered one-hot group select into an output
buffer of 8 entries, where it can be popped 6 cycles after the issue. Reads
are issued ahead while the buffer has room for every read in flight, so the
FIFO gives one token per cycle. A token pushed while the RAM and both trees
are empty goes straight into the output buffer and can be popped in the next
cycle. Note that ``o_empty`` can be high while entries are stored. Once such
pushes have filled the output buffer, the entries behind them take the RAM
path, and a pop in every cycle can empty the buffer before their reads return
(``token_fifo`` in ``dv/formal/README.rst``).

An entry that takes the RAM path can be popped 10 cycles after its push at
the earliest, against 1 cycle for a direct push. ``make test-cabac`` measures
the cost on a FIFO of the shipped shape and on the coder:

.. list-table::
   :header-rows: 1

   * - Pattern
     - Cycles with ``o_empty`` high and entries stored
   * - 8 direct pushes, then a push and a pop in every cycle
     - 2 (1 when the pops start one cycle later, none from two cycles on)
   * - push and pop in every cycle from a settled fill level of 8 or 9
     - 2 or 1 per 64 cycles, none at any other level up to 40
   * - one entry in the RAM behind a full buffer, pops in every cycle, pushes
       resuming 0 to 6 cycles after the first pop
     - 1 to 7
   * - a push every 2 to 9 cycles behind a full buffer, reader waiting
     - about 1 to 8 cycles per entry, with no loss of throughput
   * - coder on one-bin elements after a context load, pause of 20 to 60
       cycles in the token stream
     - up to 7 coder cycles per picture, while the rate over the cycles in
       which the coder holds tokens stays 1.000 bins per cycle

The CABAC coder codes one bin per cycle. ``make test-cabac`` measures 1.000
bins per cycle (152,931 bins in as many cycles) over the cycles in which the
coder holds element, block or coefficient tokens and the packer does not hold
it back, and fails on any such cycle without a bin. Two tokens have no bin of
their own and are taken together with a neighbour:

* An 8x8 block token, which has no coded_block_flag, is taken with the last
  level bin of the block before it or with the first significance flag of its
  first coefficient. For the second case the binarizer looks at the token
  behind the head of the FIFO.
* A coefficient at the last position of its block that directly follows
  another has no flags, so the first bin of its level is coded in the cycle
  in which it is taken.

An 8x8 block token without coefficients still takes a cycle, and so does
every token that is not coded into bins. A ``TOK_CABAC_INIT`` that loads the
contexts holds the binarizer for 44 cycles (alignment bits, 37 rows of 8
contexts through a three-stage pipeline, engine start), and an engine-only
one takes 1 cycle. A slice starts at most once per slot of 800 cycles, so the
load delays the slice's bins but never a slot.

cabac_zero_words
----------------

The coder keeps the excess ``3B - 288M`` of the open picture (see the
algorithm specification) in a signed 40-bit register, which adds 3 for each
bin and takes away 288 for each end_of_slice_flag. It writes the excess into
``value[31:3]`` of the picture's ``TOK_NAL_END`` with ``NAL_END_FRAME`` on its
way to the packer. A negative excess is written as 0, and one above
``2^29 - 1`` as that value, which a picture reaches only past 178 million
bins. The register
clears after that token, after a ``TOK_FRAME_END`` and on an abandon.

The packer counts the bytes of the picture's slice NAL units as they leave
its emulation stage. When the excess is not zero it hands on the last byte of
the NAL unit without the end mark and waits until that byte has passed the
emulation stage, so the count ``N`` is final. It then writes 00 00 03 at one
byte per cycle for as long as the excess is above ``32N``, and lowers the
excess by 96 for each word, so no divide is needed. A byte with the end mark
and no data closes the NAL unit. A picture whose excess is zero needs neither
the wait nor that byte. A NAL unit whose last byte is zero gets no words,
because 00 00 would then complete a start code. A well-formed token stream
never gives one, since the last byte holds the rbsp_stop_one_bit.

S3 schedule
-----------

S3 works on a fixed schedule, so its cycle count depends on nothing but the
configuration. pv_intra owns the mode choice and the final record, and pv_xfm
owns the coding of the chosen prediction and both transform engines. Inside
pv_intra, pv_intra_nbr keeps the neighbour rows, columns and records, and
pv_intra_rec builds the record, counts its bins and runs the I_PCM escape. One
prediction generator (pv_intra_pred) serves the Intra16x16 and chroma walk,
the Intra 4x4 loop, the Intra 8x8 loop and the prediction rows in turn, and it
produces 16 samples per cycle in every configuration: a 16-sample row for
Intra16x16, a pair of 8-sample Cb and Cr rows for chroma, a whole 4x4 block
for Intra 4x4, and two 8-sample rows of an 8x8 block for Intra 8x8. Its
two-cycle latency is the same in every configuration.

.. list-table::
   :header-rows: 1

   * - Cycles
     - Work
   * - 0 to 2
     - upper row, upper-right block row and neighbour modes read from the
       pv_intra neighbour row
   * - 4 to 105
     - Intra16x16 walk (4 modes of 16 rows) and chroma walk (4 modes of 8
       rows) against the source, luma source rows kept for the 4x4 loop,
       Intra16x16 and chroma modes chosen at cycle 106
   * - 110 to 541
     - Intra 4x4 loop, 16 blocks of 27 cycles, each reconstructed by the
       4x4 engine of pv_xfm
   * - 110 to 545
     - Intra 8x8 loop, 4 blocks of 108 cycles, in the generator cycles that
       the Intra 4x4 loop leaves free, each reconstructed by the 8x8 engine
       of pv_xfm, the last block returning at 542 to 545 (PROFILE 2 with
       TRANSFORM_8X8 only)
   * - 154 to 183
     - inter chroma coded by the 4x4 engine in the loop's free cycles, with
       the compensated rows of the S2 vectors and DEADZONE.INTER
   * - 208 to 217
     - intra chroma prediction rows of the mode chosen at cycle 106 generated
       and written to rows 24 to 31 of the pv_xfm prediction store
   * - 235 to 264
     - intra chroma coded by the 4x4 engine in the loop's free cycles, with
       DEADZONE.INTRA
   * - 542, 543
     - Intra 4x4 against Intra16x16 (and Intra 8x8 against both), then intra
       against the S2 inter cost
   * - 550 to 565
     - intra macroblock only: the 16 luma prediction rows to rows 0 to 15 of
       the pv_xfm prediction store (Intra16x16 rows from the generator, or
       the kept Intra 4x4 or Intra 8x8 prediction). No chroma row is sent,
       because the pass takes the intra chroma from the stores of the loop
   * - 580 to 672
     - pv_xfm codes the luma and takes the chroma of the chosen alternative
       from its stores (93 cycles), summary at cycle 673
   * - 684
     - final record built, on ``o_rec`` with ``o_done`` at 685

Each 4x4 block of the loop takes these steps, counted from the first cycle
of its 27-cycle period:

.. list-table::
   :header-rows: 1

   * - Step
     - Work
   * - 0
     - edge samples and predIntra4x4PredMode of the block gathered from the
       macroblock neighbours and the blocks already reconstructed
   * - 1 to 9
     - the nine modes issued to the generator, one per cycle
   * - 3 to 15
     - SAD, cost and running minimum of each mode (unavailable modes are
       dropped at the cost step)
   * - 16
     - chosen mode issued to the generator again, block cost added to
       ``J_I4``
   * - 18
     - source and chosen prediction of the block sent to the 4x4 engine of
       pv_xfm on the S3 request (forward transform, quantization, scaling,
       inverse transform, 8 cycles)
   * - 26
     - reconstruction back on the S3 response and written to the edge store,
       ready for the next block at its step 0

The Intra 8x8 loop (pv_intra_i8) starts with the Intra 4x4 loop and gives
each 8x8 block four of its 27-cycle periods. In each period the 4x4 loop
leaves the generator free at steps 10 to 13, 17 to 20 and 21 to 24, and the
nine modes of a block take these windows in mode order over the first three
periods, one mode per window and two rows per cycle. The steps of each block,
counted from the first cycle of its 108-cycle period, are:

.. list-table::
   :header-rows: 1

   * - Step
     - Work
   * - 7
     - unfiltered reference gathered from the macroblock neighbours and the
       blocks already reconstructed, predIntra8x8PredMode derived
   * - 8, 9
     - reference filtered, then its DC formed
   * - 10 to 78
     - the nine modes issued to the generator, mode ``m`` in window ``m``
   * - 12 to 86
     - SAD, cost and running minimum of each mode. Each prediction is held
       until its cost is known, in one of two buffers chosen by the mode's
       parity, and the best one is copied out with its cost
   * - 86
     - block cost added to ``J_I8``, mode recorded, chosen prediction kept
       for the prediction rows
   * - 87 to 90
     - chosen prediction and source sent to the 8x8 engine of pv_xfm on the
       S3 request, two rows a beat
   * - 108 to 111
     - reconstruction back on the S3 response (21 cycles a beat), its right
       column and bottom row kept for the blocks that follow

The loop takes the availability of the upper-left macroblock (``i_corner_ok``)
apart from that of the upper and left ones, and the refresh column-edge flag
(``i_column_edge``), which makes block 1 try only modes 1, 6 and 8 when the
upper-right macroblock is available. Under constrained intra prediction the
availability inputs must be the constrained ones, as for the Intra 4x4 loop.

Every reconstruction beat returns exactly 21 cycles after its input beat,
and pv_intra_i8 asserts that latency. The block period alone would allow up
to 24 cycles before the next block gathers its reference at step 7. The
response fields are shared with the 4x4 loop, though, whose blocks 3, 7, 11
and 15 return at cycles 217, 325, 433 and 541, one cycle before the first
beat of each 8x8 block. A shorter latency would overwrite them. Because the
three windows of a period lie in the steps the 4x4 loop never uses, the
generator never has two clients, which pv_intra also asserts.

``J_I8`` is complete from cycle 521, and the modes and ``J_I8`` are read by
the choice at cycle 542, together with ``J_I4``. The loop itself ends at
cycle 546, after the last reconstruction beat of block 3 at cycle 545.

pv_xfm codes Intra 4x4 luma like inter luma (all 16 coefficients per block,
no DC transform) with DEADZONE.INTRA, and Intra 8x8 luma with the 8x8
transform and DEADZONE.INTRA.

The units assert the schedule. pv_intra checks that the Intra 4x4 loop ends at
cycle 542, that no reconstruction beat of the Intra 8x8 loop comes after cycle
545, that the code request leaves at cycle 580 and that the record comes
before ``STAGE_DONE_CYCLE``. It also checks that the chroma requests come in
every macroblock exactly at cycles 154 and 235, the intra one at 235, that
the intra chroma rows find the generator free, and that from cycle 550 it
sends only luma prediction rows, row ``n`` at cycle ``550 + n``. pv_xfm
checks that the code request comes no later than cycle 582 and that no level
reaches the coefficient buffer after cycle 621, the last cycle in which the
bin counter takes levels. The unit testbench checks that the record and both done pulses
come once per macroblock, inside the slot (``make test-intra``).

Chroma in the loop
~~~~~~~~~~~~~~~~~~

The choice between intra and inter is made at cycles 542 and 543, after the
loop, so the chroma of both alternatives is coded in the loop and pv_xfm keeps
both results until the pass picks one. Inter chroma uses the compensated rows
that pv_xfm_mc writes to rows 16 to 23 of the pv_xfm prediction store, and
DEADZONE.INTER. Intra chroma uses the chroma mode chosen at cycle 106 and
DEADZONE.INTRA. Its rows are generated in steps 17 to 24 of loop period 3
(cycles 208 to 215), which the Intra 8x8 loop leaves free because block 0
has issued its nine modes by then, and are written to rows 24 to 31 at
cycles 210 to 217. Both alternatives use the chroma QP of the slot. The pass
codes no chroma. It only copies the chosen alternative out of the stores.

pv_intra asks for each alternative with ``chroma_valid`` and
``chroma_intra`` of ``pv_s3_req_t`` at step 17 of a loop period: inter at
cycle 154 (period 1) and intra at cycle 235 (period 4). pv_xfm then codes the
8 Cb and Cr blocks on the 4x4 engine, counted from the request:

.. list-table::
   :header-rows: 1

   * - Cycles after the request
     - Work
   * - 1, 5
     - source rows 16 to 19, then 20 to 23, read with the prediction rows of
       the alternative (16 to 19 and 20 to 23 for inter, 24 to 27 and 28 to
       31 for intra)
   * - 2 to 9
     - chroma blocks enter the forward transform, their DC coefficients
       collected
   * - 7 to 14
     - AC levels leave the quantizer and are stored
   * - 13
     - Cb and Cr DC arrays (2x2 Hadamard) enter the quantizer, their levels
       stored at 16
   * - 18, 22
     - the same two groups of prediction rows read again for the inverse
       path
   * - 19 to 26
     - stored AC levels and the scaled DC enter the inverse path
   * - 22 to 29
     - reconstructed blocks stored

Every read takes a group of four rows, and the store holds the group on its
output until the next read, so the four blocks of a group enter on the four
cycles after their read.

The loop block of each period takes the forward transform at step 18, the
quantizer at step 20 and the inverse path at step 23. A request at step 17
puts the chroma blocks on steps 19 to 26 of the forward transform, on steps
21 to 26 and steps 0, 1 and 3 of the next period on the quantizer, and on
steps 9 to 16 of the next period on the inverse path, so no stage of the
engine has two blocks in one cycle. A chroma request uses neither the
generator nor the 8x8 engine.

Prediction store
^^^^^^^^^^^^^^^^

The prediction store of pv_xfm (``u_local`` in pv_xfm_rows) holds 32 rows of
16 samples for the slot's own macroblock. Chroma rows hold Cb in samples 0
to 7 and Cr in samples 8 to 15. Inter luma is read from the pv_fme bank
instead. The store is written and read at these cycles:

.. list-table::
   :header-rows: 1

   * - Rows
     - Written
     - Read
   * - 0 to 15
     - intra luma prediction from pv_intra at 550 to 565, intra macroblock
       only
     - by the pass, at 581, 585, 589 and 593 (forward) and 606, 610, 614
       and 618 (inverse), or at 583 to 590 and 593 to 600 with the 8x8
       transform
   * - 16 to 23
     - compensated chroma from pv_xfm_mc at 20, 21, 32, 33, 44, 45, 56 and
       57, when compensation runs
     - by the inter request at 155 and 159 (forward) and 172 and 176
       (inverse), and by the pass at 626 and 630, where only ``RES_NONE``
       uses them
   * - 24 to 31
     - intra chroma prediction from pv_intra at 210 to 217
     - by the intra request at 236 and 240 (forward) and 253 and 257
       (inverse)

The chroma source rows 16 to 23 land in the source store at cycles 19 to
26, from the fetch at the start of the slot.

The reads of a chroma request never meet a write of their rows. The inter
reads come after the last compensated row at cycle 57, and pv_xfm asserts
that compensation has finished when the inter request comes. The intra reads
come after the last intra chroma row at cycle 217. pv_intra writes rows 0 to
15 for the pass from cycle 550, after the last chroma read at cycle 257, and
the next slot writes rows 16 to 23 from cycle 20 and rows 24 to 31 from cycle
210. Rows 16 to 23 are written by compensation alone.
pv_xfm asserts that compensation and pv_intra never write the store in the
same cycle. Note that the store returns the old row when a row is read in
the cycle in which it is written, so a read must come at least one cycle
after the write of its row.

The requests are fixed at cycles 154 and 235, and a request at another cycle
would have to meet these bounds:

* While the loop runs, its blocks must miss the loop block on every stage
  of the 4x4 engine, as they do with a request at step 17 of a loop
  period. pv_xfm asserts this for the forward transform, the quantizer and
  the inverse path.
* An inter request must come at cycle 58 or later, when compensation has
  finished. An intra request must come at cycle 217 or later, after the last
  intra chroma row. pv_intra stops elaboration unless the intra request
  comes at cycle 219 or later and ends before the loop ends at cycle 542.
* No request may come after cycle 549, because a request holds the chroma
  sequencer for 30 cycles and the sequencer must be idle at the code request
  at cycle 580. pv_xfm asserts that no chroma block is in flight from the
  code request to the summary.

Both requests are made in every macroblock, in IDR pictures as well.
pv_intra makes no compensation request in an IDR picture, without an S2
decision, or when the S2 inter cost is 262,143, which marks a macroblock
without an inter candidate. Rows 16 to 23 then still hold what an earlier
macroblock left there (undefined after reset). The inter request codes them
on its usual cycles, and its results stay in the inter half of the stores.
They are never read, because such a macroblock is always coded intra.
pv_intra forces intra in an IDR picture and without a decision, and
``J_intra`` is always below 262,143.

Stores and replay
^^^^^^^^^^^^^^^^^

pv_xfm_chroma keeps the results of both alternatives:

.. list-table::
   :header-rows: 1

   * - Store
     - Contents
     - Flops
   * - ``u_levels``
     - AC levels, 8 blocks of 16 levels of 13 bits per alternative
     - 3,328
   * - ``dc_r``
     - DC levels, 8 of 13 bits per alternative
     - 208
   * - ``u_recon``
     - reconstructed blocks, 8 of 16 samples per alternative
     - 2,048

Both RAM wrappers stay below the 4,096-bit limit under which pv_ram_1r1w
keeps an array in flops, so the stores add 5,584 flops. The intra chroma rows
use rows 24 to 31 of the prediction store, which were unused.

The pass takes the inter alternative for ``RES_INTER`` and the intra one
for ``RES_INTRA16`` and ``RES_INTRA4``. ``RES_NONE`` gets zero levels and
the compensated rows as its reconstruction. The stored levels reach the
coefficient buffer, the summary and the bin counter in the order of the 4x4
path (AC blocks, then the Cb and Cr DC entries), and the stored
blocks reach the reconstruction rows after the luma rows. The prediction,
QP, dead zone and arithmetic of each alternative are the ones the algorithm
specification gives for the chosen macroblock, so the stored results are
exactly those of coding the chroma after the choice.

The skip repair is settled at cycle 106, before either chroma request, and a
repaired macroblock keeps the S2 skip vector, so its compensated rows stay
valid. Every later decision follows the replay and counts the chroma of the
chosen alternative:

.. list-table::
   :header-rows: 1

   * - Cycles
     - Step
   * - 606 to 615 (587 to 596 with the 8x8 transform)
     - replayed chroma levels written to the coefficient buffer
   * - 626
     - I_PCM fallback and skip promotion settled in the bin counter, from
       every level written up to cycle 621
   * - 632 to 639
     - replayed chroma reconstruction rows
   * - 634, 636
     - ``C(n)``, which is the I_PCM cost for a fallback macroblock, then the
       escape decision. A fallback macroblock is never counted as escaped
   * - 637
     - I_PCM fallback in pv_xfm from the same levels. A fallback macroblock
       overwrites every reconstruction row with its source at 640 to 663
   * - 652 to 683
     - samples of an escaped macroblock, after the last replayed chroma row
   * - 684
     - record, in which I_PCM takes precedence over the skip promotion

Transform engines
-----------------

pv_xfm holds the two transform engines of S3, and pv_intra has none of its
own. The 4x4 engine is the forward transform (pv_xfm_fdct), the quantizer with
the programmable dead zones (pv_xfm_quant) and the scaling, inverse transform
and reconstruction (pv_xfm_inv), with the DC transforms (pv_xfm_dc) beside it.
pv_xfm_engine4 wraps them with the input select, the luma level store and the
chroma stores of pv_xfm_chroma, and merges the replayed chroma into the level
and block outputs of the pass. The 8x8 engine is pv_xfm_blk8, which
pv_xfm_engine8 wraps with the input select and the row assembly of the pass.
The 4x4 engine serves the Intra 4x4 loop, the chroma of the loop and the
coding pass, and the 8x8 engine serves the Intra 8x8 loop and the coding pass.
Each client owns its engine stages in fixed cycles of the slot:

.. list-table::
   :header-rows: 1

   * - Engine
     - Client
     - Blocks enter
     - Results leave
   * - 4x4
     - Intra 4x4 loop
     - cycle ``128 + 27 k`` for block ``k`` (128 to 533)
     - 8 cycles later (136 to 541)
   * - 4x4
     - chroma of the loop
     - 156 to 163, 167, 173 to 180 (inter), 237 to 244, 248, 254 to 261
       (intra), as listed under "Chroma in the loop"
     - by 183 and 264
   * - 4x4
     - coding pass
     - 582 to 622 (forward blocks, luma DC transform, inverse blocks)
     - by 625
   * - 8x8
     - Intra 8x8 loop
     - 197 to 200, 305 to 308, 413 to 416, 521 to 524
     - 21 cycles a beat later (218 to 545)
   * - 8x8
     - coding pass
     - 584 to 591, 594 to 601
     - by 622

The loops end with the reconstruction of the last 8x8 block at cycle 545, and
the coding pass starts with the code request at cycle 580, so the windows
never meet. The loops use these fields of the S3 interface
(``pv_s3_req_t`` and ``pv_s3_rsp_t``):

.. list-table::
   :header-rows: 1

   * - Field
     - Direction
     - Width
     - Meaning
   * - ``loop4_valid``
     - request
     - 1
     - a 4x4 block of the Intra 4x4 loop
   * - ``loop8_valid``, ``loop_beat``
     - request
     - 1, 2
     - a beat of an 8x8 block of the Intra 8x8 loop, beats 0 to 3 on
       consecutive cycles
   * - ``loop_src``, ``loop_pred``
     - request
     - 16 x 8
     - source and prediction, the 4x4 block in raster order or rows
       ``2 b`` and ``2 b + 1`` of the 8x8 block
   * - ``loop4_valid``
     - response
     - 1
     - reconstruction of the 4x4 block, 8 cycles after it entered
   * - ``loop8_valid``, ``loop_beat``
     - response
     - 1, 2
     - a beat of the 8x8 reconstruction, 21 cycles after its input beat
   * - ``recon``
     - response
     - 16 x 8
     - the reconstructed block or beat, shared with the rows of the pass
   * - ``chroma_valid``, ``chroma_intra``
     - request
     - 1, 1
     - code the chroma of one alternative (1 for intra) in the loop
   * - ``pred_valid``, ``pred_row``, ``pred``
     - request
     - 1, 5, 16 x 8
     - also carry the intra chroma rows of the loop, as rows 24 to 31

The request fields come from registers of pv_intra_i4, pv_intra_i8 and the
generator, and the engines take them in the same cycle, so the loops keep
their 27-cycle and 108-cycle periods. pv_xfm selects the engine inputs with
the valid flags. A loop block enters the forward transform with tag 31, is
quantized with DEADZONE.INTRA and the luma QP of the slot, and goes from the
quantizer straight to the inverse path. Its prediction waits in a single
register, because one loop block at most is in flight. The levels of a loop
block reach neither the coefficient buffer, the level store, the summary nor
the DC transforms. The 8x8 engine takes a loop block with bit 2 of its tag
set, and pv_xfm returns the reconstruction beats of such a block on the
response and drops its levels.

The coding pass then codes the luma of an Intra 4x4 or Intra 8x8 macroblock
again, on the same engine with the same QP and dead zone, so its levels and
reconstruction equal the loop's. The second coding costs no cycles: the pass
has the same fixed length for every residual mode, because inter and
Intra16x16 macroblocks need it. Taking the loop's luma results instead would
add a store of 256 levels (3,328 bits) and 256 reconstructed samples (2,048
bits) without moving the record. The chroma of every macroblock comes from
the loop, as described under "Chroma in the loop", and the pass only
copies it out of the stores.

The pass takes 93 cycles, set by the I_PCM fill, which reads 32 rows after
the last chroma row. The record at cycle 684 is set by the escape exchange
instead. The bin counter takes levels up to cycle 621, two cycles after the
last 8x8 level, and needs 13 cycles more for ``C(n)`` at cycle 634. The
escape decision returns at cycle 636, an escaped macroblock writes its
samples at cycles 652 to 683, and the record follows.

With the code request at cycle 580 the pass runs as follows for the 4x4
transform:

.. list-table::
   :header-rows: 1

   * - Cycles
     - Work
   * - 582 to 597
     - luma blocks enter the forward transform
   * - 588 to 603
     - luma levels written to the coefficient buffer
   * - 601
     - luma DC array enters the quantizer, its entry written at 605
   * - 606 to 613
     - stored chroma AC levels written
   * - 614, 615, 616 to 620
     - stored chroma DC entries 17 and 18, then the zero entries 27 to 31
   * - 607 to 622
     - luma blocks enter the inverse path
   * - 615 to 630
     - luma reconstruction rows 0 to 15
   * - 632 to 639
     - stored chroma reconstruction rows 16 to 23
   * - 637
     - I_PCM decision
   * - 640 to 671
     - I_PCM samples written to the coefficient buffer, and to the
       reconstruction rows up to cycle 663, for a macroblock that falls back
       to I_PCM
   * - 673
     - summary and ``o_done``

pv_xfm asserts that no engine has two clients in one cycle: no loop block
enters either engine while the coding pass runs (from the code request to the
summary), no result of a loop block leaves either engine in that time, and the
engines hold no block at the code request. A chroma request finds neither the
pass nor another chroma request running, and an inter one finds the
compensation finished. Every chroma request finds the source fetch of the slot
finished, and while it runs no write reaches the prediction rows of its
alternative (16 to 23 for inter, 24 to 31 for intra). An inter or skip pass
comes only in a slot whose compensation was started. pv_xfm_engine4 asserts
that no chroma block meets a loop block at the forward transform, the
quantizer or the inverse path, and that the stored chroma takes only pass
steps on which the engine writes nothing. pv_xfm also asserts that the loop
requests come between cycles ``I4_START_CYCLE`` and ``INTRA_PRED_CYCLE``, and
that ``loop4_valid`` and ``loop8_valid`` are never both high, on the request
or on the response. pv_intra_i4 asserts that every reconstruction returns at
step 26, and pv_intra_i8 that every beat returns exactly 21 cycles after its
input beat. pv_xfm asserts that ``o_done`` and pv_intra that the record come
before ``STAGE_DONE_CYCLE`` (780 of ``SLOT_CYCLES`` 800).

Coding pass with the 8x8 transform
----------------------------------

pv_intra asks for the 8x8 transform with ``transform_8x8`` of
``pv_s3_req_t``, valid with ``code_valid``. pv_xfm takes it with mode
``RES_INTER`` (DEADZONE.INTER, luma prediction from pv_fme) and
``RES_INTRA4`` (Intra 8x8, DEADZONE.INTRA, luma prediction rows from
pv_intra), and ignores it with the other modes. pv_intra sets it for an
Intra 8x8 macroblock, and for an inter macroblock when
``inter_transform_8x8()`` of ``pv_s3_pkg`` returns 1 for
``cfg.transform_8x8``, the kind and the sub-types. The summary returns
``transform_8x8`` of ``pv_s3_rsp_t`` with ``sum_valid``. It is 1 for Intra
8x8 and for an inter macroblock that took the 8x8 transform with a non-zero
luma coded_block_pattern, and pv_intra copies it into the record of those
macroblocks. A macroblock that ends as P_Skip or I_PCM carries 0.

With the 8x8 transform the luma DC entry, the stored chroma and the zero
entries come first, on the steps of the 4x4 pass moved 19 cycles earlier, and
the luma 8x8 blocks follow through the shared pv_xfm_blk8. The inverse 4x4
path is not used. The steps are:

.. list-table::
   :header-rows: 1

   * - Cycles
     - Work
   * - 586 to 601
     - zero luma DC entry, stored chroma AC and DC levels and the zero
       entries 27 to 31 written to the coefficient buffer
   * - 584 to 591, 594 to 601
     - luma beats into the 8x8 engine, blocks 0 and 1, then blocks 2 and 3.
       The gap keeps block 2 from overwriting assembled rows that are still
       waiting to be written
   * - 602 to 609, 612 to 619
     - luma levels written to entries 0 to 15, as listed under "Double
       buffers"
   * - 611 to 618, 621 to 628
     - luma reconstruction rows 0 to 7, then 8 to 15, one row a cycle in
       ascending order
   * - 632 onwards
     - stored chroma reconstruction rows, the I_PCM decision and the rest
       of the pass as with the 4x4 transform, ``o_done`` at cycle 673

The last level write comes at cycle 619, 39 cycles after the code request and
inside the window in which the bin counter takes levels (up to cycle 621). A
request after cycle 582 would therefore leave levels of block 3 uncounted.
pv_xfm asserts that the 8x8 path never shares a cycle of the coefficient or
reconstruction writes, or of the row reads, with the 4x4 path.

8x8 block engine
----------------

pv_xfm_blk8 codes one 8x8 luma block: forward 8x8 transform, quantization,
scaling, inverse transform, prediction added and clipped, with the
arithmetic of the algorithm specification ("8x8 transform"). A block enters
as four beats on consecutive cycles, and each beat carries two rows of 8
samples (rows ``2 b`` and ``2 b + 1`` in beat ``b``, row ``2 b`` in samples 0
to 7). A new block can start in the cycle after the last beat of the one
before, so the engine takes one block every 4 cycles. pv_xfm holds the
only instance, which the Intra 8x8 loop and the coding pass share as listed
under "Transform engines".

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``i_valid``, ``i_beat``
     - 1, 2
     - a beat of the input block, beats 0 to 3 on consecutive cycles
   * - ``i_tag``
     - ``TAG_W`` (parameter, 4 by default)
     - label of the block, returned with its levels and samples
   * - ``i_src``, ``i_pred``
     - 16 x 8
     - source and prediction samples of the beat
   * - ``i_rem``, ``i_div``
     - 3, 4
     - ``QP mod 6`` and ``QP / 6`` of the luma QP
   * - ``i_deadzone``
     - 10
     - DEADZONE.INTRA or DEADZONE.INTER
   * - ``o_level_valid``, ``o_level_beat``, ``o_level_tag``
     - 1, 2, ``TAG_W``
     - a beat of levels, beats 0 to 3 on consecutive cycles
   * - ``o_level``
     - 16 x 13, signed
     - levels at zig-zag positions ``16 k`` to ``16 k + 15`` in beat ``k``
   * - ``o_recon_valid``, ``o_recon_beat``, ``o_recon_tag``
     - 1, 2, ``TAG_W``
     - a beat of reconstructed samples, beats 0 to 3 on consecutive cycles
   * - ``o_recon``
     - 16 x 8
     - reconstructed rows ``2 b`` and ``2 b + 1`` in beat ``b``

``i_tag``, ``i_rem``, ``i_div`` and ``i_deadzone`` are taken with beat 0 and
ignored in the other beats. Beat ``k`` of the levels leaves 17 cycles after
input beat 0 (that is, ``o_level_valid`` is high in cycles 17 to 20 when
beat 0 entered in cycle 0), and beat ``b`` of the reconstruction leaves 21
cycles after input beat ``b`` (cycles 21 to 24). The last row of a block is
therefore ready 25 cycles after its first beat entered. The engine has no
back-pressure and no reset of its data path. It asserts that the four beats
of a block come in order on consecutive cycles.

The width of the engine is set by its latency, not its throughput. Each
client sends only four blocks per slot, but the Intra 8x8 loop needs the last
row of a block back by step 114 of its period, 24 cycles after the last beat
at step 90, and the coding pass must write its last levels by cycle 621, when
the bin counter stops taking them. At 8 samples per cycle a block takes 8
beats (steps 87 to 94 in the loop), so the last row would have to return
within 20 cycles of the last beat, against the 21 of this pipeline, and the
32 beats of the pass (584 to 615) would leave the levels of block 3 after
cycle 621. 16 samples per cycle is therefore the narrowest width that keeps
both schedules inside the S3 budget.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Width
     - 16 samples per cycle (two rows of 8)
   * - Throughput
     - one 8x8 block every 4 cycles
   * - Latency
     - levels 17 to 20 cycles and reconstruction 21 to 24 cycles after the
       first beat, the last row ready after 25 cycles
   * - Cells, flops
     - 162,781 cells and 18,218 flops for ``pv_xfm_engine8`` with its
       ``pv_xfm_blk8`` (``make synth UNIT=pv_xfm``, split by
       ``make synth-area``)

Shared FIFO
-----------

pv_fifo is the queue of the coder's records in pv_cabac_coder, of the beats,
bursts and NAL units in pv_cabac_ring, of the requests and beats in
pv_dbf_wbuf, of the W order in pv_mem_wr and of the descriptors in pv_ctl. It
takes one push and gives one pop in every cycle at any depth and width.

An array of up to 4,096 bits (``DEPTH * WIDTH``) is kept in flops. A copy of
the head is kept in its own register and reloaded from the array at each pop,
so ``o_data`` leaves a flop and ``i_pop`` only selects what that register
loads. A larger array sits in
the RAM wrapper ``pv_ram_1r1w`` (see the RAMs section of ``syn/README.rst``),
behind three registered skid entries that hide its read cycle. The RAM is read
whenever it holds an entry and the skid entries have room, counting the read in
flight, so the read enable depends on registered state only and ``i_pop`` never
reaches a macro pin. A push goes straight into the skid entries while the RAM
holds nothing and they have room, and into the RAM otherwise. The skid entries
then stay at least two entries ahead of the RAM, so a pop never waits for a
read. ``o_data`` is selected from the three skid registers by a registered
pointer. A read and a write of one RAM address never fall in the same cycle.

.. list-table::
   :header-rows: 1

   * - Signal or event
     - Behaviour
   * - push into an empty FIFO
     - the entry is on ``o_data`` and ``o_empty`` is low in the next cycle
   * - ``o_count``
     - registered, counts every entry from the cycle after its push to the
       cycle of its pop
   * - ``o_empty``
     - exactly ``o_count == 0``, so ``o_data`` holds the head whenever an
       entry is stored
   * - ``o_full``
     - exactly ``o_count == DEPTH``. A pop in a full cycle makes room for a
       push in the same cycle only with ``POP_FREES`` set
   * - push while full, pop while empty
     - ignored by the FIFO and flagged by an assertion, so the users must never
       do either, except a push beside a pop with ``POP_FREES`` set
   * - ``POP_FREES``
     - set only in pv_ctl, whose descriptor queue takes a DESC_PUSH in the
       cycle a starting frame takes the head of a full queue. It needs the flop
       array, and elaboration stops with an error where a RAM would be used
   * - reset
     - synchronous, empties the FIFO without clearing the array. A push in the
       first cycle after reset is taken

The earlier pv_fifo gave one entry every second cycle. No user was sized or
scheduled around that rate, and none was changed for the new one. The record
FIFO of pv_cabac_coder now hands a record to the put stage in every cycle, the
W order of pv_mem_wr lets the first beat of a burst be taken in the cycle after
the last beat of the burst before, and the
beat FIFOs of pv_dbf_wbuf and pv_cabac_ring can send a W beat in every cycle.
The 128 beats and 32 requests of the pv_dbf write buffer, the depth of 4 of the
W order and of the descriptor queue, and the 32 entries of the ring writer
queues are unchanged. The coder rate of 1.000 bins per cycle is unchanged.

The stall count of ``make test-cabac`` takes a held cycle only when the token
at the coder is an element token, and while the testbench holds the bus back
the coder waits hundreds of cycles at each token where the packer stops it.
With the earlier FIFO the put stage took a record every second cycle, which
held the coder at runs of I_PCM samples (``TOK_RAW``) and left it 2,212 tokens
further back when the bus was held back, where it then waited mostly at I_PCM
samples that the count leaves out. The rise from 2,184 to 6,208 is therefore a
change in where the coder waits and not a loss of throughput, and the cycles in
which the record FIFO holds the coder at any waiting token fall from 59,289 to
19,669 (the earlier figures were measured with the earlier pv_fifo in place of
the current one).

.. list-table::
   :header-rows: 1

   * - ``make test-cabac``
     - Earlier FIFO
     - Full-rate FIFO
   * - tokens taken by the coder when the bus is held back
     - 9,314
     - 11,526
   * - cycles held at element work (stall count)
     - 2,184
     - 6,208
   * - of them outside the cycles in which the bus is held back
     - 1,482
     - 1,321
   * - cycles held at any waiting token
     - 59,289
     - 19,669
   * - of them while the bus is held back
     - 13,183
     - 11,221
   * - of these at element work
     - 702
     - 4,887
   * - of these at other tokens
     - 12,481
     - 6,334

``make test-fifo`` runs nine shapes against a reference queue: 5x8 and 1x65
in flops, 4x16 and 9x16 on the RAM wrapper in flops, 32x145, 128x129 and
300x50 on register file macros, and 4x12 and 1x9 in flops with
``POP_FREES``, which also push beside a pop into a full queue. Each sees random pushes and pops at full
rate, full and empty phases, a push and a pop together at every fill level,
resets under traffic and an access in the first cycle after each reset, and
the flags, count and head are compared in every cycle. The ``fifo_order``
proof (see ``dv/formal/README.rst``) covers order and count for all time.

``pv_ram_sp`` is a synchronous single-port RAM built on ``pv_ram_1r1w``,
with one address ``i_addr``. It writes ``i_wr_data`` at an edge with
``i_en`` and ``i_wr`` high, and its ``o_rd_data`` appears after an edge with
``i_en`` high and ``i_wr`` low and holds while ``i_en`` is low. No unit of
pv_top instantiates it, and ``rtl/pv_top.f`` lists it with the other sources.

Reset
-----

Every unit resets its control state synchronously with ``i_rst_n`` low and
depends on no initial value. RAM contents are not reset. No unit accepts a
transfer while in reset.
