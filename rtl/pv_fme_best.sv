// Candidate costs and the best of nine
module pv_fme_best
  import pv_pkg::*;
  import pv_fme_pkg::*;
(
    input  logic                                     i_clk,
    input  logic         [          6:0]             i_lambda,
    input  mv_t                                      i_mvp,
    input  logic                                     i_half_pass,
    input  imv_t                                     i_base,
    input  step_offset_t                             i_half_x,
    input  step_offset_t                             i_half_y,
    input  logic                                     i_acc_en,
    input  logic                                     i_acc_first,
    input  logic         [NUM_CANDS-1:0][SATD_W-1:0] i_satd,
    output jcost_t                                   o_cost,
    output cand_t                                    o_cand
);

  // Motion cost of every candidate against the modified predictor
  logic [NUM_CANDS-1:0][1:0][MVD_W-1:0] mv_diff_r;
  logic [NUM_CANDS-1:0][BITS_W-1:0] mv_bits_r;
  logic [NUM_CANDS-1:0][MVCOST_W-1:0] mv_cost_r;

  always_ff @(posedge i_clk) begin
    logic signed [MVD_W-1:0] centre_x;
    logic signed [MVD_W-1:0] centre_y;
    centre_x = (MVD_W'(i_base.x) <<< 2) + (MVD_W'(i_half_x) <<< 1) - MVD_W'(i_mvp.x);
    centre_y = (MVD_W'(i_base.y) <<< 2) + (MVD_W'(i_half_y) <<< 1) - MVD_W'(i_mvp.y);
    for (int k = 0; k < NUM_CANDS; k++) begin
      logic signed [MVD_W-1:0] step_x;
      logic signed [MVD_W-1:0] step_y;
      step_x = MVD_W'(cand_x(cand_t'(k)));
      step_y = MVD_W'(cand_y(cand_t'(k)));
      if (i_half_pass) begin
        step_x = step_x <<< 1;
        step_y = step_y <<< 1;
      end
      mv_diff_r[k][0] <= centre_x + step_x;
      mv_diff_r[k][1] <= centre_y + step_y;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NUM_CANDS; k++) begin
      mv_bits_r[k] <= se_bits(mv_diff_r[k][0]) + se_bits(mv_diff_r[k][1]);
      mv_cost_r[k] <= MVCOST_W'(i_lambda) * MVCOST_W'(mv_bits_r[k]);
    end
  end

  // Accumulate SATD over the partition, then add the motion cost
  jcost_t [NUM_CANDS-1:0] acc_r;
  jcost_t [NUM_CANDS-1:0] cand_cost_r;

  always_ff @(posedge i_clk) begin
    if (i_acc_en) begin
      for (int k = 0; k < NUM_CANDS; k++)
      acc_r[k] <= (i_acc_first ? '0 : acc_r[k]) + jcost_t'(i_satd[k]);
    end
    for (int k = 0; k < NUM_CANDS; k++) cand_cost_r[k] <= acc_r[k] + jcost_t'(mv_cost_r[k]);
  end

  // Find the best of nine in two rounds, the lower number winning a tie
  jcost_t [2:0] round_cost_r;
  cand_t  [2:0] round_cand_r;

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < 2; g++) begin
      jcost_t cost_a;
      jcost_t cost_b;
      cand_t  cand_a;
      cand_t  cand_b;
      cost_a = (cand_cost_r[4*g+1] < cand_cost_r[4*g]) ? cand_cost_r[4*g+1] : cand_cost_r[4*g];
      cand_a = (cand_cost_r[4*g+1] < cand_cost_r[4*g]) ? cand_t'(4 * g + 1) : cand_t'(4 * g);
      cost_b = (cand_cost_r[4*g+3] < cand_cost_r[4*g+2]) ? cand_cost_r[4*g+3] : cand_cost_r[4*g+2];
      cand_b = (cand_cost_r[4*g+3] < cand_cost_r[4*g+2]) ? cand_t'(4 * g + 3) : cand_t'(4 * g + 2);
      round_cost_r[g] <= (cost_b < cost_a) ? cost_b : cost_a;
      round_cand_r[g] <= (cost_b < cost_a) ? cand_b : cand_a;
    end
    round_cost_r[2] <= cand_cost_r[8];
    round_cand_r[2] <= cand_t'(8);
  end

  always_comb begin
    o_cost = (round_cost_r[1] < round_cost_r[0]) ? round_cost_r[1] : round_cost_r[0];
    o_cand = (round_cost_r[1] < round_cost_r[0]) ? round_cand_r[1] : round_cand_r[0];
    if (round_cost_r[2] < o_cost) begin
      o_cost = round_cost_r[2];
      o_cand = round_cand_r[2];
    end
  end

endmodule
