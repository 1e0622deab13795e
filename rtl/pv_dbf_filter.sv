// Deblocking edge filter
module pv_dbf_filter
  import pv_pkg::*;
  import pv_dbf_pkg::*;
#(
    parameter int unsigned TAG_W = 8
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_valid,
    input  logic                   i_chroma,
    input  logic       [      2:0] i_bs,
    input  dbf_index_t             i_index_a,
    input  dbf_index_t             i_index_b,
    input  dbf_line_t              i_line,
    input  logic       [TAG_W-1:0] i_tag,
    output logic                   o_valid,
    output dbf_line_t              o_line,
    output logic       [TAG_W-1:0] o_tag
);

  localparam int unsigned SUM_W = 13;
  localparam int unsigned TC_W = 5;

  typedef logic signed [SUM_W-1:0] sum_t;

  localparam sum_t C1 = 1;
  localparam sum_t C2 = 2;
  localparam sum_t C4 = 4;

  // Threshold tables for indexA and indexB 0 to 51
  localparam logic [7:0] ALPHA_TABLE[52] = '{
      8'd0,
      8'd0,
      8'd0,
      8'd0,
      8'd0,
      8'd0,
      8'd0,
      8'd0,
      8'd0,
      8'd0,
      8'd0,
      8'd0,
      8'd0,
      8'd0,
      8'd0,
      8'd0,
      8'd4,
      8'd4,
      8'd5,
      8'd6,
      8'd7,
      8'd8,
      8'd9,
      8'd10,
      8'd12,
      8'd13,
      8'd15,
      8'd17,
      8'd20,
      8'd22,
      8'd25,
      8'd28,
      8'd32,
      8'd36,
      8'd40,
      8'd45,
      8'd50,
      8'd56,
      8'd63,
      8'd71,
      8'd80,
      8'd90,
      8'd101,
      8'd113,
      8'd127,
      8'd144,
      8'd162,
      8'd182,
      8'd203,
      8'd226,
      8'd255,
      8'd255
  };

  localparam logic [4:0] BETA_TABLE[52] = '{
      5'd0,
      5'd0,
      5'd0,
      5'd0,
      5'd0,
      5'd0,
      5'd0,
      5'd0,
      5'd0,
      5'd0,
      5'd0,
      5'd0,
      5'd0,
      5'd0,
      5'd0,
      5'd0,
      5'd2,
      5'd2,
      5'd2,
      5'd3,
      5'd3,
      5'd3,
      5'd3,
      5'd4,
      5'd4,
      5'd4,
      5'd6,
      5'd6,
      5'd7,
      5'd7,
      5'd8,
      5'd8,
      5'd9,
      5'd9,
      5'd10,
      5'd10,
      5'd11,
      5'd11,
      5'd12,
      5'd12,
      5'd13,
      5'd13,
      5'd14,
      5'd14,
      5'd15,
      5'd15,
      5'd16,
      5'd16,
      5'd17,
      5'd17,
      5'd18,
      5'd18
  };

  // tC0 for bS 1, 2 and 3, packed as {bS3, bS2, bS1}
  localparam logic [14:0] TC0_TABLE[52] = '{
      {5'd0, 5'd0, 5'd0},
      {5'd0, 5'd0, 5'd0},
      {5'd0, 5'd0, 5'd0},
      {5'd0, 5'd0, 5'd0},
      {5'd0, 5'd0, 5'd0},
      {5'd0, 5'd0, 5'd0},
      {5'd0, 5'd0, 5'd0},
      {5'd0, 5'd0, 5'd0},
      {5'd0, 5'd0, 5'd0},
      {5'd0, 5'd0, 5'd0},
      {5'd0, 5'd0, 5'd0},
      {5'd0, 5'd0, 5'd0},
      {5'd0, 5'd0, 5'd0},
      {5'd0, 5'd0, 5'd0},
      {5'd0, 5'd0, 5'd0},
      {5'd0, 5'd0, 5'd0},
      {5'd0, 5'd0, 5'd0},
      {5'd1, 5'd0, 5'd0},
      {5'd1, 5'd0, 5'd0},
      {5'd1, 5'd0, 5'd0},
      {5'd1, 5'd0, 5'd0},
      {5'd1, 5'd1, 5'd0},
      {5'd1, 5'd1, 5'd0},
      {5'd1, 5'd1, 5'd1},
      {5'd1, 5'd1, 5'd1},
      {5'd1, 5'd1, 5'd1},
      {5'd1, 5'd1, 5'd1},
      {5'd2, 5'd1, 5'd1},
      {5'd2, 5'd1, 5'd1},
      {5'd2, 5'd1, 5'd1},
      {5'd2, 5'd1, 5'd1},
      {5'd3, 5'd2, 5'd1},
      {5'd3, 5'd2, 5'd1},
      {5'd3, 5'd2, 5'd2},
      {5'd4, 5'd2, 5'd2},
      {5'd4, 5'd3, 5'd2},
      {5'd4, 5'd3, 5'd2},
      {5'd5, 5'd3, 5'd3},
      {5'd6, 5'd4, 5'd3},
      {5'd6, 5'd4, 5'd3},
      {5'd7, 5'd5, 5'd4},
      {5'd8, 5'd5, 5'd4},
      {5'd9, 5'd6, 5'd4},
      {5'd10, 5'd7, 5'd5},
      {5'd11, 5'd8, 5'd6},
      {5'd13, 5'd8, 5'd6},
      {5'd14, 5'd10, 5'd7},
      {5'd16, 5'd11, 5'd8},
      {5'd18, 5'd12, 5'd9},
      {5'd20, 5'd13, 5'd10},
      {5'd23, 5'd15, 5'd11},
      {5'd25, 5'd17, 5'd13}
  };

  function automatic logic [PIX_W-1:0] abs_diff(logic [PIX_W-1:0] a, logic [PIX_W-1:0] b);
    return (a > b) ? a - b : b - a;
  endfunction

  function automatic sum_t ext(logic [PIX_W-1:0] value);
    return sum_t'({1'b0, value});
  endfunction

  function automatic sum_t clip_tc(sum_t value, logic [TC_W-1:0] tc);
    sum_t limit;
    limit = sum_t'({1'b0, tc});
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  function automatic logic [PIX_W-1:0] clip_pixel(sum_t value);
    if (value < 0) return '0;
    if (value > 255) return '1;
    return value[PIX_W-1:0];
  endfunction

  // Stage 1 registers
  logic                  s1_valid_r;
  logic                  s1_chroma_r;
  logic      [      2:0] s1_bs_r;
  logic      [      7:0] s1_alpha_r;
  logic      [      4:0] s1_beta_r;
  logic      [ TC_W-1:0] s1_tc0_r;
  logic      [PIX_W-1:0] s1_d_p0q0_r;
  logic      [PIX_W-1:0] s1_d_p1p0_r;
  logic      [PIX_W-1:0] s1_d_q1q0_r;
  logic      [PIX_W-1:0] s1_d_p2p0_r;
  logic      [PIX_W-1:0] s1_d_q2q0_r;
  dbf_line_t             s1_line_r;
  logic      [TAG_W-1:0] s1_tag_r;

  // Stage 2 registers
  logic                  s2_valid_r;
  logic                  s2_bs4_r;
  logic                  s2_on_r;
  logic                  s2_p_side_r;
  logic                  s2_q_side_r;
  logic                  s2_strong_r;
  logic      [ TC_W-1:0] s2_tc0_r;
  logic      [ TC_W-1:0] s2_tc_r;
  sum_t                  s2_delta_r;
  sum_t                  s2_p1_delta_r;
  sum_t                  s2_q1_delta_r;
  logic      [PIX_W-1:0] s2_p0_strong_r;
  logic      [PIX_W-1:0] s2_p1_strong_r;
  logic      [PIX_W-1:0] s2_p2_strong_r;
  logic      [PIX_W-1:0] s2_q0_strong_r;
  logic      [PIX_W-1:0] s2_q1_strong_r;
  logic      [PIX_W-1:0] s2_q2_strong_r;
  logic      [PIX_W-1:0] s2_p0_weak_r;
  logic      [PIX_W-1:0] s2_q0_weak_r;
  dbf_line_t             s2_line_r;
  logic      [TAG_W-1:0] s2_tag_r;

  // Output registers
  logic                  out_valid_r;
  dbf_line_t             out_line_r;
  logic      [TAG_W-1:0] out_tag_r;

  // Look up thresholds and take differences
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s1_valid_r <= 1'b0;
    else s1_valid_r <= i_valid;
  end

  always_ff @(posedge i_clk) begin
    s1_chroma_r <= i_chroma;
    s1_bs_r     <= i_bs;
    s1_alpha_r  <= (i_index_a < 6'd52) ? ALPHA_TABLE[i_index_a] : 8'd255;
    s1_beta_r   <= (i_index_b < 6'd52) ? BETA_TABLE[i_index_b] : 5'd18;
    case (i_bs)
      3'd1: s1_tc0_r <= (i_index_a < 6'd52) ? TC0_TABLE[i_index_a][4:0] : 5'd13;
      3'd2: s1_tc0_r <= (i_index_a < 6'd52) ? TC0_TABLE[i_index_a][9:5] : 5'd17;
      3'd3: s1_tc0_r <= (i_index_a < 6'd52) ? TC0_TABLE[i_index_a][14:10] : 5'd25;
      default: s1_tc0_r <= '0;
    endcase
    s1_d_p0q0_r <= abs_diff(i_line[3], i_line[4]);
    s1_d_p1p0_r <= abs_diff(i_line[2], i_line[3]);
    s1_d_q1q0_r <= abs_diff(i_line[5], i_line[4]);
    s1_d_p2p0_r <= abs_diff(i_line[1], i_line[3]);
    s1_d_q2q0_r <= abs_diff(i_line[6], i_line[4]);
    s1_line_r   <= i_line;
    s1_tag_r    <= i_tag;
  end

  // Decide and form candidate values
  logic s1_on;
  logic s1_p_side;
  logic s1_q_side;
  sum_t p3;
  sum_t p2;
  sum_t p1;
  sum_t p0;
  sum_t q0;
  sum_t q1;
  sum_t q2;
  sum_t q3;
  sum_t average;

  assign p3 = ext(s1_line_r[0]);
  assign p2 = ext(s1_line_r[1]);
  assign p1 = ext(s1_line_r[2]);
  assign p0 = ext(s1_line_r[3]);
  assign q0 = ext(s1_line_r[4]);
  assign q1 = ext(s1_line_r[5]);
  assign q2 = ext(s1_line_r[6]);
  assign q3 = ext(s1_line_r[7]);
  assign average = (p0 + q0 + C1) >>> 1;

  assign s1_on = (s1_bs_r != '0) && (s1_d_p0q0_r < s1_alpha_r) &&
      (s1_d_p1p0_r < PIX_W'(s1_beta_r)) && (s1_d_q1q0_r < PIX_W'(s1_beta_r));
  assign s1_p_side = !s1_chroma_r && (s1_d_p2p0_r < PIX_W'(s1_beta_r));
  assign s1_q_side = !s1_chroma_r && (s1_d_q2q0_r < PIX_W'(s1_beta_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s2_valid_r <= 1'b0;
    else s2_valid_r <= s1_valid_r;
  end

  always_ff @(posedge i_clk) begin
    s2_bs4_r <= s1_bs_r[2];
    s2_on_r <= s1_on;
    s2_p_side_r <= s1_p_side;
    s2_q_side_r <= s1_q_side;
    s2_strong_r <= {2'b0, s1_d_p0q0_r} < ({2'b0, s1_alpha_r} >> 2) + 10'd2;
    s2_tc0_r <= s1_tc0_r;
    s2_tc_r <= s1_chroma_r ? s1_tc0_r + 1'b1 : s1_tc0_r + TC_W'(s1_p_side) + TC_W'(s1_q_side);
    s2_delta_r <= (((q0 - p0) <<< 2) + (p1 - q1) + C4) >>> 3;
    s2_p1_delta_r <= (p2 + average - (p1 <<< 1)) >>> 1;
    s2_q1_delta_r <= (q2 + average - (q1 <<< 1)) >>> 1;
    s2_p0_strong_r <= PIX_W'((p2 + (p1 <<< 1) + (p0 <<< 1) + (q0 <<< 1) + q1 + C4) >>> 3);
    s2_p1_strong_r <= PIX_W'((p2 + p1 + p0 + q0 + C2) >>> 2);
    s2_p2_strong_r <= PIX_W'(((p3 <<< 1) + (p2 <<< 1) + p2 + p1 + p0 + q0 + C4) >>> 3);
    s2_q0_strong_r <= PIX_W'((p1 + (p0 <<< 1) + (q0 <<< 1) + (q1 <<< 1) + q2 + C4) >>> 3);
    s2_q1_strong_r <= PIX_W'((p0 + q0 + q1 + q2 + C2) >>> 2);
    s2_q2_strong_r <= PIX_W'(((q3 <<< 1) + (q2 <<< 1) + q2 + q1 + q0 + p0 + C4) >>> 3);
    s2_p0_weak_r <= PIX_W'(((p1 <<< 1) + p0 + q1 + C2) >>> 2);
    s2_q0_weak_r <= PIX_W'(((q1 <<< 1) + q0 + p1 + C2) >>> 2);
    s2_line_r <= s1_line_r;
    s2_tag_r <= s1_tag_r;
  end

  // Select filtered samples
  dbf_line_t out_line;
  sum_t      delta;

  always_comb begin
    out_line = s2_line_r;
    delta = clip_tc(s2_delta_r, s2_tc_r);
    if (s2_on_r && !s2_bs4_r) begin
      out_line[3] = clip_pixel(ext(s2_line_r[3]) + delta);
      out_line[4] = clip_pixel(ext(s2_line_r[4]) - delta);
      if (s2_p_side_r) out_line[2] = PIX_W'(ext(s2_line_r[2]) + clip_tc(s2_p1_delta_r, s2_tc0_r));
      if (s2_q_side_r) out_line[5] = PIX_W'(ext(s2_line_r[5]) + clip_tc(s2_q1_delta_r, s2_tc0_r));
    end else if (s2_on_r) begin
      if (s2_p_side_r && s2_strong_r) begin
        out_line[3] = s2_p0_strong_r;
        out_line[2] = s2_p1_strong_r;
        out_line[1] = s2_p2_strong_r;
      end else begin
        out_line[3] = s2_p0_weak_r;
      end
      if (s2_q_side_r && s2_strong_r) begin
        out_line[4] = s2_q0_strong_r;
        out_line[5] = s2_q1_strong_r;
        out_line[6] = s2_q2_strong_r;
      end else begin
        out_line[4] = s2_q0_weak_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) out_valid_r <= 1'b0;
    else out_valid_r <= s2_valid_r;
  end

  always_ff @(posedge i_clk) begin
    out_line_r <= out_line;
    out_tag_r  <= s2_tag_r;
  end

  assign o_valid = out_valid_r;
  assign o_line  = out_line_r;
  assign o_tag   = out_tag_r;

endmodule
