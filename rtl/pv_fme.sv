// Inter mode choice, P_Skip and luma compensation
// Shared struct ports and wide intermediates are used in part, so unused bits are waived.
/* verilator lint_off UNUSEDSIGNAL */
module pv_fme
  import pv_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  pv_cfg_t        i_cfg,
    input  pv_frame_t      i_frame,
    input  logic           i_frame_start,
    input  pv_strobe_t     i_s2,
    input  slot_cycle_t    i_slot_cycle,
    input  pv_ime_result_t i_ime_result,
    output pv_win_req_t    o_lwin_req,
    input  pv_lwin_rsp_t   i_lwin_rsp,
    output pv_src_req_t    o_src_req,
    input  pv_src_rsp_t    i_src_rsp,
    input  pv_mb_rec_t     i_rec,
    output pv_inter_t      o_inter,
    output pv_pred_wr_t    o_pred_wr,
    output logic           o_done
);

  // Slot schedule in cycles of the S2 slot
  localparam int unsigned NEIGHBOUR_RD_CYCLE = 1;
  localparam int unsigned SKIP_MV_CYCLE = 4;
  localparam int unsigned SRC_RD_CYCLE = 1;
  localparam int unsigned SKIP_RD_CYCLE = 6;
  localparam int unsigned SAD_CYCLE = 20;
  localparam int unsigned CHOICE_CYCLE = 37;
  localparam int unsigned PRED_RD_CYCLE = 38;
  localparam int unsigned PRED_WR_CYCLE = PRED_RD_CYCLE + LWIN_LATENCY + 1;
  localparam int unsigned INTER_CYCLE = PRED_WR_CYCLE + 16;
  localparam int unsigned SKIP_BIAS = 256;

  typedef logic [PIX_W+4:0] row_sad_t;
  typedef logic [15:0][PIX_W-1:0] row_t;

  // Neighbour as the P_Skip derivation sees it
  typedef struct packed {
    logic inter;
    logic ref_sel;
    mv_t  mv;
  } neighbour_t;

  // One column of the final-record row: bottom-left and bottom-right blocks
  typedef struct packed {
    logic inter;
    logic ref_left;
    logic ref_right;
    mv_t  mv_left;
    mv_t  mv_right;
  } column_t;

  localparam int unsigned COLUMN_W = $bits(column_t);

  function automatic logic is_inter(mb_kind_e kind);
    return kind inside {MB_P_SKIP, MB_P_16X16, MB_P_16X8, MB_P_8X16, MB_P_8X8};
  endfunction

  function automatic logic signed [MV_W-1:0] median3(
      logic signed [MV_W-1:0] a, logic signed [MV_W-1:0] b, logic signed [MV_W-1:0] c);
    logic signed [MV_W-1:0] low;
    logic signed [MV_W-1:0] high;
    low  = (a < b) ? a : b;
    high = (a < b) ? b : a;
    if (c < low) return low;
    if (c > high) return high;
    return c;
  endfunction

  function automatic cost_t add_sat(cost_t a, cost_t b);
    logic [COST_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[COST_W] ? '1 : sum[COST_W-1:0];
  endfunction

  // Integer search result for the next S2 slot
  logic    ime_next_valid_r;
  mb_idx_t ime_next_mb_r;
  pv_part_t [NUM_REFS-1:0] ime_next_r;
  pv_part_t [NUM_REFS-1:0] ime_cur_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_frame_start) begin
      ime_next_valid_r <= 1'b0;
    end else if (i_ime_result.valid) begin
      ime_next_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ime_result.valid) begin
      ime_next_mb_r <= i_ime_result.mb_idx;
      for (int r = 0; r < NUM_REFS; r++) ime_next_r[r] <= i_ime_result.part[r][0];
    end
  end

  // Slot state
  logic          active_r;
  logic          idr_r;
  mb_idx_t       mb_r;
  mb_col_t       col_r;
  mb_row_t       row_r;
  logic          top_r;
  logic    [6:0] lambda_r;
  logic          two_refs_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_frame_start) begin
      active_r <= 1'b0;
    end else if (i_s2.start) begin
      active_r <= !i_s2.bubble;
    end else if (i_slot_cycle == slot_cycle_t'(INTER_CYCLE)) begin
      active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_s2.start) begin
      idr_r      <= (i_frame.num_refs_active == 2'd0);
      two_refs_r <= (i_frame.num_refs_active == 2'd2);
      mb_r       <= i_s2.mb_idx;
      col_r      <= i_s2.mb_col;
      row_r      <= i_s2.mb_row;
      top_r      <= i_s2.slice_top;
      lambda_r   <= lambda_of(i_s2.qp);
      ime_cur_r  <= ime_next_r;
    end
  end

  logic at_cycle[INTER_CYCLE+1];

  always_comb begin
    for (int c = 0; c <= INTER_CYCLE; c++)
    at_cycle[c] = active_r && (i_slot_cycle == slot_cycle_t'(c));
  end

  // Final records: a row of bottom blocks by column, and the latest record for the left neighbour
  column_t    rec_column;
  column_t    column_rd;
  logic [MB_COL_W-1:0] column_rd_addr;
  pv_mb_rec_t last_rec_r;

  always_comb begin
    rec_column           = '0;
    rec_column.inter     = is_inter(i_rec.kind);
    rec_column.ref_left  = i_rec.ref_idx[2];
    rec_column.ref_right = i_rec.ref_idx[3];
    rec_column.mv_left   = i_rec.mv[12];
    rec_column.mv_right  = i_rec.mv[15];
  end

  pv_ram_1r1w #(
      .WIDTH(COLUMN_W),
      .DEPTH(MAX_MB_COLS)
  ) u_column_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_rec.valid),
      .i_wr_addr(i_rec.mb_col),
      .i_wr_data(rec_column),
      .i_rd_en  (at_cycle[NEIGHBOUR_RD_CYCLE] || at_cycle[NEIGHBOUR_RD_CYCLE+1]),
      .i_rd_addr(column_rd_addr),
      .o_rd_data(column_rd)
  );

  assign column_rd_addr = (at_cycle[NEIGHBOUR_RD_CYCLE] || col_r == i_cfg.mb_cols - 1'b1) ? col_r :
      col_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_frame_start) begin
      last_rec_r <= '0;
    end else if (i_rec.valid) begin
      last_rec_r <= i_rec;
    end
  end

  // Own choice of the previous macroblock, and the upper neighbour it saw
  neighbour_t own_r;
  mb_idx_t    own_mb_r;
  logic       own_valid_r;
  column_t    above_r;
  column_t    above_right_r;
  column_t    above_left_r;

  always_ff @(posedge i_clk) begin
    if (at_cycle[NEIGHBOUR_RD_CYCLE]) above_left_r <= above_r;
    if (at_cycle[NEIGHBOUR_RD_CYCLE+1]) above_r <= column_rd;
    if (at_cycle[NEIGHBOUR_RD_CYCLE+2]) above_right_r <= column_rd;
  end

  // Derive the P_Skip vector (H.264 clauses 8.4.1.1 and 8.4.1.3)
  neighbour_t left;
  neighbour_t above;
  neighbour_t corner;
  logic       left_avail;
  logic       above_avail;
  logic       right_avail;
  logic       corner_avail;
  mv_t        skip_mv;
  mv_t        skip_mv_r;

  always_comb begin
    left_avail = (col_r != '0);
    above_avail = !top_r;
    right_avail = !top_r && (col_r != i_cfg.mb_cols - 1'b1);
    corner_avail = !top_r && (col_r != '0);

    // The final record of the left macroblock wins once S3 has produced it
    left = '0;
    if (last_rec_r.valid && last_rec_r.mb_idx == mb_r - 1'b1) begin
      left.inter   = is_inter(last_rec_r.kind);
      left.ref_sel = last_rec_r.ref_idx[1];
      left.mv      = last_rec_r.mv[3];
    end else if (own_valid_r && own_mb_r == mb_r - 1'b1) begin
      left = own_r;
    end
    if (!left_avail) left = '0;

    above = '0;
    if (above_avail) begin
      above.inter   = above_r.inter;
      above.ref_sel = above_r.ref_left;
      above.mv      = above_r.mv_left;
    end

    // C falls back to D when the upper-right macroblock is unavailable
    corner = '0;
    if (right_avail) begin
      corner.inter   = above_right_r.inter;
      corner.ref_sel = above_right_r.ref_left;
      corner.mv      = above_right_r.mv_left;
    end else if (corner_avail) begin
      corner.inter   = above_left_r.inter;
      corner.ref_sel = above_left_r.ref_right;
      corner.mv      = above_left_r.mv_right;
    end

    skip_mv = '0;
    if (left_avail && above_avail && !(left.inter && !left.ref_sel && left.mv == '0) &&
        !(above.inter && !above.ref_sel && above.mv == '0)) begin
      logic match_left;
      logic match_above;
      logic match_corner;
      match_left   = left.inter && !left.ref_sel;
      match_above  = above.inter && !above.ref_sel;
      match_corner = corner.inter && !corner.ref_sel;
      case ({
        match_left, match_above, match_corner
      })
        3'b100: skip_mv = left.mv;
        3'b010: skip_mv = above.mv;
        3'b001: skip_mv = corner.mv;
        default: begin
          skip_mv.x = median3(
            left.inter ? left.mv.x : '0,
            above.inter ? above.mv.x : '0,
            corner.inter ? corner.mv.x : '0
          );
          skip_mv.y = median3(
            left.inter ? left.mv.y : '0,
            above.inter ? above.mv.y : '0,
            corner.inter ? corner.mv.y : '0
          );
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (at_cycle[SKIP_MV_CYCLE]) skip_mv_r <= skip_mv;
  end

  // Best reference by J = SAD + motion cost + ref_idx bit
  cost_t j0;
  cost_t j1;
  logic  best_ref;
  cost_t best_cost;
  imv_t  best_imv;

  assign j0 = add_sat(ime_cur_r[0].cost, two_refs_r ? cost_t'(lambda_r) : '0);
  assign j1 = add_sat(ime_cur_r[1].cost, cost_t'(lambda_r));
  assign best_ref = two_refs_r && (j1 < j0);
  assign best_cost = best_ref ? j1 : j0;
  assign best_imv = best_ref ? ime_cur_r[1].mv : ime_cur_r[0].mv;

  // Source rows of the macroblock
  row_t src_rows_r[16];
  logic [4:0] src_rd_row;
  logic [4:0] src_rsp_row;

  assign src_rd_row  = 5'(i_slot_cycle - slot_cycle_t'(SRC_RD_CYCLE));
  assign src_rsp_row = 5'(i_slot_cycle - slot_cycle_t'(SRC_RD_CYCLE + SRC_LATENCY));

  always_comb begin
    o_src_req = '0;
    if (active_r && !idr_r && i_slot_cycle >= slot_cycle_t'(SRC_RD_CYCLE) &&
        i_slot_cycle < slot_cycle_t'(SRC_RD_CYCLE + 16)) begin
      o_src_req.valid = 1'b1;
      o_src_req.row   = src_rd_row[3:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_src_rsp.valid && active_r) src_rows_r[src_rsp_row[3:0]] <= i_src_rsp.pix;
  end

  // Window reads: the skip block, then the chosen block
  logic                       choose_skip_r;
  logic         [        3:0] skip_offset_r;
  logic         [        3:0] pred_offset_r;
  pv_lwin_rsp_t               block_r;
  logic signed  [COORD_W-1:0] skip_x;
  logic signed  [COORD_W-1:0] skip_y;
  logic signed  [COORD_W-1:0] pred_x;
  logic signed  [COORD_W-1:0] pred_y;

  assign skip_x = coord_t'({col_r, 4'b0000}) + coord_t'(skip_mv_r.x >>> 2);
  assign skip_y = coord_t'({row_r, 4'b0000}) + coord_t'(skip_mv_r.y >>> 2);
  assign pred_x = choose_skip_r ? skip_x : coord_t'({col_r, 4'b0000}) + coord_t'(best_imv.x);
  assign pred_y = choose_skip_r ? skip_y : coord_t'({row_r, 4'b0000}) + coord_t'(best_imv.y);

  always_comb begin
    o_lwin_req = '0;
    if (!idr_r && at_cycle[SKIP_RD_CYCLE]) begin
      o_lwin_req.valid = 1'b1;
      o_lwin_req.x     = {skip_x[COORD_W-1:4], 4'b0000};
      o_lwin_req.y     = skip_y;
    end else if (!idr_r && at_cycle[PRED_RD_CYCLE]) begin
      o_lwin_req.valid   = 1'b1;
      o_lwin_req.ref_sel = choose_skip_r ? 1'b0 : best_ref;
      o_lwin_req.x       = {pred_x[COORD_W-1:4], 4'b0000};
      o_lwin_req.y       = pred_y;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_lwin_rsp.valid && active_r) block_r <= i_lwin_rsp;
    if (at_cycle[SKIP_RD_CYCLE]) skip_offset_r <= skip_x[3:0];
    if (at_cycle[PRED_RD_CYCLE]) pred_offset_r <= pred_x[3:0];
  end

  // Shift one block row into place
  function automatic row_t block_row(pv_lwin_rsp_t block, logic [3:0] row, logic [3:0] offset);
    row_t out;
    for (int j = 0; j < 16; j++) out[j] = block.pix[row][int'(offset)+j];
    return out;
  endfunction

  // SAD of the skip block, one row per cycle
  logic [3:0]  sad_row;
  row_sad_t    row_sad;
  logic [COST_W-1:0] sad_skip_r;

  assign sad_row = 4'(i_slot_cycle - slot_cycle_t'(SAD_CYCLE));

  always_comb begin
    row_t ref_row;
    ref_row = block_row(block_r, sad_row, skip_offset_r);
    row_sad = '0;
    for (int j = 0; j < 16; j++) begin
      logic [PIX_W-1:0] a;
      logic [PIX_W-1:0] b;
      logic [PIX_W-1:0] diff;
      a = src_rows_r[sad_row][j];
      b = ref_row[j];
      diff = (a > b) ? a - b : b - a;
      row_sad = row_sad + row_sad_t'(diff);
    end
  end

  always_ff @(posedge i_clk) begin
    if (at_cycle[SAD_CYCLE-1]) begin
      sad_skip_r <= '0;
    end else if (active_r && i_slot_cycle >= slot_cycle_t'(SAD_CYCLE) &&
                 i_slot_cycle < slot_cycle_t'(SAD_CYCLE + 16)) begin
      sad_skip_r <= sad_skip_r + COST_W'(row_sad);
    end
  end

  // Choose P_Skip against the best 16x16 cost and the fixed bound
  logic [COST_W+1:0] skip_bound;

  assign skip_bound = (COST_W + 2)'(SKIP_BIAS) + (COST_W + 2)'({lambda_r, 6'b000000});

  always_ff @(posedge i_clk) begin
    if (at_cycle[CHOICE_CYCLE]) begin
      choose_skip_r <= (sad_skip_r <= best_cost) && ((COST_W + 2)'(sad_skip_r) <= skip_bound);
    end
  end

  // Prediction rows to the S3 buffer
  pv_pred_wr_t pred_wr;
  logic [3:0] pred_row;

  assign pred_row = 4'(i_slot_cycle - slot_cycle_t'(PRED_WR_CYCLE));

  always_comb begin
    pred_wr = '0;
    if (active_r && !idr_r && i_slot_cycle >= slot_cycle_t'(PRED_WR_CYCLE) &&
        i_slot_cycle < slot_cycle_t'(PRED_WR_CYCLE + 16)) begin
      pred_wr.valid = 1'b1;
      pred_wr.row   = pred_row;
      pred_wr.pix   = block_row(block_r, pred_row, pred_offset_r);
    end
  end

  assign o_pred_wr = pred_wr;

  // Decision to S3
  pv_inter_t inter;
  mv_t       chosen_mv;

  always_comb begin
    chosen_mv   = '0;
    chosen_mv.x = MV_W'(best_imv.x) <<< 2;
    chosen_mv.y = MV_W'(best_imv.y) <<< 2;
    if (choose_skip_r) chosen_mv = skip_mv_r;

    inter = '0;
    if (at_cycle[INTER_CYCLE]) begin
      inter.valid  = 1'b1;
      inter.mb_idx = mb_r;
      if (idr_r) begin
        inter.kind = MB_P_16X16;
        inter.cost = '1;
      end else begin
        inter.kind    = choose_skip_r ? MB_P_SKIP : MB_P_16X16;
        inter.ref_idx = (choose_skip_r || !best_ref) ? 4'b0000 : 4'b1111;
        for (int b = 0; b < 16; b++) inter.mv[b] = chosen_mv;
        inter.skip_mv = skip_mv_r;
        inter.cost    = choose_skip_r ? sad_skip_r : best_cost;
      end
    end
  end

  assign o_inter = inter;
  assign o_done  = at_cycle[INTER_CYCLE];

  // Keep the choice for the next macroblock's left neighbour
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_frame_start) begin
      own_valid_r <= 1'b0;
    end else if (at_cycle[INTER_CYCLE]) begin
      own_valid_r <= !idr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (at_cycle[INTER_CYCLE]) begin
      own_mb_r      <= mb_r;
      own_r.inter   <= 1'b1;
      own_r.ref_sel <= !choose_skip_r && best_ref;
      own_r.mv      <= chosen_mv;
    end
  end

`ifndef SYNTHESIS
  // Phase, result and vector checks
  property p_window_phase_a;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_lwin_req.valid |-> i_slot_cycle < slot_cycle_t'(PHASE_B_CYCLE);
  endproperty
  assert property (p_window_phase_a);

  property p_result_for_slot;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_s2.start && !i_s2.bubble && i_frame.num_refs_active != 2'd0 |->
      ime_next_valid_r && ime_next_mb_r == i_s2.mb_idx;
  endproperty
  assert property (p_result_for_slot);

  property p_integer_skip;
    @(posedge i_clk) disable iff (!i_rst_n)
      at_cycle[SKIP_RD_CYCLE] && !idr_r |-> skip_mv_r.x[1:0] == '0 && skip_mv_r.y[1:0] == '0;
  endproperty
  assert property (p_integer_skip);

  property p_done_in_time;
    @(posedge i_clk) disable iff (!i_rst_n) o_done |-> i_slot_cycle < slot_cycle_t'(STAGE_DONE_CYCLE);
  endproperty
  assert property (p_done_in_time);
`endif

endmodule
/* verilator lint_on UNUSEDSIGNAL */
