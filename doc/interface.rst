Interface
=========

Paisley-VENC reads 8-bit 4:2:0 pictures from memory and writes an H.264
Annex B byte stream into a ring in memory. You configure it through APB
registers, queue one descriptor per picture, and tell it through a toggle line
when the ISP has written another macroblock row of source. Every macroblock
spends exactly one slot of SLOT_CYCLES clocks in each of four pipeline stages,
so the time from a row's arrival to its slice leaving the block does not depend
on the picture.

Ports
-----

Every port is synchronous to ``i_clk`` except ``i_isp_row_toggle``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - clock, 400 MHz
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``i_apb_psel``, ``i_apb_penable``, ``i_apb_pwrite``
     - in
     - 1
     - APB4 control
   * - ``i_apb_paddr``
     - in
     - 12
     - byte address
   * - ``i_apb_pwdata``, ``o_apb_prdata``
     - in, out
     - 32
     - write and read data
   * - ``i_apb_pstrb``
     - in
     - 4
     - write byte enables
   * - ``i_apb_pprot``
     - in
     - 3
     - ignored
   * - ``o_apb_pready``, ``o_apb_pslverr``
     - out
     - 1
     - ready, error
   * - ``o_axi_aw*``, ``o_axi_w*``, ``i_axi_b*``
     - out, in
     - AXI4
     - write channels: 4-bit ID, 32-bit address, 128-bit data
   * - ``o_axi_ar*``, ``i_axi_r*``
     - out, in
     - AXI4
     - read channels: 4-bit ID, 32-bit address, 128-bit data
   * - ``i_isp_row_toggle``
     - in
     - 1
     - toggles once per macroblock row written, asynchronous
   * - ``o_irq``
     - out
     - 1
     - level interrupt, registered

The AXI4 manager drives AxSIZE 4 (16 bytes), AxBURST INCR, AxLOCK 0,
AxCACHE 0011 and AxPROT 000, with bursts of 1 to 16 beats that never cross a
4 KB boundary.

Reset
-----

While ``i_rst_n`` is low the block accepts no transfer: ``o_apb_pready``,
``o_axi_rready`` and ``o_axi_bready`` are low and no valid is raised. Reset
returns every register to its reset value, empties the descriptor queue, sets
the row credit to 0, drops any frame in progress and clears the ring write
pointer.

After reset the AXI manager keeps ARVALID and AWVALID low for a quiet period
of 1,024 cycles. In it RREADY and BREADY are high and every R beat and B
response, left over from before the reset, is accepted and dropped. Responses
to requests issued before a reset must arrive within the quiet period. A write
burst cut by reset leaves the interconnect waiting for W beats, so reset the
block together with its interconnect port.

The row-toggle synchronizer takes the line's level at reset release as its
reference, so a line that is high when reset ends gives no credit. APB
accesses are accepted from the first cycle after reset.

APB
---

Every access completes with zero wait states: ``o_apb_pready`` is high in the
access phase. A read returns the register as it stands in the setup phase, and
a write takes effect at the end of the access phase. ``o_apb_pslverr`` is
raised for an address outside the register map, for an address that is not a
multiple of 4, and for a write to DESC_PUSH when the descriptor queue would
still be full at the end of its access phase. Such a write is dropped. A
descriptor taken by a starting frame in the access phase, or in the cycle
before it, frees an entry for the push. Writes to read-only registers are
ignored without error. The byte enables apply to every writable register
except DESC_PUSH.

Registers
---------

Registers marked shadowed are copied into the working configuration when a
frame starts, so you can write them at any time and the change applies from the
next frame on. Fields marked IDR are carried in the SPS or PPS. A frame whose
shadowed copy differs from the previous frame's in any of them is coded as an
IDR picture with a new SPS and PPS.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields (reset value)
   * - 0x000
     - ID
     - RO
     - 0x50564E43
   * - 0x004
     - CTRL
     - RW
     - [0] ENABLE (0). Setting it makes the next frame IDR, samples RING_BASE
       and RING_SIZE and sets the ring write pointer to 0. A frame that starts
       in the cycle in which ENABLE is set uses the ring sampled then
   * - 0x008
     - STATUS
     - RO
     - [0] BUSY, a frame is in the pipeline; [6:4] DESC_LEVEL
   * - 0x00C
     - IRQ_STATUS
     - W1C
     - one bit per cause (0)
   * - 0x010
     - IRQ_ENABLE
     - RW
     - one bit per cause (0)
   * - 0x014
     - ROW_CREDIT
     - RW
     - [7:0] rows written by the ISP and not yet consumed (0)
   * - 0x018
     - ERROR_INFO
     - RO
     - [12:0] macroblock, [14:13] read client (0 luma window, 1 chroma
       window, 2 source, 3 QP map), [17:16] kind of the last read error
       (1 SLVERR, 2 DECERR, 3 late). Holds the last read error reported,
       which can be a read queued behind the one that ended the slice
   * - 0x01C
     - FRAME_COUNT
     - RO
     - frames whose last macroblock has left the pipeline, and rejected
       frames (0)
   * - 0x020
     - PIC_SIZE
     - RW, shadowed, IDR
     - [6:0] MB_COLS, 4 to 120 (11); [22:16] MB_ROWS, 1 to 68 (9)
   * - 0x024
     - CROP
     - RW, shadowed, IDR
     - [2:0] RIGHT (0), [10:8] BOTTOM (0), in units of two luma samples
   * - 0x028
     - CODING
     - RW, shadowed, IDR
     - [1:0] PROFILE, 0 Baseline with CAVLC, 1 Main with CABAC, 2 High with
       CABAC (0);
       [15:8] LEVEL_IDC (40);
       [16] TRANSFORM_8X8 (0); [28:24] CHROMA_QP_OFFSET, signed, -12 to 12 (0)
   * - 0x02C
     - SEARCH
     - RW, shadowed
     - [0] NUM_REFS_MINUS1 (0); [14:8] SEARCH_X, 4 to 93 (93);
       [21:16] SEARCH_Y, 4 to 45 (45)
   * - 0x030
     - GOP
     - RW, shadowed
     - [15:0] IDR_PERIOD, 0 for none after the first, ignored while
       REFRESH_EN is set (30); [16] REFRESH_EN, IDR (0); [23:20]
       REFRESH_COLS, 1 to 15 when REFRESH_EN is set (0)
   * - 0x034
     - SLICE
     - RW, shadowed
     - [6:0] SLICE_ROWS, 0 for one slice per picture (0)
   * - 0x038
     - QP
     - RW, shadowed
     - [5:0] QP_I, 0 to 51 (28); [13:8] QP_P, 0 to 51 (28); [16] RC_CBR (0)
   * - 0x03C
     - QP_LIMITS
     - RW, shadowed
     - [5:0] QP_MIN, 0 to 51 (0); [13:8] QP_MAX, 0 to 51 (51)
   * - 0x040
     - RC_TARGET
     - RW, shadowed
     - bits per frame (0)
   * - 0x044
     - RC_CPB
     - RW, shadowed
     - coded picture buffer size in bits (0)
   * - 0x048
     - SLOT
     - RW, shadowed
     - [15:0] SLOT_CYCLES, at least 800 (800)
   * - 0x04C
     - ESCAPE
     - RW, shadowed
     - [15:0] WATERMARK, escape watermark in coder cycles, 0 to 5,400
       (5,400). Read with PROFILE 1 and 2 only
   * - 0x050
     - DEBLOCK
     - RW, shadowed
     - [1:0] IDC (0); [11:8] ALPHA_OFFSET_DIV2 and [19:16] BETA_OFFSET_DIV2,
       signed, -6 to 6 (0)
   * - 0x054
     - DEADZONE
     - RW, shadowed
     - [9:0] INTRA (341), [25:16] INTER (171), in 1/1024
   * - 0x058
     - SRC_STRIDE
     - RW, shadowed
     - [15:0] source line stride in bytes, a multiple of 128 (0)
   * - 0x060, 0x064, 0x068
     - REC_BASE0 to REC_BASE2
     - RW, shadowed
     - reconstruction buffer addresses, multiples of 4,096 (0)
   * - 0x070
     - RING_BASE
     - RW
     - ring address, a multiple of 4,096 (0)
   * - 0x074
     - RING_SIZE
     - RW
     - ring size in bytes, a multiple of 4,096 (0)
   * - 0x078
     - RING_RDPTR
     - RW
     - offset of the first byte software has not read (0)
   * - 0x07C
     - RING_WRPTR
     - RO
     - offset after the last committed byte (0)
   * - 0x080
     - RING_NEAR_FULL
     - RW
     - used bytes at which the ring-nearly-full cause is set, 0 disables (0)
   * - 0x08C
     - DESC_MAP
     - RW
     - QP map address of the next descriptor (0)
   * - 0x090
     - DESC_LUMA
     - RW
     - source luma address of the next descriptor (0)
   * - 0x094
     - DESC_CHROMA
     - RW
     - source chroma address of the next descriptor (0)
   * - 0x098
     - DESC_PUSH
     - WO
     - any write queues DESC_LUMA, DESC_CHROMA, DESC_MAP, [0] FORCE_IDR and
       [1] MAP_EN, whatever the byte enables
   * - 0x09C
     - DESC_LEVEL
     - RO
     - [2:0] descriptors queued
   * - 0x0A0
     - LAST_FRAME_BITS
     - RO
     - ``A(k)`` of the algorithm specification for the last picture whose
       NAL units have all been committed (0)
   * - 0x0A4
     - ROW_DONE_COUNT
     - RO
     - slices committed to the ring (0)
   * - 0x0A8
     - RC_INIT
     - RW, shadowed
     - bucket level in bits at the start of a rate-control run, at most
       RC_CPB (0)
   * - 0x0AC
     - RC_MB
     - RW, shadowed
     - [19:0] MB_TARGET, bits per macroblock in sixteenths, at least 1 (0);
       [28:24] GAIN_SHIFT, one QP step per ``2^GAIN_SHIFT`` bits of level (12)

Bits outside the listed fields read 0 and ignore writes. A register without
fields holds all 32 bits.

Interrupts
----------

IRQ_STATUS and IRQ_ENABLE share these bit positions. A cause is set by its
event and cleared by writing 1. ``o_irq`` is the OR of the enabled set causes,
registered. An event in the same cycle as a write of 1 to its bit leaves it
set, whatever the cause. The event of RING_NEAR_FULL is the cycle in which
the ring-nearly-full check first finds the used ring bytes at RING_NEAR_FULL
or above.

.. list-table::
   :header-rows: 1

   * - Bit
     - Cause
     - Set when
   * - 0
     - ROW_DONE
     - a slice's last NAL unit is committed to the ring
   * - 1
     - FRAME_DONE
     - a frame's last NAL unit is committed or dropped, a frame is cut by an
       error, or a frame is rejected
   * - 2
     - RING_NEAR_FULL
     - used ring bytes reach RING_NEAR_FULL
   * - 3
     - BUS_ERROR
     - SLVERR or DECERR on any read or write, or a full reconstruction write
       buffer
   * - 4
     - DEADLINE_MISS
     - a read had not landed by its deadline
   * - 5
     - CONFIG_ERROR
     - a frame's shadowed configuration or descriptor is invalid
   * - 6
     - FRAME_ABANDONED
     - the bitstream path dropped a NAL unit
   * - 7
     - SLOT_OVERRUN
     - a stage did not finish inside its slot, which indicates a hardware fault

Frames
------

You queue a frame by writing DESC_LUMA and DESC_CHROMA, and DESC_MAP for a
picture with a QP map, and then DESC_PUSH.
The queue holds four descriptors. A frame starts when ENABLE is set, a
descriptor is queued, the previous frame's last macroblock has left the
pipeline at least two slots earlier, and the row credit is at least 1. At that
point the shadowed registers are copied. The copy is checked in the next
cycle, and the frame is accepted or rejected in the cycle after that, so the
first slot of an accepted frame starts three cycles after the copy. The
descriptor leaves the queue in the cycle in which the frame is accepted or
rejected, and DESC_LEVEL shows it from the next cycle. A frame whose
configuration is invalid is not coded: its descriptor is removed, its rows are
subtracted from the credit, and CONFIG_ERROR and FRAME_DONE are set. The
configuration is invalid when a field lies outside the range in the register
table, when PROFILE is 3,
when PROFILE is 1 or 2 and ESCAPE.WATERMARK exceeds 5,400,
when REFRESH_EN is set and REFRESH_COLS is 0,
when SRC_STRIDE is below the visible width or not a multiple of 128,
when TRANSFORM_8X8 is set and PROFILE is 0 or 1,
when a source address of the descriptor is not a multiple of 128,
when MAP_EN is set and the map address is not a multiple of 128,
when QP_MIN exceeds QP_MAX,
when a buffer address or the ring size breaks its alignment, or when RC_CBR is
set and RC_TARGET, RC_CPB or MB_TARGET is 0 or RC_INIT exceeds RC_CPB.

With RC_CBR set, the QP of every macroblock follows the bucket of the rate
control in the algorithm specification, within QP_MIN and QP_MAX. Set
MB_TARGET to ``floor(16 * RC_TARGET / (MB_COLS * MB_ROWS))``, because the
block does not divide. GAIN_SHIFT sets how strongly the QP follows the level:
a level ``2^GAIN_SHIFT`` bits away from half of RC_CPB moves the QP by one,
up to 12 steps either way. A picture that leaves the level low is followed by
filler data NAL units of up to 4,096 bytes in NAL units of at most 1,030
bytes. When a picture was coded with RC_CBR set, the next picture does not
start until every picture before it except the last has been committed to the
ring, because the bucket takes their exact sizes.

With REFRESH_EN set, every P picture codes a column of REFRESH_COLS
macroblock columns intra, and the column moves right by that width from one
picture to the next. The first P picture after an IDR picture starts a sweep
at column 0, and the sweep starts again at column 0 after the column has
reached the right edge. IDR_PERIOD is then ignored, so IDR pictures come only
from the other causes: the first frame after ENABLE, FORCE_IDR, a change of a
field marked IDR (REFRESH_EN among them, because it sets
constrained_intra_pred_flag in the PPS) and an error in the previous frame.
Each of them ends the sweep, and the next P picture starts a new one. A change
of REFRESH_COLS alone does not force an IDR picture. The new width applies from
the next picture, whose column starts where the previous one ended. During a
sweep, the macroblocks left of the column predict only from the area refreshed
in the same sweep, so a decoder that starts at the first picture of a sweep
has exact pictures once the column has reached the right edge. The rules are
given under "Rolling intra refresh" in the algorithm specification. The
block writes no recovery point SEI, so you have to signal the sweep to a
decoder yourself if it needs to know.

The row credit counts source rows that the ISP has announced. Every change of
level on ``i_isp_row_toggle`` adds one, including the last, partial row of a
picture whose height is not a multiple of 16. When a frame's last macroblock
leaves the pipeline, MB_ROWS is subtracted, so rows of the next picture that
arrive early are kept. A write to ROW_CREDIT sets it, and a toggle in the same
cycle is added to the written value. The credit saturates at 0 and 255. The
toggle passes through a two-flop synchronizer, so a row counts three to four
cycles after the toggle. Toggle only after the row is in memory.

Slot timing
-----------

A frame's first slot starts in the cycle after the frame is accepted. Five
priming slots fetch what macroblocks 0 and 1 need, then macroblock 0 enters the
integer search. From then on one macroblock enters each stage per slot, except
when the row of the macroblock due to be prefetched is not yet credited. That
slot then carries a bubble through every stage, and the macroblock is tried
again in the next slot. No other event changes the slot sequence. A
macroblock therefore leaves the last stage exactly 3 slots after it entered
the integer search, plus one slot for every bubble that was inserted after it
entered and before the last macroblock ahead of it left.

The last byte of a slice reaches the ring within 6 slots and 4,000 cycles after
its last macroblock entered the integer search (with SLICE_ROWS 1, after every
row's last macroblock), at rates up to 60 Mb/s scaled
to the picture size, provided the ring has room and the bus is within its
stated load.

A slice cut by a read error ends at its last good macroblock, and the block
learns which macroblock that is only when the error response arrives, which
can be any number of row waits later. The limit of such a slice therefore
counts from the later of two cycles: its last good macroblock entering the
integer search, and the error response.

Coder backlog
-------------

With PROFILE 1 or 2 the coder can fall behind the slots, and the I_PCM escape of
the algorithm specification keeps its virtual backlog ``V`` below the
watermark W (ESCAPE.WATERMARK). The largest legal watermark W_MAX is 5,400
cycles, derived from the row latency at SLOT_CYCLES 800 as follows.

Without bubbles, a row's last macroblock leaves S4 at the end of its fourth
slot, 3,200 cycles after it entered the integer search, so 5,600 of the 8,800 cycles remain. Every macroblock either
passes the check, so ``V(n-2) + C(n-1) + C(n) <= W``, or is coded I_PCM at a
cost below one slot. In both cases ``V(n) <= max(0, W - 800)``. While the coder
takes one cycle per bin and ``F(n)`` covers its other cycles, it therefore
finishes the last bins of the slice at most ``W - 800`` cycles after the
macroblock leaves S4. The remaining 1,000 cycles are kept for the tail: the coder cycles
that carry no bin and are not in ``F(n)``, the coder flush, the packer, the
last bursts into the ring at the stated bus load, the write responses and the
commit. ``W - 800 + 1,000 <= 5,600`` gives W_MAX = 5,400.

A watermark above 5,400 makes the configuration invalid when PROFILE is 1
or 2.
With PROFILE 0 the field is ignored and never makes a configuration invalid.
A smaller watermark escapes more macroblocks and shortens the backlog.

QP map
------

A QP map moves the QP of every macroblock of a picture by an offset of its
own, so that you can spend more bits on some regions of the picture and fewer
on others. The map belongs to one picture. You write its address to DESC_MAP
and set MAP_EN in the DESC_PUSH write that queues the picture, and both are
queued with the source addresses. A picture is coded with a map exactly when
its own descriptor has MAP_EN set. Without MAP_EN the map address is neither
checked nor read, and every offset is 0.

Each entry of the map is a signed byte. Entries below -51 are taken as -51
and entries above 51 as 51. The offset is added to the QP that the macroblock
would take without a map, and the sum is clipped to the limits of the mode:

.. list-table::
   :header-rows: 1

   * - Mode
     - QP without a map
     - Limits
   * - constant QP
     - QP_I or QP_P
     - 0 to 51
   * - RC_CBR set
     - QP of the rate control
     - QP_MIN to QP_MAX

The overflow guard of the rate control wins over the map. A macroblock that
the guard forces to P_Skip stays P_Skip, and one that it forces to QP_MAX
takes QP_MAX. While the bucket level is at or above the High mark, a negative
offset counts as 0, so the map can raise the QP there but not lower it.
Without this rule a large negative region over the refresh column, which is
never forced to skip, would be coded near QP 0 and overflow the coded picture
buffer in every picture. The rate control keeps its own QP and its bit
feedback, so at constant bit rate the map moves bits between regions while
the bucket holds the total. The integer search and the refinement of a
macroblock apply its offset too. The exact rules are given under "Rate
control" in the algorithm specification.

The block reads map row ``r`` as one burst of ``ceil(MB_COLS / 16)`` beats
(1 to 8) with ARID 3. Row 0 is requested when the frame's priming starts, and
every later row in the slot in which macroblock ``(r, 0)`` is prefetched, two
slots before it enters the integer search. The deadline of a map row is the
slot in which macroblock ``(r, 0)`` enters the integer search, as for the
first source group of the row, but the map row must land four cycles
earlier. Its last beat must be accepted on R at least four cycles before
that slot starts, or the read is late. The map adds at most 128 bytes per
macroblock row to the bus.

Memory formats
--------------

Source pictures are NV12: a luma plane at DESC_LUMA and an interleaved CbCr
plane at DESC_CHROMA, both with SRC_STRIDE bytes per line. The visible size is
the coded size (16 times MB_COLS by 16 times MB_ROWS) less the cropping. Lines
below the visible picture are never read. Columns are read in 16-byte beats, so
the columns cropped at the right edge are read as well, inside SRC_STRIDE. The
encoder repeats the last visible line and column in place of the cropped ones.

Reconstruction buffers hold macroblock tiles in raster order. For tile ``t =
row * MB_COLS + col`` the luma tile (16 lines of 16 bytes) is at
``REC_BASEk + 256 t`` and the chroma tile (8 lines of 8 interleaved Cb, Cr
pairs) at ``REC_BASEk + 256 N + 128 t``, where ``N = MB_COLS * MB_ROWS``. Frame
``j`` after reset writes buffer ``j mod 3``, counting only frames that start.
Setting ENABLE does not restart the count.
Reference 0 is the previous frame's buffer and reference 1 the one before.

A QP map holds one row of 128 bytes per macroblock row, row ``r`` at the
map address plus ``128 r``. Byte ``c`` of a row is the entry of macroblock
``(r, c)`` in two's complement. The block reads the first ``16 *
ceil(MB_COLS / 16)`` bytes of each row and uses bytes 0 to ``MB_COLS - 1``.

The bitstream ring is byte-packed from RING_BASE over RING_SIZE bytes. The
block writes NAL units in order and moves RING_WRPTR past a NAL unit only once
every byte of it has been written with an OKAY response, so software never sees
a partial or damaged NAL unit. Software reads from RING_RDPTR up to RING_WRPTR
and then writes RING_RDPTR. The block never writes the byte before RING_RDPTR,
so one byte of the ring always stays unused and equal pointers mean an empty
ring. While the ring is full, bitstream writes wait.

Errors
------

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
   * - SLVERR or DECERR on a read
     - Every macroblock from the first one that uses the failed burst is
       discarded. The slice closes after the last good macroblock, the frame
       ends, BUS_ERROR is set with ERROR_INFO, and the next frame is IDR
   * - Read not landed by its deadline
     - As a read error on that burst, with DEADLINE_MISS instead of BUS_ERROR
   * - SLVERR, DECERR or a late read on map row ``r``
     - As a read error on a burst first used by macroblock ``(r, 0)``, with
       read client 3 in ERROR_INFO
   * - MAP_EN set with a map address that is not a multiple of 128
     - As an invalid configuration. The block does not code the picture
       without its map instead
   * - SLVERR or DECERR on a reconstruction write
     - No new macroblock enters the pipeline. Those in it finish and the slice
       closes after them, the frame ends, BUS_ERROR is set and the next frame
       is IDR
   * - Reconstruction writes held back so long that a macroblock finds no room
       in the 128-beat write buffer (about five macroblocks of writes)
     - As a reconstruction write error
   * - SLVERR or DECERR on a bitstream write
     - The unfinished NAL unit is dropped, so RING_WRPTR never covers it. The
       rest of the frame's bitstream is dropped, BUS_ERROR and FRAME_ABANDONED
       are set and the next frame is IDR
   * - Ring full until the token FIFO overflows, or one NAL unit fills the
       whole ring
     - As a bitstream write error, with FRAME_ABANDONED only
   * - Source row not credited
     - A whole-slot wait as described under Slot timing
   * - Descriptor pushed to a full queue
     - The push is dropped with PSLVERR
   * - Invalid configuration at frame start
     - The frame is not coded, CONFIG_ERROR and FRAME_DONE are set

When two read errors are reported in the same cycle, the one with the lower
macroblock index is recorded, because it decides where the slice ends.

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - A register write in the cycle a frame starts
     - The frame takes the value from before the write. A write in one of the
       next two cycles, while the copy is checked, applies from the next frame
       too
   * - DESC_PUSH in the cycle a descriptor is taken by a starting frame
     - Both happen. The take frees an entry for the push, as given under APB
   * - A toggle and a ROW_CREDIT write in one cycle
     - The written value plus one
   * - A toggle and a frame end in one cycle
     - Both apply
   * - An event and a write of 1 to its IRQ_STATUS bit in one cycle
     - The bit stays set
   * - A RING_RDPTR write and a commit in one cycle
     - Both take effect. The ring-nearly-full check uses the new values in the
       next cycle
   * - Reads of a reference buffer and writes of the frame being coded
     - Never the same buffer, because three buffers rotate
   * - DESC_PUSH with MAP_EN while earlier pictures are coded or queued
     - The map applies to the pushed picture alone. The other pictures keep
       their own MAP_EN and map address, and a later write to DESC_MAP
       changes only the next push
   * - Source and map reads and ISP or software writes
     - Software and the ISP must not overwrite a picture or its QP map until
       its frame has ended (FRAME_DONE)
