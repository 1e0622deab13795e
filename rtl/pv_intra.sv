// Intra prediction, intra or inter choice and the final macroblock record
module pv_intra
  import pv_pkg::*;
  import pv_s3_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    // Only a few fields of the configuration, frame and strobe are used here,
    // and the prediction buffer banks are mapped inside pv_xfm
    /* verilator lint_off UNUSEDSIGNAL */
    input  pv_cfg_t        i_cfg,
    input  pv_frame_t      i_frame,
    input  logic           i_frame_start,
    input  pv_strobe_t     i_s3,
    input  logic           i_bank,
    /* verilator lint_on UNUSEDSIGNAL */
    input  slot_cycle_t    i_slot_cycle,
    input  pv_inter_t      i_inter,
    output pv_src_req_t    o_src_req,
    /* verilator lint_off UNUSEDSIGNAL */
    input  pv_src_rsp_t    i_src_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output pv_s3_req_t     o_s3_req,
    input  pv_s3_rsp_t     i_s3_rsp,
    output pv_mb_rec_t     o_rec,
    output logic           o_done,
    // I_PCM escape on coder backlog
    input  pv_coef_wr_t    i_coef_wr,
    output pv_coder_cost_t o_coder_cost,
    input  pv_escape_t     i_escape,
    output pv_mb_bins_t    o_coder_final,
    output pv_coef_wr_t    o_pcm_coef_wr,
    output pv_recon_wr_t   o_pcm_recon_wr
);

  // Schedule inside the slot
  localparam int unsigned LUMA_SAD_CYCLE = 4;
  localparam int unsigned CHROMA_SAD_CYCLE = LUMA_SAD_CYCLE + 64;
  localparam int unsigned SAD_END_CYCLE = CHROMA_SAD_CYCLE + 32;
  localparam int unsigned PRED_LATENCY = 2;
  localparam int unsigned SAD_STAGES = 3;
  localparam int unsigned COMPARE_CYCLE = SAD_END_CYCLE + SRC_LATENCY + SAD_STAGES;
  localparam int unsigned CHOOSE_CYCLE = COMPARE_CYCLE + 1;
  localparam int unsigned I4_CHOOSE_CYCLE = I4_END_CYCLE;
  localparam int unsigned DECIDE_CYCLE = I4_CHOOSE_CYCLE + 1;
  localparam int unsigned PRED_GEN_CYCLE = INTRA_PRED_CYCLE - PRED_LATENCY;
  localparam int unsigned LUMA_PRED_ROWS = 16;
  localparam int unsigned SAD_W = 16;

  typedef logic [15:0][PIX_W-1:0] row_t;

  // Stop elaboration if the schedule no longer fits
  if (PRED_LATENCY != SRC_LATENCY) begin : g_latency_check
    $error("prediction and source latencies differ");
  end
  if (SAD_END_CYCLE > I4_START_CYCLE || CHOOSE_CYCLE >= I4_START_CYCLE
      || DECIDE_CYCLE + 1 >= PRED_GEN_CYCLE) begin : g_cycle_check
    $error("mode decision does not fit before the prediction rows");
  end
  if (CHROMA_GEN_CYCLE <= CHOOSE_CYCLE || CHROMA_INTRA_CYCLE < CHROMA_GEN_CYCLE + 8 + PRED_LATENCY + 1
      || CHROMA_INTRA_CYCLE + XFM_CHROMA_CYCLES >= I4_END_CYCLE) begin : g_chroma_check
    $error("loop chroma does not fit between the mode choice and the end of the loop");
  end

  // Slot state
  logic      active_r;
  mb_idx_t   mb_idx_r;
  mb_col_t   mb_col_r;
  mb_row_t   mb_row_r;
  qp_t       qp_r;
  logic      top_avail_r;
  logic      left_avail_r;
  logic      right_avail_r;
  logic      idr_r;
  pv_inter_t inter_next_r;
  // The macroblock address of the captured decision is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  pv_inter_t inter_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      cycle_active;

  assign cycle_active = active_r && !i_s3.start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) active_r <= 1'b0;
    else if (i_s3.start) active_r <= !i_s3.bubble;
  end

  always_ff @(posedge i_clk) begin
    if (i_s3.start) begin
      mb_idx_r      <= i_s3.mb_idx;
      mb_col_r      <= i_s3.mb_col;
      mb_row_r      <= i_s3.mb_row;
      qp_r          <= i_s3.qp;
      top_avail_r   <= !i_s3.slice_top;
      left_avail_r  <= i_s3.mb_col != '0;
      right_avail_r <= !i_s3.slice_top && (i_s3.mb_col + 1'b1) < i_cfg.mb_cols;
      idr_r         <= i_frame.idr;
    end
  end

  // Capture the inter decision in S2 for the next slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inter_next_r <= '0;
      inter_r      <= '0;
    end else begin
      if (i_s3.start) begin
        inter_r            <= inter_next_r;
        inter_next_r.valid <= 1'b0;
      end
      if (i_inter.valid) inter_next_r <= i_inter;
    end
  end

  // Neighbours of the macroblock: upper row, left column, corners and records
  logic                                    record_write;
  row_t                                    top_luma;
  logic             [      7:0][PIX_W-1:0] top_cb;
  logic             [      7:0][PIX_W-1:0] top_cr;
  logic             [      7:0][PIX_W-1:0] top_right;
  row_t                                    left_luma;
  logic             [      7:0][PIX_W-1:0] left_cb;
  logic             [      7:0][PIX_W-1:0] left_cr;
  logic             [PIX_W-1:0]            corner;
  logic             [PIX_W-1:0]            corner_cb;
  logic             [PIX_W-1:0]            corner_cr;
  // Each neighbour position reads only its own fields
  /* verilator lint_off UNUSEDSIGNAL */
  intra_neighbour_t                        above;
  intra_neighbour_t                        above_right;
  intra_neighbour_t                        above_left;
  pv_mb_rec_t                              left_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                    top_intra_avail;
  logic                                    left_intra_avail;
  logic                                    corner_intra_avail;
  logic                                    upper_left_intra_avail;
  logic                                    right_intra_avail;
  logic                                    column_edge;
  pv_mb_rec_t                              record;

  assign record_write = cycle_active && i_slot_cycle == slot_cycle_t'(INTRA_RECORD_CYCLE);

  pv_intra_nbr u_nbr (
      .i_clk                   (i_clk),
      .i_cfg                   (i_cfg),
      .i_frame                 (i_frame),
      .i_s3                    (i_s3),
      .i_slot_cycle            (i_slot_cycle),
      .i_cycle_active          (cycle_active),
      .i_record_write          (record_write),
      .i_mb_col                (mb_col_r),
      .i_top_avail             (top_avail_r),
      .i_left_avail            (left_avail_r),
      .i_right_avail           (right_avail_r),
      .i_s3_rsp                (i_s3_rsp),
      .i_pcm_recon_wr          (o_pcm_recon_wr),
      .i_record                (record),
      .o_top_luma              (top_luma),
      .o_top_cb                (top_cb),
      .o_top_cr                (top_cr),
      .o_top_right             (top_right),
      .o_left_luma             (left_luma),
      .o_left_cb               (left_cb),
      .o_left_cr               (left_cr),
      .o_corner                (corner),
      .o_corner_cb             (corner_cb),
      .o_corner_cr             (corner_cr),
      .o_above                 (above),
      .o_above_right           (above_right),
      .o_above_left            (above_left),
      .o_left_rec              (left_rec),
      .o_top_intra_avail       (top_intra_avail),
      .o_left_intra_avail      (left_intra_avail),
      .o_corner_intra_avail    (corner_intra_avail),
      .o_upper_left_intra_avail(upper_left_intra_avail),
      .o_right_intra_avail     (right_intra_avail),
      .o_column_edge           (column_edge)
  );

  // Prediction generator
  logic           i4_gen_valid;
  i4_edge_t       i4_gen_edge;
  logic     [3:0] i4_gen_mode;
  logic           gen_chroma;
  logic     [1:0] gen_mode;
  logic     [3:0] gen_row;
  row_t           gen_pred;
  logic           i8_gen_valid;
  i8_edge_t       i8_gen_edge;
  logic     [3:0] i8_gen_mode;
  logic     [1:0] i8_gen_quarter;

  pv_intra_pred u_pred (
      .i_clk       (i_clk),
      .i_top_avail (top_intra_avail),
      .i_left_avail(left_intra_avail),
      .i_top       (top_luma),
      .i_left      (left_luma),
      .i_corner    (corner),
      .i_top_cb    (top_cb),
      .i_left_cb   (left_cb),
      .i_corner_cb (corner_cb),
      .i_top_cr    (top_cr),
      .i_left_cr   (left_cr),
      .i_corner_cr (corner_cr),
      .i_chroma    (gen_chroma),
      .i_i4        (i4_gen_valid),
      .i_edge      (i4_gen_edge),
      .i_i4_mode   (i4_gen_mode),
      .i_i8        (i8_gen_valid),
      .i_i8_edge   (i8_gen_edge),
      .i_i8_mode   (i8_gen_mode),
      .i_i8_quarter(i8_gen_quarter),
      .i_mode      (gen_mode),
      .i_row       (gen_row),
      .o_pred      (gen_pred)
  );

  // Decode the walk and the prediction rows one cycle early to drive the
  // requests from flops. This relies on the start pulse coming only at slot
  // cycle 0, where the counter wraps.
  logic                        sad_issue_r;
  logic [            6:0]      sad_step_r;
  logic                        pred_gen_r;
  logic [            3:0]      pred_gen_step_r;
  logic                        chroma_gen_r;
  logic [            2:0]      chroma_gen_row_r;
  logic [SRC_LATENCY-1:0]      src_pending_r;
  logic [SRC_LATENCY-1:0][6:0] src_step_r;
  logic [            6:0]      rsp_step;
  logic [            1:0]      luma_mode_r;
  logic [            1:0]      chroma_mode_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sad_issue_r  <= 1'b0;
      pred_gen_r   <= 1'b0;
      chroma_gen_r <= 1'b0;
    end else begin
      sad_issue_r <= active_r && i_slot_cycle >= slot_cycle_t'(LUMA_SAD_CYCLE - 1)
          && i_slot_cycle < slot_cycle_t'(SAD_END_CYCLE - 1);
      pred_gen_r <= active_r && i_slot_cycle >= slot_cycle_t'(PRED_GEN_CYCLE - 1)
          && i_slot_cycle < slot_cycle_t'(PRED_GEN_CYCLE - 1 + LUMA_PRED_ROWS);
      chroma_gen_r <= active_r && i_slot_cycle >= slot_cycle_t'(CHROMA_GEN_CYCLE - 1)
          && i_slot_cycle < slot_cycle_t'(CHROMA_GEN_CYCLE - 1 + 8);
    end
    sad_step_r       <= 7'(i_slot_cycle - slot_cycle_t'(LUMA_SAD_CYCLE - 1));
    pred_gen_step_r  <= 4'(i_slot_cycle - slot_cycle_t'(PRED_GEN_CYCLE - 1));
    chroma_gen_row_r <= 3'(i_slot_cycle - slot_cycle_t'(CHROMA_GEN_CYCLE - 1));
  end

  // Request source rows
  pv_src_req_t walk_src_req;
  pv_src_req_t pcm_src_req;

  always_comb begin
    walk_src_req       = '0;
    walk_src_req.valid = sad_issue_r;
    if (sad_step_r < 7'd64) begin
      walk_src_req.row = sad_step_r[3:0];
    end else begin
      walk_src_req.chroma = 1'b1;
      walk_src_req.row    = {1'b0, sad_step_r[2:0]};
    end
  end

  assign o_src_req = pcm_src_req.valid ? pcm_src_req : walk_src_req;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) src_pending_r <= '0;
    else src_pending_r <= {src_pending_r[SRC_LATENCY-2:0], sad_issue_r};
    src_step_r <= {src_step_r[SRC_LATENCY-2:0], sad_step_r};
  end

  assign rsp_step = src_step_r[SRC_LATENCY-1];

  // Share the generator between the walk and the chosen modes
  always_comb begin
    if (pred_gen_r) begin
      gen_chroma = 1'b0;
      gen_mode   = luma_mode_r;
      gen_row    = pred_gen_step_r;
    end else if (chroma_gen_r) begin
      gen_chroma = 1'b1;
      gen_mode   = chroma_mode_r;
      gen_row    = {1'b0, chroma_gen_row_r};
    end else if (sad_step_r < 7'd64) begin
      gen_chroma = 1'b0;
      gen_mode   = sad_step_r[5:4];
      gen_row    = sad_step_r[3:0];
    end else begin
      gen_chroma = 1'b1;
      gen_mode   = sad_step_r[4:3];
      gen_row    = {1'b0, sad_step_r[2:0]};
    end
  end

  // Deinterleave chroma source rows
  row_t src_planar;

  always_comb begin
    src_planar = i_src_rsp.pix;
    if (rsp_step >= 7'd64) begin
      for (int j = 0; j < 8; j++) begin
        src_planar[j]   = i_src_rsp.pix[2*j];
        src_planar[8+j] = i_src_rsp.pix[2*j+1];
      end
    end
  end

  // Keep the luma source rows of the first walk pass for the 4x4 loop
  row_t [15:0] src_luma_r;

  always_ff @(posedge i_clk) begin
    if (src_pending_r[SRC_LATENCY-1] && rsp_step < 7'd16) src_luma_r[rsp_step[3:0]] <= src_planar;
  end

  // Sum and compare the mode SADs
  logic [3:0][SAD_W-1:0] luma_sad_r;
  logic [3:0][      3:0] luma_no_worse_r;
  logic [3:0][      3:0] chroma_no_worse_r;

  pv_intra_sad #(
      .SAD_W(SAD_W)
  ) u_sad (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (i_s3.start),
      .i_valid          (src_pending_r[SRC_LATENCY-1]),
      .i_step           (rsp_step),
      .i_src            (src_planar),
      .i_pred           (gen_pred),
      .i_compare        (cycle_active && i_slot_cycle == slot_cycle_t'(COMPARE_CYCLE)),
      .o_luma_sad       (luma_sad_r),
      .o_luma_no_worse  (luma_no_worse_r),
      .o_chroma_no_worse(chroma_no_worse_r)
  );

  // Choose the luma and chroma modes, lower number on a tie
  function automatic logic [1:0] pick_mode(
      input logic [3:0] allowed, input logic [3:0][3:0] no_worse, input logic [1:0] first);
    logic [1:0] best;
    best = first;
    for (int m = 3; m >= 0; m--) begin
      if (allowed[m] && no_worse[m][best]) best = 2'(m);
    end
    return best;
  endfunction

  logic [3:0] luma_allowed;
  logic [3:0] chroma_allowed;
  logic [1:0] luma_best;
  logic [1:0] chroma_best;

  assign luma_allowed   = {corner_intra_avail, 1'b1, left_intra_avail, top_intra_avail};
  assign chroma_allowed = {corner_intra_avail, top_intra_avail, left_intra_avail, 1'b1};
  assign luma_best      = pick_mode(luma_allowed, luma_no_worse_r, 2'd2);
  assign chroma_best    = pick_mode(chroma_allowed, chroma_no_worse_r, 2'd0);

  // Exact P_Skip vector from the final neighbour records
  mv_t skip_mv;

  pv_intra_skip u_skip (
      .i_clk        (i_clk),
      .i_left_avail (left_avail_r),
      .i_top_avail  (top_avail_r),
      .i_right_avail(right_avail_r),
      .i_left_inter (left_rec.kind <= MB_P_8X8),
      .i_left_ref   (left_rec.ref_idx[1]),
      .i_left_mv    (left_rec.mv[3]),
      .i_above      (above),
      .i_above_right(above_right),
      .i_above_left (above_left),
      .o_skip_mv    (skip_mv)
  );

  // Intra 4x4 loop
  logic              i4_done;
  logic  [15:0][3:0] i4_modes;
  logic  [15:0]      i4_hits;
  cost_t             i4_cost;
  row_t  [15:0]      i4_pred_rows;
  logic              i4_start;
  logic              left_i4;
  logic              i4_code_valid;
  row_t              i4_code_src;
  row_t              i4_code_pred;
  logic  [ 3:0][3:0] left_modes;

  assign i4_start = cycle_active && i_slot_cycle == slot_cycle_t'(I4_START_CYCLE - 1);
  assign left_i4  = left_rec.kind == MB_I4 || left_rec.kind == MB_I8;

  always_comb begin
    for (int y = 0; y < 4; y++) left_modes[y] = left_rec.i4_modes[4*y+3];
  end

  pv_intra_i4 u_i4 (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (i4_start),
      .i_top_avail  (top_intra_avail),
      .i_left_avail (left_intra_avail),
      .i_right_avail(right_intra_avail),
      .i_corner_ok  (corner_intra_avail),
      .i_column_edge(column_edge),
      .i_top        (top_luma),
      .i_top_right  (top_right[3:0]),
      .i_left       (left_luma),
      .i_corner     (corner),
      .i_src        (src_luma_r),
      .i_left_i4    (left_i4),
      .i_left_modes (left_modes),
      .i_top_i4     (above.i4),
      .i_top_modes  (above.modes_low),
      .i_lambda     (lambda_of(qp_r)),
      .o_gen_valid  (i4_gen_valid),
      .o_gen_edge   (i4_gen_edge),
      .o_gen_mode   (i4_gen_mode),
      .i_gen_pred   (gen_pred),
      .o_code_valid (i4_code_valid),
      .o_code_src   (i4_code_src),
      .o_code_pred  (i4_code_pred),
      .i_recon_valid(i_s3_rsp.loop4_valid),
      .i_recon      (i_s3_rsp.recon),
      .o_done       (i4_done),
      .o_modes      (i4_modes),
      .o_hits       (i4_hits),
      .o_cost       (i4_cost),
      .o_pred_rows  (i4_pred_rows)
  );

  // Intra 8x8 loop
  logic                    i8_on;
  logic                    i8_start;
  logic                    i8_done;
  logic  [ 3:0][      3:0] i8_modes;
  logic  [ 3:0]            i8_hits;
  cost_t                   i8_cost;
  row_t  [15:0]            i8_pred_rows;
  logic                    i8_code_valid;
  logic  [ 1:0]            i8_code_beat;
  logic  [15:0][PIX_W-1:0] i8_code_src;
  logic  [15:0][PIX_W-1:0] i8_code_pred;

  assign i8_on    = i_cfg.profile == PROFILE_HIGH && i_cfg.transform_8x8;
  assign i8_start = i4_start && i8_on;

  pv_intra_i8 u_i8 (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (i8_start),
      .i_top_avail  (top_intra_avail),
      .i_left_avail (left_intra_avail),
      .i_right_avail(right_intra_avail),
      .i_corner_ok  (upper_left_intra_avail),
      .i_column_edge(column_edge),
      .i_top        (top_luma),
      .i_top_right  (top_right),
      .i_left       (left_luma),
      .i_corner     (corner),
      .i_src        (src_luma_r),
      .i_left_i4    (left_i4),
      .i_left_modes (left_modes),
      .i_top_i4     (above.i4),
      .i_top_modes  (above.modes_low),
      .i_lambda     (lambda_of(qp_r)),
      .o_gen_valid  (i8_gen_valid),
      .o_gen_edge   (i8_gen_edge),
      .o_gen_mode   (i8_gen_mode),
      .o_gen_quarter(i8_gen_quarter),
      .i_gen_pred   (gen_pred),
      .o_code_valid (i8_code_valid),
      .o_code_beat  (i8_code_beat),
      .o_code_src   (i8_code_src),
      .o_code_pred  (i8_code_pred),
      .i_recon_valid(i_s3_rsp.loop8_valid),
      .i_recon_beat (i_s3_rsp.loop_beat),
      .i_recon      (i_s3_rsp.recon),
      .o_done       (i8_done),
      .o_modes      (i8_modes),
      .o_hits       (i8_hits),
      .o_cost       (i8_cost),
      .o_pred_rows  (i8_pred_rows)
  );

  // Intra 4x4 against Intra16x16, Intra16x16 on a tie
  logic [SAD_W-1:0] best_sad_r;
  logic             i4_r;
  logic [ COST_W:0] intra_cost_r;
  logic [ COST_W:0] i16_cost;

  assign i16_cost = (COST_W + 1)'(best_sad_r) + (COST_W + 1)'({lambda_of(qp_r), 3'b000});

  always_ff @(posedge i_clk) begin
    if (cycle_active && i_slot_cycle == slot_cycle_t'(I4_CHOOSE_CYCLE)) begin
      i4_r         <= (COST_W + 1)'(i4_cost) < i16_cost;
      intra_cost_r <= (COST_W + 1)'(i4_cost) < i16_cost ? (COST_W + 1)'(i4_cost) : i16_cost;
    end
  end

  // Intra 8x8 wins only below both, because the other two take its ties
  logic            i8_r;
  logic [COST_W:0] i8_cost_r;
  logic [COST_W:0] intra_cost;

  always_ff @(posedge i_clk) begin
    if (cycle_active && i_slot_cycle == slot_cycle_t'(I4_CHOOSE_CYCLE)) begin
      i8_r <= i8_on && (COST_W + 1)'(i8_cost) < i16_cost && i8_cost < i4_cost;
      i8_cost_r <= (COST_W + 1)'(i8_cost);
    end
  end

  assign intra_cost = i8_r ? i8_cost_r : intra_cost_r;

  // Intra or inter, skip repair, and the residual mode for pv_xfm
  logic intra_r;
  logic no_residual_r;
  logic skip_kept_r;
  logic promotable_r;

  always_ff @(posedge i_clk) begin
    if (cycle_active && i_slot_cycle == slot_cycle_t'(CHOOSE_CYCLE)) begin
      luma_mode_r <= luma_best;
      chroma_mode_r <= chroma_best;
      best_sad_r <= luma_sad_r[luma_best];
      no_residual_r <= inter_r.kind == MB_P_SKIP;
      skip_kept_r <= inter_r.skip_mv == skip_mv;
      promotable_r  <= inter_r.kind == MB_P_16X16 && inter_r.ref_idx == '0 && inter_r.mv[0] == skip_mv;
    end
    if (cycle_active && i_slot_cycle == slot_cycle_t'(DECIDE_CYCLE)) begin
      intra_r <= idr_r || !inter_r.valid || intra_cost < (COST_W + 1)'(inter_r.cost);
    end
  end

  // Register the requests to pv_xfm. The vectors are taken straight from the
  // captured decision, which holds for the whole slot, to save a second copy.
  logic            mc_valid_r;
  logic            pred_stage_r;
  logic      [4:0] pred_stage_row_r;
  logic            pred_valid_r;
  logic      [4:0] pred_row_r;
  logic            code_valid_r;
  res_mode_e       code_mode_r;
  logic            chroma_valid_r;
  logic            chroma_intra_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mc_valid_r       <= 1'b0;
      pred_stage_r     <= 1'b0;
      pred_stage_row_r <= '0;
      pred_valid_r     <= 1'b0;
      pred_row_r       <= '0;
      code_valid_r     <= 1'b0;
      code_mode_r      <= RES_NONE;
      chroma_valid_r   <= 1'b0;
      chroma_intra_r   <= 1'b0;
    end else begin
      // Skip compensation when S2 left no inter candidate, because its vectors
      // then carry no meaning and need not lie inside the window.
      mc_valid_r <= active_r && i_slot_cycle == slot_cycle_t'(INTRA_MC_CYCLE - 1) && !idr_r
          && inter_r.valid && inter_r.cost != '1;

      // Intra chroma rows of the loop go to rows 24 to 31
      pred_stage_r <= pred_gen_r && intra_r || chroma_gen_r;
      pred_stage_row_r <= '0;
      if (pred_gen_r && intra_r) pred_stage_row_r <= {1'b0, pred_gen_step_r};
      else if (chroma_gen_r) pred_stage_row_r <= 5'(CHROMA_INTRA_ROW) + 5'(chroma_gen_row_r);

      // Code the chroma of both alternatives in the loop
      chroma_valid_r <= active_r && (i_slot_cycle == slot_cycle_t'(CHROMA_INTER_CYCLE - 1)
          || i_slot_cycle == slot_cycle_t'(CHROMA_INTRA_CYCLE - 1));
      chroma_intra_r <= i_slot_cycle == slot_cycle_t'(CHROMA_INTRA_CYCLE - 1);
      pred_valid_r <= pred_stage_r;
      pred_row_r <= pred_stage_row_r;

      code_valid_r <= 1'b0;
      code_mode_r <= RES_NONE;
      if (active_r && i_slot_cycle == slot_cycle_t'(INTRA_CODE_CYCLE - 1)) begin
        code_valid_r <= 1'b1;
        if (intra_r) code_mode_r <= i4_r || i8_r ? RES_INTRA4 : RES_INTRA16;
        else code_mode_r <= no_residual_r ? RES_NONE : RES_INTER;
      end
    end
  end

  always_comb begin
    o_s3_req            = '0;
    o_s3_req.mc_valid   = mc_valid_r;
    o_s3_req.mc_ref     = inter_r.kind == MB_P_SKIP ? '0 : inter_r.ref_idx;
    o_s3_req.mc_mv      = inter_r.kind == MB_P_SKIP ? {16{inter_r.skip_mv}} : inter_r.mv;
    o_s3_req.pred_valid = pred_valid_r;
    o_s3_req.pred_row   = pred_row_r;
    o_s3_req.pred       = '0;
    if (pred_valid_r) begin
      o_s3_req.pred = i4_r && !pred_row_r[4] ? i4_pred_rows[pred_row_r[3:0]] : gen_pred;
      if (i8_r && !pred_row_r[4]) o_s3_req.pred = i8_pred_rows[pred_row_r[3:0]];
    end
    o_s3_req.code_valid   = code_valid_r;
    o_s3_req.mode         = code_mode_r;
    o_s3_req.loop4_valid  = i4_code_valid;
    o_s3_req.loop8_valid  = i8_code_valid;
    o_s3_req.loop_beat    = i8_code_beat;
    o_s3_req.loop_src     = i8_code_valid ? i8_code_src : i4_code_src;
    o_s3_req.loop_pred    = i8_code_valid ? i8_code_pred : i4_code_pred;
    o_s3_req.chroma_valid = chroma_valid_r;
    o_s3_req.chroma_intra = chroma_intra_r;
    if (code_mode_r == RES_INTRA4) o_s3_req.transform_8x8 = i8_r;
    if (code_mode_r == RES_INTER) begin
      o_s3_req.transform_8x8 =
          inter_transform_8x8(i_cfg.transform_8x8, inter_r.kind, inter_r.sub_kind);
    end
  end

  // Final record, bin count and I_PCM escape
  pv_intra_rec u_rec (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (i_cfg),
      .i_frame       (i_frame),
      .i_s3          (i_s3),
      .i_slot_cycle  (i_slot_cycle),
      .i_cycle_active(cycle_active),
      .i_record_write(record_write),
      .i_mb_idx      (mb_idx_r),
      .i_mb_col      (mb_col_r),
      .i_mb_row      (mb_row_r),
      .i_qp          (qp_r),
      .i_idr         (idr_r),
      .i_intra       (intra_r),
      .i_i4          (i4_r),
      .i_i8          (i8_r),
      .i_no_residual (no_residual_r),
      .i_skip_kept   (skip_kept_r),
      .i_promotable  (promotable_r),
      .i_inter       (inter_r),
      .i_skip_mv     (skip_mv),
      .i_luma_mode   (luma_mode_r),
      .i_chroma_mode (chroma_mode_r),
      .i_i4_modes    (i4_modes),
      .i_i4_hits     (i4_hits),
      .i_i8_modes    (i8_modes),
      .i_i8_hits     (i8_hits),
      .i_s3_rsp      (i_s3_rsp),
      .i_coef_wr     (i_coef_wr),
      .i_escape      (i_escape),
      .i_src_rsp     (i_src_rsp),
      .o_src_req     (pcm_src_req),
      .o_record      (record),
      .o_rec         (o_rec),
      .o_done        (o_done),
      .o_coder_cost  (o_coder_cost),
      .o_coder_final (o_coder_final),
      .o_pcm_coef_wr (o_pcm_coef_wr),
      .o_pcm_recon_wr(o_pcm_recon_wr)
  );

`ifndef SYNTHESIS
  // The generator serves one client at a time
  a_generator_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(pred_gen_r && sad_issue_r) && !(i4_gen_valid && (pred_gen_r || sad_issue_r)));

  // Intra chroma rows take the generator in the free Intra 8x8 windows
  a_generator_free_chroma :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    chroma_gen_r |-> !i4_gen_valid && !i8_gen_valid && !pred_gen_r && !sad_issue_r);

  // The chroma requests follow the chroma mode choice and the intra rows
  a_chroma_request_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s3_req.chroma_valid == (cycle_active && (i_slot_cycle == slot_cycle_t'(CHROMA_INTER_CYCLE)
        || i_slot_cycle == slot_cycle_t'(CHROMA_INTRA_CYCLE))));

  a_chroma_request_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s3_req.chroma_valid |-> o_s3_req.chroma_intra == (i_slot_cycle == slot_cycle_t'(CHROMA_INTRA_CYCLE)));

  // The two loops never send to pv_xfm in the same cycle
  a_loop_requests_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i4_code_valid && i8_code_valid));

  // The 8x8 loop takes the generator only in cycles the other clients leave free
  a_generator_free_i8 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i8_gen_valid |-> !i4_gen_valid && !pred_gen_r && !sad_issue_r);

  // The 4x4 loop of every macroblock ends at its fixed cycle, before the choice reads its cost
  a_i4_done_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i4_done == (cycle_active && i_slot_cycle == slot_cycle_t'(I4_END_CYCLE)));

  // The 8x8 cost and modes are final when the choice reads them
  a_i8_cost_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i8_done == (cycle_active && i8_on && i_slot_cycle == slot_cycle_t'(I4_CHOOSE_CYCLE)));

  // The 8x8 loop ends after the last beat of block 3, long before the coding pass
  a_i8_recon_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_s3_rsp.loop8_valid |-> i_slot_cycle < slot_cycle_t'(I8_END_CYCLE));

  // Only the 16 luma rows go to the pass, row n at cycle 550 + n, because the
  // pass takes the intra chroma from the stores of the loop
  a_pred_rows_luma :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s3_req.pred_valid && i_slot_cycle >= slot_cycle_t'(INTRA_PRED_CYCLE)
        |-> o_s3_req.pred_row < 5'(LUMA_PRED_ROWS)
        && i_slot_cycle == slot_cycle_t'(INTRA_PRED_CYCLE) + slot_cycle_t'(o_s3_req.pred_row));

  // pv_intra_bins counts the levels of a pass that starts at this cycle
  a_code_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s3_req.code_valid |-> i_slot_cycle == slot_cycle_t'(INTRA_CODE_CYCLE));

  // The early decode relies on the start pulse at cycle 0 only
  a_start_at_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_s3.start |-> i_slot_cycle == '0);

  // The escape walk never meets the SAD walk on the source port
  a_escape_source_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(pcm_src_req.valid && walk_src_req.valid));

  // The S2 decision arrives once per slot. In the start cycle the previous
  // decision is still held while it moves on, so a pulse there is legal.
  a_inter_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_inter.valid && !i_s3.start |-> !inter_next_r.valid);
`endif

endmodule
