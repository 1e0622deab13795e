// DC transforms and DC scaling
module pv_xfm_dc
  import pv_pkg::*;
  import pv_s3_pkg::*;
#(
    parameter int unsigned DC_W = 28
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_fdct_valid,
    input  logic        [ 4:0]           i_fdct_tag,
    input  logic signed [15:0]           i_fdct_dc,
    input  logic                         i_quant_valid,
    input  logic        [ 4:0]           i_quant_tag,
    input  levels_t                      i_quant_level,
    input  logic        [ 2:0]           i_luma_rem,
    input  logic        [ 3:0]           i_luma_div,
    input  logic        [ 2:0]           i_chroma_rem,
    input  logic        [ 3:0]           i_chroma_div,
    output logic signed [15:0][    17:0] o_luma_dc_coef,
    output logic signed [15:0][    17:0] o_chroma_dc_coef,
    output levels_t                      o_chroma_dc_level,
    output logic signed [15:0][DC_W-1:0] o_luma_dc_scaled,
    output logic signed [ 7:0][DC_W-1:0] o_chroma_dc_scaled
);

  // Collect DC coefficients
  logic signed [15:0][15:0] luma_dc_r;
  logic signed [ 7:0][15:0] chroma_dc_r;

  always_ff @(posedge i_clk) begin
    if (i_fdct_valid) begin
      if (i_fdct_tag < 5'd16) luma_dc_r[i_fdct_tag[3:0]] <= i_fdct_dc;
      else chroma_dc_r[3'(i_fdct_tag-5'd19)] <= i_fdct_dc;
    end
  end

  // Forward Hadamard transforms of the DC arrays
  function automatic logic signed [3:0][19:0] hadamard4(input logic signed [3:0][19:0] v);
    logic signed [3:0][19:0] result;
    result[0] = v[0] + v[1] + v[2] + v[3];
    result[1] = v[0] + v[1] - v[2] - v[3];
    result[2] = v[0] - v[1] - v[2] + v[3];
    result[3] = v[0] - v[1] + v[2] - v[3];
    return result;
  endfunction

  function automatic logic signed [15:0][19:0] hadamard4x4(input logic signed [15:0][19:0] v);
    logic signed [15:0][19:0] rows;
    logic signed [15:0][19:0] result;
    for (int i = 0; i < 4; i++) begin
      logic signed [3:0][19:0] line;
      for (int j = 0; j < 4; j++) line[j] = v[4*i+j];
      line = hadamard4(line);
      for (int j = 0; j < 4; j++) rows[4*i+j] = line[j];
    end
    for (int j = 0; j < 4; j++) begin
      logic signed [3:0][19:0] line;
      for (int i = 0; i < 4; i++) line[i] = rows[4*i+j];
      line = hadamard4(line);
      for (int i = 0; i < 4; i++) result[4*i+j] = line[i];
    end
    return result;
  endfunction

  function automatic logic signed [3:0][19:0] hadamard2x2(input logic signed [3:0][19:0] c);
    logic signed [3:0][19:0] result;
    result[0] = c[0] + c[1] + c[2] + c[3];
    result[1] = c[0] - c[1] + c[2] - c[3];
    result[2] = c[0] + c[1] - c[2] - c[3];
    result[3] = c[0] - c[1] - c[2] + c[3];
    return result;
  endfunction

  logic signed [15:0][19:0] luma_dc_wide;
  logic signed [15:0][19:0] luma_dc_hadamard;
  logic signed [ 3:0][19:0] cb_dc_wide;
  logic signed [ 3:0][19:0] cr_dc_wide;
  logic signed [ 3:0][19:0] cb_dc_hadamard;
  logic signed [ 3:0][19:0] cr_dc_hadamard;

  always_comb begin
    for (int p = 0; p < 16; p++) luma_dc_wide[p] = 20'($signed(luma_dc_r[p]));
    for (int p = 0; p < 4; p++) begin
      cb_dc_wide[p] = 20'($signed(chroma_dc_r[p]));
      cr_dc_wide[p] = 20'($signed(chroma_dc_r[4+p]));
    end
  end

  assign luma_dc_hadamard = hadamard4x4(luma_dc_wide);
  assign cb_dc_hadamard   = hadamard2x2(cb_dc_wide);
  assign cr_dc_hadamard   = hadamard2x2(cr_dc_wide);

  // Register the DC transforms ahead of the quantizer. The last luma DC lands
  // at pass step 18 for the DC step at 20, and the last chroma DC at step 10
  // of a chroma request for the DC step at 12, so neither has a cycle to spare.
  logic signed [15:0][17:0] luma_dc_coef_r;
  logic signed [15:0][17:0] chroma_dc_coef_r;

  always_ff @(posedge i_clk) begin
    chroma_dc_coef_r <= '0;
    for (int p = 0; p < 16; p++) luma_dc_coef_r[p] <= 18'($signed(luma_dc_hadamard[p]) >>> 1);
    for (int p = 0; p < 4; p++) begin
      chroma_dc_coef_r[p]   <= 18'($signed(cb_dc_hadamard[p]));
      chroma_dc_coef_r[4+p] <= 18'($signed(cr_dc_hadamard[p]));
    end
  end

  // Keep the DC levels for the inverse pass
  levels_t luma_dc_level_r;
  levels_t chroma_dc_level_r;

  always_ff @(posedge i_clk) begin
    if (i_quant_valid && i_quant_tag == 5'd16) luma_dc_level_r <= i_quant_level;
    if (i_quant_valid && i_quant_tag == 5'd17) chroma_dc_level_r <= i_quant_level;
  end

  // Scale the DC levels for reconstruction. Only the product bits that reach
  // the DC_W result are kept, which gives the same result as a full-width
  // product because every step is modular.
  localparam int unsigned LUMA_DC_PROD_W = DC_W + 6;
  localparam int unsigned CHROMA_DC_PROD_W = DC_W + 1;

  logic signed [15:0][    19:0] luma_dc_level_wide;
  logic signed [ 3:0][    19:0] cb_dc_level_wide;
  logic signed [ 3:0][    19:0] cr_dc_level_wide;
  logic signed [15:0][    19:0] luma_dc_inv_r;
  logic signed [ 7:0][    19:0] chroma_dc_inv_r;
  logic signed [15:0][DC_W-1:0] luma_dc_scaled_r;
  logic signed [ 7:0][DC_W-1:0] chroma_dc_scaled_r;

  always_comb begin
    for (int p = 0; p < 16; p++) luma_dc_level_wide[p] = 20'($signed(luma_dc_level_r[p]));
    for (int p = 0; p < 4; p++) begin
      cb_dc_level_wide[p] = 20'($signed(chroma_dc_level_r[p]));
      cr_dc_level_wide[p] = 20'($signed(chroma_dc_level_r[4+p]));
    end
  end

  always_ff @(posedge i_clk) begin
    logic signed [3:0][19:0] cb_inv;
    logic signed [3:0][19:0] cr_inv;
    cb_inv = hadamard2x2(cb_dc_level_wide);
    cr_inv = hadamard2x2(cr_dc_level_wide);
    luma_dc_inv_r <= hadamard4x4(luma_dc_level_wide);
    for (int p = 0; p < 4; p++) begin
      chroma_dc_inv_r[p]   <= cb_inv[p];
      chroma_dc_inv_r[4+p] <= cr_inv[p];
    end
  end

  always_ff @(posedge i_clk) begin
    logic signed [5:0] luma_scale;
    logic signed [5:0] chroma_scale;
    luma_scale   = $signed({1'b0, dequant_scale(i_luma_rem, 2'd0)});
    chroma_scale = $signed({1'b0, dequant_scale(i_chroma_rem, 2'd0)});
    for (int p = 0; p < 16; p++) begin
      logic signed [LUMA_DC_PROD_W-1:0] product;
      product = (LUMA_DC_PROD_W'($signed(luma_dc_inv_r[p])) * LUMA_DC_PROD_W'(luma_scale)) <<<
          (i_luma_div + 4'd4);
      luma_dc_scaled_r[p] <= DC_W'((product + LUMA_DC_PROD_W'(32)) >>> 6);
    end
    for (int p = 0; p < 8; p++) begin
      logic signed [CHROMA_DC_PROD_W-1:0] product;
      product = (CHROMA_DC_PROD_W'($signed(chroma_dc_inv_r[p])) *
                 CHROMA_DC_PROD_W'(chroma_scale)) <<< i_chroma_div;
      chroma_dc_scaled_r[p] <= DC_W'(product >>> 1);
    end
  end

  assign o_luma_dc_coef     = luma_dc_coef_r;
  assign o_chroma_dc_coef   = chroma_dc_coef_r;
  assign o_chroma_dc_level  = chroma_dc_level_r;
  assign o_luma_dc_scaled   = luma_dc_scaled_r;
  assign o_chroma_dc_scaled = chroma_dc_scaled_r;

`ifndef SYNTHESIS
  // DC coefficients come only from luma and chroma AC blocks
  a_dc_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fdct_valid |-> i_fdct_tag < 5'd16 || (i_fdct_tag >= 5'd19 && i_fdct_tag <= 5'd26));
`endif

endmodule
