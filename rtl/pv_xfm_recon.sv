// Reconstruction rows of the coding pass
module pv_xfm_recon
  import pv_pkg::*;
  import pv_s3_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_block_valid,
    input  logic         [ 4:0]            i_block_index,
    input  logic         [15:0][PIX_W-1:0] i_block,
    input  logic                           i_blk8_valid,
    input  logic         [ 3:0]            i_blk8_row,
    input  logic         [15:0][PIX_W-1:0] i_blk8_pix,
    input  logic                           i_pcm_valid,
    input  logic         [ 4:0]            i_pcm_row,
    input  logic         [15:0][PIX_W-1:0] i_pcm_pix,
    output pv_recon_wr_t                   o_recon_wr
);

  typedef logic [15:0][PIX_W-1:0] row_t;

  // Assemble reconstructed blocks into rows
  row_t [3:0] assemble_r;
  row_t [3:0] emit_rows_r;
  logic [2:0] emit_count_r;
  logic [2:0] emit_group_r;
  row_t [3:0] assembled;

  always_comb begin
    assembled = assemble_r;
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 4; j++) assembled[i][4*i_block_index[1:0]+j] = i_block[4*i+j];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) emit_count_r <= '0;
    else if (i_block_valid && i_block_index[1:0] == 2'd3) emit_count_r <= 3'd4;
    else if (emit_count_r != '0) emit_count_r <= emit_count_r - 3'd1;
    if (i_block_valid) assemble_r <= assembled;
    if (i_block_valid && i_block_index[1:0] == 2'd3) begin
      emit_rows_r  <= assembled;
      emit_group_r <= i_block_index[4:2];
    end
  end

  // Reconstruction rows, chroma interleaved again
  function automatic row_t interleave(input row_t planar);
    row_t result;
    for (int j = 0; j < 8; j++) begin
      result[2*j]   = planar[j];
      result[2*j+1] = planar[8+j];
    end
    return result;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_recon_wr <= '0;
    end else begin
      o_recon_wr <= '0;
      if (emit_count_r != '0) begin
        logic [4:0] row;
        row = {emit_group_r, 2'(3'd4 - emit_count_r)};
        o_recon_wr.valid <= 1'b1;
        o_recon_wr.row   <= row;
        o_recon_wr.pix   <= row[4] ? interleave(emit_rows_r[row[1:0]]) : emit_rows_r[row[1:0]];
      end else if (i_blk8_valid) begin
        o_recon_wr.valid <= 1'b1;
        o_recon_wr.row   <= {1'b0, i_blk8_row};
        o_recon_wr.pix   <= i_blk8_pix;
      end else if (i_pcm_valid) begin
        o_recon_wr.valid <= 1'b1;
        o_recon_wr.row   <= i_pcm_row;
        o_recon_wr.pix   <= i_pcm_row[4] ? interleave(i_pcm_pix) : i_pcm_pix;
      end
    end
  end

`ifndef SYNTHESIS
  // Rows of the 8x8 engine never meet those of the 4x4 blocks
  a_blk8_rows_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_blk8_valid |-> emit_count_r == '0);

  // I_PCM rows take the lowest priority, so a collision would drop them
  a_pcm_rows_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pcm_valid |-> emit_count_r == '0 && !i_blk8_valid);
`endif

endmodule
