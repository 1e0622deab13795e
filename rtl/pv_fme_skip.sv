// P_Skip vector from the neighbours
// Shared struct ports and the record columns are used in part, so unused bits are waived.
/* verilator lint_off UNUSEDSIGNAL */
module pv_fme_skip
  import pv_pkg::*;
  import pv_fme_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_start,
    input  pv_mb_rec_t   i_rec,
    input  mb_col_t      i_mb_cols,
    input  mb_col_t      i_col,
    input  logic         i_top,
    input  neighbour_t   i_left,
    output mv_t          o_skip_mv,
    output imv_t         o_base,
    output step_offset_t o_half_x,
    output step_offset_t o_half_y,
    output cand_t        o_sel
);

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

  // Split a component into whole, half and quarter steps toward zero. The whole part then
  // stays inside the search range, so the support of every block lies in the held window.
  function automatic void split_component(input logic signed [MV_W-1:0] value,
                                          output logic signed [IMV_W-1:0] whole,
                                          output step_offset_t half, output step_offset_t quarter);
    logic [MV_W-1:0] magnitude;
    magnitude = value < 0 ? MV_W'(-value) : MV_W'(value);
    whole = IMV_W'(magnitude >> 2);
    half = step_offset_t'({1'b0, magnitude[1]});
    quarter = step_offset_t'({1'b0, magnitude[0]});
    if (value < 0) begin
      whole = -whole;
      half = -half;
      quarter = -quarter;
    end
  endfunction

  // Step through the three cycles after start
  logic [2:0] step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) step_r <= '0;
    else step_r <= {step_r[1:0], i_start};
  end

  // Final records: a row of bottom blocks by column
  column_t rec_column;
  column_t column_rd;
  mb_col_t column_rd_addr;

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
      .i_rd_en  (i_start || step_r[0]),
      .i_rd_addr(column_rd_addr),
      .o_rd_data(column_rd)
  );

  assign column_rd_addr = (i_start || i_col == i_mb_cols - 1'b1) ? i_col : i_col + 1'b1;

  // Upper neighbours, the previous upper one kept as upper-left
  column_t above_r;
  column_t above_right_r;
  column_t above_left_r;

  always_ff @(posedge i_clk) begin
    if (i_start) above_left_r <= above_r;
    if (step_r[0]) above_r <= column_rd;
    if (step_r[1]) above_right_r <= column_rd;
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

  always_comb begin
    left_avail = (i_col != '0);
    above_avail = !i_top;
    right_avail = !i_top && (i_col != i_mb_cols - 1'b1);
    corner_avail = !i_top && (i_col != '0);

    left = left_avail ? i_left : '0;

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

  // Register the vector and its steps
  mv_t          skip_mv_r;
  imv_t         base_r;
  step_offset_t half_x_r;
  step_offset_t half_y_r;
  cand_t        sel_r;

  always_ff @(posedge i_clk) begin
    if (step_r[2]) begin
      imv_t whole;
      step_offset_t half_x;
      step_offset_t half_y;
      step_offset_t quarter_x;
      step_offset_t quarter_y;
      split_component(skip_mv.x, whole.x, half_x, quarter_x);
      split_component(skip_mv.y, whole.y, half_y, quarter_y);
      skip_mv_r <= skip_mv;
      base_r <= whole;
      half_x_r <= half_x;
      half_y_r <= half_y;
      sel_r <= cand_t'(3 * (int'(quarter_y) + 1) + int'(quarter_x) + 1);
    end
  end

  assign o_skip_mv = skip_mv_r;
  assign o_base = base_r;
  assign o_half_x = half_x_r;
  assign o_half_y = half_y_r;
  assign o_sel = sel_r;

endmodule
/* verilator lint_on UNUSEDSIGNAL */
