// Inter mode choice with the vector limit
module pv_fme_choice
  import pv_pkg::*;
  import pv_fme_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_start,
    input  jcost_t    [NUM_REFS-1:0][NUM_PARTS-1:0] i_cost,
    input  logic      [         6:0]                i_lambda,
    input  logic                                    i_two_refs,
    input  logic                                    i_ref1_ok,
    input  logic                                    i_limit,
    input  logic      [         5:0]                i_budget,
    input  jcost_t                                  i_skip_satd,
    output logic                                    o_valid,
    output mb_kind_e                                o_kind,
    output sub_kind_e [         3:0]                o_sub_kind,
    output logic      [         3:0]                o_ref,
    output part_idx_t [        15:0]                o_part,
    output cost_t                                   o_cost,
    output logic      [         4:0]                o_count,
    output logic                                    o_candidate
);

  localparam int unsigned STAGES = 11;
  localparam int unsigned SUM_W = JCOST_W + 1;
  localparam int unsigned SKIP_BIAS = 256;

  typedef logic [SUM_W-1:0] sum_t;

  // Mode candidate as the final compares see it
  typedef struct packed {
    logic allowed;
    sum_t cost;
  } mode_t;

  function automatic logic first_wins(input mode_t first, input mode_t second);
    return first.allowed && (!second.allowed || first.cost <= second.cost);
  endfunction

  function automatic logic [2:0] sub_count(input sub_kind_e kind);
    case (kind)
      SUB_8X8: return 3'd1;
      SUB_4X4: return 3'd4;
      default: return 3'd2;
    endcase
  endfunction

  // Track the stages
  logic [STAGES-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[STAGES-2:0], i_start};
  end

  // Take the settings. The costs are read in the next cycle straight from the caller, which
  // must hold them still, to avoid a second copy of 82 costs.
  logic two_refs_r;
  logic limit_r;
  logic [5:0] budget_r;
  jcost_t skip_satd_r;
  sum_t lambda_1_r;
  sum_t lambda_3_r;
  sum_t mode_16x16_r;
  sum_t mode_two_r;
  sum_t mode_8x8_r;
  sum_t skip_bound_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      sum_t refs_bits;
      two_refs_r  <= i_two_refs && i_ref1_ok;
      limit_r     <= i_limit;
      budget_r    <= i_budget;
      skip_satd_r <= i_skip_satd;
      refs_bits = i_two_refs ? sum_t'(1) : sum_t'(0);
      lambda_1_r   <= sum_t'(i_lambda);
      lambda_3_r   <= sum_t'(i_lambda) * sum_t'(3);
      mode_16x16_r <= sum_t'(i_lambda) * (sum_t'(1) + refs_bits);
      mode_two_r   <= sum_t'(i_lambda) * (sum_t'(3) + (refs_bits <<< 1));
      mode_8x8_r   <= sum_t'(i_lambda) * (sum_t'(3) + (refs_bits <<< 2));
      skip_bound_r <= sum_t'(SKIP_BIAS) + (sum_t'(i_lambda) <<< 6);
    end
  end

  // Pair the partition costs
  sum_t [NUM_REFS-1:0][3:0] sub_8x8_r;
  sum_t [NUM_REFS-1:0][3:0] sub_8x4_pair_r;
  sum_t [NUM_REFS-1:0][3:0] sub_4x8_pair_r;
  sum_t [NUM_REFS-1:0][3:0][1:0] sub_4x4_pair_r;
  logic [3:0] ref_half_r;
  sum_t [3:0] half_cost_r;
  logic ref_16x16_r;
  sum_t cost_16x16_raw_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[0]) begin
      for (int r = 0; r < NUM_REFS; r++) begin
        for (int q = 0; q < 4; q++) begin
          int top;
          top = 25 + 8 * (q / 2) + 2 * (q % 2);
          sub_8x8_r[r][q] <= sum_t'(i_cost[r][5+q]) + lambda_1_r;
          sub_8x4_pair_r[r][q] <= sum_t'(i_cost[r][9+2*q]) + sum_t'(i_cost[r][10+2*q]);
          sub_4x8_pair_r[r][q] <= sum_t'(i_cost[r][17+2*q]) + sum_t'(i_cost[r][18+2*q]);
          sub_4x4_pair_r[r][q][0] <= sum_t'(i_cost[r][top]) + sum_t'(i_cost[r][top+1]);
          sub_4x4_pair_r[r][q][1] <= sum_t'(i_cost[r][top+4]) + sum_t'(i_cost[r][top+5]);
        end
      end

      // Pick a reference for 16x16 and for each half of 16x8 and 8x16
      ref_16x16_r <= two_refs_r && (i_cost[1][0] < i_cost[0][0]);
      cost_16x16_raw_r <= (two_refs_r && (i_cost[1][0] < i_cost[0][0])) ? sum_t'(i_cost[1][0]) : sum_t'(i_cost[0][0]);
      for (int h = 0; h < 4; h++) begin
        logic pick;
        pick = two_refs_r && (i_cost[1][1+h] < i_cost[0][1+h]);
        ref_half_r[h]  <= pick;
        half_cost_r[h] <= pick ? sum_t'(i_cost[1][1+h]) : sum_t'(i_cost[0][1+h]);
      end
    end
  end

  // Finish the sub-type costs and the large modes
  sum_t [NUM_REFS-1:0][3:0][3:0] sub_cost_r;
  mode_t [2:0] large_r;
  logic ref_16x16_2_r;
  logic [1:0] ref_16x8_2_r;
  logic [1:0] ref_8x16_2_r;
  logic [3:0] ref_fallback_r;
  sum_t [3:0] fallback_q_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      for (int r = 0; r < NUM_REFS; r++) begin
        for (int q = 0; q < 4; q++) begin
          sub_cost_r[r][q][SUB_8X8] <= sub_8x8_r[r][q];
          sub_cost_r[r][q][SUB_8X4] <= sub_8x4_pair_r[r][q] + lambda_3_r;
          sub_cost_r[r][q][SUB_4X8] <= sub_4x8_pair_r[r][q] + lambda_3_r;
          sub_cost_r[r][q][SUB_4X4] <= sub_4x4_pair_r[r][q][0] + sub_4x4_pair_r[r][q][1] + lambda_3_r;
        end
      end
      large_r[0] <= '{allowed: 1'b1, cost: cost_16x16_raw_r + mode_16x16_r};
      large_r[1] <= '{allowed: 1'b1, cost: half_cost_r[0] + half_cost_r[1] + mode_two_r};
      large_r[2] <= '{allowed: 1'b1, cost: half_cost_r[2] + half_cost_r[3] + mode_two_r};
      ref_16x16_2_r <= ref_16x16_r;
      ref_16x8_2_r <= ref_half_r[1:0];
      ref_8x16_2_r <= ref_half_r[3:2];

      // Keep the all-8x8 quadrants in case the vector limit needs them
      for (int q = 0; q < 4; q++) begin
        logic pick;
        pick = two_refs_r && (sub_8x8_r[1][q] < sub_8x8_r[0][q]);
        ref_fallback_r[q] <= pick;
        fallback_q_r[q]   <= pick ? sub_8x8_r[1][q] : sub_8x8_r[0][q];
      end
    end
  end

  // Pick the sub-type of each quadrant and reference in two rounds
  sum_t [NUM_REFS-1:0][3:0][1:0] sub_round_cost_r;
  sub_kind_e [NUM_REFS-1:0][3:0][1:0] sub_round_kind_r;
  mode_t [2:0] large_3_r;
  logic ref_16x16_3_r;
  logic [1:0] ref_16x8_3_r;
  logic [1:0] ref_8x16_3_r;
  logic [3:0] ref_fallback_3_r;
  sum_t [1:0] fallback_pair_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[2]) begin
      for (int r = 0; r < NUM_REFS; r++) begin
        for (int q = 0; q < 4; q++) begin
          for (int g = 0; g < 2; g++) begin
            logic second;
            second = sub_cost_r[r][q][2*g+1] < sub_cost_r[r][q][2*g];
            sub_round_cost_r[r][q][g] <= second ? sub_cost_r[r][q][2*g+1] : sub_cost_r[r][q][2*g];
            sub_round_kind_r[r][q][g] <= sub_kind_e'(2 * g + (second ? 1 : 0));
          end
        end
      end
      large_3_r <= large_r;
      ref_16x16_3_r <= ref_16x16_2_r;
      ref_16x8_3_r <= ref_16x8_2_r;
      ref_8x16_3_r <= ref_8x16_2_r;
      ref_fallback_3_r <= ref_fallback_r;
      fallback_pair_r[0] <= fallback_q_r[0] + fallback_q_r[1];
      fallback_pair_r[1] <= fallback_q_r[2] + fallback_q_r[3];
    end
  end

  sum_t [NUM_REFS-1:0][3:0] sub_best_cost_r;
  sub_kind_e [NUM_REFS-1:0][3:0] sub_best_kind_r;
  mode_t [2:0] large_4_r;
  logic ref_16x16_4_r;
  logic [1:0] ref_16x8_4_r;
  logic [1:0] ref_8x16_4_r;
  logic [3:0] ref_fallback_4_r;
  sum_t fallback_cost_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[3]) begin
      for (int r = 0; r < NUM_REFS; r++) begin
        for (int q = 0; q < 4; q++) begin
          logic second;
          second = sub_round_cost_r[r][q][1] < sub_round_cost_r[r][q][0];
          sub_best_cost_r[r][q] <= second ? sub_round_cost_r[r][q][1] : sub_round_cost_r[r][q][0];
          sub_best_kind_r[r][q] <= second ? sub_round_kind_r[r][q][1] : sub_round_kind_r[r][q][0];
        end
      end
      large_4_r <= large_3_r;
      ref_16x16_4_r <= ref_16x16_3_r;
      ref_16x8_4_r <= ref_16x8_3_r;
      ref_8x16_4_r <= ref_8x16_3_r;
      ref_fallback_4_r <= ref_fallback_3_r;
      fallback_cost_r <= fallback_pair_r[0] + fallback_pair_r[1] + mode_8x8_r;
    end
  end

  // Pick the reference of each quadrant
  sum_t [3:0] quad_cost_r;
  sub_kind_e [3:0] quad_kind_r;
  logic [3:0] quad_ref_r;
  mode_t [2:0] large_5_r;
  logic ref_16x16_5_r;
  logic [1:0] ref_16x8_5_r;
  logic [1:0] ref_8x16_5_r;
  logic [3:0] ref_fallback_5_r;
  sum_t fallback_cost_5_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[4]) begin
      for (int q = 0; q < 4; q++) begin
        logic pick;
        pick = two_refs_r && (sub_best_cost_r[1][q] < sub_best_cost_r[0][q]);
        quad_ref_r[q]  <= pick;
        quad_cost_r[q] <= pick ? sub_best_cost_r[1][q] : sub_best_cost_r[0][q];
        quad_kind_r[q] <= pick ? sub_best_kind_r[1][q] : sub_best_kind_r[0][q];
      end
      large_5_r <= large_4_r;
      ref_16x16_5_r <= ref_16x16_4_r;
      ref_16x8_5_r <= ref_16x8_4_r;
      ref_8x16_5_r <= ref_8x16_4_r;
      ref_fallback_5_r <= ref_fallback_4_r;
      fallback_cost_5_r <= fallback_cost_r;
    end
  end

  // Add up P_8x8 and count its vectors
  sum_t [1:0] quad_pair_r;
  logic [4:0] count_8x8_r;
  sub_kind_e [3:0] quad_kind_6_r;
  logic [3:0] quad_ref_6_r;
  mode_t [2:0] large_6_r;
  logic ref_16x16_6_r;
  logic [1:0] ref_16x8_6_r;
  logic [1:0] ref_8x16_6_r;
  logic [3:0] ref_fallback_6_r;
  sum_t fallback_cost_6_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[5]) begin
      quad_pair_r[0] <= quad_cost_r[0] + quad_cost_r[1];
      quad_pair_r[1] <= quad_cost_r[2] + quad_cost_r[3];
      count_8x8_r <= 5'(sub_count(
          quad_kind_r[0]
      )) + 5'(sub_count(
          quad_kind_r[1]
      )) + 5'(sub_count(
          quad_kind_r[2]
      )) + 5'(sub_count(
          quad_kind_r[3]
      ));
      quad_kind_6_r <= quad_kind_r;
      quad_ref_6_r <= quad_ref_r;
      large_6_r <= large_5_r;
      ref_16x16_6_r <= ref_16x16_5_r;
      ref_16x8_6_r <= ref_16x8_5_r;
      ref_8x16_6_r <= ref_8x16_5_r;
      ref_fallback_6_r <= ref_fallback_5_r;
      fallback_cost_6_r <= fallback_cost_5_r;
    end
  end

  // Apply the vector limit
  mode_t [3:0] mode_r;
  logic [4:0] count_8x8_7_r;
  sub_kind_e [3:0] quad_kind_7_r;
  logic [3:0] quad_ref_7_r;
  logic ref_16x16_7_r;
  logic [1:0] ref_16x8_7_r;
  logic [1:0] ref_8x16_7_r;
  logic skip_allowed_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[6]) begin
      logic over;
      over = limit_r && (6'(count_8x8_r) > budget_r);
      mode_r[0] <= '{allowed: !limit_r || budget_r >= 6'd1, cost: large_6_r[0].cost};
      mode_r[1] <= '{allowed: !limit_r || budget_r >= 6'd2, cost: large_6_r[1].cost};
      mode_r[2] <= '{allowed: !limit_r || budget_r >= 6'd2, cost: large_6_r[2].cost};
      if (over) begin
        mode_r[3] <= '{allowed: budget_r >= 6'd4, cost: fallback_cost_6_r};
        count_8x8_7_r <= 5'd4;
        quad_kind_7_r <= {4{SUB_8X8}};
        quad_ref_7_r <= ref_fallback_6_r;
      end else begin
        mode_r[3] <= '{allowed: 1'b1, cost: quad_pair_r[0] + quad_pair_r[1] + mode_8x8_r};
        count_8x8_7_r <= count_8x8_r;
        quad_kind_7_r <= quad_kind_6_r;
        quad_ref_7_r <= quad_ref_6_r;
      end
      ref_16x16_7_r  <= ref_16x16_6_r;
      ref_16x8_7_r   <= ref_16x8_6_r;
      ref_8x16_7_r   <= ref_8x16_6_r;
      skip_allowed_r <= !limit_r || budget_r >= 6'd1;
    end
  end

  // Compare the modes in two rounds, the earlier one winning a tie
  mode_t [1:0] round_r;
  logic [1:0] round_second_r;
  logic [4:0] count_8x8_8_r;
  sub_kind_e [3:0] quad_kind_8_r;
  logic [3:0] quad_ref_8_r;
  logic ref_16x16_8_r;
  logic [1:0] ref_16x8_8_r;
  logic [1:0] ref_8x16_8_r;
  logic skip_allowed_8_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[7]) begin
      for (int g = 0; g < 2; g++) begin
        logic second;
        second = !first_wins(mode_r[2*g], mode_r[2*g+1]);
        round_second_r[g] <= second;
        round_r[g] <= second ? mode_r[2*g+1] : mode_r[2*g];
      end
      count_8x8_8_r <= count_8x8_7_r;
      quad_kind_8_r <= quad_kind_7_r;
      quad_ref_8_r <= quad_ref_7_r;
      ref_16x16_8_r <= ref_16x16_7_r;
      ref_16x8_8_r <= ref_16x8_7_r;
      ref_8x16_8_r <= ref_8x16_7_r;
      skip_allowed_8_r <= skip_allowed_r;
    end
  end

  mode_t best_r;
  logic [1:0] best_mode_r;
  logic [4:0] count_8x8_9_r;
  sub_kind_e [3:0] quad_kind_9_r;
  logic [3:0] quad_ref_9_r;
  logic ref_16x16_9_r;
  logic [1:0] ref_16x8_9_r;
  logic [1:0] ref_8x16_9_r;
  logic skip_allowed_9_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[8]) begin
      logic second;
      second = !first_wins(round_r[0], round_r[1]);
      best_r <= second ? round_r[1] : round_r[0];
      best_mode_r <= second ? {1'b1, round_second_r[1]} : {1'b0, round_second_r[0]};
      count_8x8_9_r <= count_8x8_8_r;
      quad_kind_9_r <= quad_kind_8_r;
      quad_ref_9_r <= quad_ref_8_r;
      ref_16x16_9_r <= ref_16x16_8_r;
      ref_16x8_9_r <= ref_16x8_8_r;
      ref_8x16_9_r <= ref_8x16_8_r;
      skip_allowed_9_r <= skip_allowed_8_r;
    end
  end

  // Test P_Skip and describe the choice
  mb_kind_e kind_r;
  sub_kind_e [3:0] sub_kind_r;
  logic [3:0] ref_r;
  part_idx_t [15:0] part_r;
  cost_t cost_out_r;
  logic [4:0] count_r;
  logic candidate_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[9]) begin
      logic skip;
      sum_t best_cost;
      sum_t chosen;
      best_cost = best_r.allowed ? best_r.cost : sum_t'(INTER_COST_MAX);
      skip = skip_allowed_9_r && (sum_t'(skip_satd_r) <= best_cost) && (sum_t'(skip_satd_r) <= skip_bound_r);
      chosen = skip ? sum_t'(skip_satd_r) : best_cost;
      candidate_r <= skip || best_r.allowed;
      cost_out_r <= (chosen > sum_t'(INTER_COST_MAX)) ? cost_t'(INTER_COST_MAX) : cost_t'(chosen);
      sub_kind_r <= {4{SUB_8X8}};
      ref_r <= '0;
      count_r <= 5'd1;
      for (int b = 0; b < 16; b++) part_r[b] <= '0;
      if (skip) begin
        kind_r <= MB_P_SKIP;
      end else begin
        // Describe 16x16 when no mode is left, so the prediction stays defined
        case (best_r.allowed ? best_mode_r : 2'd0)
          2'd0: begin
            kind_r <= MB_P_16X16;
            ref_r  <= {4{ref_16x16_9_r}};
          end
          2'd1: begin
            kind_r  <= MB_P_16X8;
            ref_r   <= {{2{ref_16x8_9_r[1]}}, {2{ref_16x8_9_r[0]}}};
            count_r <= 5'd2;
            for (int b = 0; b < 16; b++) part_r[b] <= part_idx_t'(1 + b / 8);
          end
          2'd2: begin
            kind_r  <= MB_P_8X16;
            ref_r   <= {ref_8x16_9_r[1], ref_8x16_9_r[0], ref_8x16_9_r[1], ref_8x16_9_r[0]};
            count_r <= 5'd2;
            for (int b = 0; b < 16; b++) part_r[b] <= part_idx_t'(3 + (b % 4) / 2);
          end
          default: begin
            kind_r     <= MB_P_8X8;
            ref_r      <= quad_ref_9_r;
            sub_kind_r <= quad_kind_9_r;
            count_r    <= count_8x8_9_r;
            for (int b = 0; b < 16; b++) begin
              int q;
              int bx;
              int by;
              bx = b % 4;
              by = b / 4;
              q  = 2 * (by / 2) + bx / 2;
              case (quad_kind_9_r[q])
                SUB_8X8: part_r[b] <= part_idx_t'(5 + q);
                SUB_8X4: part_r[b] <= part_idx_t'(9 + 2 * q + by % 2);
                SUB_4X8: part_r[b] <= part_idx_t'(17 + 2 * q + bx % 2);
                default: part_r[b] <= part_idx_t'(25 + b);
              endcase
            end
          end
        endcase
      end
    end
  end

  assign o_valid = valid_r[STAGES-1];

  assign o_kind = kind_r;
  assign o_sub_kind = sub_kind_r;
  assign o_ref = ref_r;
  assign o_part = part_r;
  assign o_cost = cost_out_r;
  assign o_count = count_r;
  assign o_candidate = candidate_r;

`ifndef SYNTHESIS
  // Costs held while the first stage reads them
  property p_cost_held;
    @(posedge i_clk) disable iff (!i_rst_n) valid_r[0] |-> $stable(
        i_cost
    );
  endproperty
  assert property (p_cost_held);
`endif

endmodule
