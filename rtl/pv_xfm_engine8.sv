// 8x8 engine with its loop port and row assembly
module pv_xfm_engine8
  import pv_pkg::*;
  import pv_s3_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_feed_valid,
    input  logic        [ 3:0]                         i_feed_beat,
    input  logic        [ 3:0][       15:0][PIX_W-1:0] i_src_rows,
    input  logic        [ 3:0][       15:0][PIX_W-1:0] i_pred_rows,
    input  logic                                       i_loop_valid,
    input  logic        [ 1:0]                         i_loop_beat,
    input  logic        [15:0][  PIX_W-1:0]            i_loop_src,
    input  logic        [15:0][  PIX_W-1:0]            i_loop_pred,
    input  logic        [ 2:0]                         i_rem,
    input  logic        [ 3:0]                         i_div,
    input  logic        [ 9:0]                         i_deadzone,
    output logic                                       o_level_valid,
    output logic                                       o_level_loop,
    output logic        [ 3:0]                         o_level_blk,
    output logic signed [15:0][LEVEL_W-1:0]            o_level,
    output logic                                       o_loop_valid,
    output logic        [ 1:0]                         o_loop_beat,
    output logic        [15:0][  PIX_W-1:0]            o_loop_recon,
    output logic                                       o_recon_valid,
    output logic                                       o_row_valid,
    output logic        [ 3:0]                         o_row,
    output logic        [15:0][  PIX_W-1:0]            o_row_pix
);

  typedef logic [15:0][PIX_W-1:0] row_t;

  // Take the beat of the pass block, or of the loop block when the loop sends
  logic [15:0][PIX_W-1:0] blk8_src;
  logic [15:0][PIX_W-1:0] blk8_pred;

  always_comb begin
    for (int p = 0; p < 16; p++) begin
      blk8_src[p]  = i_src_rows[2*i_feed_beat[0]+p/8][8*i_feed_beat[2]+p%8];
      blk8_pred[p] = i_pred_rows[2*i_feed_beat[0]+p/8][8*i_feed_beat[2]+p%8];
    end
    if (i_loop_valid) begin
      blk8_src  = i_loop_src;
      blk8_pred = i_loop_pred;
    end
  end

  // Transform, tag bit 2 marking a loop block
  logic                   level_out_valid;
  logic [ 1:0]            level_beat;
  logic [ 2:0]            level_tag;
  logic                   recon_out_valid;
  logic [ 1:0]            recon_beat;
  logic [ 2:0]            recon_tag;
  logic [15:0][PIX_W-1:0] recon;

  pv_xfm_blk8 #(
      .TAG_W(3)
  ) u_blk8 (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_feed_valid || i_loop_valid),
      .i_beat       (i_loop_valid ? i_loop_beat : i_feed_beat[1:0]),
      .i_tag        (i_loop_valid ? 3'b100 : {1'b0, i_feed_beat[3:2]}),
      .i_src        (blk8_src),
      .i_pred       (blk8_pred),
      .i_rem        (i_rem),
      .i_div        (i_div),
      .i_deadzone   (i_deadzone),
      .o_level_valid(level_out_valid),
      .o_level_beat (level_beat),
      .o_level_tag  (level_tag),
      .o_level      (o_level),
      .o_recon_valid(recon_out_valid),
      .o_recon_beat (recon_beat),
      .o_recon_tag  (recon_tag),
      .o_recon      (recon)
  );

  // Drop the levels of loop blocks and return their reconstruction
  assign o_level_valid = level_out_valid && !level_tag[2];
  assign o_level_loop  = level_out_valid && level_tag[2];
  assign o_level_blk   = {level_tag[1:0], level_beat};
  assign o_loop_valid  = recon_out_valid && recon_tag[2];
  assign o_loop_beat   = recon_beat;
  assign o_loop_recon  = recon;
  assign o_recon_valid = recon_out_valid && !recon_tag[2];

  // Assemble the eight rows of a block row. Writing starts with the right
  // block's first beat, and every row is written before the next block row
  // reaches it.
  row_t [7:0] rows_r;
  logic [3:0] emit_count_r;
  logic       emit_half_r;
  logic [2:0] emit_row;

  always_ff @(posedge i_clk) begin
    if (o_recon_valid) begin
      for (int p = 0; p < 16; p++) rows_r[2*recon_beat+p/8][8*recon_tag[0]+p%8] <= recon[p];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) emit_count_r <= '0;
    else if (o_recon_valid && recon_tag[0] && recon_beat == 2'd0) emit_count_r <= 4'd8;
    else if (emit_count_r != '0) emit_count_r <= emit_count_r - 4'd1;
    if (o_recon_valid && recon_tag[0] && recon_beat == 2'd0) emit_half_r <= recon_tag[1];
  end

  assign emit_row    = 3'(4'd8 - emit_count_r);
  assign o_row_valid = emit_count_r != '0;
  assign o_row       = {emit_half_r, emit_row};
  assign o_row_pix   = rows_r[emit_row];

`ifndef SYNTHESIS
  // The loop and the pass never send a beat in the same cycle
  a_one_client :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_feed_valid && i_loop_valid));
`endif

endmodule
