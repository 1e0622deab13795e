// Quantizer of the 8x8 transform
module pv_xfm_quant8
  import pv_pkg::*;
  import pv_s3_pkg::*;
#(
    parameter int unsigned TAG_W = 4,
    parameter int unsigned IN_W  = 18,
    // A layout run can quantize the first LANES positions of each beat alone
    parameter int unsigned LANES = 16
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic                                           i_valid,
    input  logic        [TAG_W-1:0]                        i_tag,
    input  logic        [      2:0]                        i_rem,
    input  logic        [      3:0]                        i_div,
    input  logic        [      9:0]                        i_deadzone,
    input  logic signed [      7:0][        7:0][IN_W-1:0] i_coef,
    output logic                                           o_valid,
    output logic        [      1:0]                        o_beat,
    output logic        [TAG_W-1:0]                        o_tag,
    output logic        [      2:0]                        o_rem,
    output logic        [      3:0]                        o_div,
    output logic signed [LANES-1:0][LEVEL_W-1:0]           o_level
);

  localparam int unsigned MF_W = 15;
  localparam int unsigned PROD_W = IN_W + MF_W;
  localparam int unsigned QBITS_BASE = 16;
  localparam int unsigned MAG_W = PROD_W - QBITS_BASE;

  typedef logic signed [IN_W-1:0] coef_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [2:0] rem;
    logic [3:0] div;
    logic [9:0] deadzone;
  } block_param_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [2:0] rem;
    logic [3:0] div;
  } scale_param_t;

  // Hold the coefficients of the whole block
  logic                              coef_valid_r;
  block_param_t                      coef_param_r;
  logic signed  [7:0][7:0][IN_W-1:0] coef_col_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) coef_valid_r <= 1'b0;
    else coef_valid_r <= i_valid;
    coef_param_r <= '{tag: i_tag, rem: i_rem, div: i_div, deadzone: i_deadzone};
    if (i_valid) coef_col_r <= i_coef;
  end

  // Issue two coefficient rows a cycle
  logic               quant_busy_r;
  logic         [1:0] quant_beat_r;
  logic               quant_issue;
  logic         [1:0] quant_beat;
  block_param_t       quant_param_r;
  block_param_t       quant_param;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quant_busy_r <= 1'b0;
      quant_beat_r <= '0;
    end else if (quant_issue) begin
      quant_busy_r <= quant_beat != 2'd3;
      quant_beat_r <= quant_beat + 2'd1;
    end
    if (coef_valid_r) quant_param_r <= coef_param_r;
  end

  assign quant_issue = coef_valid_r || quant_busy_r;
  assign quant_beat  = coef_valid_r ? 2'd0 : quant_beat_r;
  assign quant_param = coef_valid_r ? coef_param_r : quant_param_r;

  // Multiply signed coefficients
  logic                                  mul_valid_r;
  logic         [       1:0]             mul_beat_r;
  scale_param_t                          mul_param_r;
  logic signed  [ LANES-1:0][PROD_W-1:0] mul_prod_r;
  logic         [ LANES-1:0]             mul_neg_r;
  logic         [PROD_W-1:0]             mul_offset_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) mul_valid_r <= 1'b0;
    else mul_valid_r <= quant_issue;
    mul_beat_r   <= quant_beat;
    mul_param_r  <= '{tag: quant_param.tag, rem: quant_param.rem, div: quant_param.div};
    mul_offset_r <= PROD_W'(quant_param.deadzone) << (5'(quant_param.div) + 5'd6);
    for (int p = 0; p < LANES; p++) begin
      int    i;
      int    j;
      coef_t coef;
      i = 2 * int'(quant_beat) + p / 8;
      j = p % 8;
      coef = coef_col_r[j][i];
      mul_prod_r[p] <= PROD_W'(coef) * $signed(
          {1'b0, quant_mf8(quant_param.rem, pos_class8(i, j))}
      );
      mul_neg_r[p] <= coef[IN_W-1];
    end
  end

  // Add the dead-zone offset to the magnitude and shift by qbits8
  logic                                shift_valid_r;
  logic         [      1:0]            shift_beat_r;
  scale_param_t                        shift_param_r;
  logic         [LANES-1:0][MAG_W-1:0] shift_mag_r;
  logic         [LANES-1:0]            shift_neg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) shift_valid_r <= 1'b0;
    else shift_valid_r <= mul_valid_r;
    shift_beat_r  <= mul_beat_r;
    shift_param_r <= mul_param_r;
    shift_neg_r   <= mul_neg_r;
    for (int p = 0; p < LANES; p++) begin
      logic [PROD_W-1:0] product;
      logic [PROD_W-1:0] sum;
      product = mul_neg_r[p] ? ~PROD_W'(mul_prod_r[p]) : PROD_W'(mul_prod_r[p]);
      sum = mul_offset_r + product + PROD_W'(mul_neg_r[p]);
      shift_mag_r[p] <= MAG_W'(sum >> QBITS_BASE) >> mul_param_r.div;
    end
  end

  // Clip and restore the sign
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_valid <= 1'b0;
    else o_valid <= shift_valid_r;
    o_beat <= shift_beat_r;
    o_tag  <= shift_param_r.tag;
    o_rem  <= shift_param_r.rem;
    o_div  <= shift_param_r.div;
    for (int p = 0; p < LANES; p++) begin
      logic signed [LEVEL_W-1:0] magnitude;
      magnitude = (shift_mag_r[p] > MAG_W'(LEVEL_MAX)) ? LEVEL_W'(LEVEL_MAX)
                                                      : LEVEL_W'(shift_mag_r[p]);
      o_level[p] <= shift_neg_r[p] ? -magnitude : magnitude;
    end
  end

endmodule
