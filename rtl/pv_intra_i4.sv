// Intra 4x4 mode choice and reconstruction loop
module pv_intra_i4
  import pv_pkg::*;
  import pv_s3_pkg::*;
(
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_start,
    input  logic                                        i_top_avail,
    input  logic                                        i_left_avail,
    input  logic                                        i_right_avail,
    input  logic                                        i_corner_ok,
    input  logic                                        i_column_edge,
    input  logic     [      15:0][PIX_W-1:0]            i_top,
    input  logic     [       3:0][PIX_W-1:0]            i_top_right,
    input  logic     [      15:0][PIX_W-1:0]            i_left,
    input  logic     [ PIX_W-1:0]                       i_corner,
    input  logic     [      15:0][     15:0][PIX_W-1:0] i_src,
    input  logic                                        i_left_i4,
    input  logic     [       3:0][      3:0]            i_left_modes,
    input  logic                                        i_top_i4,
    input  logic     [       3:0][      3:0]            i_top_modes,
    input  logic     [       6:0]                       i_lambda,
    output logic                                        o_gen_valid,
    output i4_edge_t                                    o_gen_edge,
    output logic     [       3:0]                       o_gen_mode,
    input  logic     [      15:0][PIX_W-1:0]            i_gen_pred,
    output logic                                        o_code_valid,
    output logic     [      15:0][PIX_W-1:0]            o_code_src,
    output logic     [      15:0][PIX_W-1:0]            o_code_pred,
    input  logic                                        i_recon_valid,
    input  logic     [      15:0][PIX_W-1:0]            i_recon,
    output logic                                        o_done,
    output logic     [      15:0][      3:0]            o_modes,
    output logic     [      15:0]                       o_hits,
    output logic     [COST_W-1:0]                       o_cost,
    output logic     [      15:0][     15:0][PIX_W-1:0] o_pred_rows
);

  localparam int unsigned PHASE_W = 5;
  localparam int unsigned SEARCH_FIRST = 1;
  localparam int unsigned PRED_LATENCY = 2;
  localparam int unsigned SAD_STAGES = 3;
  localparam int unsigned CHOSEN_PHASE = SEARCH_FIRST + I4_MODES + PRED_LATENCY + SAD_STAGES + 1;
  localparam int unsigned CODE_PHASE = CHOSEN_PHASE + PRED_LATENCY;
  localparam int unsigned BLK_LATENCY = 8;
  localparam int unsigned RECON_PHASE = CODE_PHASE + BLK_LATENCY;
  localparam int unsigned BLOCK_COST_W = 13;

  typedef logic [3:0][PIX_W-1:0] quad_t;

  // Stop elaboration if the block steps outgrow the period
  if (RECON_PHASE + 1 != I4_PERIOD) begin : g_period_check
    $error("intra 4x4 steps do not match I4_PERIOD");
  end

  // Raster position of a block in decoding order
  function automatic logic [3:0] raster_of(input logic [3:0] blk);
    return {blk[3], blk[1], blk[2], blk[0]};
  endfunction

  // Upper-right samples inside the macroblock exist only for earlier blocks
  function automatic logic inner_right_avail(input logic [3:0] raster);
    case (raster)
      4'd4, 4'd6, 4'd8, 4'd9, 4'd10, 4'd12, 4'd14: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Block counter and phase
  logic               running_r;
  logic [PHASE_W-1:0] phase_r;
  logic [        3:0] blk_r;
  logic [        3:0] raster;
  logic [        1:0] bx;
  logic [        1:0] by;

  assign raster = raster_of(blk_r);
  assign bx     = raster[1:0];
  assign by     = raster[3:2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      phase_r   <= '0;
      blk_r     <= '0;
    end else if (i_start) begin
      running_r <= 1'b1;
      phase_r   <= '0;
      blk_r     <= '0;
    end else if (running_r) begin
      if (phase_r == PHASE_W'(I4_PERIOD - 1)) begin
        phase_r <= '0;
        blk_r   <= blk_r + 4'd1;
        if (blk_r == 4'd15) running_r <= 1'b0;
      end else begin
        phase_r <= phase_r + 1'b1;
      end
    end
  end

  // Right column and bottom row of every reconstructed block
  quad_t [15:0] right_col_r;
  quad_t [15:0] bottom_row_r;
  logic [15:0][3:0] modes_r;
  logic [15:0] hits_r;

  // Gather the edge of the block
  i4_edge_t edge_now;

  always_comb begin
    quad_t left;
    quad_t top;
    quad_t top_right;
    logic [PIX_W-1:0] corner;
    logic right_avail;
    for (int k = 0; k < 4; k++) begin
      left[k] = bx != 0 ? right_col_r[raster-4'd1][k] : i_left[{by, 2'(k)}];
      top[k]  = by != 0 ? bottom_row_r[raster-4'd4][k] : i_top[{bx, 2'(k)}];
    end
    if (by == 0 && bx != 2'd3) begin
      right_avail = i_top_avail;
      for (int k = 0; k < 4; k++) top_right[k] = i_top[{bx+2'd1, 2'(k)}];
    end else if (by == 0) begin
      right_avail = i_right_avail;
      top_right   = i_top_right;
    end else begin
      right_avail = inner_right_avail(raster);
      top_right   = bottom_row_r[raster-4'd3];
    end
    if (!right_avail) top_right = {4{top[3]}};
    if (bx != 0 && by != 0) corner = bottom_row_r[raster-4'd5][3];
    else if (by != 0) corner = i_left[{by, 2'd0}-4'd1];
    else if (bx != 0) corner = i_top[{bx, 2'd0}-4'd1];
    else corner = i_corner;
    edge_now.top_avail  = by != 0 || i_top_avail;
    edge_now.left_avail = bx != 0 || i_left_avail;
    edge_now.pix        = {top_right, top, corner, left[0], left[1], left[2], left[3]};
  end

  // Derive predIntra4x4PredMode
  logic [3:0] pred_mode;

  always_comb begin
    logic       a_avail;
    logic       b_avail;
    logic [3:0] a_mode;
    logic [3:0] b_mode;
    a_avail = bx != 0 || i_left_avail;
    b_avail = by != 0 || i_top_avail;
    if (bx != 0) a_mode = modes_r[raster-4'd1];
    else a_mode = i_left_i4 ? i_left_modes[by] : 4'd2;
    if (by != 0) b_mode = modes_r[raster-4'd4];
    else b_mode = i_top_i4 ? i_top_modes[bx] : 4'd2;
    if (!a_avail || !b_avail) pred_mode = 4'd2;
    else pred_mode = a_mode < b_mode ? a_mode : b_mode;
  end

  // Latch the block inputs at phase 0
  i4_edge_t                   edge_r;
  logic     [ 3:0]            pred_mode_r;
  logic     [15:0][PIX_W-1:0] src_r;
  logic     [ 3:0]            raster_r;

  always_ff @(posedge i_clk) begin
    if (running_r && phase_r == '0) begin
      edge_r      <= edge_now;
      pred_mode_r <= pred_mode;
      raster_r    <= raster;
      for (int y = 0; y < 4; y++) begin
        for (int x = 0; x < 4; x++) src_r[4*y+x] <= i_src[{by, 2'(y)}][{bx, 2'(x)}];
      end
    end
  end

  // Drive the generator, the nine modes and then the chosen one
  logic       search_issue;
  logic [3:0] search_mode;
  logic       chosen_issue;
  logic [3:0] best_mode_r;

  assign search_issue = running_r && phase_r >= PHASE_W'(SEARCH_FIRST)
      && phase_r < PHASE_W'(SEARCH_FIRST + I4_MODES);
  assign search_mode = 4'(phase_r - PHASE_W'(SEARCH_FIRST));
  assign chosen_issue = running_r && phase_r == PHASE_W'(CHOSEN_PHASE);

  assign o_gen_valid = search_issue || chosen_issue;
  assign o_gen_edge = edge_r;
  assign o_gen_mode = chosen_issue ? best_mode_r : search_mode;

  // Track the mode of each returning prediction
  logic [PRED_LATENCY-1:0]      gen_pending_r;
  logic [PRED_LATENCY-1:0][3:0] gen_mode_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) gen_pending_r <= '0;
    else gen_pending_r <= {gen_pending_r[PRED_LATENCY-2:0], search_issue};
    gen_mode_r <= {gen_mode_r[PRED_LATENCY-2:0], search_mode};
  end

  // Take absolute differences
  logic [15:0][PIX_W-1:0] diff_r;
  logic                   diff_valid_r;
  logic [ 3:0]            diff_mode_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) diff_valid_r <= 1'b0;
    else diff_valid_r <= gen_pending_r[PRED_LATENCY-1];
    diff_mode_r <= gen_mode_r[PRED_LATENCY-1];
    for (int p = 0; p < 16; p++) begin
      diff_r[p] <= src_r[p] > i_gen_pred[p] ? src_r[p] - i_gen_pred[p] : i_gen_pred[p] - src_r[p];
    end
  end

  // Add the differences by rows, then the block
  logic [             3:0][PIX_W+1:0] row_sad_r;
  logic                               row_valid_r;
  logic [             3:0]            row_mode_r;
  logic [BLOCK_COST_W-1:0]            sad_r;
  logic                               sad_valid_r;
  logic [             3:0]            sad_mode_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_valid_r <= 1'b0;
      sad_valid_r <= 1'b0;
    end else begin
      row_valid_r <= diff_valid_r;
      sad_valid_r <= row_valid_r;
    end
    row_mode_r <= diff_mode_r;
    sad_mode_r <= row_mode_r;
    for (int r = 0; r < 4; r++) begin
      row_sad_r[r] <= (PIX_W + 2)'(diff_r[4*r]) + (PIX_W + 2)'(diff_r[4*r+1])
          + (PIX_W + 2)'(diff_r[4*r+2]) + (PIX_W + 2)'(diff_r[4*r+3]);
    end
    sad_r <= BLOCK_COST_W'(row_sad_r[0]) + BLOCK_COST_W'(row_sad_r[1])
        + BLOCK_COST_W'(row_sad_r[2]) + BLOCK_COST_W'(row_sad_r[3]);
  end

  // Rolling intra refresh: the corner of block 0 and the upper right of block 5 can be
  // unavailable or refused even where the upper and left samples are available
  logic corner_avail_r;
  logic right_refused_r;

  always_ff @(posedge i_clk) begin
    if (running_r && phase_r == '0) begin
      corner_avail_r  <= raster != '0 || i_corner_ok;
      right_refused_r <= raster == 4'd3 && i_right_avail && i_column_edge;
    end
  end

  // Add the mode bits and keep the best allowed mode
  logic                    mode_allowed;
  logic [BLOCK_COST_W-1:0] cost_r;
  logic                    cost_valid_r;
  logic [             3:0] cost_mode_r;
  logic [BLOCK_COST_W-1:0] best_cost_r;
  logic                    best_found_r;

  always_comb begin
    case (sad_mode_r)
      4'd0, 4'd3, 4'd7: mode_allowed = edge_r.top_avail;
      4'd1, 4'd8: mode_allowed = edge_r.left_avail;
      4'd2: mode_allowed = 1'b1;
      default: mode_allowed = edge_r.top_avail && edge_r.left_avail;
    endcase

    // Apply the refresh limits
    if (sad_mode_r inside {4'd4, 4'd5, 4'd6} && !corner_avail_r) mode_allowed = 1'b0;
    if (sad_mode_r inside {4'd3, 4'd7} && right_refused_r) mode_allowed = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cost_valid_r <= 1'b0;
    else cost_valid_r <= sad_valid_r && mode_allowed;
    cost_mode_r <= sad_mode_r;
    cost_r <= sad_r + (sad_mode_r == pred_mode_r ? BLOCK_COST_W'(i_lambda)
                                                 : BLOCK_COST_W'({i_lambda, 2'b00}));
  end

  // Modes arrive in rising order, so a strict compare keeps the lower mode on a tie
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      best_found_r <= 1'b0;
    end else if (running_r && phase_r == '0) begin
      best_found_r <= 1'b0;
    end else if (cost_valid_r && (!best_found_r || cost_r < best_cost_r)) begin
      best_found_r <= 1'b1;
      best_cost_r  <= cost_r;
      best_mode_r  <= cost_mode_r;
    end
  end

  // Record the mode and add the block cost
  logic [COST_W-1:0] cost_sum_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      cost_sum_r <= COST_W'(i_lambda) * COST_W'(24);
    end else if (chosen_issue) begin
      cost_sum_r <= cost_sum_r + COST_W'(best_cost_r);
      modes_r[raster_r] <= best_mode_r;
      hits_r[raster_r] <= best_mode_r == pred_mode_r;
    end
  end

  // Send the chosen prediction to the 4x4 engine of pv_xfm
  logic                   code_valid;
  logic                   recon_valid;
  logic [15:0][PIX_W-1:0] recon;

  assign code_valid   = running_r && phase_r == PHASE_W'(CODE_PHASE);
  assign o_code_valid = code_valid;
  assign o_code_src   = src_r;
  assign o_code_pred  = i_gen_pred;
  assign recon_valid  = i_recon_valid;
  assign recon        = i_recon;

  // Keep the chosen prediction for the final coding
  always_ff @(posedge i_clk) begin
    if (code_valid) begin
      for (int y = 0; y < 4; y++) begin
        for (int x = 0; x < 4; x++)
        o_pred_rows[{raster_r[3:2], 2'(y)}][{raster_r[1:0], 2'(x)}] <= i_gen_pred[4*y+x];
      end
    end
  end

  // Keep the edges of the reconstruction for the blocks that follow
  always_ff @(posedge i_clk) begin
    if (recon_valid) begin
      for (int k = 0; k < 4; k++) begin
        right_col_r[raster_r][k]  <= recon[4*k+3];
        bottom_row_r[raster_r][k] <= recon[12+k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_done <= 1'b0;
    else o_done <= recon_valid && raster_r == 4'd15;
  end

  assign o_modes = modes_r;
  assign o_hits  = hits_r;
  assign o_cost  = cost_sum_r;

`ifndef SYNTHESIS
  // Every block gets its reconstruction back in its last phase, and in no other cycle
  a_recon_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    recon_valid == (running_r && phase_r == PHASE_W'(RECON_PHASE)));

  // DC is always allowed, so every block finds a mode
  a_mode_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chosen_issue |-> best_found_r);

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !running_r);
`endif

endmodule
