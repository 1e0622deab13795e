Test plan
=========

Paisley-VENC is checked at two levels. The hardest units have their own
testbench under ``dv/unit``, each with its expected values from a Python model
of the unit or from the reference model. The top-level testbench in ``dv/top``
drives the whole block through APB, an AXI4 memory model and the ISP toggle
line. It codes frames made by the case generator, and each run passes only when
the RTL stream equals the reference model's stream byte for byte, ffmpeg decodes
it, and ffmpeg's output, the model's reconstruction and the reconstruction that
the RTL wrote to memory are equal. The same run checks that every macroblock
spends exactly one slot in each stage and that each slice is committed within
the row latency limit. With PROFILE 1 or 2 the final bins and coder cycles of every
macroblock, as S3 reports them to the escape, must also equal those that the
model's own coder counts. This comparison is skipped in runs with a cut or
dropped picture, so ``cabac_err_src_late``,
``cabac_err_src_slverr_row_wait`` and ``cabac_err_src_slverr_long_wait`` are
not compared. The ``mode_`` cases,
whose registers change, are compared against the sequence model's trace. In every Main and High case
the runner also recomputes the coder cost, virtual backlog and escape decision
of each macroblock from the model trace, and any disagreement fails the case.

Every top-level case runs with 0 to 300 cycles of AXI read latency and 40% of
bus cycles withheld for other masters, from random initial state and with
assertions on.

Running the tests
-----------------

Continuous integration runs ``make ci``. It runs every unit testbench and
every top-level case once, in the coverage builds of ``make coverage``, and
takes their pass or fail from those runs, so it does not run ``make test-NAME``
or ``make test-top`` again. You use those two targets to run the tests alone
and without coverage.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Command
     - What it runs
   * - ``make ci``
     - lint and elab, then three streams side by side: ``make coverage``,
       the formal proofs followed by the model check, and the mutants
   * - ``make test-NAME``
     - the unit testbench ``dv/unit/NAME`` alone, without coverage
   * - ``make test-top``
     - the top-level cases listed below, alone and without coverage
   * - ``make coverage``
     - every unit testbench and top-level case once, built with line, branch
       and cover point collection (see ``dv/coverage/README.rst``)

Top-level cases
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Picture and conditions
   * - ``gradient_qp28``
     - 176x144, 2 frames, QP 28, one reference
   * - ``shapes_2ref_qp24``
     - 176x144, 3 frames, moving shapes, two references, QP 24
   * - ``edges_slices_idc2``
     - 176x144, 3 frames, two-row slices, deblocking idc 2, 3,000 cycles
       between ISP rows
   * - ``testsrc2_force_idr_slices``
     - 176x144, 4 frames of ffmpeg ``testsrc2``, four-row slices, two
       references, frame 2 forced IDR, dead zones 512 and 0, filter offsets
       -6 and 6
   * - ``shapes_cropped_176x136``
     - 176x136 coded as 176x144 with cropping, two references, 4,000 cycles
       between ISP rows
   * - ``strip_1920x32_pan``
     - 1920x32 strip, 2 frames, panning, one-row slices, two references
   * - ``testsrc2_idc1_idr3``
     - 176x144, 4 frames of ``testsrc2``, deblocking off (idc 1), IDR period 3
   * - ``zoom_quarter_qp24``
     - 176x144, 4 frames of fine texture under a slow zoom and a pan of
       (0.75, -0.5) samples per frame, QP 24. The model must use all 16
       quarter-sample positions
   * - ``sprites_2ref_qp20``
     - 176x144, 5 frames, 40 small sprites moving in their own directions,
       every third one shown only in even frames, two references, QP_P 20,
       LEVEL_IDC 21 (no vector limit). The model must choose P_L0_L0_16x8,
       P_L0_L0_8x16, P_8x8, P_Skip, all four sub-types, reference 1 and a
       P_8x8 whose quadrants use both references
   * - ``zoom_out_edges_2ref``
     - 176x144, 4 frames zooming out by 4% per frame, two references. The
       model must use block vectors that reach past every picture edge, and
       reference 1
   * - ``shuffle_level31_mv_limit``
     - 176x144, 3 frames of noise whose 4x4 blocks move by their own vectors,
       flat chroma, LEVEL_IDC 31, QP_P 16. The model must use sub-type 4x4,
       limit a choice by MaxMvsPer2Mb and leave a macroblock with no inter
       candidate
   * - ``sprites_level30_2ref``
     - 176x144, 4 frames, 90 sprites, two references, LEVEL_IDC 30, QP_P 16.
       The model must code two macroblocks in a row with 16 vectors each,
       reference 1, mixed references in P_8x8, and sub-types 8x4 and 4x8
   * - ``cabac_gradient_qp28``, ``cabac_shapes_2ref_slices``,
       ``cabac_edges_slices_idc2``
     - Main profile (PROFILE 1, CABAC) on the sources of the Baseline cases
       of the same names: one reference, two references with four-row
       slices, and two-row slices with deblocking idc 2 and 3,000 cycles
       between ISP rows
   * - ``cabac_noise_qp10_pcm``
     - Main profile on noise at QP 10, so that the I_PCM fallback is coded
       under CABAC, with a 64 KB ring
   * - ``cabac_sprites_2ref_qp20``
     - Main profile with every partition, sub-type and both references under
       CABAC, with a 64 KB ring
   * - ``cabac_strip_1920x32_rows``
     - Main profile on a panning 1920x32 strip with one-row slices and two
       references. Its rows are dense enough that the I_PCM escape, at its
       reset watermark, must hold the row latency within the limit
   * - ``cabac_err_src_late``
     - ``err_src_late`` under the Main profile. The slice closes with
       end_of_slice_flag after the last good macroblock
   * - ``ring_wrap_4k``
     - ``edges_slices_idc2`` with one-row slices and a 4 KB ring that wraps
       while software frees it
   * - ``ring_abandon``
     - noise at QP_I 51 and QP_P 14 with a 4 KB ring. Frame 1's NAL unit is
       larger than the ring, so the frame is abandoned and the next one is IDR
   * - ``mode_change_cqp``
     - CHROMA_QP_OFFSET changed before frame 2 while rows still arrive. Frame
       2 must be an IDR with new parameter sets
   * - ``err_src_slverr``, ``err_window_decerr``, ``err_src_late``
     - SLVERR on a source read, DECERR on a window read and a late source read
       in frame 1. Frame 0 matches the model, the slice closes after the last
       good macroblock, ERROR_INFO names the macroblock, frame 2 is IDR
   * - ``err_rec_write``, ``err_bs_write``
     - SLVERR on a reconstruction write and DECERR on a bitstream write in
       frame 1, with BUS_ERROR set and frame 2 coded IDR
   * - ``mid_reset``
     - ``gradient_qp28`` with a reset in the middle of the first frame and the
       toggle line high at reset release
   * - ``err_src_decerr``
     - DECERR on the second 8-macroblock group of a source line in row 5 of
       frame 1, so the frame is cut at macroblock 63
   * - ``err_luma_window_slverr``
     - SLVERR on the luma window read of reference tile (5, 9) in frame 1
   * - ``err_chroma_window_decerr``
     - ``pan_2ref_qp30`` with DECERR on the chroma window read of reference
       tile (4, 8) in frame 1
   * - ``resize_176x144_to_1920x32``
     - two frames of ``shapes_2ref_qp24``, then two of ``strip_1920x32_pan``.
       PIC_SIZE and every other register are written before frame 2 while the
       rows of frame 1 still arrive, 9,000 cycles apart
   * - ``resize_1920x32_to_160x96``
     - two frames of ``strip_1920x32_testsrc2``, then two of ``pan_160x96``
       (two-row slices), written in the same way
   * - ``irq_causes``
     - ``shapes_2ref_qp24`` with one-row slices, RING_NEAR_FULL at 512 bytes
       and SLVERR on a source read in frame 1. ROW_DONE, FRAME_DONE,
       RING_NEAR_FULL and BUS_ERROR are each checked masked, unmasked and
       cleared, then ROW_DONE is cleared in every other cycle while frames 2
       and 3 are coded
   * - ``irq_meet_frame_ring_config``
     - 96x64, 4 frames of a panning texture, one-row slices, RING_NEAR_FULL
       at 16 bytes and a 64 KB ring, then a fifth descriptor whose luma
       address is not a multiple of 128. A clear window for ROW_DONE (20,000
       cycles) opens once frame 0 has ended, windows for RING_NEAR_FULL (four
       of 5,000 cycles) and FRAME_DONE (30,000 cycles) once frame 1 has ended,
       and one for CONFIG_ERROR (20,000 cycles) once frame 2 has ended. The
       rejected frame must add nothing to the stream
   * - ``irq_meet_bus_error``, ``irq_meet_deadline_miss``,
       ``irq_meet_frame_abandoned``
     - 96x64, 3 frames, with SLVERR on a source read in row 2, a source read
       in row 2 held for 3,200 cycles, or DECERR on a bitstream write, all in
       frame 1. One clear window for BUS_ERROR, DEADLINE_MISS or
       FRAME_ABANDONED covers frame 1. The streams are checked as in the
       ``err_`` cases
   * - ``cabac_escape_mid_slice``
     - ``shapes_2ref_qp24`` under the Main profile with ESCAPE 900 and a
       64 KB ring. The model must escape a macroblock inside a slice and one
       in a P picture
   * - ``cabac_escape_default_ramp``
     - 176x144, 3 frames of luma noise that brightens by 12 per picture and
       by 6 more for each column within a 4x4 block, so P macroblocks code DC
       and AC levels. Main profile, QP_I 10, QP_P 4, ESCAPE at its reset value
       (5,400) and a 64 KB ring. The model must escape inside a slice and in
       a P picture
   * - ``cabac_zero_words_noise``
     - 176x144, 3 frames of luma noise that brightens by 12 per picture, so
       the IDR picture is coded I_PCM and P macroblocks code only DC levels.
       Main profile, QP_I 10, QP_P 12 and a 64 KB ring. The model stream must
       end a P slice with cabac_zero_words
   * - ``cabac_rate60_strip_1920x32``
     - ``strip_1920x32_pan`` under the Main profile, 3 frames at QP 38. The
       model stream must code 98 to 122.5 bits per macroblock, which is 80%
       to 100% of 60 Mb/s at 1080p60. Known failure, because the model run
       codes 123.8 bits per macroblock since Intra 4x4 changed the mode
       choice. The RTL stream is still bit-exact
   * - ``cabac_rate60_strip_1920x32_qp39``
     - the same strip and target at QP 39, which keeps a Main-profile case at
       the scaled 60 Mb/s rate with Intra 4x4 in the mode choice
   * - ``cabac_err_src_slverr_row_wait``
     - ``shapes_2ref_qp24`` under the Main profile, 3 frames, 10,000 cycles
       between ISP rows and SLVERR on a source read in row 7 of frame 1. The
       run must take a whole-slot row wait after macroblock 0 of frame 1 and
       before its last good macroblock (76) enters S1. Whether macroblock 76
       has left S4 before a wait and before the read error is not checked
       here, because the specification leaves that order to the row timing.
       In the last ``make test-top`` run the wait came before macroblock 66,
       and the read error came while macroblock 76 was in S1
   * - ``cabac_err_src_slverr_long_wait``, ``err_src_slverr_long_wait``
     - ``cabac_err_src_slverr_row_wait`` under the Main and the Baseline
       profile, except that row 7 of frame 1 is toggled 16,000 cycles after
       row 6. Macroblock 76 must leave S4 no later than the cycle in which the
       memory model accepts the failed read, so the pipeline is empty and
       only the end of the slice remains to be coded when the error comes.
       The runner prints the S4 slot of macroblock 76, the cycle of the failed
       read and the commit of the cut slice. In the last ``make test-top`` run
       macroblock 76 left S4 at cycle 173,290, the read failed at 176,523 and
       the slice was committed at 177,366 (177,376 under CAVLC). The wait
       also lengthens the row latency of the cut slice (7,276 cycles against
       the limit of 8,800), so a gap above about 17,500 cycles would fail the
       latency check
   * - ``cbr_still_176``, ``cabac_cbr_still_176``
     - 176x144, 32 frames of one detailed still picture. The model must write
       filler and reach QP_MIN
   * - ``cbr_moving_176``, ``cabac_cbr_moving_176``
     - 176x144, 32 frames of a detailed picture panning by (2, 1) samples per
       frame with six bright boxes moving across it, QP_MIN 10
   * - ``cbr_cut_176``, ``cabac_cbr_cut_176``
     - 176x144, 32 frames, the still picture up to frame 12, then a moving
       scene without a forced IDR. The model must reach QP_MIN.
       ``cbr_cut_176`` is a known failure, because its model run never goes
       below QP 25 with QP_MIN 24. Its stream matches the model and its
       windows are inside 5%
   * - ``cbr_moving_strip``, ``cabac_cbr_moving_strip``
     - 1920x32 strip, 8 frames panning by 5 samples per frame with moving
       boxes, one-row slices, RC_TARGET 25,000 (750 kb/s), GAIN_SHIFT 12,
       QP_MIN 10
   * - ``cbr_swing_cut_176``, ``cabac_cbr_swing_cut_176``
     - 176x144, 10 frames with a cut at frame 5, GAIN_SHIFT 0, QP_MIN 0,
       QP_MAX 51 and QP 30. The model must change the QP by 24 between
       neighbouring macroblocks of a P picture
   * - ``cbr_guard_cut_176``, ``cabac_cbr_guard_cut_176``
     - 176x144, 10 frames of a plain gradient up to frame 3, then a moving
       scene, RC_TARGET 6,000, QP_MIN 20, QP_MAX 30, QP_I 32. QP_MAX is too
       low for the scene after the cut, so the model must force P_Skip and
       reach QP_MAX. In ``make test-top`` the decoder buffer of
       ``cabac_cbr_guard_cut_176`` falls to 2,824 bits, the lowest level of
       the rate cases
   * - ``high_cbr_moving_176``
     - the moving scene of ``cbr_moving_176`` from its own seed, under the
       High profile with TRANSFORM_8X8, 32 frames, QP_MIN 10. The model must
       code Intra 8x8 in the IDR picture and the 8x8 transform on an inter
       macroblock. Its worst 30-picture window in ``make test-top`` is -3.36%
   * - ``cbr_refresh_moving_176``
     - the same scene from another seed, Baseline profile with REFRESH_EN and
       REFRESH_COLS 4, 32 frames, QP_MIN 10. The model trace must show the
       column moving and a completed sweep. The guard at Top caps the IDR
       picture at 2.22 times RC_TARGET, and the floor from its mean QP starts
       the first P picture at QP 40, which takes 1.39 times RC_TARGET. In
       ``make test-top`` the worst 30-picture window is +3.30%, the one from
       picture 0, and the decoder buffer keeps at least 53,680 bits
   * - ``cabac_cbr_refresh_moving_176``, ``high_cbr_refresh_moving_176``
     - the registers of ``cbr_refresh_moving_176`` under PROFILE 1, and under
       PROFILE 2 with TRANSFORM_8X8 on a scene from its own seed. In
       ``make test-top`` the worst window of ``cabac_cbr_refresh_moving_176``
       is +3.22%, the one from picture 0, and its decoder buffer keeps at
       least 55,160 bits. The worst window of ``high_cbr_refresh_moving_176``
       is +3.15%, the one from picture 0, and its decoder buffer keeps at
       least 55,304 bits. Its P pictures code Intra 8x8 macroblocks beside
       inter left neighbours under constrained_intra_pred_flag (picture 2,
       macroblock 80, beside P_L0_16x16 with coded_block_pattern 0), so the
       stream checks the predicted Intra 8x8 mode of such macroblocks
   * - ``cbr_refresh_detailed_176``
     - the refresh registers with RC_CPB 100,000, RC_INIT 50,000 and QP_I 22,
       so the first IDR picture of the moving scene would take about five
       times RC_TARGET and must be capped by the guard at Top (QP_MAX must be
       reached). QP_I is below QP_P here, so the floor of the first P picture
       lies above QP_MAX and that picture is coded at QP_MAX. In ``make
       test-top`` the worst window is +3.78%, the one from picture 0, and the
       decoder buffer keeps at least 24,560 of its 100,000 bits
   * - ``cbr_refresh_grain_176``
     - 10 frames of the soft gradients of the plain scene, with fresh grain of
       up to 12 levels in every frame after the first, RC_TARGET 150,000,
       RC_CPB 300,000 (two pictures), RC_INIT 150,000, GAIN_SHIFT 13, QP_I 36
       and QP_P 30. The flat IDR picture takes 0.24 times RC_TARGET, and the
       grain fills the target only at a low QP. A working level below Mid
       would hold the QP high, and the 4,096 filler bytes of a picture cannot
       make up the rest, so the decoder buffer would overflow. The IDR picture
       has a mean QP of 28 in the model trace, so the floor of the first P
       picture (22) lies below any QP that picture can step to from QP_P. The
       model must write filler, and the buffer must stay within its bounds
   * - ``cbr_refresh_cut_176``
     - the still scene of ``cbr_cut_176`` up to frame 12, then a moving scene
       without an IDR picture, with the refresh registers. In ``make
       test-top`` the worst window is +3.30%, the one from picture 0, and the
       decoder buffer keeps at least 52,360 bits
   * - ``cbr_refresh_strip``
     - the 1920x32 strip of ``cbr_moving_strip`` from another seed, 10
       frames with REFRESH_EN and REFRESH_COLS 15, so the column crosses the
       120 columns in eight pictures
   * - ``cbr_refresh_mode_off_on``
     - ``cbr_refresh_moving_176``, 12 frames, with REFRESH_EN cleared for
       frame 4 and set again for frame 8 while the rows of the frame before
       still arrive (9,000 cycles apart). Each change makes an IDR picture,
       so the run aims at Mid from frame 4 and takes a new working level
       after frame 8. The expected stream comes from the sequence model
   * - ``i4_tiles_qp30``
     - 176x144, 3 frames of 16-sample tiles of oriented stripes, edges and
       flat grey, about half of them redrawn in every picture, QP 30. The model
       must code Intra 4x4 in I and P pictures with all nine modes
   * - ``i4_tiles_slices``
     - 176x144, 3 frames of 8-sample tiles, about 40% redrawn in every picture,
       three-row slices, two references, QP_I 34 and QP_P 32. The model must
       code Intra 4x4 in I and P pictures and in the top row of a slice below
       the first
   * - ``cabac_i4_tiles_slices``
     - Main profile, 3 frames of 16-sample tiles, about half redrawn in every
       picture, four-row slices, QP_I 28 and QP_P 30, with the targets of
       ``i4_tiles_slices``
   * - ``high_i8_stripes_qp40``
     - High profile with TRANSFORM_8X8, 176x144, 3 frames of 16-sample tiles
       of long stripes, 40% redrawn in every picture, QP 40. The model must
       code Intra 8x8 in I and P pictures with all nine 8x8 modes, and an
       inter macroblock with transform_size_8x8_flag 1
   * - ``high_inter8_pan_2ref``
     - High profile with TRANSFORM_8X8, 176x144, 4 frames of a panning
       texture, two references, QP_I 30 and QP_P 28. The model must code
       transform_size_8x8_flag 1 on inter macroblocks, also on reference 1,
       and a P_8x8 with sub-partitions below 8x8, which keeps the 4x4
       transform
   * - ``high_slices_mid_stripes``
     - High profile with TRANSFORM_8X8, 3 frames of stripes, four-row slices
       (a slice starts at row 4 and one at row 8), deblocking idc 2, two
       references, QP_I 38 and QP_P 36, 3,000 cycles between ISP rows. The
       model must code Intra 8x8 in I and P pictures and, with the 8x8
       transform, intra and inter macroblocks in the top row of a slice
       below the first
   * - ``high_rate60_strip_1920x32``
     - ``strip_1920x32_pan`` under the High profile with TRANSFORM_8X8, 3
       frames at QP 39. The model stream must code 98 to 122.5 bits per
       macroblock and an inter macroblock with the 8x8 transform. At QP 38
       the model codes 125.3 bits per macroblock, above the target
   * - ``high_escape_w900``
     - ``shapes_2ref_qp24`` under the High profile with TRANSFORM_8X8, ESCAPE
       900 and a 64 KB ring. The model must escape a macroblock inside a slice
       and one in a P picture, and code the inter 8x8 transform
   * - ``refresh_pan_176``, ``cabac_refresh_pan_176``,
       ``high_refresh_pan_176``
     - 176x144, 8 frames panning right by 12 samples a frame, two
       references, REFRESH_EN with REFRESH_COLS 4, three-row slices, under
       the Baseline, Main and High profiles. The model trace must show the
       column moving, a completed sweep, the integer search pressed against
       its refresh limit and a coded vector within one sample of it. One
       slice of an early P picture is removed from the stream, and ffmpeg's
       decode of the rest must equal the decode of the complete stream in
       every picture after the next whole sweep
   * - ``refresh_strip_1920x32``
     - 1920x32 strip, 10 frames, REFRESH_COLS 15, one-row slices, with the
       same targets except the slice removal
   * - ``refresh_mode_change_on``, ``refresh_mode_change_off``
     - 176x144, 7 frames with 9,000 cycles between ISP rows: the IDR period
       changes to intra refresh at frame 3, and intra refresh to an IDR
       period of 2 at frame 4, while rows are still arriving
   * - ``repair_stripes_176``
     - 176x144, 3 frames, QP_I 12 and QP_P 28, built for the skip repair. Each
       of six flat macroblocks has textured upper and upper-right neighbours
       that move by 1 and 4 samples, and a left neighbour of vertical stripes
       whose halves are found 3 samples left and 2 samples right in the noisy
       reference. S2 codes the striped macroblock with two vectors and takes
       the flat one as P_Skip, S3 codes the striped one Intra16x16, so the
       exact skip vector differs. The model trace must show a skip repair
       whose left neighbour holds several partitions in S2
   * - ``mode_slot_1000_search``
     - 176x144, 5 frames panning by (30, 15) samples a frame, two
       references, SLOT_CYCLES 1,000 for the whole run. SEARCH_X and
       SEARCH_Y are 4 and 4 up to frame 1, then 93 and 45 from frame 2, 4
       and 45 from frame 3, and 93 and 4 from frame 4. The model must press
       a vector against every smallest range and go beyond 46 and 22 samples
       in every largest one
   * - ``mode_slot_refs_slices_deblock``
     - 176x144, 7 frames of 40 sprites, every third one shown only in even
       frames, with a 64 KB ring. From frame 2: SLOT_CYCLES 1,000, one
       reference, two-row slices, deblocking idc 1. From frame 4:
       SLOT_CYCLES 800, two references, one-row slices, idc 0 with offsets 6
       and -6. From frame 6: four-row slices, idc 2 with offsets -6 and 6.
       The model must search one reference in frame 2 and use reference 1
       in frame 4
   * - ``mode_cqp_cbr_cqp``
     - 176x144, 6 frames of a moving scene at constant QP, then constant bit
       rate at 10,000 bits a frame from frame 2 (frame 3 forced IDR), then
       constant QP_P 34 from frame 5, with a 64 KB ring. The model must vary
       the QP inside the rate-controlled pictures, code an IDR picture in
       the run and return to one QP per picture
   * - ``mode_strip_slot_search_slices``
     - 1920x32 strip, 4 frames, two references, 100,000 cycles between ISP
       rows. From frame 2: SLOT_CYCLES 1,000, SEARCH_X and SEARCH_Y 4, one
       slice. From frame 3: SLOT_CYCLES 800, search 93 and 45, one-row
       slices
   * - ``cabac_mode_slot_escape``
     - Main profile, 176x144, 5 frames of moving shapes, two references,
       ESCAPE 900, 64 KB ring. From frame 2: SLOT_CYCLES 1,000 and search 4
       and 4. From frame 4: SLOT_CYCLES 800 and search 93 and 45. The model
       must escape to I_PCM at both slot lengths
   * - ``mode_limits_deadzone_escape``
     - 128x64, 6 frames of a moving scene at constant bit rate (8,000 bits a
       frame, GAIN_SHIFT 8), QP_MIN 20 and QP_MAX 44, 64 KB ring. From frame
       2: QP_MIN 40, QP_MAX 42, dead zones 600 and 20, ESCAPE 6,000. From
       frame 4: QP_MIN 20, QP_MAX 26, dead zones 100 and 400, ESCAPE 0. The
       model must reach both limits after each change. ESCAPE is ignored
       under PROFILE 0, so no frame may be rejected
   * - ``high_mode_limits_deadzone_escape``
     - the same scene and rate under PROFILE 2 with TRANSFORM_8X8, 5 frames,
       with the same limits and dead zones, ESCAPE 2,000 from frame 2 and 900
       from frame 4. The model must reach QP_MIN 40 and QP_MAX 42, then
       QP_MAX 26, and escape to I_PCM at ESCAPE 900
   * - ``high_mode_slot_search_transform``
     - 128x64, 5 frames of moving shapes under PROFILE 2 with TRANSFORM_8X8,
       two references, QP 24, ESCAPE 900. From frame 2: SLOT_CYCLES 1,000,
       search 4 and 4, one reference, one-row slices, deblocking idc 1. From
       frame 3: TRANSFORM_8X8 off (an IDR picture) and ESCAPE 2,000. From
       frame 4: TRANSFORM_8X8 on again, SLOT_CYCLES 800, search 93 and 45,
       two references, one slice, idc 2 with offsets 3 and -3. The model must
       press a vector against both smallest ranges and use the 8x8 transform
       after it is switched on again
   * - ``mode_write_at_frame_start``
     - 96x64, 6 frames, QP 30 and 28. Every frame from frame 1 on is started
       by the toggle of its first row. QP_P 36 is written in the cycle
       frame 2 starts, so it applies from frame 3, and QP_P 22 one cycle
       before frame 4 starts, so it applies from frame 4
   * - ``enable_after_queue``
     - 64x32, 4 frames, QP 28. At start-up frame 0 is queued and its rows
       credited before ENABLE is set, with the ring at 0xE00000. The frame
       must be accepted and coded into that ring from offset 0. After frame
       1, ENABLE is cleared, frame 2 is queued and credited, the ring is
       moved to 0xE40000 and ENABLE is set, so frames 2 and 3 must be coded
       into the new ring from offset 0, and frame 2 must write reconstruction
       buffer 2, because the count of started frames goes on across ENABLE
   * - ``cbr_enable_new_ring``
     - 64x32, 6 frames of a moving scene at constant bit rate (8,000 bits a
       frame). Frames 0 to 2 wrap a 4 KB ring. ENABLE is then cleared, frame
       3 is queued and credited, the ring is moved to an 8 KB one at
       0xE00000 and ENABLE is set. Frames 3 to 5 must equal a new
       rate-control run of the model that goes on with idr_pic_id, and
       LAST_FRAME_BITS and RING_WRPTR after every frame must match the bytes
       read from the ring

Read errors and mode changes
----------------------------

A read error cuts its frame before the first macroblock that uses the failed
burst. The runner computes that macroblock from the window and source
schedules and expects it in ERROR_INFO:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Failed burst
     - First macroblock that uses it
   * - source line of row ``r``, 8-macroblock group ``g``
     - ``r * MB_COLS + 8 g``
   * - luma or chroma tile ``(r, c)`` of a reference
     - ``max(0, r - 3) * MB_COLS + max(0, c - 6)``. The first row whose
       window holds the tile is ``r - 3``, and in it the macroblock six
       columns to the left is the first whose window reaches column ``c``
   * - QP map row ``r``
     - ``r * MB_COLS``

The expected stream of a read-error case comes from ``pv_sequence.py`` in the
reference model, which closes the open slice of the failed frame after the
last good macroblock and codes the next frame as IDR. The RTL stream must equal
it byte for byte, ffmpeg must conceal exactly the macroblocks from ERROR_INFO
on, and every frame that was not cut is compared with the model's
reconstruction. Every macroblock of the other frames, and every one before the
cut in the failed frame, must pass the four stages exactly one slot apart.
Every committed slice, the cut one included, must meet the row latency limit,
counted from the last macroblock it holds. For the cut slice this is stricter
than the interface specification, which counts from the error response when
that comes later. The long-wait cases hold their row for 16,000 cycles, so the
cut slice still meets the stricter limit (7,276 cycles against 8,800).

The ``mode_`` cases change shadowed registers between pictures. Before each
change the testbench holds the next descriptor until the frame before it has
started, and then writes only the registers whose values change, while that
frame's rows are still arriving. One run can hold several changes. The
expected stream and reconstructions come from ``pv_sequence.py`` with each
frame's own registers, and the model's targets are checked per frame with the
registers in force. The timing check takes the SLOT_CYCLES of each frame for
the stage transitions, the five priming slots, the slot length and the row
latency limit of 6 slots plus 4,000 cycles. Slots before the first frame starts
belong to no frame, so their length is not checked. These cases also check
the row credit as described below, and the Main-profile one compares the
bins and recomputes the backlog of each frame with its own SLOT_CYCLES.

The limit, dead zone and escape cases change these registers in the same way,
under PROFILE 0 and 2, and ``high_mode_slot_search_transform`` also switches
the 8x8 transform off and on, which makes an IDR picture each time. The runner
checks in the model trace that every QP of a constant-bit-rate picture lies
within the QP_MIN and QP_MAX of that picture.

The write at a frame start needs the exact start cycle. The testbench holds
the first row of every frame from frame 1 on until the frame before has ended
and 4,000 more cycles have passed, so the toggle of that row is the only
condition left. It measures the cycles from the toggle to the start pulse on
frame 1 (7 cycles in the last run) and expects the same delay for every later
frame. For a timed frame it drives the write so that it is taken in the cycle
in which the frame starts and its shadowed registers are copied, three cycles
before the start pulse, or one cycle earlier. The testbench and the runner both
check that the write was taken at that offset from the logged start, and the
expected stream comes from the sequence model with the change applied from
the next frame or from the timed one.

The size-change cases are coded by the same module with each frame's own
registers. ffmpeg decodes the whole stream at each picture's own size
(``-noautoscale``). Both cases also check the row credit. A frame must start
at least 3 cycles (the synchronizer delay) after the toggle of its first row,
and a macroblock's prefetch slot, which starts two slots before the macroblock
enters S1, must start at least 3 cycles after the toggle of its row.

The interrupt case checks ``o_irq`` at the port. While IRQ_ENABLE is 0,
``o_irq`` must stay low. When a set cause is unmasked, ``o_irq`` must still be
low in the cycle after the write and high in the next one, and a clear of the
cause must lower it one cycle later in the same way. IRQ_STATUS is read back
after each clear, and the other set causes must still read set. In the clear
phase, every ROW_DONE_COUNT step must give exactly one ``o_irq`` pulse, and at
least one slice must be committed in the cycle of a clear, which shows that
the bit stayed set. In the last ``make test-top`` run, 19 slices were
committed in that phase, 9 of them in the cycle of a clear.

The ``irq_meet_`` cases check the same rule at the top level for every cause
that the block raises without a hardware fault. Each case lists clear windows,
each opening once a given number of frames has ended. In a window the
testbench empties the ring, clears the cause, unmasks it alone and writes 1 to
its bit in every other cycle for a set number of cycles. When ``o_irq`` is
high two cycles after a clear, an event met that clear and the bit stayed
set. The number of ``o_irq`` pulses in the window must equal the number of
events, which the testbench counts without IRQ_STATUS:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cause
     - Events counted from
   * - ROW_DONE
     - ROW_DONE_COUNT
   * - FRAME_DONE
     - FRAME_COUNT
   * - RING_NEAR_FULL
     - one event when the ring, emptied as the window opens, holds
       RING_NEAR_FULL bytes or more as it closes
   * - BUS_ERROR, FRAME_ABANDONED
     - the faults injected by the memory model
   * - CONFIG_ERROR
     - one event when the rejected frame ends inside the window
   * - DEADLINE_MISS
     - not counted, because the reads queued behind a late read can miss
       their deadlines too. Every pulse is accepted

Every ``irq_meet_`` case runs twice, with the clears of every window on even
cycles of the run and then on odd cycles. The runs keep their files in the
folders ``even`` and ``odd`` of the case folder. Each run must pass every check
of the case, and every cause must have events (pulses for DEADLINE_MISS) in
both. A write to IRQ_STATUS changes nothing but the status and ``o_irq``, so an
event falls in the same cycle in both runs, and a cause with a single event
meets a clear in one of them whatever its cycle. The runner therefore requires
the first ``o_irq`` rise of every window in the same cycle in both runs, and at
least one event of every cause in the cycle of a clear in either run. Error
causes seen in a window are logged for the interrupt check as in the other
cases.
SLOT_OVERRUN indicates a hardware fault and has no top-level stimulus, so it
is checked in ``make test-ctl`` alone.

``make test-ctl`` checks the same rule for all eight causes at the ports of
pv_ctl. For each cause it first counts the cycles from the event to ``o_irq``
without a clear, then sets the bit and writes 1 to it with the next event one
cycle before, in and one cycle after the cycle of the write. The bit must be
clear after the first and set after the other two, and ``o_irq`` must not fall
when the event meets the write. The event of RING_NEAR_FULL is a write pointer
that moves from below the threshold to it. In the last ``make test-ctl`` run
``o_irq`` rose two cycles after the event for the seven causes that pv_ctl
receives as events, and four cycles after the pointer moved for
RING_NEAR_FULL.

``make test-ctl`` also sets ENABLE while a credited frame waits in the queue,
once after reset and once after RING_BASE and RING_SIZE were changed with
ENABLE clear, and the frame must be accepted with the ring that this write
sampled. Throughout the run ``o_ring_restart`` must be high in the first
cycle in which ENABLE reads 1 after reading 0, and in no other cycle. For the
queue, the testbench fills it, starts a frame with one toggle and places a
DESC_PUSH at each cycle from four before to four after the take, the cycle of
``o_frame_go`` in which the descriptor leaves the queue. A push before the take must get
PSLVERR, and a push in the take cycle or later must be accepted and its
descriptor coded after the other three.

Constant bit rate and the escape
--------------------------------

The six ``cbr_`` cases without refresh also run under the Main profile as their
``cabac_`` versions. Every rate case has a 64 KB ring. Unless
its row says otherwise, a rate case codes 176x144 at RC_TARGET 10,000 (300
kb/s at 30 frames a second) with GAIN_SHIFT 11, QP_I 30, QP_P 28, QP_MIN 24
and QP_MAX 46. RC_CPB holds 16 times RC_TARGET, RC_INIT is half of RC_CPB, and
MB_TARGET is 16 times RC_TARGET divided by the number of macroblocks in a
picture.

The runner splits the RTL stream into pictures and replays a decoder buffer
that starts at RC_CPB minus RC_INIT, gains RC_TARGET per picture and loses
each picture's bits at its removal time. A case fails on an underflow or when
the buffer holds more than RC_CPB. In the 32-frame cases the bits of every 30
consecutive pictures must also be within 5% of 30 times RC_TARGET. Every
window is checked, the one from picture 0 included, so the first IDR picture
of a run always lies in one. A case with register changes takes its trace
from the sequence model and checks the rate with the registers of its first
frame. The targets of each case (filler, QP_MIN, QP_MAX, forced skips, the largest QP
step) must appear in the model trace or the stream, and the stream must still
equal the model's byte for byte.

The escape cases are checked the same way as every other Main-profile case,
by the stream, the bin comparison and the backlog recomputation, and their
targets must appear in the model trace. ``cabac_escape_default_ramp`` and
``cabac_strip_1920x32_rows`` leave ESCAPE at its reset value, so their row
latency check measures the latency that the escape allows at the largest
legal watermark.

``make test-slot_rc`` drives pv_slot_rc alone and checks the QP of every
macroblock as it enters S3 and S1, every forced skip, the filler byte count of
every picture and LAST_FRAME_BITS after every commit against the rate control
of the model (``pv_rate.py``). Both count ports are driven in every profile, the
bit count at cycle 777 of the S4 slot and the bins with the I_PCM flag at cycle
686 of the S3 slot, so every run also checks that the port of the other profile
is ignored. Under PROFILE 1 and 2 the model count of a macroblock comes from
``macroblock_count`` in ``pv_cabac_syntax.py``. A P_Skip macroblock reports 2
bins, and an I_PCM macroblock reports 3 bins in an IDR picture and 5 in a P
picture. The size of a CABAC picture in the ring is drawn between 0.65 and 0.88
bits per bin plus its headers and PCM samples, so the exact size that replaces
the estimate two pictures later differs from it. Every run starts with
``rc_restart`` once all pictures of the run before it are committed, and all
counts come from fixed seeds. Each picture line of the vectors carries
REFRESH_EN and the rate-control registers of the picture, which the testbench
sets in the cycle that raises the frame start, as the shadow copy does. A
change of them inside a run keeps the run. The vector script fails when a run
no longer reaches the conditions listed for it. For the first P picture of
every refresh run it also takes the rounded mean of the QPs of the IDR picture
and fails unless the model starts that picture at the larger of the floor and
the stepped QP.

.. list-table::
   :header-rows: 1
   :widths: 20 10 20 50

   * - Run
     - PROFILE
     - Pictures
     - Counts and conditions
   * - ``cavlc``
     - 0
     - 26 of 11x9
     - random bit counts, bins port idle. Forced skips, QP_MAX in IDR
       pictures, filler and the floor of a later IDR picture are reached
   * - ``cavlc_bins``
     - 0
     - 7 of 11x9
     - random bit counts, with random bins and I_PCM flags on the bins port
   * - ``main``, ``high``
     - 1, 2
     - 26 of 11x9 and of 12x10
     - random bins over the plan of ``cavlc`` with 3% I_PCM, and random bit
       counts on the other port. Every condition of ``cavlc`` is reached
   * - ``main_fine``, ``high_fine``
     - 1, 2
     - 11 of 6x4
     - directed, GAIN_SHIFT 0. Each count brings the level two macroblocks
       later to within 14 bits of Mid, the last two bring the start level of
       the next picture to within 11 bits, and the bins are drawn among those
       with the same seven eighths. Four I_PCM macroblocks are each followed
       by one-bin macroblocks that count 0. At least 8 start levels of each
       run must lie within 11 bits of Mid
   * - ``high_wide``
     - 2
     - 6 of 11x9
     - bins up to 65,535, RC_TARGET 4,000,000, RC_CPB 16 times RC_TARGET,
       a 1 MB ring for pictures of up to 500 KB
   * - ``main_top``
     - 1
     - 5 of 11x9
     - as ``high_wide`` with RC_CPB and RC_INIT at 2^32 - 1, so the level
       within a picture exceeds 32 bits. Every P macroblock is forced to skip
       and every IDR macroblock takes QP_MAX
   * - ``cavlc_refresh``, ``main_refresh``, ``high_refresh``
     - 0, 1, 2
     - 28 of 11x9, 11x9 and 12x10
     - refresh runs. The first IDR picture is three times RC_TARGET, so the
       guard at Top caps it and the run aims at Top. RC_CPB then drops to
       five pictures and returns to six, which moves Mid and Top under the
       same working level, RC_TARGET drops to 16,000 with GAIN_SHIFT 11, and
       empty pictures need filler up to the aim. REFRESH_EN is cleared at an
       IDR picture and set again at an IDR picture that leaves the level
       below Mid. Forced IDR pictures begin new runs, one steered to a start
       level halfway between Mid and Top. Each run must reach the guard at
       Top, a working level clamped at Top, one clamped at Mid and one
       between, an aim moved by a register change, a return to Mid, a QP, a
       picture QP step and filler that differ from those of an aim at Mid, a
       first P picture raised by the floor and one whose floor lies below the
       stepped QP
   * - ``cavlc_restart``, ``main_restart``, ``high_restart``
     - 0, 1, 2
     - 6 of 11x9, 11x9 and 12x10
     - a run that starts at a P picture with REFRESH_EN set after a run that
       ended aiming at Top, so it must aim at Mid until its IDR picture,
       which is capped at Top, begins a refresh run and must raise the QP of
       the next picture to its floor
   * - ``main_single``
     - 1
     - 6 of 1x1
     - two refresh runs on one macroblock, whose mean QP is an exact
       quotient. The first IDR picture takes QP_MAX from Top, and its floor
       must raise the next picture, while the floor of the second must lie
       below the stepped QP
   * - ``cavlc_map``, ``main_refresh_map``
     - 0, 1
     - 26 and 28 of 11x9
     - the plans of ``cavlc`` and ``main_refresh`` with a QP map. Every
       macroblock takes an offset from -51 to 51, in runs of one value as a
       region gives them, with both ends and 0 among them. The final and the
       S1 QP must be clipped at both limits, a negative offset must be held
       at 0 at or above High, and QP_MAX must be forced in an IDR picture
       over an offset. In ``main_refresh_map`` the guard at Top must force
       it too, and the floor from the mean base QP of the IDR picture must
       raise a first P picture
   * - ``const_map``
     - 0
     - 9 of 11x9
     - constant QP with QP_I and QP_P moved to 0 and 51 and offsets as
       above. The QP must be clipped at 0 and 51 and must reach values
       outside QP_MIN 20 and QP_MAX 40, which apply only at constant bit
       rate
   * - ``cavlc_ring``, ``main_ring``, ``cavlc_ring_wide``
     - 0, 1, 0
     - 5 of 11x9
     - each run sets ENABLE again, so the testbench raises ``i_ring_restart``
       for one cycle and clears the write pointer in the next. The runs move
       from the 1 MB ring to an 8 KB ring, keep that ring and move to a 64 KB
       ring, and each restart must find the pointer after a wrap and at least
       1,024 bytes from either end. The new run is checked as a fresh run of
       the model, so LAST_FRAME_BITS of its first picture must be eight times
       its bytes and the level from its third picture on must take that
       size. The last picture is empty and needs filler in the CAVLC runs

With GAIN_SHIFT 0 every level within 11 bits of Mid has its own QP, so in the
``_fine`` runs the QP of macroblock 0 shows the start level exactly, and an
error of one bit in a count, in the seven eighths or in the exact size changes
a QP. In the last run the testbench made 89,710 checks over 304 pictures.

QP map
------

A map case places the map of each picture that has one at a 128-byte aligned
address, which differs between pictures, and sets MAP_EN in the DESC_PUSH of
that picture. Some maps have rows on both sides of a 4 KB boundary. The
expected stream and reconstruction come from the reference model with the
same map bytes, and every check of the other top-level cases applies. At
constant QP the runner also recomputes the QP of every macroblock in the
model trace from the map bytes alone, and in pictures that are not cut it
compares the QP of every macroblock record of the RTL with the model. It
checks from the AXI log that every map row of a picture with MAP_EN is read
once, with its own address and length, no earlier than its first macroblock
reaches the prefetch stage, and that no map is read without MAP_EN. It
prints the smallest landing margin, counted to the cycle four before the
slot in which the first macroblock of the row enters S1. Each case fails
when its model run does not reach the targets in its row.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Picture and conditions
   * - ``map_region_176``, ``cabac_map_region_176``,
       ``high_map_region_176``
     - ``shapes_2ref_qp24``, 4 frames, under PROFILE 0, 1 and 2 (with
       TRANSFORM_8X8), with a rectangle of negative offsets inside positive
       ones, moving one column per picture. One picture takes offsets beyond
       -51 and 51. The model must code QPs below and above the picture QP and
       clip at 0 and 51
   * - ``map_random_176``, ``cabac_map_random_176``
     - ``shapes_2ref_qp24``, 4 frames at QP 30 with two-row slices, under
       CAVLC and CABAC, with random bytes from -128 to 127 on every
       macroblock. The model must clip at both limits, take bytes beyond -51
       and 51, and code P_Skip and coded_block_pattern 0 macroblocks with
       offsets, so that the QP is predicted across macroblocks that code no
       mb_qp_delta, also in slices that start in mid-picture
   * - ``cbr_map_176``
     - ``cbr_moving_176`` with a rectangle of negative offsets inside
       positive ones, 32 frames. The model must code QPs below and above the
       base QP, every 30-picture window must lie within 5%, and the buffer
       must neither overflow nor underflow
   * - ``cbr_refresh_map_neg_176``
     - a moving scene at constant bit rate with REFRESH_EN and REFRESH_COLS
       4, 12 frames, with an offset of -51 over rows 1 to 7 and of 4 below
       and above them. The guard must
       hold a negative offset at 0, and the decoder buffer must not overflow
   * - ``map_queue_rows``
     - ``pan_2ref_qp30``, 6 frames with ISP rows 9,000 cycles apart, with
       descriptors pushed up to a full queue while rows arrive and maps on
       frames 0, 2, 3 and 5 alone. Each picture must be coded with its own
       map or none
   * - ``map_strip_1920x32``
     - ``strip_1920x32_pan``, 3 frames, whose map rows take 8 beats, with
       offsets from -60 to 60 across the columns and random bytes at both
       ends. The model must clip at both limits and take bytes beyond -51
       and 51
   * - ``cabac_map_escape``
     - ``shapes_2ref_qp24``, 3 frames under the Main profile with ESCAPE
       900 and an offset of -14 over rows 1 to 5. The model must escape a
       macroblock that has an offset
   * - ``map_err_slverr``, ``map_err_decerr``, ``map_err_late``
     - ``shapes_2ref_qp24``, 3 frames, with SLVERR on map row 3, DECERR on
       row 5 and row 4 held for 3,200 cycles, all in frame 1. They are
       checked as the source read errors are, with read client 3 in
       ERROR_INFO
   * - ``map_unaligned``
     - ``shapes_2ref_qp24``, 4 frames, whose frame 2 has MAP_EN and a map
       address that is not a multiple of 128. That frame must not be coded,
       CONFIG_ERROR and FRAME_DONE must be set, and the next frame must be
       coded as usual

``make test-slot_rc`` drives ``i_cand_offset`` and ``i_s1_offset`` of
pv_slot_rc and checks ``o_qp_s3`` and ``o_qp_s1`` against the rate control
of the model in the ``_map`` runs listed under "Constant bit rate and the
escape". The other runs drive both offsets at 0 and keep their checks.

``make test-mem`` runs a map client among 16 reads in flight, with its
errors and late reads (``doc/mem.rst``, Verification).

Features
--------

Each feature of this release is listed with the tests that check it and the
cover points that show the top-level runs reached it. Cover point names are
those of ``dv/coverage/pv_cover_top.sv``. CABAC and the escape have no
cover points of their own.

.. list-table::
   :header-rows: 1
   :widths: 24 40 36

   * - Feature
     - Tests
     - Cover points
   * - Baseline profile, CAVLC, Annex B stream into the ring
     - every top-level case. ``make test-syn`` checks CAVLC syntax against
       its model and decodes the stream with ffmpeg. Its stimulus must code
       every mb_qp_delta from -26 to 25, under CAVLC and CABAC, and wrap
       QP_Y past 51 and below 0. It must also place Intra 4x4 macroblocks,
       and Intra 8x8 ones under High, beside P_Skip, P_L0_16x16 with
       coded_block_pattern 0 and other inter macroblocks on the left and
       above, with constrained_intra_pred_flag 0 and 1, and in each case code
       modes that the other flag value would code differently. ``make
       test-nal`` checks
       start codes, emulation prevention and ring commits
     - ``c_row_done``, ``c_frame_done``, ``c_ring_wrap``
   * - IDR and P pictures, one or two references, IDR period, forced IDR
     - ``make test-ctl`` (IDR sequence and reference buffers), top-level
       ``shapes_2ref_qp24`` and ``testsrc2_force_idr_slices``
     - ``c_idr_frame``, ``c_p_frame``, ``c_p_two_refs``, ``c_idr_after_p``,
       ``c_mb_p16x16_ref1``
   * - Intra 16x16 and the four chroma intra modes
     - ``make test-intra`` against the model, every top-level case
     - ``c_i16_vertical``, ``c_i16_horizontal``, ``c_i16_dc``,
       ``c_i16_plane``, ``c_chroma_dc``, ``c_chroma_horizontal``,
       ``c_chroma_vertical``, ``c_chroma_plane``, ``c_mb_i16_in_p``
   * - P_L0_16x16 and P_Skip, skip repair and promotion
     - ``make test-fme`` (decisions and ties), ``make test-intra`` (skip
       repairs and promotions are required in its vectors), top-level P
       frames, and ``repair_stripes_176`` for a repair after a partitioned
       left neighbour
     - ``c_mb_skip``, ``c_mb_p16x16``, ``c_mb_p16x16_no_residual``,
       ``c_empty_p16x16_after_intra``
   * - Integer search, coarse and fine, 41 partitions on both references
     - ``make test-ime`` against its model, ``make test-win`` (window and
       edge clamping), top-level P frames
     - ``c_mv_past_left``, ``c_mv_past_right``, ``c_mv_past_top``,
       ``c_mv_past_bottom``
   * - Fractional refinement, P_L0_L0_16x8, P_L0_L0_8x16, P_8x8 with every
       sub-type, a reference per quadrant, MaxMvsPer2Mb
     - ``make model-check`` (cross-check of refinement and mode choice,
       ffmpeg decode), the top-level cases ``zoom_quarter_qp24``,
       ``sprites_2ref_qp20``, ``zoom_out_edges_2ref``,
       ``shuffle_level31_mv_limit`` and ``sprites_level30_2ref``. Each of
       them fails when the model trace does not reach its targets
     - ``c_mb_p16x8``, ``c_mb_p8x16``, ``c_mb_p8x8``, ``c_sub_8x8``,
       ``c_sub_8x4``, ``c_sub_4x8``, ``c_sub_4x4``, ``c_partition_ref1``,
       ``c_p8x8_mixed_refs``, ``g_quarter[0]`` to ``g_quarter[15]``
       (position ``4 * yFrac + xFrac``)
   * - Transform, quantization with dead zones, I_PCM fallback
     - ``make test-xfm`` (I_PCM, clipped levels and empty macroblocks are
       required in its vectors, reconstruction rows in ascending order and
       the luma rows of the 8x8 pass on the cycles of the S3 schedule),
       top-level ``testsrc2_force_idr_slices``
     - ``c_cbp_zero``, ``c_cbp_chroma_ac``, ``c_cbp_all_luma``,
       ``c_mb_pcm``
   * - Deblocking with idc 0, 1 and 2 and filter offsets
     - ``make test-dbf`` against its model, top-level ``edges_slices_idc2``
       and ``testsrc2_force_idr_slices``
     - ``c_deblock_idc0``, ``c_deblock_idc1``, ``c_deblock_idc2``,
       ``c_deblock_offsets``
   * - Slices of a programmed height, frame cropping
     - ``make test-slot``, top-level ``edges_slices_idc2``,
       ``strip_1920x32_pan`` and ``shapes_cropped_176x136``
     - ``c_slice_mid_picture``, ``c_close_slice``, ``c_crop``,
       ``c_wide_picture``
   * - Exact slots, whole-slot waits for source rows, fixed priming
     - ``make test-slot``, the timing check of every top-level case
     - ``c_row_wait``, ``c_row_toggle``, ``c_slot_not_800``
   * - Run-time mode changes through shadowed registers: SLOT_CYCLES,
       SEARCH_X and SEARCH_Y at their limits, NUM_REFS, SLICE_ROWS, the
       deblocking controls, constant QP and constant bit rate, QP_MIN and
       QP_MAX, the dead zones, ESCAPE, TRANSFORM_8X8, and a write in the
       cycle a frame starts
     - top-level ``mode_slot_1000_search``,
       ``mode_slot_refs_slices_deblock``, ``mode_cqp_cbr_cqp``,
       ``mode_strip_slot_search_slices``, ``cabac_mode_slot_escape``,
       ``mode_limits_deadzone_escape``, ``high_mode_limits_deadzone_escape``,
       ``high_mode_slot_search_transform`` and ``mode_write_at_frame_start``
     - ``c_slot_above_800``, ``c_slot_change_up``, ``c_slot_change_down``,
       ``c_search_smallest``, ``c_search_largest``, ``c_search_x_change``,
       ``c_search_y_change``, ``c_refs_two_to_one``, ``c_refs_one_to_two``,
       ``c_slice_rows_change``, ``c_deblock_idc_change``,
       ``c_deblock_offsets_change``, ``c_cqp_to_cbr``, ``c_cbr_to_cqp``,
       ``c_qp_limits_change``, ``c_deadzone_change``, ``c_escape_change``,
       ``c_high_slot_search_change``, ``c_transform_8x8_change``,
       ``c_write_at_frame_start``
   * - AXI4 manager with 16 reads in flight, deadline order, quiet period
     - ``make test-mem`` (grant order, throughput, reset in mid-traffic),
       every top-level case
     - ``c_reset_in_frame``
   * - APB registers, shadow copies, descriptor queue, row credit, interrupts
     - ``make test-ctl`` (every cause with a W1C clear in the cycle of its
       event), top-level ``mid_reset``, ``irq_causes``, the ``irq_meet_``
       cases (a W1C clear in the cycle of an event for every cause except
       SLOT_OVERRUN), ``resize_176x144_to_1920x32`` and
       ``resize_1920x32_to_160x96``
     - ``c_irq``, ``c_apb_pslverr``
   * - Error handling (read errors and late reads, reconstruction and
       bitstream write errors)
     - ``make test-mem`` (error responses, deadline misses), ``make
       test-slot`` (read and reconstruction errors), ``make test-nal`` (bus
       errors, abandon), ``make test-dbf`` (stalled writes), and the top-level
       ``err_`` cases on every read client and both write clients
     - ``c_read_slverr``, ``c_read_decerr``, ``c_read_late``,
       ``c_bus_error``, ``c_config_error``, ``c_frame_abandoned``,
       ``c_rec_overflow``
   * - Intra 4x4 with all nine modes, chosen against Intra 16x16 in I and P
       pictures
     - ``make test-intra`` against the model, ``make model-check`` (Intra 4x4
       forced on a share of the macroblocks, decoded by ffmpeg), top-level
       ``i4_tiles_qp30``, ``i4_tiles_slices`` and ``cabac_i4_tiles_slices``
     - ``c_mb_i4_in_idr``, ``c_mb_i4_in_p``, ``c_i4_vertical`` to
       ``c_i4_horizontal_up``
   * - Intra 8x8 with reference filtering, all nine modes, every
       neighbour availability, its reconstruction loop
     - ``make test-intra8``: pv_intra_i8 with the 8x8 configuration of
       pv_intra_pred against an independent Python model of clauses 8.3.2.1
       and 8.3.2.2, checked against the reference model's own Intra 8x8
       functions. The testbench stands in for the 8x8 engine of pv_xfm and
       returns each beat 21 cycles late, the latency of the engine
     - none yet
   * - One 4x4 and one 8x8 transform engine in pv_xfm, shared by the Intra
       4x4 and Intra 8x8 loops, the chroma of both alternatives in the loop
       and the coding pass in fixed windows
     - ``make test-intra`` (pv_intra with pv_xfm, every loop block
       reconstructed by the engines of pv_xfm, the chroma of both
       alternatives coded in the loop, also in IDR pictures and macroblocks
       without an inter candidate, the assertions that no engine has two
       clients in one cycle, the 16 luma prediction rows of an intra pass in
       their cycles and no other row below 24), ``make test-xfm`` (chroma
       requests before the code request, the chosen alternative's levels and
       rows against the model, the other alternative coded from rows left by
       the case before, intra passes with the luma prediction rows alone),
       top-level ``i4_tiles_qp30``, ``cabac_i4_tiles_slices`` and
       ``high_i8_stripes_qp40``
     - none yet
   * - Main profile with CABAC, the coder at one bin per cycle, the banked
       token FIFO, cabac_zero_words
     - ``make test-cabac`` (token streams against the model's coder, the coder
       rate, a small banked FIFO against a queue, the shipped FIFO shape under
       directed bursts and directed pictures that pause the token stream,
       cabac_zero_words byte for byte), ``make test-syn`` (CABAC syntax), the
       top-level ``cabac_`` cases with their bin comparison, and
       ``cabac_zero_words_noise``
     - none
   * - I_PCM escape on coder backlog
     - ``make test-slot`` (decisions and backlog against the model at
       watermarks from 0 to above the largest, with late rows), ``make
       test-intra`` (escaped macroblocks and the skip repair after them),
       top-level ``cabac_escape_mid_slice`` and ``cabac_escape_default_ramp``,
       and the backlog recomputation of every Main-profile case
     - none
   * - High profile with CABAC, the 8x8 transform and quantizer, Intra 8x8
       with reference filtering and the choice among the three intra
       families, transform_size_8x8_flag on inter macroblocks, deblocking
       with the 8x8 transform
     - ``make test-syn`` (High parameter sets, Intra 8x8 modes,
       transform_size_8x8_flag and 8x8 residual tokens against the model,
       decoded by ffmpeg), ``make test-bins`` (the bins and I_PCM fallback of
       pv_intra_bins for every macroblock kind against the model), ``make
       test-ctl`` (PROFILE 2 and TRANSFORM_8X8 validity), ``make
       model-check`` (the ``high_`` cases, Intra 8x8 forced on a share of the
       macroblocks, decoded by ffmpeg, and the Intra 8x8 predictions
       against a second implementation), the top-level ``high_`` cases with
       their bin comparison and backlog recomputation
     - ``c_mb_i8_in_idr``, ``c_mb_i8_in_p``, ``c_i8_vertical`` to
       ``c_i8_horizontal_up``, ``c_transform_8x8_p16x16``,
       ``c_transform_8x8_partitioned``, ``c_transform_8x8_ref1``,
       ``c_transform_4x4_in_high``, ``c_transform_8x8_no_luma``,
       ``c_high_escape``
   * - Constant bit rate with a QP per macroblock, forced P_Skip and QP_MAX
       near overflow, filler near underflow
     - ``make test-slot_rc`` (QP, forced skips, filler and picture sizes
       against the model under PROFILE 0, 1 and 2 with random bubbles and
       delayed commits, refresh runs included), the
       top-level ``cbr_``, ``cabac_cbr_`` and ``high_cbr_`` cases
     - ``c_cbr_high``, ``c_cbr_refresh``
   * - QP map: enable and address per descriptor, offsets clipped to the
       limits of the mode, the guard over negative offsets, map reads with
       their landing check and errors
     - ``make test-ctl`` (DESC_MAP, MAP_EN per queued descriptor, the
       alignment check with and without MAP_EN), ``make test-slot_map``
       (requests of 1 to 8 beats, rows landing in the last allowed cycle,
       late rows, beats of a cut frame dropped, and the QP of every stage),
       ``make test-slot_rc`` (the ``_map`` runs), ``make test-mem`` (the
       map client), ``make model-check`` (the map cases of the model) and
       the top-level map cases
     - ``c_map_qp_clip_low``, ``c_map_qp_clip_high``, ``c_map_guard_held``,
       ``c_map_read_error``

Design review rows
------------------

Each failing case of ``doc/design_review.rst`` is listed with the test that
checks its fix.

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Failing case
     - Test
     - Cover points
   * - Priming in two slots misses the deadline of macroblock 0
     - every top-level case (late reads fail the run), two references in
       ``shapes_2ref_qp24``
     - ``c_p_two_refs``
   * - I_PCM escape and rate control follow the real FIFO level
     - every top-level case under read latency and 40% withholding, the
       Main-profile, escape and ``cbr_`` cases included (each must equal the
       model byte for byte), the bin comparison and backlog recomputation of
       the Main-profile cases, and ``make test-slot`` (backlog against the
       model)
     - none
   * - Escape checked before a macroblock's tokens exist
     - ``make test-slot`` (decision in S3's slot against the model),
       top-level ``cabac_escape_mid_slice`` and
       ``cabac_escape_default_ramp``. The row latency under the escape is
       measured by ``cabac_escape_default_ramp`` and
       ``cabac_strip_1920x32_rows``
     - none
   * - Mode change at a non-IDR frame leaves SPS and PPS stale
     - ``make test-ctl`` (IDR flag on a changed field), top-level
       ``mode_change_cqp``, ``resize_176x144_to_1920x32`` and
       ``resize_1920x32_to_160x96``
     - none
   * - AXI responses from before a reset match new requests
     - ``make test-mem`` (reset in mid-traffic), top-level ``mid_reset``
     - ``c_reset_in_frame``
   * - A bitstream write error publishes a damaged NAL unit
     - ``make test-nal`` (error injection)
     - ``c_frame_abandoned``
   * - pv_syn's neighbour row misses values only S4 knows
     - top-level ``shapes_2ref_qp24``, and ``cabac_sprites_2ref_qp20`` and
       ``cabac_shapes_2ref_slices``, whose CABAC context increments come from
       pv_syn's own row
     - ``c_mb_p16x16``, ``c_mb_skip``
   * - One toggle per 16 lines loses a partial last row
     - top-level ``shapes_cropped_176x136``
     - ``c_crop``, ``c_row_wait``
   * - One CABAC token per syntax element overruns S4
     - ``make test-syn`` (the CABAC syntax of the densest stimulus ends by
       cycle 521 of 780)
     - none
   * - Skip repair covered only an intra left neighbour
     - ``make test-intra`` (repairs and promotions against the model, also
       after an escaped left neighbour), the forced skip in top-level
       ``cbr_guard_cut_176`` and ``cabac_cbr_guard_cut_176``, and top-level
       ``repair_stripes_176`` (a left neighbour partitioned in S2 and coded
       intra in S3)
     - ``c_mb_i16_in_p``, ``c_empty_p16x16_after_intra``
   * - Source bursts cross 4 KB with a 176-byte stride
     - ``make test-ctl`` (alignment check), the 4 KB assertion of every AXI
       model
     - ``c_config_error``
   * - A toggle line high at reset gives a false credit
     - ``make test-ctl``, top-level ``mid_reset``
     - ``c_reset_in_frame``, ``c_row_toggle``
   * - A NAL unit larger than the ring hangs the encoder
     - ``make test-nal`` (small ring, long NAL unit)
     - ``c_frame_abandoned``
   * - QP and I_PCM decisions depend on ISP row timing
     - ``make test-slot`` (escapes at the largest watermark with late rows),
       ``make test-slot_rc`` (QP, forced skips and filler against the model
       with random bubbles and delayed commits), top-level
       ``cabac_err_src_slverr_row_wait`` and
       ``cabac_err_src_slverr_long_wait`` (whole-slot row waits with the
       escape on)
     - none
   * - Row latency varies with bus load because macroblock 0 waited for
       priming
     - the timing check of every top-level case (macroblock 0 enters S1
       exactly PRIME_SLOTS slots after the frame starts)
     - ``c_row_wait``
   * - Reconstruction writes stalled for several slots
     - ``make test-dbf`` (stalled write responder)
     - ``c_rec_overflow``
   * - A CABAC slice cannot be closed after a later read error
     - ``make test-slot`` (close_slice), top-level
       ``cabac_err_src_slverr_row_wait`` and
       ``cabac_err_src_slverr_long_wait`` (the last good macroblock has left
       S4 before the read error)
     - ``c_close_slice``
   * - Rolling intra refresh leaves decoder errors alive
     - top-level ``refresh_pan_176``, ``cabac_refresh_pan_176`` and
       ``high_refresh_pan_176`` (a slice removed after the sweep starts)
     - none
   * - A large first picture breaks the first window of a refresh run
     - ``make test-slot_rc`` (the refresh runs), top-level
       ``cbr_refresh_detailed_176``
     - ``c_cbr_refresh``
   * - A small first picture empties the buffer of a refresh run
     - ``make test-slot_rc`` (the refresh runs), top-level
       ``cbr_refresh_grain_176``
     - ``c_cbr_refresh``
   * - Negative map offsets defeat the overflow guard
     - ``make test-slot_rc`` (negative offsets at and above High in the
       ``_map`` runs), top-level ``cbr_refresh_map_neg_176``
     - ``c_map_guard_held``
   * - The map enable and address are bound at different times
     - ``make test-ctl`` (MAP_EN and the map address per queued
       descriptor), top-level ``map_queue_rows``
     - none

Gaps
----

The last ``make coverage`` run, inside ``make ci`` with the High profile,
rolling intra refresh and the second rate control merged, hit 83 of the 87
cover points. The four points
that no top-level case reaches are checked by unit tests:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Checked by
   * - ``c_rec_overflow``
     - ``make test-dbf`` (stalled write responder)
   * - ``c_config_error``, ``c_apb_pslverr``
     - ``make test-ctl`` (configuration checks, unmapped addresses)
   * - ``c_slot_not_800``
     - ``make test-slot`` (1,000-cycle slots). The ``mode_`` cases, added
       after that run, code 1,000-cycle slots at the top level, and the
       latest clean-clone coverage run hits it (``dv/coverage/README.rst``,
       Measured figures)

The cover points ``c_cbr_high``, ``c_cbr_refresh`` and
``c_empty_p16x16_after_intra`` were added after that run and have not been
through ``make coverage`` yet, nor have the four cover points of the QP map.

Among the top-level cases only ``high_cbr_refresh_moving_176`` codes Intra
8x8 macroblocks beside inter neighbours under constrained intra prediction
(no Intra 8x8 macroblock of the P pictures of ``high_refresh_pan_176`` has an
inter neighbour). ``make test-syn`` checks the predicted Intra 8x8 and Intra
4x4 modes beside every class of inter neighbour, in 20 High P pictures, 10
with each value of constrained_intra_pred_flag.

None of the ``cbr_refresh_`` cases forces a skip in its model run, so the
forced skip under the refresh limit is checked by an assertion in pv_fme
only.

The column-edge rule of Intra 8x8 block 1 is reached in ``make test-intra``
by six High P pictures of 4 by 9 macroblocks that begin a sweep with
REFRESH_COLS 1, 2 or 3. The generator shapes the source of every column-edge
macroblock whose upper-right neighbour is intra, so that the model takes mode
1, 6 or 8 in block 1 where, without the rule, it would take one of the removed
modes. Most upper-right neighbours of the edge are coded intra, and the rest
are inter, so that block 1 of the macroblock below tries every mode. The rule
applies only in P pictures, because an IDR picture has no refresh column.

Ten more High P pictures of 3 or 4 by 9 macroblocks come later in a sweep
with REFRESH_COLS 1. Their refresh column is ``[1, 2)`` or ``[2, 3)`` and
follows the column one to its left, so that the left neighbour of the column
edge is a refreshed macroblock. Most of those neighbours are coded inter and
are then hidden by constrained intra prediction, and the edge macroblocks
take the shaped sources as above. An edge whose left neighbour stays intra
counts with those of the first six pictures. Blocks 0 and 2 then predict without the
left samples and take 2 as their predicted mode, while block 1 keeps its left
samples from block 0. The inter decisions of the refreshed macroblocks keep to
the limits of S2 for SEARCH_X 32, and the testbench drives SEARCH_X and the
refreshed areas of both references.

The testbench counts, for each of modes 1, 6 and 8, the matching Intra 8x8
macroblocks whose block 1 mode the rule decides, separately for an available
and for a hidden inter left neighbour. The test fails when either count is
below 10 in a mode. With the default seed the counts are 18, 22 and 19 with
the left neighbour available and 16, 15 and 14 with it hidden.
