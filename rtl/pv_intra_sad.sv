// Intra16x16 and chroma mode SADs
module pv_intra_sad
  import pv_pkg::*;
#(
    parameter int unsigned SAD_W = 16
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_start,
    input  logic                   i_valid,
    input  logic [ 6:0]            i_step,
    input  logic [15:0][PIX_W-1:0] i_src,
    input  logic [15:0][PIX_W-1:0] i_pred,
    input  logic                   i_compare,
    output logic [ 3:0][SAD_W-1:0] o_luma_sad,
    output logic [ 3:0][      3:0] o_luma_no_worse,
    output logic [ 3:0][      3:0] o_chroma_no_worse
);

  typedef logic [15:0][PIX_W-1:0] row_t;

  // Take absolute differences
  row_t       diff_r;
  logic       diff_valid_r;
  logic [6:0] diff_step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) diff_valid_r <= 1'b0;
    else diff_valid_r <= i_valid;
    for (int j = 0; j < 16; j++) begin
      diff_r[j] <= i_src[j] > i_pred[j] ? i_src[j] - i_pred[j] : i_pred[j] - i_src[j];
    end
    diff_step_r <= i_step;
  end

  // Add the differences in groups of four
  logic [3:0][PIX_W+1:0] quad_sad_r;
  logic                  quad_valid_r;
  logic [6:0]            quad_step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) quad_valid_r <= 1'b0;
    else quad_valid_r <= diff_valid_r;
    for (int q = 0; q < 4; q++) begin
      quad_sad_r[q] <= (PIX_W + 2)'(diff_r[4*q]) + (PIX_W + 2)'(diff_r[4*q+1])
          + (PIX_W + 2)'(diff_r[4*q+2]) + (PIX_W + 2)'(diff_r[4*q+3]);
    end
    quad_step_r <= diff_step_r;
  end

  // Add the groups into the row SAD
  logic [ 3:0][SAD_W-1:0] chroma_sad_r;
  logic [12:0]            row_sad_r;
  logic                   row_sad_valid_r;
  logic [ 6:0]            row_sad_step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) row_sad_valid_r <= 1'b0;
    else row_sad_valid_r <= quad_valid_r;
    row_sad_r <= 13'(quad_sad_r[0]) + 13'(quad_sad_r[1]) + 13'(quad_sad_r[2]) + 13'(quad_sad_r[3]);
    row_sad_step_r <= quad_step_r;
  end

  // Accumulate per mode
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      o_luma_sad   <= '0;
      chroma_sad_r <= '0;
    end else if (row_sad_valid_r) begin
      if (row_sad_step_r < 7'd64)
        o_luma_sad[row_sad_step_r[5:4]] <= o_luma_sad[row_sad_step_r[5:4]] + SAD_W'(row_sad_r);
      else
        chroma_sad_r[row_sad_step_r[4:3]] <= chroma_sad_r[row_sad_step_r[4:3]] + SAD_W'(row_sad_r);
    end
  end

  // Compare every pair of mode SADs
  always_ff @(posedge i_clk) begin
    if (i_compare) begin
      for (int i = 0; i < 4; i++) begin
        for (int j = 0; j < 4; j++) begin
          o_luma_no_worse[i][j]   <= o_luma_sad[i] <= o_luma_sad[j];
          o_chroma_no_worse[i][j] <= chroma_sad_r[i] <= chroma_sad_r[j];
        end
      end
    end
  end

`ifndef SYNTHESIS
  // The comparison reads the sums only after the last row has been added
  a_compare_after_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_compare |-> !diff_valid_r && !quad_valid_r && !row_sad_valid_r);
`endif

endmodule
