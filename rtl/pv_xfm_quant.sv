// Quantizer for one 4x4 block per cycle
module pv_xfm_quant
  import pv_pkg::*;
  import pv_s3_pkg::*;
#(
    parameter int unsigned IN_W  = 18,
    // A layout run can quantize positions 0 to LANES-1 alone
    parameter int unsigned LANES = 16
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_valid,
    input  logic        [      4:0]              i_tag,
    input  logic signed [LANES-1:0][   IN_W-1:0] i_coef,
    input  logic        [      2:0]              i_rem,
    input  logic        [      3:0]              i_div,
    input  logic        [      9:0]              i_deadzone,
    input  logic                                 i_dc,
    input  logic                                 i_skip_pos0,
    input  logic                                 i_zero,
    output logic                                 o_valid,
    output logic        [      4:0]              o_tag,
    output logic signed [LANES-1:0][LEVEL_W-1:0] o_level
);

  // Split the shift by qbits = 15 + div + dc. The fixed part is wiring only,
  // so the barrel shifter covers div + dc alone.
  localparam int unsigned QBITS_BASE = 15;
  localparam int unsigned PROD_W = IN_W + 15;
  localparam int unsigned SUM_W = PROD_W;
  localparam int unsigned MAG_W = SUM_W - QBITS_BASE;

  logic                                mul_valid_r;
  logic        [      4:0]             mul_tag_r;
  logic signed [LANES-1:0][PROD_W-1:0] mul_prod_r;
  logic        [LANES-1:0]             mul_neg_r;
  logic        [LANES-1:0]             mul_keep_r;
  logic        [      4:0]             mul_shift_r;
  logic        [SUM_W-1:0]             mul_offset_r;

  logic                                shift_valid_r;
  logic        [      4:0]             shift_tag_r;
  logic        [LANES-1:0][ MAG_W-1:0] shift_mag_r;
  logic        [LANES-1:0]             shift_neg_r;
  logic        [LANES-1:0]             shift_keep_r;

  // Multiply signed coefficients. Taking the magnitude waits for the next
  // stage to keep a negation out of the multiplier path.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) mul_valid_r <= 1'b0;
    else mul_valid_r <= i_valid;
    mul_tag_r    <= i_tag;
    mul_shift_r  <= 5'(i_div) + 5'(i_dc);
    mul_offset_r <= SUM_W'(i_deadzone) << (5'(i_div) + 5'(i_dc) + 5'd5);
    for (int p = 0; p < LANES; p++) begin
      logic [1:0] cls;
      cls = i_dc ? 2'd0 : pos_class(p);
      mul_prod_r[p] <= PROD_W'($signed(i_coef[p])) * $signed({1'b0, quant_mf(i_rem, cls)});
      mul_neg_r[p]  <= i_coef[p][IN_W-1];
      mul_keep_r[p] <= !i_zero && !(i_skip_pos0 && p == 0);
    end
  end

  // Add the dead-zone offset to the magnitude and shift. The offset is
  // DZ << (qbits - 10), which is f for AC and 2f for the DC transforms.
  // A negative product is negated inside the same adder (invert, carry in).
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) shift_valid_r <= 1'b0;
    else shift_valid_r <= mul_valid_r;
    shift_tag_r  <= mul_tag_r;
    shift_neg_r  <= mul_neg_r;
    shift_keep_r <= mul_keep_r;
    for (int p = 0; p < LANES; p++) begin
      logic [SUM_W-1:0] product;
      logic [SUM_W-1:0] sum;
      product = mul_neg_r[p] ? ~SUM_W'(mul_prod_r[p]) : SUM_W'(mul_prod_r[p]);
      sum = mul_offset_r + product + SUM_W'(mul_neg_r[p]);
      shift_mag_r[p] <= MAG_W'(sum >> QBITS_BASE) >> mul_shift_r;
    end
  end

  // Clip and restore the sign
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_valid <= 1'b0;
    else o_valid <= shift_valid_r;
    o_tag <= shift_tag_r;
    for (int p = 0; p < LANES; p++) begin
      logic signed [LEVEL_W-1:0] magnitude;
      magnitude = (shift_mag_r[p] > MAG_W'(LEVEL_MAX)) ? LEVEL_W'(LEVEL_MAX)
                                                      : LEVEL_W'(shift_mag_r[p]);
      if (!shift_keep_r[p]) o_level[p] <= '0;
      else if (shift_neg_r[p]) o_level[p] <= -magnitude;
      else o_level[p] <= magnitude;
    end
  end

endmodule
