// Intra 8x8 mode choice and reconstruction loop
module pv_intra_i8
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
    input  logic     [       7:0][PIX_W-1:0]            i_top_right,
    input  logic     [      15:0][PIX_W-1:0]            i_left,
    input  logic     [ PIX_W-1:0]                       i_corner,
    input  logic     [      15:0][     15:0][PIX_W-1:0] i_src,
    input  logic                                        i_left_i4,
    input  logic     [       3:0][      3:0]            i_left_modes,
    input  logic                                        i_top_i4,
    input  logic     [       3:0][      3:0]            i_top_modes,
    input  logic     [       6:0]                       i_lambda,
    output logic                                        o_gen_valid,
    output i8_edge_t                                    o_gen_edge,
    output logic     [       3:0]                       o_gen_mode,
    output logic     [       1:0]                       o_gen_quarter,
    input  logic     [      15:0][PIX_W-1:0]            i_gen_pred,
    output logic                                        o_code_valid,
    output logic     [       1:0]                       o_code_beat,
    output logic     [      15:0][PIX_W-1:0]            o_code_src,
    output logic     [      15:0][PIX_W-1:0]            o_code_pred,
    input  logic                                        i_recon_valid,
    input  logic     [       1:0]                       i_recon_beat,
    input  logic     [      15:0][PIX_W-1:0]            i_recon,
    output logic                                        o_done,
    output logic     [       3:0][      3:0]            o_modes,
    output logic     [       3:0]                       o_hits,
    output logic     [COST_W-1:0]                       o_cost,
    output logic     [      15:0][     15:0][PIX_W-1:0] o_pred_rows
);

  localparam int unsigned PHASE_W = 7;
  localparam int unsigned GATHER_PHASE = I8_WINDOW_STEP_0 - 3;
  localparam int unsigned FILTER_PHASE = GATHER_PHASE + 1;
  localparam int unsigned DC_PHASE = GATHER_PHASE + 2;
  localparam int unsigned PRED_LATENCY = 2;
  localparam int unsigned COST_STAGES = 6;
  localparam int unsigned BLOCK_COST_W = 15;
  localparam int unsigned SUM_W = PIX_W + 4;

  // Slot step of each generator window of the block period
  function automatic int unsigned window_start(input int unsigned window);
    int unsigned step;
    case (window % I8_WINDOWS)
      0: step = I8_WINDOW_STEP_0;
      1: step = I8_WINDOW_STEP_1;
      default: step = I8_WINDOW_STEP_2;
    endcase
    return (window / I8_WINDOWS) * I4_PERIOD + step;
  endfunction

  localparam int unsigned LAST_ISSUE = window_start(I8_MODES - 1) + I8_QUARTERS - 1;
  localparam int unsigned BEST_PHASE = LAST_ISSUE + PRED_LATENCY + COST_STAGES;
  localparam int unsigned CODE_LAST_PHASE = BEST_PHASE + I8_QUARTERS;

  // Stop elaboration if the block outgrows its period
  if (CODE_LAST_PHASE >= I8_PERIOD) begin : g_period_check
    $error("intra 8x8 steps do not fit the block period");
  end

  // Block counter and phase
  logic               running_r;
  logic [PHASE_W-1:0] phase_r;
  logic [        1:0] blk_r;
  logic               bx;
  logic               by;

  assign bx = blk_r[0];
  assign by = blk_r[1];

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
      if (phase_r == PHASE_W'(I8_PERIOD - 1)) begin
        phase_r <= '0;
        blk_r   <= blk_r + 2'd1;
        if (blk_r == 2'd3) running_r <= 1'b0;
      end else begin
        phase_r <= phase_r + 1'b1;
      end
    end
  end

  // Right column and bottom row of every reconstructed block
  logic [ 3:0][      7:0][PIX_W-1:0] right_col_r;
  logic [ 3:0][      7:0][PIX_W-1:0] bottom_row_r;
  logic [ 3:0][      3:0]            modes_r;
  logic [ 3:0]                       hits_r;

  // Gather the unfiltered reference of the block
  logic [24:0][PIX_W-1:0]            raw_now;
  logic                              top_avail_now;
  logic                              left_avail_now;
  logic                              corner_avail_now;

  always_comb begin
    logic [7:0][PIX_W-1:0] left;
    logic [7:0][PIX_W-1:0] top;
    logic [7:0][PIX_W-1:0] top_right;
    logic [PIX_W-1:0] corner;
    logic right_avail;
    for (int k = 0; k < 8; k++) begin
      left[k] = bx ? right_col_r[blk_r-2'd1][k] : i_left[{by, 3'(k)}];
      top[k]  = by ? bottom_row_r[blk_r-2'd2][k] : i_top[{bx, 3'(k)}];
    end
    case (blk_r)
      2'd0: begin
        right_avail = i_top_avail;
        top_right   = i_top[15:8];
        corner      = i_corner;
      end
      2'd1: begin
        right_avail = i_right_avail;
        top_right   = i_top_right;
        corner      = i_top[7];
      end
      2'd2: begin
        right_avail = 1'b1;
        top_right   = bottom_row_r[1];
        corner      = i_left[7];
      end
      default: begin
        right_avail = 1'b0;
        top_right   = bottom_row_r[1];
        corner      = bottom_row_r[0][7];
      end
    endcase
    if (!right_avail) top_right = {8{top[7]}};
    top_avail_now  = by || i_top_avail;
    left_avail_now = bx || i_left_avail;
    case (blk_r)
      2'd0: corner_avail_now = i_corner_ok;
      2'd1: corner_avail_now = i_top_avail;
      2'd2: corner_avail_now = i_left_avail;
      default: corner_avail_now = 1'b1;
    endcase
    raw_now = {
      top_right, top, corner, left[0], left[1], left[2], left[3], left[4], left[5], left[6], left[7]
    };
  end

  // Derive predIntra8x8PredMode
  logic [3:0] pred_mode;

  always_comb begin
    logic       a_avail;
    logic       b_avail;
    logic [3:0] a_mode;
    logic [3:0] b_mode;
    a_avail = bx || i_left_avail;
    b_avail = by || i_top_avail;
    if (bx) a_mode = modes_r[blk_r-2'd1];
    else a_mode = i_left_i4 ? i_left_modes[{by, 1'b0}] : 4'd2;
    if (by) b_mode = modes_r[blk_r-2'd2];
    else b_mode = i_top_i4 ? i_top_modes[{bx, 1'b0}] : 4'd2;
    if (!a_avail || !b_avail) pred_mode = 4'd2;
    else pred_mode = a_mode < b_mode ? a_mode : b_mode;
  end

  // Latch the block inputs
  logic [24:0][PIX_W-1:0] raw_r;
  logic                   top_avail_r;
  logic                   left_avail_r;
  logic                   corner_avail_r;
  logic [ 3:0]            pred_mode_r;
  logic [63:0][PIX_W-1:0] src_r;
  logic [ 1:0]            blk_code_r;
  logic                   right_refused_r;

  always_ff @(posedge i_clk) begin
    if (running_r && phase_r == PHASE_W'(GATHER_PHASE)) begin
      raw_r           <= raw_now;
      top_avail_r     <= top_avail_now;
      left_avail_r    <= left_avail_now;
      corner_avail_r  <= corner_avail_now;
      pred_mode_r     <= pred_mode;
      blk_code_r      <= blk_r;
      right_refused_r <= blk_r == 2'd1 && i_right_avail && i_column_edge;
      for (int y = 0; y < 8; y++) begin
        for (int x = 0; x < 8; x++) src_r[8*y+x] <= i_src[{by, 3'(y)}][{bx, 3'(x)}];
      end
    end
  end

  // Filter the reference. A neighbour tap that is unavailable repeats the
  // center sample, which gives every end case of the reference filter.
  logic [24:0][PIX_W-1:0] filt_r;

  function automatic logic sample_avail(input int k, input logic left_avail,
                                        input logic corner_avail, input logic top_avail);
    if (k < 8) return left_avail;
    if (k == 8) return corner_avail;
    return top_avail;
  endfunction

  always_ff @(posedge i_clk) begin
    if (running_r && phase_r == PHASE_W'(FILTER_PHASE)) begin
      for (int k = 0; k < 25; k++) begin
        logic [PIX_W+1:0] low;
        logic [PIX_W+1:0] high;
        if (k > 0 && sample_avail(k - 1, left_avail_r, corner_avail_r, top_avail_r))
          low = (PIX_W + 2)'(raw_r[k-1]);
        else low = (PIX_W + 2)'(raw_r[k]);
        if (k < 24 && sample_avail(k + 1, left_avail_r, corner_avail_r, top_avail_r))
          high = (PIX_W + 2)'(raw_r[k+1]);
        else high = (PIX_W + 2)'(raw_r[k]);
        filt_r[k] <= PIX_W'((low + {(PIX_W + 1)'(raw_r[k]), 1'b0} + high + (PIX_W + 2)'(2)) >> 2);
      end
    end
  end

  // Form the DC of the filtered reference
  logic [PIX_W-1:0] dc_r;

  always_ff @(posedge i_clk) begin
    if (running_r && phase_r == PHASE_W'(DC_PHASE)) begin
      logic [PIX_W+3:0] top_sum;
      logic [PIX_W+3:0] left_sum;
      top_sum  = '0;
      left_sum = '0;
      for (int k = 0; k < 8; k++) begin
        top_sum  = top_sum + (PIX_W + 4)'(filt_r[9+k]);
        left_sum = left_sum + (PIX_W + 4)'(filt_r[k]);
      end
      if (top_avail_r && left_avail_r)
        dc_r <= PIX_W'(((PIX_W + 5)'(top_sum) + (PIX_W + 5)'(left_sum) + (PIX_W + 5)'(8)) >> 4);
      else if (left_avail_r) dc_r <= PIX_W'((left_sum + (PIX_W + 4)'(4)) >> 3);
      else if (top_avail_r) dc_r <= PIX_W'((top_sum + (PIX_W + 4)'(4)) >> 3);
      else dc_r <= 8'd128;
    end
  end

  // Find the generator window of the phase
  logic       search_issue;
  logic [3:0] search_mode;
  logic [1:0] quarter;

  always_comb begin
    search_issue = 1'b0;
    search_mode  = '0;
    quarter      = '0;
    for (int w = 0; w < I8_MODES; w++) begin
      for (int q = 0; q < I8_QUARTERS; q++) begin
        if (running_r && phase_r == PHASE_W'(window_start(w) + q)) begin
          search_issue = 1'b1;
          search_mode  = 4'(w);
          quarter      = 2'(q);
        end
      end
    end
  end

  // Drive the generator with the nine modes
  assign o_gen_valid = search_issue;
  assign o_gen_edge = '{
          top_avail: top_avail_r,
          left_avail: left_avail_r,
          corner_avail: corner_avail_r,
          dc: dc_r,
          pix: filt_r
      };
  assign o_gen_mode = search_mode;
  assign o_gen_quarter = quarter;

  // Track the mode and quarter of each returning prediction
  logic [PRED_LATENCY-1:0]      gen_search_r;
  logic [PRED_LATENCY-1:0][3:0] gen_mode_r;
  logic [PRED_LATENCY-1:0][1:0] gen_quarter_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) gen_search_r <= '0;
    else gen_search_r <= {gen_search_r[PRED_LATENCY-2:0], search_issue};
    gen_mode_r    <= {gen_mode_r[PRED_LATENCY-2:0], search_mode};
    gen_quarter_r <= {gen_quarter_r[PRED_LATENCY-2:0], quarter};
  end

  // Hold each prediction until its cost is known. Two modes in a row can
  // overlap there but never three, so odd and even modes take their own buffer.
  logic [1:0][63:0][PIX_W-1:0] candidate_r;

  always_ff @(posedge i_clk) begin
    if (gen_search_r[PRED_LATENCY-1]) begin
      for (int p = 0; p < 16; p++) begin
        candidate_r[gen_mode_r[PRED_LATENCY-1][0]][{
          gen_quarter_r[PRED_LATENCY-1], 4'(p)
        }] <= i_gen_pred[p];
      end
    end
  end

  // Take absolute differences against the two source rows
  logic [15:0][PIX_W-1:0] diff_r;
  logic                   diff_valid_r;
  logic [ 3:0]            diff_mode_r;
  logic [ 1:0]            diff_quarter_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) diff_valid_r <= 1'b0;
    else diff_valid_r <= gen_search_r[PRED_LATENCY-1];
    diff_mode_r    <= gen_mode_r[PRED_LATENCY-1];
    diff_quarter_r <= gen_quarter_r[PRED_LATENCY-1];
    for (int p = 0; p < 16; p++) begin
      logic [PIX_W-1:0] src;
      src = src_r[{gen_quarter_r[PRED_LATENCY-1], 4'(p)}];
      diff_r[p] <= src > i_gen_pred[p] ? src - i_gen_pred[p] : i_gen_pred[p] - src;
    end
  end

  // Add the differences by rows, then the quarter
  logic [    1:0][SUM_W-1:0] row_sad_r;
  logic                      row_valid_r;
  logic [    3:0]            row_mode_r;
  logic [    1:0]            row_quarter_r;
  logic [SUM_W:0]            quarter_sad_r;
  logic                      quarter_valid_r;
  logic [    3:0]            quarter_mode_r;
  logic [    1:0]            quarter_quarter_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_valid_r     <= 1'b0;
      quarter_valid_r <= 1'b0;
    end else begin
      row_valid_r     <= diff_valid_r;
      quarter_valid_r <= row_valid_r;
    end
    row_mode_r        <= diff_mode_r;
    row_quarter_r     <= diff_quarter_r;
    quarter_mode_r    <= row_mode_r;
    quarter_quarter_r <= row_quarter_r;
    for (int r = 0; r < 2; r++) begin
      logic [SUM_W-1:0] sum;
      sum = '0;
      for (int x = 0; x < 8; x++) sum = sum + SUM_W'(diff_r[8*r+x]);
      row_sad_r[r] <= sum;
    end
    quarter_sad_r <= (SUM_W + 1)'(row_sad_r[0]) + (SUM_W + 1)'(row_sad_r[1]);
  end

  // Accumulate the four quarters of a mode
  logic [BLOCK_COST_W-1:0] sad_r;
  logic                    sad_valid_r;
  logic [             3:0] sad_mode_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) sad_valid_r <= 1'b0;
    else sad_valid_r <= quarter_valid_r && quarter_quarter_r == 2'(I8_QUARTERS - 1);
    sad_mode_r <= quarter_mode_r;
    if (quarter_valid_r) begin
      if (quarter_quarter_r == '0) sad_r <= BLOCK_COST_W'(quarter_sad_r);
      else sad_r <= sad_r + BLOCK_COST_W'(quarter_sad_r);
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
      4'd0, 4'd3, 4'd7: mode_allowed = top_avail_r;
      4'd1, 4'd8: mode_allowed = left_avail_r;
      4'd2: mode_allowed = 1'b1;
      default: mode_allowed = top_avail_r && left_avail_r && corner_avail_r;
    endcase

    // Keep the samples of an unrefreshed upper-right macroblock out of the prediction
    if (right_refused_r && !(sad_mode_r inside {4'd1, 4'd6, 4'd8})) mode_allowed = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cost_valid_r <= 1'b0;
    else cost_valid_r <= sad_valid_r && mode_allowed;
    cost_mode_r <= sad_mode_r;
    cost_r <= sad_r + (sad_mode_r == pred_mode_r ? BLOCK_COST_W'(i_lambda)
                                                 : BLOCK_COST_W'({i_lambda, 2'b00}));
  end

  // Modes arrive in rising order, so a strict compare keeps the lower mode on a tie
  logic [ 3:0]            best_mode_r;
  logic [63:0][PIX_W-1:0] best_pred_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      best_found_r <= 1'b0;
    end else if (running_r && phase_r == PHASE_W'(GATHER_PHASE)) begin
      best_found_r <= 1'b0;
    end else if (cost_valid_r && (!best_found_r || cost_r < best_cost_r)) begin
      best_found_r <= 1'b1;
      best_cost_r  <= cost_r;
      best_mode_r  <= cost_mode_r;
      best_pred_r  <= candidate_r[cost_mode_r[0]];
    end
  end

  // Record the mode and add the block cost
  logic [COST_W-1:0] cost_sum_r;
  logic              best_final;

  assign best_final = running_r && phase_r == PHASE_W'(BEST_PHASE);

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      cost_sum_r <= COST_W'(i_lambda) * COST_W'(6);
    end else if (best_final) begin
      cost_sum_r <= cost_sum_r + COST_W'(best_cost_r);
      modes_r[blk_code_r] <= best_mode_r;
      hits_r[blk_code_r] <= best_mode_r == pred_mode_r;
    end
  end

  // Keep the chosen prediction for the final coding
  always_ff @(posedge i_clk) begin
    if (best_final) begin
      for (int y = 0; y < 8; y++) begin
        for (int x = 0; x < 8; x++)
        o_pred_rows[{blk_code_r[1], 3'(y)}][{blk_code_r[0], 3'(x)}] <= best_pred_r[8*y+x];
      end
    end
  end

  // Send the block to the reconstruction engine, two rows a beat
  logic       code_issue;
  logic [1:0] code_step;

  assign code_step = 2'(phase_r - PHASE_W'(BEST_PHASE));
  assign code_issue = running_r && phase_r >= PHASE_W'(BEST_PHASE)
      && phase_r < PHASE_W'(CODE_LAST_PHASE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_code_valid <= 1'b0;
    else o_code_valid <= code_issue;
    o_code_beat <= code_step;
    for (int p = 0; p < 16; p++) begin
      o_code_src[p]  <= src_r[{code_step, 4'(p)}];
      o_code_pred[p] <= best_pred_r[{code_step, 4'(p)}];
    end
  end

  // Keep the edges of the reconstruction for the blocks that follow
  always_ff @(posedge i_clk) begin
    if (i_recon_valid) begin
      for (int r = 0; r < 2; r++) right_col_r[blk_code_r][{i_recon_beat, 1'(r)}] <= i_recon[8*r+7];
      if (i_recon_beat == 2'd3) begin
        for (int k = 0; k < 8; k++) bottom_row_r[blk_code_r][k] <= i_recon[8+k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_done <= 1'b0;
    else o_done <= running_r && blk_r == 2'd3 && phase_r == PHASE_W'(I8_PERIOD - 1);
  end

  assign o_modes = modes_r;
  assign o_hits  = hits_r;
  assign o_cost  = cost_sum_r;

`ifndef SYNTHESIS
  logic recon_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) recon_pending_r <= 1'b0;
    else if (o_code_valid && o_code_beat == 2'd0) recon_pending_r <= 1'b1;
    else if (i_recon_valid && i_recon_beat == 2'd3) recon_pending_r <= 1'b0;
  end

  // Each block comes back once, before the next block gathers its reference
  a_recon_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_recon_valid |-> recon_pending_r);

  a_recon_before_gather :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    running_r && phase_r == PHASE_W'(GATHER_PHASE) |-> !recon_pending_r);

  // Every beat returns at the exact engine latency. The 4x4 loop's last
  // reconstruction comes one cycle before the first 8x8 beat, on the same
  // response fields, so an early beat would overwrite it.
  logic [BLK8_RECON_LATENCY-1:0]      sent_r;
  logic [BLK8_RECON_LATENCY-1:0][1:0] sent_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) sent_r <= '0;
    else sent_r <= {sent_r[BLK8_RECON_LATENCY-2:0], o_code_valid};
    sent_beat_r <= {sent_beat_r[BLK8_RECON_LATENCY-2:0], o_code_beat};
  end

  a_recon_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_recon_valid == sent_r[BLK8_RECON_LATENCY-1]);

  a_recon_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_recon_valid |-> i_recon_beat == sent_beat_r[BLK8_RECON_LATENCY-1]);

  // DC, or horizontal at the refresh column edge, is always allowed, so every block finds a mode
  a_mode_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) best_final |-> best_found_r);

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !running_r);
`endif

endmodule
