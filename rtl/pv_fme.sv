// S2 refinement, mode choice and compensation
// Shared struct ports and wide intermediates are used in part, so unused bits are waived.
/* verilator lint_off UNUSEDSIGNAL */
module pv_fme
  import pv_pkg::*;
  import pv_fme_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  pv_cfg_t        i_cfg,
    input  pv_frame_t      i_frame,
    input  logic           i_frame_start,
    input  pv_strobe_t     i_s2,
    input  logic           i_force_skip,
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

  // Slot schedule in cycles of the S2 slot, window reads counted at the request
  localparam int unsigned SRC_RD_CYCLE = 1;
  localparam int unsigned SKIP_RD_CYCLE = 7;
  localparam int unsigned PASS_RD_CYCLE = SKIP_RD_CYCLE + 16;
  localparam int unsigned PASS_READS = 4 * PASS_BLOCKS;
  localparam int unsigned PASS_END_CYCLE = PASS_RD_CYCLE + PASS_READS;

  // Pipeline ages, counted in cycles after the window request
  localparam int unsigned LEAD = 2;
  localparam int unsigned INTERP_LATENCY = 5;
  localparam int unsigned AGE_RSP = LWIN_LATENCY;
  localparam int unsigned AGE_GRID = AGE_RSP + INTERP_LATENCY;
  localparam int unsigned AGE_WINDOW = AGE_GRID + 1;
  localparam int unsigned AGE_PRED = AGE_WINDOW + 1;
  localparam int unsigned AGE_SATD = AGE_PRED + 4;
  localparam int unsigned AGE_BEST = AGE_SATD + 3;
  localparam int unsigned AGE_MC = AGE_SATD - 2;
  localparam int unsigned AGES = AGE_BEST;

  localparam int unsigned CHOICE_LATENCY = 11;
  localparam int unsigned CHOICE_CYCLE = PASS_END_CYCLE + AGE_BEST;
  localparam int unsigned DECISION_CYCLE = CHOICE_CYCLE + CHOICE_LATENCY;
  localparam int unsigned COMP_RD_CYCLE = DECISION_CYCLE + 1 + LEAD;
  localparam int unsigned PRED_WR_CYCLE = COMP_RD_CYCLE + 15 + AGE_PRED + 1;
  localparam int unsigned INTER_CYCLE = PRED_WR_CYCLE + 16;

  // Window limits around the macroblock, in samples
  localparam int unsigned WIN_LEFT = 96;
  localparam int unsigned WIN_RIGHT = 80;
  localparam int unsigned WIN_UP = 48;
  localparam int unsigned WIN_DOWN = 48;

  typedef logic [15:0][PIX_W-1:0] row_t;

  // Block as it moves down the pipeline
  typedef struct packed {
    logic         valid;
    work_e        work;
    logic         ref_sel;
    part_idx_t    part;
    logic [3:0]   blk;
    logic         first;
    logic         last;
    imv_t         base;
    step_offset_t half_x;
    step_offset_t half_y;
    cand_t        sel;
    logic [4:0]   col_offset;
    logic [2:0]   row_offset;
  } tag_t;

  function automatic logic [1:0] quadrant_of(input logic [3:0] blk);
    return {blk[3], blk[1]};
  endfunction

  // Integer search result for the next S2 slot
  logic    ime_next_valid_r;
  mb_idx_t ime_next_mb_r;
  mv_t [NUM_REFS-1:0] mvp_next_r;
  imv_t [NUM_REFS-1:0][NUM_PARTS-1:0] imv_next_r;
  mv_t [NUM_REFS-1:0] mvp_r;
  imv_t [NUM_REFS-1:0][NUM_PARTS-1:0] imv_r;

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
      mvp_next_r <= i_ime_result.mvp;
      for (int r = 0; r < NUM_REFS; r++) begin
        for (int p = 0; p < NUM_PARTS; p++) imv_next_r[r][p] <= i_ime_result.part[r][p].mv;
      end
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
  logic          force_skip_r;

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
      idr_r        <= (i_frame.num_refs_active == 2'd0);
      two_refs_r   <= (i_frame.num_refs_active == 2'd2);
      mb_r         <= i_s2.mb_idx;
      col_r        <= i_s2.mb_col;
      row_r        <= i_s2.mb_row;
      top_r        <= i_s2.slice_top;
      lambda_r     <= lambda_of(i_s2.qp);
      force_skip_r <= i_force_skip;
      mvp_r        <= mvp_next_r;
      imv_r        <= imv_next_r;
    end
  end

  // Refresh state of the macroblock
  logic          refresh_done_r;
  logic          refresh_no_inter_r;
  logic          refresh_ref1_r;
  refresh_xmax_t refresh_xmax_r     [NUM_REFS];

  always_ff @(posedge i_clk) begin
    if (i_s2.start) begin
      logic done;
      logic column;
      logic [NUM_REFS-1:0] usable;
      done   = refresh_done(i_frame.refresh, i_s2.mb_col);
      column = refresh_column(i_frame.refresh, i_s2.mb_col);
      for (int r = 0; r < NUM_REFS; r++)
      usable[r] = refresh_usable(i_frame.refresh, i_s2.mb_col, r[0], i_cfg.search_x);
      refresh_done_r <= done;
      refresh_no_inter_r <= column || (done && !usable[0]);
      refresh_ref1_r <= (!done || usable[1]) && !i_frame.refresh.restart;
      for (int r = 0; r < NUM_REFS; r++)
      refresh_xmax_r[r] <= refresh_xmax(i_frame.refresh, i_s2.mb_col, r[0]);
    end
  end

  logic at_cycle[INTER_CYCLE+1];

  always_comb begin
    for (int c = 0; c <= INTER_CYCLE; c++)
    at_cycle[c] = active_r && (i_slot_cycle == slot_cycle_t'(c));
  end

  // Own choice of the previous macroblock
  neighbour_t       own_r;
  mb_idx_t          own_mb_r;
  logic             own_valid_r;
  logic       [4:0] own_count_r;
  neighbour_t       left;

  always_comb begin
    left = '0;
    if (own_valid_r && own_mb_r == mb_r - 1'b1) left = own_r;
  end

  // Derive the P_Skip vector and split it into steps
  mv_t          skip_mv_r;
  imv_t         skip_base_r;
  step_offset_t skip_half_x_r;
  step_offset_t skip_half_y_r;
  cand_t        skip_sel_r;

  pv_fme_skip u_skip (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (at_cycle[1]),
      .i_rec    (i_rec),
      .i_mb_cols(i_cfg.mb_cols),
      .i_col    (col_r),
      .i_top    (top_r),
      .i_left   (left),
      .o_skip_mv(skip_mv_r),
      .o_base   (skip_base_r),
      .o_half_x (skip_half_x_r),
      .o_half_y (skip_half_y_r),
      .o_sel    (skip_sel_r)
  );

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

  // Refinement results per reference and partition
  cand_t [NUM_REFS-1:0][NUM_PARTS-1:0] half_best_r;
  cand_t [NUM_REFS-1:0][NUM_PARTS-1:0] quarter_best_r;
  jcost_t [NUM_REFS-1:0][NUM_PARTS-1:0] part_cost_r;

  // Decision registers
  mb_kind_e kind_r;
  sub_kind_e [3:0] sub_kind_r;
  logic [3:0] dec_ref_r;
  part_idx_t [15:0] dec_part_r;
  cost_t dec_cost_r;
  logic [4:0] dec_count_r;
  logic dec_candidate_r;
  mv_t [15:0] dec_mv_r;

  // Walk the blocks: skip, four passes, then compensation
  logic [6:0] walk_r;
  logic [1:0] pass_r;
  logic walk_on;
  logic skip_on;
  logic comp_on;
  logic [3:0] issue_blk;
  tag_t issue;

  assign skip_on = active_r && !idr_r && i_slot_cycle >= slot_cycle_t'(SKIP_RD_CYCLE - LEAD) &&
      i_slot_cycle < slot_cycle_t'(SKIP_RD_CYCLE - LEAD + 16);
  assign walk_on = active_r && !idr_r && i_slot_cycle >= slot_cycle_t'(PASS_RD_CYCLE - LEAD) &&
      i_slot_cycle < slot_cycle_t'(PASS_END_CYCLE - LEAD);
  assign comp_on = active_r && !idr_r && i_slot_cycle >= slot_cycle_t'(COMP_RD_CYCLE - LEAD) &&
      i_slot_cycle < slot_cycle_t'(COMP_RD_CYCLE - LEAD + 16);
  assign issue_blk = skip_on ? 4'(i_slot_cycle - slot_cycle_t'(SKIP_RD_CYCLE - LEAD)) :
      4'(i_slot_cycle - slot_cycle_t'(COMP_RD_CYCLE - LEAD));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !walk_on) begin
      walk_r <= '0;
      pass_r <= '0;
    end else if (walk_r == 7'(PASS_BLOCKS - 1)) begin
      walk_r <= '0;
      pass_r <= pass_r + 1'b1;
    end else begin
      walk_r <= walk_r + 1'b1;
    end
  end

  always_comb begin
    walk_t step;
    step  = WALK[walk_r];
    issue = '0;
    if (skip_on) begin
      issue.valid = 1'b1;
      issue.work  = WORK_SKIP;
      issue.blk   = issue_blk;
      issue.first = (issue_blk == 4'd0);
      issue.last  = (issue_blk == 4'd15);
    end else if (walk_on) begin
      issue.valid   = two_refs_r || !pass_r[0];
      issue.work    = pass_r[1] ? WORK_QUARTER : WORK_HALF;
      issue.ref_sel = pass_r[0];
      issue.part    = step.part;
      issue.blk     = step.blk;
      issue.first   = step.first;
      issue.last    = step.last;
    end else if (comp_on) begin
      issue.valid   = 1'b1;
      issue.work    = WORK_COMP;
      issue.blk     = issue_blk;
      issue.ref_sel = dec_ref_r[quadrant_of(issue_blk)];
      issue.part    = dec_part_r[issue_blk];
    end
  end

  // Fetch the partition vector and its best half step
  tag_t fetch_r;

  always_ff @(posedge i_clk) begin
    if (issue.valid) begin
      cand_t half;
      half = half_best_r[issue.ref_sel][issue.part];
      fetch_r        <= issue;
      fetch_r.base   <= imv_r[issue.ref_sel][issue.part];
      fetch_r.half_x <= (issue.work == WORK_HALF) ? '0 : cand_x(half);
      fetch_r.half_y <= (issue.work == WORK_HALF) ? '0 : cand_y(half);
      fetch_r.sel    <= quarter_best_r[issue.ref_sel][issue.part];
      if (issue.work == WORK_SKIP || (issue.work == WORK_COMP && kind_r == MB_P_SKIP)) begin
        fetch_r.ref_sel <= 1'b0;
        fetch_r.base    <= skip_base_r;
        fetch_r.half_x  <= skip_half_x_r;
        fetch_r.half_y  <= skip_half_y_r;
        fetch_r.sel     <= skip_sel_r;
      end
    end
    if (!i_rst_n) fetch_r.valid <= 1'b0;
    else fetch_r.valid <= issue.valid;
  end

  // Place the read 3 samples above and left of the block. A read past the right or lower
  // edge of the held window is moved back to that edge, because its 16 rows of 32 samples
  // still cover the 10 by 10 support.
  coord_t origin_x_r;
  coord_t origin_y_r;
  coord_t limit_x_r;
  coord_t limit_y_r;
  coord_t support_x;
  coord_t support_y;
  coord_t read_x;
  coord_t read_y;
  coord_t read_x_r;
  coord_t read_y_r;
  tag_t   read_r;

  always_ff @(posedge i_clk) begin
    if (at_cycle[1]) begin
      origin_x_r <= coord_t'({col_r, 4'b0000}) - coord_t'(3);
      origin_y_r <= coord_t'({row_r, 4'b0000}) - coord_t'(3);
      limit_x_r  <= coord_t'({col_r, 4'b0000}) + coord_t'(WIN_RIGHT);
      limit_y_r  <= coord_t'({row_r, 4'b0000}) + coord_t'(WIN_DOWN);
    end
  end

  assign support_x = origin_x_r + coord_t'({fetch_r.blk[1:0], 2'b00}) + coord_t'(fetch_r.base.x);
  assign support_y = origin_y_r + coord_t'({fetch_r.blk[3:2], 2'b00}) + coord_t'(fetch_r.base.y);
  assign read_x = (coord_t'({support_x[COORD_W-1:4], 4'b0000}) > limit_x_r) ? limit_x_r :
      coord_t'({support_x[COORD_W-1:4], 4'b0000});
  assign read_y = (support_y > limit_y_r) ? limit_y_r : support_y;

  always_ff @(posedge i_clk) begin
    if (fetch_r.valid) begin
      read_r            <= fetch_r;
      read_r.col_offset <= 5'(support_x - read_x);
      read_r.row_offset <= 3'(support_y - read_y);
      read_x_r          <= read_x;
      read_y_r          <= read_y;
    end
    if (!i_rst_n) read_r.valid <= 1'b0;
    else read_r.valid <= fetch_r.valid;
  end

  always_comb begin
    o_lwin_req = '0;
    o_lwin_req.valid = read_r.valid;
    o_lwin_req.ref_sel = read_r.ref_sel;
    o_lwin_req.x = read_x_r;
    o_lwin_req.y = read_y_r;
  end

  // Final vector of each block, from the compensation walk
  always_ff @(posedge i_clk) begin
    if (fetch_r.valid && fetch_r.work == WORK_COMP) begin
      mv_t vector;
      vector.x = (MV_W'(fetch_r.base.x) <<< 2) + (MV_W'(fetch_r.half_x) <<< 1) +
          MV_W'(cand_x(fetch_r.sel));
      vector.y = (MV_W'(fetch_r.base.y) <<< 2) + (MV_W'(fetch_r.half_y) <<< 1) +
          MV_W'(cand_y(fetch_r.sel));
      dec_mv_r[fetch_r.blk] <= (kind_r == MB_P_SKIP) ? skip_mv_r : vector;
    end
  end

  // Carry the tags down the pipeline
  tag_t tag_r[AGES+1];

  always_comb tag_r[0] = read_r;

  for (genvar a = 1; a <= AGES; a++) begin : g_age
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) tag_r[a] <= '0;
      else tag_r[a] <= tag_r[a-1];
    end
  end

  // Interpolate the support
  logic [10:0][10:0][PIX_W-1:0] grid;

  pv_fme_interp u_interp (
      .i_clk       (i_clk),
      .i_pix       (i_lwin_rsp.pix),
      .i_row_offset(tag_r[AGE_RSP].row_offset),
      .i_col_offset(tag_r[AGE_RSP].col_offset),
      .o_grid      (grid)
  );

  // Centre the window on the half step of the block
  logic [8:0][8:0][PIX_W-1:0] window_r;
  logic [3:0][3:0][PIX_W-1:0] src_block_r;

  always_ff @(posedge i_clk) begin
    tag_t tag;
    tag = tag_r[AGE_GRID];
    for (int u = 0; u < 9; u++) begin
      for (int w = 0; w < 9; w++) begin
        window_r[u][w] <= grid[u+int'(tag.half_y)+1][w+int'(tag.half_x)+1];
      end
    end
    for (int y = 0; y < 4; y++) begin
      for (int x = 0; x < 4; x++)
      src_block_r[y][x] <= src_rows_r[{tag.blk[3:2], 2'(y)}][{tag.blk[1:0], 2'(x)}];
    end
  end

  // Nine candidate units
  logic window_quarter;
  logic window_mixed;
  logic [NUM_CANDS-1:0][3:0][3:0][PIX_W-1:0] pred;
  logic [NUM_CANDS-1:0][SATD_W-1:0] satd;

  assign window_quarter = (tag_r[AGE_WINDOW].work != WORK_HALF);
  assign window_mixed   = (tag_r[AGE_WINDOW].half_x != '0) != (tag_r[AGE_WINDOW].half_y != '0);

  for (genvar k = 0; k < NUM_CANDS; k++) begin : g_cand
    pv_fme_satd #(
        .CAND(k)
    ) u_satd (
        .i_clk    (i_clk),
        .i_window (window_r),
        .i_quarter(window_quarter),
        .i_mixed  (window_mixed),
        .i_src    (src_block_r),
        .o_pred   (pred[k]),
        .o_satd   (satd[k])
    );
  end

  // Cost every candidate and keep the best of nine
  jcost_t best_cost;
  cand_t  best_cand;
  jcost_t skip_satd_r;

  pv_fme_best u_best (
      .i_clk      (i_clk),
      .i_lambda   (lambda_r),
      .i_mvp      (mvp_r[tag_r[AGE_MC].ref_sel]),
      .i_half_pass(tag_r[AGE_MC].work == WORK_HALF),
      .i_base     (tag_r[AGE_MC].base),
      .i_half_x   (tag_r[AGE_MC].half_x),
      .i_half_y   (tag_r[AGE_MC].half_y),
      .i_acc_en   (tag_r[AGE_SATD].valid && tag_r[AGE_SATD].work inside {WORK_HALF, WORK_QUARTER}),
      .i_acc_first(tag_r[AGE_SATD].first),
      .i_satd     (satd),
      .o_cost     (best_cost),
      .o_cand     (best_cand)
  );

  always_ff @(posedge i_clk) begin
    tag_t tag;
    tag = tag_r[AGE_SATD];
    if (tag.valid && tag.work == WORK_SKIP)
      skip_satd_r <= (tag.first ? '0 : skip_satd_r) + jcost_t'(satd[tag.sel]);
  end

  always_ff @(posedge i_clk) begin
    tag_t tag;
    tag = tag_r[AGE_BEST];
    if (tag.valid && tag.last && tag.work == WORK_HALF)
      half_best_r[tag.ref_sel][tag.part] <= best_cand;
    if (tag.valid && tag.last && tag.work == WORK_QUARTER) begin
      quarter_best_r[tag.ref_sel][tag.part] <= best_cand;
      part_cost_r[tag.ref_sel][tag.part] <= best_cost;
    end
  end

  // Choose the mode under the vector limit
  logic limit;
  logic [5:0] budget;
  logic skip_in_refresh;
  jcost_t choice_skip_satd;
  logic choice_valid;
  mb_kind_e choice_kind;
  sub_kind_e [3:0] choice_sub_kind;
  logic [3:0] choice_ref;
  part_idx_t [15:0] choice_part;
  cost_t choice_cost;
  logic [4:0] choice_count;
  logic choice_candidate;

  assign limit = (i_cfg.level_idc >= 8'd30);
  assign budget = ((i_cfg.level_idc == 8'd30) ? 6'd32 : 6'd16) - 6'(own_count_r);

  // Leave out a P_Skip beyond the refresh limit, and every inter mode of a column macroblock
  assign skip_in_refresh = !refresh_done_r || refresh_xmax_t'(skip_mv_r.x) <= refresh_xmax_r[0];
  assign choice_skip_satd = skip_in_refresh ? skip_satd_r : '1;

  pv_fme_choice u_choice (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (at_cycle[CHOICE_CYCLE] && !idr_r),
      .i_cost     (part_cost_r),
      .i_lambda   (lambda_r),
      .i_two_refs (two_refs_r),
      .i_ref1_ok  (refresh_ref1_r),
      .i_limit    (limit || refresh_no_inter_r),
      .i_budget   (refresh_no_inter_r ? '0 : budget),
      .i_skip_satd(choice_skip_satd),
      .o_valid    (choice_valid),
      .o_kind     (choice_kind),
      .o_sub_kind (choice_sub_kind),
      .o_ref      (choice_ref),
      .o_part     (choice_part),
      .o_cost     (choice_cost),
      .o_count    (choice_count),
      .o_candidate(choice_candidate)
  );

  always_ff @(posedge i_clk) begin
    if (choice_valid) begin
      kind_r <= choice_kind;
      sub_kind_r <= choice_sub_kind;
      dec_ref_r <= choice_ref;
      dec_part_r <= choice_part;
      dec_cost_r <= choice_cost;
      dec_count_r <= choice_count;
      dec_candidate_r <= choice_candidate;

      // Force P_Skip at zero cost for the rate control, so S3 keeps it inter
      if (force_skip_r && (!limit || budget != '0) && !refresh_no_inter_r && skip_in_refresh) begin
        kind_r <= MB_P_SKIP;
        sub_kind_r <= {4{SUB_8X8}};
        dec_ref_r <= '0;
        dec_part_r <= '0;
        dec_cost_r <= '0;
        dec_count_r <= 5'd1;
        dec_candidate_r <= 1'b1;
      end
    end
  end

  // Gather the compensated blocks, then write rows to the S3 buffer
  logic [3:0][3:0][3:0][3:0][PIX_W-1:0] pred_block_r;
  pv_pred_wr_t pred_wr;
  logic [3:0] pred_row;

  always_ff @(posedge i_clk) begin
    tag_t tag;
    tag = tag_r[AGE_PRED];
    if (tag.valid && tag.work == WORK_COMP)
      pred_block_r[tag.blk[3:2]][tag.blk[1:0]] <= pred[tag.sel];
  end

  assign pred_row = 4'(i_slot_cycle - slot_cycle_t'(PRED_WR_CYCLE));

  always_comb begin
    pred_wr = '0;
    if (active_r && !idr_r && i_slot_cycle >= slot_cycle_t'(PRED_WR_CYCLE) &&
        i_slot_cycle < slot_cycle_t'(PRED_WR_CYCLE + 16)) begin
      pred_wr.valid = 1'b1;
      pred_wr.row   = pred_row;
      for (int x = 0; x < 16; x++)
      pred_wr.pix[x] = pred_block_r[pred_row[3:2]][x/4][pred_row[1:0]][x%4];
    end
  end

  assign o_pred_wr = pred_wr;

  // Decision to S3
  pv_inter_t inter;

  always_comb begin
    inter = '0;
    if (at_cycle[INTER_CYCLE]) begin
      inter.valid  = 1'b1;
      inter.mb_idx = mb_r;
      if (idr_r) begin
        inter.kind = MB_P_16X16;
        inter.cost = '1;
      end else begin
        inter.kind     = kind_r;
        inter.sub_kind = sub_kind_r;
        inter.ref_idx  = dec_ref_r;
        inter.mv       = dec_mv_r;
        inter.skip_mv  = skip_mv_r;
        inter.cost     = dec_cost_r;
      end
    end
  end

  assign o_inter = inter;
  assign o_done  = at_cycle[INTER_CYCLE];

  // Keep the choice for the next macroblock's left neighbour and vector budget
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_frame_start) begin
      own_valid_r <= 1'b0;
      own_count_r <= '0;
    end else if (at_cycle[INTER_CYCLE]) begin
      own_valid_r <= !idr_r;
      own_count_r <= (!idr_r && dec_candidate_r) ? dec_count_r : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (at_cycle[INTER_CYCLE]) begin
      own_mb_r      <= mb_r;
      own_r.inter   <= dec_candidate_r;
      own_r.ref_sel <= dec_ref_r[1];
      own_r.mv      <= dec_mv_r[3];
    end
  end

`ifndef SYNTHESIS
  // Window reads in phase A, inside the held window, only in the scheduled cycles
  property p_window_phase_a;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_lwin_req.valid |-> i_slot_cycle < slot_cycle_t'(PHASE_B_CYCLE);
  endproperty
  assert property (p_window_phase_a);

  property p_window_range;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_lwin_req.valid |-> o_lwin_req.x[3:0] == 4'd0 &&
      o_lwin_req.x >= coord_t'({col_r, 4'b0000}) - coord_t'(WIN_LEFT) &&
      o_lwin_req.x <= coord_t'({col_r, 4'b0000}) + coord_t'(WIN_RIGHT) &&
      o_lwin_req.y >= coord_t'({row_r, 4'b0000}) - coord_t'(WIN_UP) &&
      o_lwin_req.y <= coord_t'({row_r, 4'b0000}) + coord_t'(WIN_DOWN);
  endproperty
  assert property (p_window_range)
  else $error("read at %0d,%0d for mb %0d,%0d", o_lwin_req.x, o_lwin_req.y, col_r, row_r);

  property p_window_schedule;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_lwin_req.valid |-> active_r && !idr_r &&
      (i_slot_cycle >= slot_cycle_t'(SKIP_RD_CYCLE) && i_slot_cycle < slot_cycle_t'(PASS_END_CYCLE) ||
       i_slot_cycle >= slot_cycle_t'(COMP_RD_CYCLE) && i_slot_cycle < slot_cycle_t'(COMP_RD_CYCLE + 16));
  endproperty
  assert property (p_window_schedule);

  // The support of every block lies inside the read
  property p_support_in_read;
    @(posedge i_clk) disable iff (!i_rst_n)
      read_r.valid |-> read_r.col_offset <= 5'd22 && read_r.row_offset <= 3'd6;
  endproperty
  assert property (p_support_in_read);

  // Decision, compensation and done at their fixed cycles
  property p_done_schedule;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_done |-> i_slot_cycle == slot_cycle_t'(INTER_CYCLE) && o_inter.valid;
  endproperty
  assert property (p_done_schedule);

  property p_choice_schedule;
    @(posedge i_clk) disable iff (!i_rst_n)
      choice_valid |-> i_slot_cycle == slot_cycle_t'(DECISION_CYCLE);
  endproperty
  assert property (p_choice_schedule);

  property p_done_in_time;
    @(posedge i_clk) disable iff (!i_rst_n) o_done |-> i_slot_cycle < slot_cycle_t'(STAGE_DONE_CYCLE);
  endproperty
  assert property (p_done_in_time);

  property p_result_for_slot;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_s2.start && !i_s2.bubble && i_frame.num_refs_active != 2'd0 |->
      ime_next_valid_r && ime_next_mb_r == i_s2.mb_idx;
  endproperty
  assert property (p_result_for_slot);

  // Every block has left the pipeline before the decision leaves
  logic pipeline_busy;

  always_comb begin
    pipeline_busy = fetch_r.valid || read_r.valid;
    for (int a = 1; a <= AGES; a++) pipeline_busy = pipeline_busy || tag_r[a].valid;
  end

  property p_pipeline_empty;
    @(posedge i_clk) disable iff (!i_rst_n) o_done |-> !pipeline_busy;
  endproperty
  assert property (p_pipeline_empty);

  // Keep refreshed macroblocks inside the limit and column macroblocks intra
  logic refresh_mv_ok;

  always_comb begin
    refresh_mv_ok = 1'b1;
    for (int b = 0; b < 16; b++) begin
      if (refresh_xmax_t'(dec_mv_r[b].x) > refresh_xmax_r[dec_ref_r[quadrant_of(4'(b))]])
        refresh_mv_ok = 1'b0;
    end
  end

  property p_refresh_limit;
    @(posedge i_clk) disable iff (!i_rst_n)
      at_cycle[INTER_CYCLE] && !idr_r && refresh_done_r && dec_candidate_r |-> refresh_mv_ok
      && (kind_r == MB_P_SKIP || refresh_ref1_r || dec_ref_r == '0);
  endproperty
  assert property (p_refresh_limit);

  property p_refresh_column_intra;
    @(posedge i_clk) disable iff (!i_rst_n)
      at_cycle[INTER_CYCLE] && !idr_r && refresh_no_inter_r |-> !dec_candidate_r;
  endproperty
  assert property (p_refresh_column_intra);

  property p_refresh_ref1;
    @(posedge i_clk) disable iff (!i_rst_n)
      at_cycle[INTER_CYCLE] && !idr_r && !refresh_ref1_r |-> dec_ref_r == '0;
  endproperty
  assert property (p_refresh_ref1);

  initial begin
    if (COMP_RD_CYCLE + 16 > PHASE_B_CYCLE) $error("compensation reads run into phase B");
    if (INTER_CYCLE >= STAGE_DONE_CYCLE) $error("decision after STAGE_DONE_CYCLE");
  end
`endif

endmodule
/* verilator lint_on UNUSEDSIGNAL */
