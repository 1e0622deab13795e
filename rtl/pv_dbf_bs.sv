// Deblocking boundary strength
module pv_dbf_bs
  import pv_pkg::*;
  import pv_dbf_pkg::*;
(
    // QP fields travel with the strength inputs but are used elsewhere
    /* verilator lint_off UNUSEDSIGNAL */
    input  dbf_mb_t                i_cur,
    input  dbf_side_t              i_left,
    input  dbf_side_t              i_top,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   i_left_on,
    input  logic                   i_top_on,
    input  logic                   i_inner_on,
    input  logic                   i_vertical,
    input  logic      [EDGE_W-1:0] i_edge_num,
    input  logic      [       1:0] i_segment,
    output logic      [       2:0] o_bs
);

  localparam int unsigned DIFF_W = MV_W + 1;

  logic                     mb_edge;
  logic                     enabled;
  logic        [       3:0] q_blk;
  logic        [       3:0] p_blk;
  logic                     p_intra;
  logic                     p_coded;
  logic                     p_ref;
  mv_t                      p_mv;
  logic signed [DIFF_W-1:0] dx;
  logic signed [DIFF_W-1:0] dy;
  logic                     far;

  assign mb_edge = (i_edge_num == '0);
  assign q_blk   = i_vertical ? {i_segment, i_edge_num} : {i_edge_num, i_segment};
  assign p_blk   = i_vertical ? {i_segment, i_edge_num - 2'd1} : {i_edge_num - 2'd1, i_segment};

  // Pick the block on the p side
  always_comb begin
    if (mb_edge && i_vertical) begin
      p_intra = i_left.intra;
      p_coded = i_left.coded[i_segment];
      p_ref   = i_left.ref_idx[i_segment];
      p_mv    = i_left.mv[i_segment];
    end else if (mb_edge) begin
      p_intra = i_top.intra;
      p_coded = i_top.coded[i_segment];
      p_ref   = i_top.ref_idx[i_segment];
      p_mv    = i_top.mv[i_segment];
    end else begin
      p_intra = i_cur.intra;
      p_coded = i_cur.coded[p_blk];
      p_ref   = i_cur.ref_idx[p_blk];
      p_mv    = i_cur.mv[p_blk];
    end
  end

  // Internal 4x4 edges are skipped under the 8x8 transform
  always_comb begin
    if (mb_edge) enabled = i_vertical ? i_left_on : i_top_on;
    else enabled = i_inner_on && !(i_cur.transform_8x8 && i_edge_num[0]);
  end

  assign dx  = DIFF_W'(p_mv.x) - DIFF_W'(i_cur.mv[q_blk].x);
  assign dy  = DIFF_W'(p_mv.y) - DIFF_W'(i_cur.mv[q_blk].y);
  assign far = (dx >= 4) || (dx <= -4) || (dy >= 4) || (dy <= -4);

  always_comb begin
    if (!enabled) o_bs = 3'd0;
    else if (p_intra || i_cur.intra) o_bs = mb_edge ? 3'd4 : 3'd3;
    else if (p_coded || i_cur.coded[q_blk]) o_bs = 3'd2;
    else if ((p_ref != i_cur.ref_idx[q_blk]) || far) o_bs = 3'd1;
    else o_bs = 3'd0;
  end

endmodule
