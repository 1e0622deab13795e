// Exact P_Skip vector of the S3 macroblock
module pv_intra_skip
  import pv_pkg::*;
  import pv_s3_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_left_avail,
    input  logic             i_top_avail,
    input  logic             i_right_avail,
    input  logic             i_left_inter,
    input  logic             i_left_ref,
    input  mv_t              i_left_mv,
    // Each neighbour position reads only its own block of the stored pair
    /* verilator lint_off UNUSEDSIGNAL */
    input  intra_neighbour_t i_above,
    input  intra_neighbour_t i_above_right,
    input  intra_neighbour_t i_above_left,
    /* verilator lint_on UNUSEDSIGNAL */
    output mv_t              o_skip_mv
);

  typedef struct packed {
    logic avail;
    logic ref0;
    mv_t  mv;
  } candidate_t;

  // Take candidates A, B and C from the final neighbour records
  candidate_t cand_a;
  candidate_t cand_b;
  candidate_t cand_c;
  candidate_t cand_a_r;
  candidate_t cand_b_r;
  // Availability of C only matters when B is missing, which already forces a zero vector
  /* verilator lint_off UNUSEDSIGNAL */
  candidate_t cand_c_r;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    cand_a       = '0;
    cand_a.avail = i_left_avail;
    if (i_left_avail && i_left_inter) begin
      cand_a.ref0 = !i_left_ref;
      cand_a.mv   = i_left_mv;
    end
    cand_b       = '0;
    cand_b.avail = i_top_avail;
    if (i_top_avail && i_above.inter) begin
      cand_b.ref0 = !i_above.ref_low_left;
      cand_b.mv   = i_above.mv_low_left;
    end
    cand_c = '0;
    if (i_right_avail) begin
      cand_c.avail = 1'b1;
      if (i_above_right.inter) begin
        cand_c.ref0 = !i_above_right.ref_low_left;
        cand_c.mv   = i_above_right.mv_low_left;
      end
    end else if (i_top_avail && i_left_avail) begin
      cand_c.avail = 1'b1;
      if (i_above_left.inter) begin
        cand_c.ref0 = !i_above_left.ref_low_right;
        cand_c.mv   = i_above_left.mv_low_right;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    cand_a_r <= cand_a;
    cand_b_r <= cand_b;
    cand_c_r <= cand_c;
  end

  function automatic logic signed [MV_W-1:0] median3(input logic signed [MV_W-1:0] a,
                                                     input logic signed [MV_W-1:0] b,
                                                     input logic signed [MV_W-1:0] c);
    logic signed [MV_W-1:0] low;
    logic signed [MV_W-1:0] high;
    low  = (a < b) ? a : b;
    high = (a < b) ? b : a;
    if (c < low) return low;
    if (c > high) return high;
    return c;
  endfunction

  always_ff @(posedge i_clk) begin
    mv_t predictor;
    logic [1:0] ref_matches;
    ref_matches = 2'(cand_a_r.ref0) + 2'(cand_b_r.ref0) + 2'(cand_c_r.ref0);
    predictor.x = median3(cand_a_r.mv.x, cand_b_r.mv.x, cand_c_r.mv.x);
    predictor.y = median3(cand_a_r.mv.y, cand_b_r.mv.y, cand_c_r.mv.y);
    if (ref_matches == 2'd1) begin
      if (cand_a_r.ref0) predictor = cand_a_r.mv;
      else if (cand_b_r.ref0) predictor = cand_b_r.mv;
      else predictor = cand_c_r.mv;
    end
    if (!cand_a_r.avail || !cand_b_r.avail || (cand_a_r.ref0 && cand_a_r.mv == '0)
        || (cand_b_r.ref0 && cand_b_r.mv == '0))
      o_skip_mv <= '0;
    else o_skip_mv <= predictor;
  end

`ifndef SYNTHESIS
  // A missing left or upper neighbour forces the zero vector
  a_edge_zero :
  assert property (@(posedge i_clk) !cand_a_r.avail || !cand_b_r.avail |=> o_skip_mv == '0);
`endif

endmodule
