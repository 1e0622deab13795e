// Dequantization, inverse 4x4 transform and reconstruction
module pv_xfm_inv
  import pv_pkg::*;
  import pv_s3_pkg::*;
#(
    parameter int unsigned DC_W = 28
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_valid,
    input  logic        [     4:0]              i_tag,
    input  logic signed [    15:0][LEVEL_W-1:0] i_level,
    input  logic                                i_use_dc,
    input  logic signed [DC_W-1:0]              i_dc,
    input  logic        [     2:0]              i_rem,
    input  logic        [     3:0]              i_div,
    input  logic        [    15:0][  PIX_W-1:0] i_pred,
    output logic                                o_valid,
    output logic        [     4:0]              o_tag,
    output logic        [    15:0][  PIX_W-1:0] o_recon
);

  localparam int unsigned ACC_W = 32;

  logic                          scale_valid_r;
  logic        [ 4:0]            scale_tag_r;
  logic signed [15:0][ACC_W-1:0] scale_r;
  logic        [15:0][PIX_W-1:0] scale_pred_r;

  logic                          row_valid_r;
  logic        [ 4:0]            row_tag_r;
  logic signed [15:0][ACC_W-1:0] row_r;
  logic        [15:0][PIX_W-1:0] row_pred_r;

  logic signed [15:0][ACC_W-1:0] row_nxt;
  logic signed [15:0][ACC_W-1:0] col_nxt;

  // Scale levels, substituting the separately scaled DC
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) scale_valid_r <= 1'b0;
    else scale_valid_r <= i_valid;
    scale_tag_r  <= i_tag;
    scale_pred_r <= i_pred;
    for (int p = 0; p < 16; p++) begin
      logic signed [ACC_W-1:0] product;
      product = ACC_W'($signed(i_level[p])) * $signed({1'b0, dequant_scale(i_rem, pos_class(p))});
      if (p == 0 && i_use_dc) scale_r[p] <= ACC_W'(i_dc);
      else scale_r[p] <= product <<< i_div;
    end
  end

  // Inverse transform rows
  always_comb begin
    for (int i = 0; i < 4; i++) begin
      logic signed [ACC_W-1:0] e0, e1, e2, e3;
      logic signed [ACC_W-1:0] d0, d1, d2, d3;
      d0 = scale_r[4*i+0];
      d1 = scale_r[4*i+1];
      d2 = scale_r[4*i+2];
      d3 = scale_r[4*i+3];
      e0 = d0 + d2;
      e1 = d0 - d2;
      e2 = (d1 >>> 1) - d3;
      e3 = d1 + (d3 >>> 1);
      row_nxt[4*i+0] = e0 + e3;
      row_nxt[4*i+1] = e1 + e2;
      row_nxt[4*i+2] = e1 - e2;
      row_nxt[4*i+3] = e0 - e3;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) row_valid_r <= 1'b0;
    else row_valid_r <= scale_valid_r;
    row_tag_r  <= scale_tag_r;
    row_r      <= row_nxt;
    row_pred_r <= scale_pred_r;
  end

  // Inverse transform columns
  always_comb begin
    for (int j = 0; j < 4; j++) begin
      logic signed [ACC_W-1:0] g0, g1, g2, g3;
      logic signed [ACC_W-1:0] f0, f1, f2, f3;
      f0 = row_r[j];
      f1 = row_r[4+j];
      f2 = row_r[8+j];
      f3 = row_r[12+j];
      g0 = f0 + f2;
      g1 = f0 - f2;
      g2 = (f1 >>> 1) - f3;
      g3 = f1 + (f3 >>> 1);
      col_nxt[j]    = g0 + g3;
      col_nxt[4+j]  = g1 + g2;
      col_nxt[8+j]  = g1 - g2;
      col_nxt[12+j] = g0 - g3;
    end
  end

  // Round, add the prediction and clip
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_valid <= 1'b0;
    else o_valid <= row_valid_r;
    o_tag <= row_tag_r;
    for (int p = 0; p < 16; p++) begin
      logic signed [ACC_W-1:0] sample;
      sample = (($signed(col_nxt[p]) + 32) >>> 6) + ACC_W'($signed({1'b0, row_pred_r[p]}));
      if (sample < 0) o_recon[p] <= '0;
      else if (sample > 255) o_recon[p] <= 8'd255;
      else o_recon[p] <= PIX_W'(sample);
    end
  end

endmodule
