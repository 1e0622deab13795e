// Forward 4x4 core transform
module pv_xfm_fdct
  import pv_pkg::*;
  import pv_s3_pkg::*;
#(
    parameter int unsigned IN_W  = 10,
    parameter int unsigned OUT_W = 16
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_valid,
    input  logic        [ 4:0]            i_tag,
    input  logic signed [15:0][ IN_W-1:0] i_resid,
    output logic                          o_valid,
    output logic        [ 4:0]            o_tag,
    output logic signed [15:0][OUT_W-1:0] o_coef
);

  logic                          row_valid_r;
  logic        [ 4:0]            row_tag_r;
  logic signed [15:0][OUT_W-1:0] row_r;
  logic signed [15:0][OUT_W-1:0] row_nxt;
  logic signed [15:0][OUT_W-1:0] col_nxt;

  // Transform rows
  always_comb begin
    for (int i = 0; i < 4; i++) begin
      logic signed [OUT_W-1:0] x0, x1, x2, x3, s03, s12, d03, d12;
      x0 = OUT_W'($signed(i_resid[4*i+0]));
      x1 = OUT_W'($signed(i_resid[4*i+1]));
      x2 = OUT_W'($signed(i_resid[4*i+2]));
      x3 = OUT_W'($signed(i_resid[4*i+3]));
      s03 = x0 + x3;
      s12 = x1 + x2;
      d03 = x0 - x3;
      d12 = x1 - x2;
      row_nxt[4*i+0] = s03 + s12;
      row_nxt[4*i+1] = (d03 <<< 1) + d12;
      row_nxt[4*i+2] = s03 - s12;
      row_nxt[4*i+3] = d03 - (d12 <<< 1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) row_valid_r <= 1'b0;
    else row_valid_r <= i_valid;
    row_tag_r <= i_tag;
    row_r     <= row_nxt;
  end

  // Transform columns
  always_comb begin
    for (int j = 0; j < 4; j++) begin
      logic signed [OUT_W-1:0] x0, x1, x2, x3, s03, s12, d03, d12;
      x0 = row_r[j];
      x1 = row_r[4+j];
      x2 = row_r[8+j];
      x3 = row_r[12+j];
      s03 = x0 + x3;
      s12 = x1 + x2;
      d03 = x0 - x3;
      d12 = x1 - x2;
      col_nxt[j]    = s03 + s12;
      col_nxt[4+j]  = (d03 <<< 1) + d12;
      col_nxt[8+j]  = s03 - s12;
      col_nxt[12+j] = d03 - (d12 <<< 1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_valid <= 1'b0;
    else o_valid <= row_valid_r;
    o_tag  <= row_tag_r;
    o_coef <= col_nxt;
  end

endmodule
