// Slot counter and stage strobes
module pv_slot
  import pv_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // Only the schedule fields are read here, the rest configure the stages
    /* verilator lint_off UNUSEDSIGNAL */
    input  pv_cfg_t                       i_cfg,
    input  pv_frame_t                     i_frame,
    /* verilator lint_on UNUSEDSIGNAL */
    // Frame issue from pv_ctl
    output logic                          o_frame_req,
    input  logic                          i_frame_go,
    input  logic           [  MB_ROW_W:0] i_rows_ready,
    output logic                          o_frame_end,
    output logic                          o_force_idr,
    // Slot timing
    output logic                          o_frame_start,
    output pv_strobe_t                    o_pre,
    output pv_strobe_t                    o_s1,
    output pv_strobe_t                    o_s2,
    output pv_strobe_t                    o_s3,
    output pv_strobe_t                    o_s4,
    output slot_cycle_t                   o_slot_cycle,
    output slot_num_t                     o_slot_num,
    output logic                          o_bank,
    // Stage completion
    input  logic                          i_s1_done,
    input  logic                          i_s2_done,
    input  logic                          i_s3_done,
    input  logic                          i_s4_done,
    // Errors and bitstream progress
    input  pv_rd_err_t                    i_rd_err,
    // QP map reads
    output pv_rd_req_t                    o_map_req,
    input  logic                          i_map_ready,
    input  pv_rd_beat_t                   i_map_beat,
    input  logic                          i_rec_wr_err,
    input  logic                          i_rec_overflow,
    input  logic                          i_rec_idle,
    input  logic                          i_bs_abort,
    input  logic                          i_bs_wr_err,
    input  logic                          i_bs_row_done,
    input  logic                          i_bs_frame_done,
    // Rate control
    input  logic                          i_mb_bits_valid,
    input  logic           [        15:0] i_mb_bits,
    input  logic           [        31:0] i_ring_wrptr,
    input  logic                          i_ring_restart,
    output logic                          o_s2_force_skip,
    output logic           [FILLER_W-1:0] o_filler_bytes,
    output logic           [        31:0] o_last_frame_bits,
    // Final record with the QP the decoder will see
    input  pv_mb_rec_t                    i_rec,
    output pv_mb_rec_t                    o_rec,
    // Coder cost exchange with S3
    input  pv_coder_cost_t                i_coder_cost,
    output pv_escape_t                    o_escape,
    input  pv_mb_bins_t                   i_coder_final,
    output pv_events_t                    o_events
);

  // Position 1 holds the macroblock between its prefetch slot and S1
  localparam int unsigned POS_PRE = 0;
  localparam int unsigned POS_S1 = 2;
  localparam int unsigned POS_S2 = 3;
  localparam int unsigned POS_S3 = 4;
  localparam int unsigned POS_S4 = 5;
  localparam int unsigned NUM_POS = 6;
  localparam int unsigned NUM_STAGES = 4;
  localparam int unsigned FRAME_SLOT_W = $clog2(PRIME_SLOTS + 1);
  localparam int unsigned DRAIN_W = $clog2(DRAIN_SLOTS + 1);

  typedef struct packed {
    logic    valid;
    mb_idx_t mb_idx;
    mb_col_t mb_col;
    mb_row_t mb_row;
    logic    slice_first;
    logic    slice_top;
    logic    slice_last;
    logic    frame_last;
  } mb_pos_t;

  // Build a strobe from a pipeline position
  function automatic pv_strobe_t make_strobe(input mb_pos_t pos, input logic show, input qp_t qp);
    pv_strobe_t strobe;
    strobe = '0;
    strobe.start = 1'b1;
    strobe.bubble = !(pos.valid && show);
    strobe.mb_idx = pos.mb_idx;
    strobe.mb_col = pos.mb_col;
    strobe.mb_row = pos.mb_row;
    strobe.slice_first = pos.slice_first;
    strobe.slice_top = pos.slice_top;
    strobe.slice_last = pos.slice_last;
    strobe.frame_last = pos.frame_last;
    strobe.qp = qp;
    return strobe;
  endfunction

  // Slot counter
  slot_cycle_t                    cycle_r;
  slot_cycle_t                    slot_last_r;
  slot_num_t                      slot_num_r;
  logic                           bank_r;
  logic                           boundary;

  // Frame sequence
  logic                           active_r;
  logic                           active_nxt;
  logic        [FRAME_SLOT_W-1:0] frame_slot_r;
  logic        [FRAME_SLOT_W-1:0] frame_slot_nxt;
  logic                           priming_nxt;
  logic        [     DRAIN_W-1:0] drain_r;
  logic        [     DRAIN_W-1:0] drain_nxt;
  logic                           frame_req_r;
  logic                           frame_start_r;
  logic                           frame_end_r;
  logic                           frame_end;

  // Macroblock pipeline and the next macroblock to enter
  mb_pos_t     [     NUM_POS-1:0] pos_r;
  mb_pos_t     [     NUM_POS-1:0] pos_nxt;
  mb_pos_t                        entry;
  logic                           enter;
  logic                           more_to_enter;
  logic                           pipe_empty;
  mb_idx_t                        next_idx_r;
  mb_col_t                        next_col_r;
  mb_row_t                        next_row_r;
  mb_row_t                        next_slice_row_r;
  logic                           issued_all_r;
  logic                           last_col;
  logic                           last_row;
  logic                           slice_wrap;

  // Errors
  pv_rd_err_t                     rd_err;
  pv_rd_err_t                     map_late;
  logic                           discard_r;
  mb_idx_t                        discard_idx_r;
  logic                           discard_now;
  mb_idx_t                        discard_idx_now;
  logic                           stop_r;
  logic                           stop_now;

  // Slices, QP and stage completion
  logic                           slice_open_r;
  logic                           close_slice;
  qp_t                            qp_s1;
  qp_t                            qp_s3;
  map_offset_t                    s1_offset;
  map_offset_t                    cand_offset;
  logic                           next_live;
  logic                           force_skip;
  logic                           force_skip_r;
  logic                           rc_hold;
  pv_mb_bins_t                    mb_bins;
  logic        [  NUM_STAGES-1:0] expect_r;
  logic        [  NUM_STAGES-1:0] stage_done;
  logic                           overrun;

  pv_strobe_t                     pre_r;
  pv_strobe_t                     s1_r;
  pv_strobe_t                     s2_r;
  pv_strobe_t                     s3_r;
  pv_strobe_t                     s4_r;
  pv_events_t                     events_r;
  logic                           force_idr_r;

  assign stage_done = {i_s4_done, i_s3_done, i_s2_done, i_s1_done};

  // Find the slot boundary
  assign boundary   = cycle_r >= slot_last_r || i_frame_go;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r     <= slot_cycle_t'(MIN_SLOT_CYCLES - 1);
      slot_last_r <= slot_cycle_t'(MIN_SLOT_CYCLES - 1);
      slot_num_r  <= '0;
      bank_r      <= 1'b0;
    end else begin
      slot_last_r <= i_cfg.slot_cycles - slot_cycle_t'(1);
      if (boundary) begin
        cycle_r <= '0;
        slot_num_r <= slot_num_r + slot_num_t'(1);
        bank_r <= !bank_r;
      end else begin
        cycle_r <= cycle_r + slot_cycle_t'(1);
      end
    end
  end

  // Merge the late map rows with the read errors of pv_mem
  always_comb begin
    rd_err = i_rd_err;
    if (map_late.valid && (!i_rd_err.valid || map_late.mb_idx < i_rd_err.mb_idx)) rd_err = map_late;
  end

  // Merge errors that arrive in the boundary cycle
  always_comb begin
    discard_now = discard_r;
    discard_idx_now = discard_idx_r;
    if (active_r && rd_err.valid && (!discard_r || rd_err.mb_idx < discard_idx_r)) begin
      discard_now = 1'b1;
      discard_idx_now = rd_err.mb_idx;
    end
    stop_now = stop_r || (active_r && (i_rec_wr_err || i_rec_overflow));
  end

  // Describe the next macroblock to enter prefetch
  assign last_col = next_col_r == i_cfg.mb_cols - mb_col_t'(1);
  assign last_row = next_row_r == i_cfg.mb_rows - mb_row_t'(1);
  assign slice_wrap = i_cfg.slice_rows != '0 && next_slice_row_r == i_cfg.slice_rows - mb_row_t'(1);

  always_comb begin
    entry = '0;
    entry.valid = 1'b1;
    entry.mb_idx = next_idx_r;
    entry.mb_col = next_col_r;
    entry.mb_row = next_row_r;
    entry.slice_first = next_col_r == '0 && next_slice_row_r == '0;
    entry.slice_top = next_slice_row_r == '0;
    entry.slice_last = last_col && (last_row || slice_wrap);
    entry.frame_last = last_col && last_row;
  end

  // Advance the frame one slot
  always_comb begin
    active_nxt = active_r;
    frame_slot_nxt = frame_slot_r;
    if (i_frame_go) begin
      active_nxt = 1'b1;
      frame_slot_nxt = '0;
    end else if (frame_slot_r != FRAME_SLOT_W'(PRIME_SLOTS)) begin
      frame_slot_nxt = frame_slot_r + FRAME_SLOT_W'(1);
    end
    priming_nxt = frame_slot_nxt < FRAME_SLOT_W'(PRIME_SLOTS);

    // Macroblocks 0 and 1 enter during the last two priming slots whatever the credit,
    // because a frame is only issued once row 0 is there.
    more_to_enter = active_r && !i_frame_go && !issued_all_r && !stop_now &&
                    !(discard_now && next_idx_r >= discard_idx_now);
    if (priming_nxt) begin
      enter = more_to_enter && frame_slot_nxt >= FRAME_SLOT_W'(PRIME_SLOTS - 2);
    end else begin
      enter = more_to_enter && {1'b0, next_row_r} < i_rows_ready;
    end

    // Shift every position by one stage and drop what an error discards
    pos_nxt[POS_PRE] = enter ? entry : '0;
    for (int k = 1; k < NUM_POS; k++) pos_nxt[k] = pos_r[k-1];
    for (int k = 0; k < NUM_POS; k++) begin
      if (i_frame_go || (discard_now && pos_nxt[k].mb_idx >= discard_idx_now)) begin
        pos_nxt[k].valid = 1'b0;
      end
      if (stop_now && k <= POS_S1) pos_nxt[k].valid = 1'b0;
    end

    pipe_empty = 1'b1;
    for (int k = 0; k < NUM_POS; k++) begin
      if (pos_nxt[k].valid) pipe_empty = 1'b0;
    end
    frame_end = active_r && !i_frame_go && !priming_nxt && pipe_empty && !more_to_enter;
    if (frame_end) active_nxt = 1'b0;

    // A slice closes in the slot after its last macroblock leaves S4, or at frame end
    close_slice = slice_open_r && ((pos_r[POS_S4].valid && pos_r[POS_S4].slice_last) || frame_end);

    drain_nxt   = drain_r;
    if (frame_end) drain_nxt = '0;
    else if (!active_r && drain_r != DRAIN_W'(DRAIN_SLOTS)) drain_nxt = drain_r + DRAIN_W'(1);
  end

  // Read the map rows and keep their offsets
  assign next_live = pos_r[1].valid && !stop_r && !(discard_r && pos_r[1].mb_idx >= discard_idx_r);

  pv_slot_map u_map (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_mb_cols    (i_cfg.mb_cols),
      .i_map_en     (i_frame.map_en),
      .i_map_addr   (i_frame.map_addr),
      .i_frame_start(frame_start_r),
      .i_boundary   (boundary),
      .i_slot_num   (slot_num_r),
      .i_slot_cycle (cycle_r),
      .i_slot_last  (slot_last_r),
      .i_pre_start  (pre_r.start),
      .i_pre_valid  (pos_r[POS_PRE].valid),
      .i_pre_col    (pos_r[POS_PRE].mb_col),
      .i_pre_row    (pos_r[POS_PRE].mb_row),
      .i_pre_idx    (pos_r[POS_PRE].mb_idx),
      .i_next_valid (pos_r[1].valid),
      .i_next_live  (next_live),
      .i_next_col   (pos_r[1].mb_col),
      .i_next_row   (pos_r[1].mb_row),
      .i_next_idx   (pos_r[1].mb_idx),
      .o_req        (o_map_req),
      .i_ready      (i_map_ready),
      .i_beat       (i_map_beat),
      .o_s1_offset  (s1_offset),
      .o_cand_offset(cand_offset),
      .o_late       (map_late)
  );

  // Choose the QP of each macroblock
  pv_slot_rc u_rc (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (i_cfg),
      .i_frame          (i_frame),
      .i_frame_start    (frame_start_r),
      .i_frame_end      (frame_end_r),
      .i_cand_valid     (pos_r[POS_S2].valid),
      .i_cand_idx       (pos_r[POS_S2].mb_idx),
      .i_cand_offset    (cand_offset),
      .i_issue          (boundary && pos_nxt[POS_S3].valid),
      .i_s1_idx         (pos_nxt[POS_S1].mb_idx),
      .i_s1_offset      (s1_offset),
      .i_s2_idx         (pos_nxt[POS_S2].mb_idx),
      .o_qp_s3          (qp_s3),
      .o_qp_s1          (qp_s1),
      .o_force_skip     (force_skip),
      .i_bits_valid     (i_mb_bits_valid),
      .i_bits           (i_mb_bits),
      .i_bits_idx       (s4_r.mb_idx),
      .i_bins_valid     (mb_bins.valid),
      .i_bins           (mb_bins.bin_count),
      .i_bins_pcm       (mb_bins.cycles - mb_bins.bin_count >= coder_cycles_t'(PCM_SAMPLE_CYCLES)),
      .i_bins_idx       (mb_bins.mb_idx),
      .i_ring_wrptr     (i_ring_wrptr),
      .i_ring_restart   (i_ring_restart),
      .i_bs_frame_done  (i_bs_frame_done),
      .o_filler_bytes   (o_filler_bytes),
      .o_hold_start     (rc_hold),
      .o_last_frame_bits(o_last_frame_bits)
  );

  // Register pipeline state at each boundary
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r         <= 1'b0;
      frame_slot_r     <= FRAME_SLOT_W'(PRIME_SLOTS);
      drain_r          <= DRAIN_W'(DRAIN_SLOTS);
      pos_r            <= '0;
      next_idx_r       <= '0;
      next_col_r       <= '0;
      next_row_r       <= '0;
      next_slice_row_r <= '0;
      issued_all_r     <= 1'b0;
      discard_r        <= 1'b0;
      discard_idx_r    <= '0;
      stop_r           <= 1'b0;
      slice_open_r     <= 1'b0;
    end else begin
      if (active_r) begin
        discard_r <= discard_now;
        discard_idx_r <= discard_idx_now;
        stop_r <= stop_now;
      end

      if (boundary) begin
        active_r <= active_nxt;
        frame_slot_r <= frame_slot_nxt;
        drain_r <= drain_nxt;
        pos_r <= pos_nxt;
        slice_open_r <= (slice_open_r && !close_slice) ||
                        (pos_nxt[POS_S4].valid && pos_nxt[POS_S4].slice_first);
        if (enter) begin
          next_idx_r   <= next_idx_r + mb_idx_t'(1);
          issued_all_r <= entry.frame_last;
          if (last_col) begin
            next_col_r <= '0;
            next_row_r <= next_row_r + mb_row_t'(1);
            next_slice_row_r <= slice_wrap ? '0 : next_slice_row_r + mb_row_t'(1);
          end else begin
            next_col_r <= next_col_r + mb_col_t'(1);
          end
        end
      end

      // Start the new frame from macroblock 0
      if (i_frame_go) begin
        next_idx_r <= '0;
        next_col_r <= '0;
        next_row_r <= '0;
        next_slice_row_r <= '0;
        issued_all_r <= 1'b0;
        discard_r <= 1'b0;
        stop_r <= 1'b0;
        slice_open_r <= 1'b0;
      end
    end
  end

  // Drive the strobes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pre_r <= '0;
      s1_r  <= '0;
      s2_r  <= '0;
      s3_r  <= '0;
      s4_r  <= '0;
    end else if (boundary) begin
      pre_r <= make_strobe(pos_nxt[POS_PRE], !priming_nxt, qp_s1);
      s1_r <= make_strobe(pos_nxt[POS_S1], 1'b1, qp_s1);
      s2_r <= make_strobe(pos_nxt[POS_S2], 1'b1, s1_r.qp);
      s3_r <= make_strobe(pos_nxt[POS_S3], 1'b1, qp_s3);
      s4_r <= make_strobe(pos_nxt[POS_S4], 1'b1, s3_r.qp);
      s4_r.close_slice <= close_slice;
    end else begin
      pre_r.start <= 1'b0;
      s1_r.start  <= 1'b0;
      s2_r.start  <= 1'b0;
      s3_r.start  <= 1'b0;
      s4_r.start  <= 1'b0;
    end
  end

  // Check that every busy stage reported done
  assign overrun = boundary && |(expect_r & ~stage_done);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_r <= '0;
    end else if (boundary) begin
      expect_r <= {
        pos_nxt[POS_S4].valid, pos_nxt[POS_S3].valid, pos_nxt[POS_S2].valid, pos_nxt[POS_S1].valid
      };
    end else begin
      expect_r <= expect_r & ~stage_done;
    end
  end

  // Request the next frame after the drain slots
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_req_r   <= 1'b0;
      frame_start_r <= 1'b0;
      frame_end_r   <= 1'b0;
    end else begin
      frame_req_r <= !(boundary ? active_nxt : active_r) && !i_frame_go && i_rec_idle && !rc_hold &&
                     (boundary ? drain_nxt : drain_r) == DRAIN_W'(DRAIN_SLOTS);
      frame_start_r <= i_frame_go;
      frame_end_r <= boundary && frame_end;
    end
  end

  // Report events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_r    <= '0;
      force_idr_r <= 1'b0;
    end else begin
      events_r <= '0;
      events_r.row_done <= i_bs_row_done;
      events_r.frame_done <= i_bs_frame_done || (boundary && frame_end && (discard_now || stop_now));
      events_r.bus_error <= (rd_err.valid && rd_err.kind != ERR_LATE) || i_rec_wr_err ||
                            i_rec_overflow || i_bs_wr_err;
      events_r.deadline_miss <= rd_err.valid && rd_err.kind == ERR_LATE;
      events_r.frame_abandoned <= i_bs_abort;
      events_r.slot_overrun <= overrun;
      events_r.rd_err <= rd_err;
      force_idr_r <= rd_err.valid || i_rec_wr_err || i_rec_overflow || i_bs_abort;
    end
  end

  // Give a macroblock without mb_qp_delta the predicted QP, because the decoder keeps it
  qp_t  qp_decoded_r;
  qp_t  qp_predicted;
  qp_t  qp_decoded;
  logic codes_delta;

  always_comb begin
    qp_predicted = s3_r.slice_first ? s3_r.qp : qp_decoded_r;
    codes_delta = i_rec.kind != MB_P_SKIP && i_rec.kind != MB_PCM &&
                  (i_rec.kind == MB_I16 || i_rec.cbp != '0);
    qp_decoded = codes_delta ? i_rec.qp : qp_predicted;
    o_rec = i_rec;
    if (i_rec.kind != MB_PCM) o_rec.qp = qp_decoded;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) qp_decoded_r <= '0;
    else if (i_rec.valid) qp_decoded_r <= qp_decoded;
  end

  // Hold the forced skip with the S2 strobe
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) force_skip_r <= 1'b0;
    else if (boundary) force_skip_r <= pos_nxt[POS_S2].valid && force_skip;
  end

  assign o_s2_force_skip = force_skip_r;
  // Virtual coder backlog and the I_PCM escape. mb_bins carries the final bins of every
  // macroblock, tagged with its index, one cycle after S3 reports them, for the rate control.
  /* verilator lint_off UNUSEDSIGNAL */
  backlog_t coder_backlog;
  /* verilator lint_on UNUSEDSIGNAL */

  pv_slot_escape u_escape (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_frame_start(frame_start_r),
      .i_enable     (i_cfg.profile != PROFILE_BASELINE),
      .i_watermark  (i_cfg.escape_watermark),
      .i_slot_cycles(i_cfg.slot_cycles),
      .i_s3         (s3_r),
      .i_slot_cycle (cycle_r),
      .i_cost       (i_coder_cost),
      .o_escape     (o_escape),
      .i_final      (i_coder_final),
      .o_bins       (mb_bins),
      .o_backlog    (coder_backlog)
  );

  assign o_frame_req = frame_req_r;
  assign o_frame_start = frame_start_r;
  assign o_frame_end = frame_end_r;
  assign o_force_idr = force_idr_r;
  assign o_pre = pre_r;
  assign o_s1 = s1_r;
  assign o_s2 = s2_r;
  assign o_s3 = s3_r;
  assign o_s4 = s4_r;
  assign o_slot_cycle = cycle_r;
  assign o_slot_num = slot_num_r;
  assign o_bank = bank_r;
  assign o_events = events_r;

  // Schedule checks, as immediate assertions over registered history for the formal
  // proof and as concurrent properties in simulation
`ifndef SYNTHESIS
  `define PV_SLOT_CHECKS
`endif
`ifdef FORMAL
  `define PV_SLOT_CHECKS
`endif

`ifdef PV_SLOT_CHECKS
  pv_strobe_t [NUM_STAGES:1] chk_stage;
  logic                      chk_past_r;
  logic                      chk_bank_r;
  logic       [NUM_STAGES:1] chk_pending_r;
  logic       [NUM_STAGES:1] chk_prev_valid_r;
  mb_idx_t    [NUM_STAGES:1] chk_prev_idx_r;
  mb_idx_t    [NUM_STAGES:1] chk_next_idx_r;
  logic       [NUM_STAGES:1] chk_in_order;
  logic       [NUM_STAGES:1] chk_follows;
  logic                      chk_together;
  logic                      chk_bank_ok;
  logic       [NUM_STAGES:1] chk_mirror;
  logic       [NUM_STAGES:1] chk_prev_ok;
  logic       [NUM_STAGES:1] chk_next_ok;
  logic       [NUM_STAGES:1] chk_expect_ok;
  logic                      chk_in_line;
  logic                      chk_youngest_ok;
  logic                      chk_idle_ok;
  logic                      chk_cut;

  assign chk_stage = {o_s4, o_s3, o_s2, o_s1};

  // Record the schedule history
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_past_r       <= 1'b0;
      chk_bank_r       <= 1'b0;
      chk_pending_r    <= '0;
      chk_prev_valid_r <= '0;
      chk_prev_idx_r   <= '0;
      chk_next_idx_r   <= '0;
    end else begin
      chk_past_r <= 1'b1;
      chk_bank_r <= o_bank;
      for (int k = 1; k <= NUM_STAGES; k++) begin
        if (chk_stage[k].start) begin
          chk_pending_r[k] <= !chk_stage[k].bubble && !stage_done[k-1];
          chk_prev_valid_r[k] <= !chk_stage[k].bubble;
          chk_prev_idx_r[k] <= chk_stage[k].mb_idx;
          if (!chk_stage[k].bubble) chk_next_idx_r[k] <= chk_stage[k].mb_idx + mb_idx_t'(1);
        end else if (stage_done[k-1]) begin
          chk_pending_r[k] <= 1'b0;
        end
        if (o_frame_start) chk_next_idx_r[k] <= '0;
      end
    end
  end

  // Derive the properties
  always_comb begin
    for (int k = 1; k <= NUM_STAGES; k++) begin
      chk_in_order[k] = !chk_stage[k].start || chk_stage[k].bubble ||
                        chk_stage[k].mb_idx == chk_next_idx_r[k];
      chk_follows[k] = 1'b1;
      if (k > 1) begin
        chk_follows[k] = !chk_stage[k].start || chk_stage[k].bubble ||
                         (chk_prev_valid_r[k-1] && chk_prev_idx_r[k-1] == chk_stage[k].mb_idx);
      end
    end
    chk_together = o_pre.start == o_s1.start && o_s1.start == o_s2.start &&
                   o_s2.start == o_s3.start && o_s3.start == o_s4.start &&
                   o_s1.start == (o_slot_cycle == '0);
    chk_bank_ok = !chk_past_r || ((o_bank != chk_bank_r) == o_s1.start);
  end

  // Derive the invariants behind them
  // A stage has not yet taken the positions in front of its own, nor its own position in the
  // cycle of its start. The oldest of them is the macroblock it takes next.
  always_comb begin
    logic    have;
    mb_idx_t younger_idx;
    logic    untaken_any;
    mb_idx_t untaken_idx;
    int      stage_pos;

    chk_in_line = 1'b1;
    have = 1'b0;
    younger_idx = '0;
    for (int p = 0; p < NUM_POS; p++) begin
      if (pos_r[p].valid) begin
        if (have && pos_r[p].mb_idx + mb_idx_t'(1) != younger_idx) chk_in_line = 1'b0;
        have = 1'b1;
        younger_idx = pos_r[p].mb_idx;
      end
    end

    chk_youngest_ok = 1'b1;
    for (int p = NUM_POS - 1; p >= 0; p--) begin
      if (pos_r[p].valid) chk_youngest_ok = pos_r[p].mb_idx + mb_idx_t'(1) == next_idx_r;
    end
    // Only a stop or a discard below the next entry leaves a gap behind the youngest entry
    chk_cut = stop_r || (discard_r && next_idx_r > discard_idx_r);
    if (chk_cut) chk_youngest_ok = 1'b1;

    chk_idle_ok = !(frame_req_r && active_r);
    for (int p = 0; p < NUM_POS; p++) begin
      if (!active_r && pos_r[p].valid) chk_idle_ok = 1'b0;
    end

    for (int k = 1; k <= NUM_STAGES; k++) begin
      stage_pos = POS_S1 + k - 1;
      chk_mirror[k] = chk_stage[k].bubble == !pos_r[stage_pos].valid &&
                      (chk_stage[k].bubble || chk_stage[k].mb_idx == pos_r[stage_pos].mb_idx);
      chk_prev_ok[k] = chk_stage[k].start ||
                       (chk_prev_valid_r[k] == !chk_stage[k].bubble &&
                        (chk_stage[k].bubble || chk_prev_idx_r[k] == chk_stage[k].mb_idx));
      chk_expect_ok[k] = !expect_r[k-1] || pos_r[stage_pos].valid;

      untaken_any = 1'b0;
      untaken_idx = '0;
      for (int p = 0; p < NUM_POS; p++) begin
        if (pos_r[p].valid && (p < stage_pos || (p == stage_pos && chk_stage[k].start))) begin
          untaken_any = 1'b1;
          untaken_idx = pos_r[p].mb_idx;
        end
      end
      if (untaken_any) chk_next_ok[k] = untaken_idx == chk_next_idx_r[k];
      else chk_next_ok[k] = chk_cut || o_frame_start || next_idx_r == chk_next_idx_r[k];
    end
  end

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n && chk_past_r) begin
      for (int k = 1; k <= NUM_STAGES; k++) begin
        if (chk_stage[k].start) assert (!chk_pending_r[k]);
        assert (chk_in_order[k]);
        assert (chk_follows[k]);
      end
      assert (chk_together);
      assert (chk_bank_ok);
      assert (chk_mirror == '1);
      assert (chk_prev_ok == '1);
      assert (chk_next_ok == '1);
      assert (chk_expect_ok == '1);
      assert (chk_in_line);
      assert (chk_youngest_ok);
      assert (chk_idle_ok);
    end
  end
`else
  a_done_s1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_s1.start |-> !chk_pending_r[1]);
  a_done_s2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_s2.start |-> !chk_pending_r[2]);
  a_done_s3 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_s3.start |-> !chk_pending_r[3]);
  a_done_s4 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_s4.start |-> !chk_pending_r[4]);
  a_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &chk_in_order);
  a_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &chk_follows);
  a_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chk_together);
  a_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chk_bank_ok);
  a_go_when_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_frame_go |-> o_frame_req);
  a_mirror :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chk_past_r |-> chk_mirror == '1);
  a_prev :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chk_past_r |-> chk_prev_ok == '1);
  a_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chk_past_r |-> chk_next_ok == '1);
  a_expect :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chk_expect_ok == '1);
  a_in_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chk_in_line);
  a_youngest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chk_youngest_ok);
  a_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chk_idle_ok);
`endif
`endif
  `undef PV_SLOT_CHECKS

endmodule
