// Integer motion search
module pv_ime
  import pv_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    // The shared frame and strobe types carry fields this stage has no use for
    /* verilator lint_off UNUSEDSIGNAL */
    input  pv_cfg_t        i_cfg,
    input  pv_frame_t      i_frame,
    input  logic           i_frame_start,
    input  pv_strobe_t     i_s1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  slot_cycle_t    i_slot_cycle,
    output pv_win_req_t    o_dwin_req,
    input  pv_dwin_rsp_t   i_dwin_rsp,
    output pv_win_req_t    o_lwin_req,
    input  pv_lwin_rsp_t   i_lwin_rsp,
    output pv_src_req_t    o_src_req,
    input  pv_src_rsp_t    i_src_rsp,
    input  pv_mb_rec_t     i_rec,
    output pv_ime_result_t o_result,
    output logic           o_done
);

  localparam int unsigned LAMBDA_W = 7;
  localparam int unsigned WIDE_W = MV_W + 2;
  localparam int unsigned DIFF_UNITS = 1024;
  localparam slot_cycle_t SEARCH_CYCLE = slot_cycle_t'(1);
  localparam slot_cycle_t SRC_FIRST_CYCLE = slot_cycle_t'(1);
  localparam slot_cycle_t SRC_LAST_CYCLE = slot_cycle_t'(16);
  localparam slot_cycle_t FINE_CYCLE = slot_cycle_t'(PHASE_B_CYCLE - 2);

  // Clamp a vector component to +/-(range - 3)
  function automatic logic signed [IMV_W-1:0] clamp_center(input logic signed [WIDE_W-1:0] value,
                                                           input logic [6:0] range);
    logic signed [WIDE_W-1:0] limit;
    limit = WIDE_W'(range) - WIDE_W'(3);
    if (value > limit) return IMV_W'(limit);
    if (value < -limit) return IMV_W'(-limit);
    return IMV_W'(value);
  endfunction

  // Lower a clamped component to the refresh limit
  function automatic logic signed [IMV_W-1:0] limit_center(input logic signed [IMV_W-1:0] value,
                                                           input logic signed [WIDE_W-1:0] high);
    return (WIDE_W'(value) > high) ? IMV_W'(high) : value;
  endfunction

  // Capture the strobe and the frame settings
  logic active_r;
  logic idr_r;
  logic two_refs_r;
  mb_idx_t mb_idx_r;
  mb_col_t mb_col_r;
  mb_row_t mb_row_r;
  mb_col_t mb_cols_r;
  logic slice_top_r;
  logic [6:0] search_x_r;
  logic [5:0] search_y_r;
  logic [LAMBDA_W-1:0] lambda_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else if (i_s1.start) begin
      active_r <= !i_s1.bubble;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_s1.start) begin
      idr_r <= i_frame.idr || i_frame.num_refs_active == '0;
      two_refs_r <= i_frame.num_refs_active >= 2'd2;
      mb_idx_r <= i_s1.mb_idx;
      mb_col_r <= i_s1.mb_col;
      mb_row_r <= i_s1.mb_row;
      mb_cols_r <= i_cfg.mb_cols;
      slice_top_r <= i_s1.slice_top;
      search_x_r <= i_cfg.search_x;
      search_y_r <= i_cfg.search_y;
      lambda_r <= lambda_of(i_s1.qp);
    end
  end

  // Refresh limit on the horizontal centers, 16 room - 26 for a usable reference
  logic signed [WIDE_W-1:0] center_x_high_r[NUM_REFS];

  always_ff @(posedge i_clk) begin
    if (i_s1.start) begin
      for (int r = 0; r < NUM_REFS; r++) begin
        logic signed [WIDE_W-1:0] range_high;
        logic signed [WIDE_W-1:0] refresh_high;
        logic                     limited;
        range_high = WIDE_W'(i_cfg.search_x) - WIDE_W'(3);
        refresh_high = WIDE_W'(refresh_room(i_frame.refresh, i_s1.mb_col, r[0])) <<< 4;
        refresh_high = refresh_high - WIDE_W'(26);
        limited = refresh_done(i_frame.refresh, i_s1.mb_col);
        limited = limited && refresh_usable(i_frame.refresh, i_s1.mb_col, r[0], i_cfg.search_x);
        center_x_high_r[r] <= (limited && refresh_high < range_high) ? refresh_high : range_high;
      end
    end
  end

  logic search_start;
  logic idr_start;
  logic fine_start;

  assign search_start = active_r && !idr_r && i_slot_cycle == SEARCH_CYCLE;
  assign idr_start = active_r && idr_r && i_slot_cycle == SEARCH_CYCLE;
  assign fine_start = active_r && !idr_r && i_slot_cycle == FINE_CYCLE;

  // Fetch the sixteen source rows
  pv_src_req_t src_req_r;
  logic [SRC_LATENCY:0] src_tag_valid_r;
  logic [SRC_LATENCY:0][3:0] src_tag_row_r;
  logic src_fetch;
  logic [3:0] src_row;

  assign src_fetch = active_r && !idr_r && i_slot_cycle >= SRC_FIRST_CYCLE
                     && i_slot_cycle <= SRC_LAST_CYCLE;
  assign src_row = 4'(i_slot_cycle - SRC_FIRST_CYCLE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      src_req_r <= '0;
      src_tag_valid_r <= '0;
      src_tag_row_r <= '0;
    end else begin
      src_req_r <= '0;
      src_req_r.valid <= src_fetch;
      src_req_r.row <= src_row;
      src_tag_valid_r <= {src_tag_valid_r[SRC_LATENCY-1:0], src_fetch};
      src_tag_row_r <= {src_tag_row_r[SRC_LATENCY-1:0], src_row};
    end
  end

  assign o_src_req = src_req_r;

  // Keep the source and its 2:1 decimation
  logic [15:0][15:0][PIX_W-1:0] src_r;
  logic [7:0][7:0][PIX_W-1:0] src_dec_r;
  logic src_land;
  logic [3:0] src_land_row;

  assign src_land = src_tag_valid_r[SRC_LATENCY];
  assign src_land_row = src_tag_row_r[SRC_LATENCY];

  always_ff @(posedge i_clk) begin
    if (src_land) begin
      src_r[src_land_row] <= i_src_rsp.pix;
      if (src_land_row[0]) begin
        for (int x = 0; x < 8; x++) begin
          automatic logic [PIX_W+1:0] sum;
          sum = 10'(src_r[src_land_row-4'd1][2*x]) + 10'(src_r[src_land_row-4'd1][2*x+1])
              + 10'(i_src_rsp.pix[2*x]) + 10'(i_src_rsp.pix[2*x+1]) + 10'd2;
          src_dec_r[src_land_row[3:1]][x] <= PIX_W'(sum >> 2);
        end
      end
    end
  end

  // Derive the predictor from the neighbour row
  mv_t [NUM_REFS-1:0] mvp;
  logic mvp_valid;

  pv_ime_pred u_pred (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rec      (i_rec),
      .i_start    (search_start),
      .i_mb_col   (mb_col_r),
      .i_mb_cols  (mb_cols_r),
      .i_slice_top(slice_top_r),
      .o_mvp      (mvp),
      .o_valid    (mvp_valid)
  );

  // Run the coarse search
  imv_t [NUM_REFS-1:0][1:0] coarse_center;
  logic coarse_done;
  logic [DIFF_UNITS-1:0][PIX_W-1:0] coarse_ref;
  logic [DIFF_UNITS-1:0][PIX_W-1:0] fine_ref;
  // Keep the unit outputs through synthesis so that the netlist shows how many there are
  (* keep *)
  logic [DIFF_UNITS-1:0][PIX_W-1:0] shared_diff;

  pv_ime_coarse u_coarse (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (search_start),
      .i_two_refs(two_refs_r),
      .i_range_x (search_x_r[6:1]),
      .i_range_y (search_y_r[5:1]),
      .i_mb_col  (mb_col_r),
      .i_mb_row  (mb_row_r),
      .o_dwin_req(o_dwin_req),
      .i_dwin_rsp(i_dwin_rsp),
      .o_ref     (coarse_ref),
      .i_diff    (shared_diff),
      .o_center  (coarse_center),
      .o_done    (coarse_done)
  );

  // Clamp the fine centers to the integer range
  imv_t [NUM_REFS-1:0][2:0] center_r;
  logic signed [NUM_REFS-1:0][2:0][IMV_W-1:0] coarse_x;

  always_comb begin
    for (int r = 0; r < NUM_REFS; r++) begin
      for (int k = 0; k < 2; k++)
      coarse_x[r][k] = clamp_center(WIDE_W'(coarse_center[r][k].x), search_x_r);
      coarse_x[r][2] = clamp_center((WIDE_W'(mvp[r].x) + WIDE_W'(2)) >>> 2, search_x_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (fine_start) begin
      for (int r = 0; r < NUM_REFS; r++) begin
        for (int k = 0; k < 2; k++) begin
          center_r[r][k].x <= limit_center(coarse_x[r][k], center_x_high_r[r]);
          center_r[r][k].y <= clamp_center(WIDE_W'(coarse_center[r][k].y), 7'(search_y_r));
        end
        center_r[r][2].x <= limit_center(coarse_x[r][2], center_x_high_r[r]);
        center_r[r][2].y <= clamp_center((WIDE_W'(mvp[r].y) + WIDE_W'(2)) >>> 2, 7'(search_y_r));
      end
    end
  end

  // Run the fine search
  pv_part_t [NUM_REFS-1:0][NUM_PARTS-1:0] fine_part;
  logic fine_done;

  pv_ime_fine u_fine (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (fine_start),
      .i_two_refs(two_refs_r),
      .i_mb_col  (mb_col_r),
      .i_mb_row  (mb_row_r),
      .i_lambda  (lambda_r),
      .i_center  (center_r),
      .i_mvp     (mvp),
      .o_lwin_req(o_lwin_req),
      .i_lwin_rsp(i_lwin_rsp),
      .o_ref     (fine_ref),
      .i_diff    (shared_diff),
      .o_part    (fine_part),
      .o_done    (fine_done)
  );

  // Hand the difference units from the coarse to the fine search.
  // The coarse engine has finished by fine_start and the fine engine ends
  // before the next search_start, so one select per slot is enough.
  logic fine_phase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fine_phase_r <= 1'b0;
    end else if (fine_start) begin
      fine_phase_r <= 1'b1;
    end else if (search_start) begin
      fine_phase_r <= 1'b0;
    end
  end

  // Gather both phases' source pixels per unit
  logic [DIFF_UNITS-1:0][PIX_W-1:0] fine_src;
  logic [DIFF_UNITS-1:0][PIX_W-1:0] coarse_src;

  for (genvar u = 0; u < DIFF_UNITS; u++) begin : g_diff_src
    assign fine_src[u]   = src_r[(u/16)%16][u%16];
    assign coarse_src[u] = src_dec_r[(u/8)%8][u%8];
  end

  // Select the phase once for every unit
  logic [DIFF_UNITS-1:0][PIX_W-1:0] diff_src;
  logic [DIFF_UNITS-1:0][PIX_W-1:0] diff_ref;

  assign diff_src = fine_phase_r ? fine_src : coarse_src;
  assign diff_ref = fine_phase_r ? fine_ref : coarse_ref;

  // Compute 1,024 absolute differences
  for (genvar u = 0; u < DIFF_UNITS; u++) begin : g_diff
    pv_ime_absdiff u_absdiff (
        .i_a   (diff_src[u]),
        .i_b   (diff_ref[u]),
        .o_diff(shared_diff[u])
    );
  end

  // Publish the result, then report done
  pv_ime_result_t result_r;
  logic done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_r <= '0;
      done_r   <= 1'b0;
    end else begin
      result_r.valid <= 1'b0;
      done_r <= result_r.valid;
      if (idr_start) begin
        result_r <= '0;
        result_r.valid <= 1'b1;
        result_r.mb_idx <= mb_idx_r;
      end else if (fine_done) begin
        result_r <= '0;
        result_r.valid <= 1'b1;
        result_r.mb_idx <= mb_idx_r;
        result_r.mvp[0] <= mvp[0];
        result_r.part[0] <= fine_part[0];
        if (two_refs_r) begin
          result_r.mvp[1]  <= mvp[1];
          result_r.part[1] <= fine_part[1];
        end
      end
    end
  end

  assign o_result = result_r;
  assign o_done   = done_r;

  // Track open work for the checks
  logic pending_r;
  logic coarse_pending_r;
  logic fine_pending_r;
  logic mvp_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
      coarse_pending_r <= 1'b0;
      fine_pending_r <= 1'b0;
      mvp_pending_r <= 1'b0;
    end else begin
      if (i_s1.start && !i_s1.bubble) pending_r <= 1'b1;
      else if (done_r) pending_r <= 1'b0;
      if (search_start) coarse_pending_r <= 1'b1;
      else if (coarse_done) coarse_pending_r <= 1'b0;
      if (fine_start) fine_pending_r <= 1'b1;
      else if (fine_done) fine_pending_r <= 1'b0;
      if (search_start) mvp_pending_r <= 1'b1;
      else if (mvp_valid) mvp_pending_r <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  // Finish every macroblock inside its slot
  a_done_before_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_s1.start |-> !pending_r);
  a_done_in_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_r |-> i_slot_cycle < slot_cycle_t'(STAGE_DONE_CYCLE));
  a_centers_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fine_start |-> !coarse_pending_r && !mvp_pending_r);

  // Give the difference units to one search at a time
  a_coarse_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) coarse_pending_r |-> !fine_phase_r);
  a_fine_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fine_pending_r |-> fine_phase_r);

  // Finish each search exactly once per start
  a_coarse_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) coarse_done |-> coarse_pending_r);
  a_fine_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fine_done |-> fine_pending_r);

  // Read the full-resolution window in phase B only
  a_phase_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lwin_req.valid |-> i_slot_cycle >= slot_cycle_t'(PHASE_B_CYCLE));
  a_src_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) src_land |-> i_src_rsp.valid);

  // Keep every read inside what the window holds
  a_dwin_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dwin_req.valid |-> o_dwin_req.x[2:0] == 3'b000
    && o_dwin_req.x >= coord_t'({mb_col_r, 3'b000}) - coord_t'(48)
    && o_dwin_req.x <= coord_t'({mb_col_r, 3'b000}) + coord_t'(40)
    && o_dwin_req.y >= coord_t'({mb_row_r, 3'b000}) - coord_t'(24)
    && o_dwin_req.y <= coord_t'({mb_row_r, 3'b000}) + coord_t'(31));
  a_lwin_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lwin_req.valid |-> o_lwin_req.x[3:0] == 4'b0000
    && o_lwin_req.x >= coord_t'({mb_col_r, 4'b0000}) - coord_t'(96)
    && o_lwin_req.x <= coord_t'({mb_col_r, 4'b0000}) + coord_t'(80)
    && o_lwin_req.y >= coord_t'({mb_row_r, 4'b0000}) - coord_t'(48)
    && o_lwin_req.y <= coord_t'({mb_row_r, 4'b0000}) + coord_t'(48));

  // Keep every published vector within three samples of its highest center
  logic result_within_high;

  always_comb begin
    result_within_high = 1'b1;
    for (int r = 0; r < NUM_REFS; r++) begin
      for (int p = 0; p < NUM_PARTS; p++) begin
        if (WIDE_W'(result_r.part[r][p].mv.x) > center_x_high_r[r] + WIDE_W'(3) &&
            (r == 0 || two_refs_r))
          result_within_high = 1'b0;
      end
    end
  end

  a_refresh_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    result_r.valid && !idr_r |-> result_within_high);
`endif

endmodule
