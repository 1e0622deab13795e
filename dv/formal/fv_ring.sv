// Ring writer proof harness
module fv_ring
  import pv_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input logic       [31:0] i_ring_base,
    input logic       [31:0] i_ring_size,
    input logic       [31:0] i_ring_rdptr,
    input logic              i_abandon,
    input logic              i_byte_valid,
    input logic              i_byte_en,
    input logic       [ 7:0] i_byte,
    input logic              i_byte_last,
    input logic              i_byte_slice,
    input logic              i_byte_frame,
    input logic              i_byte_marker,
    input logic              i_bs_ready,
    input logic              i_bs_beat_ready,
    input pv_wr_rsp_t        i_bs_rsp
);

  pv_wr_req_t         bs_req;
  pv_wr_beat_t        bs_beat;
  logic               byte_ready;
  logic        [31:0] wrptr;
  logic               row_done;
  logic               frame_done;
  logic               error;
  logic               too_big;
  logic               busy;
  logic               init_r = 1'b1;
  logic        [31:0] ring_base_r;
  logic        [31:0] ring_size_r;
  logic        [ 7:0] written_r;
  logic        [ 7:0] answered_r;

  // Start from reset and hold the ring configuration
  always @(posedge i_clk) begin
    init_r <= 1'b0;
    ring_base_r <= i_ring_base;
    ring_size_r <= i_ring_size;
  end

  // Count bursts whose last beat was written and bursts answered
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r  <= '0;
      answered_r <= '0;
    end else begin
      written_r  <= written_r + 8'(bs_beat.valid && i_bs_beat_ready && bs_beat.last);
      answered_r <= answered_r + 8'(i_bs_rsp.valid);
    end
  end

  // Ring placement and a responder that answers only written bursts
  always @(*) begin
    if (init_r) assume (!i_rst_n);
    if (!init_r) assume (i_ring_base == ring_base_r && i_ring_size == ring_size_r);
    assume (i_ring_base[11:0] == '0);
    assume (i_ring_size >= 32'd64 && i_ring_size <= 32'd8192 && i_ring_size[3:0] == '0);
    assume (i_ring_rdptr < i_ring_size);
    if (i_bs_rsp.valid) assume (written_r != answered_r);
  end

  pv_cabac_ring #(
      .BEAT_DEPTH(4),
      .NAL_DEPTH (2)
  ) u_ring (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ring_base    (i_ring_base),
      .i_ring_size    (i_ring_size),
      .i_ring_rdptr   (i_ring_rdptr),
      .i_reset_offset (1'b0),
      .i_abandon      (i_abandon),
      .i_byte_valid   (i_byte_valid),
      .o_byte_ready   (byte_ready),
      .i_byte_en      (i_byte_en),
      .i_byte         (i_byte),
      .i_byte_last    (i_byte_last),
      .i_byte_slice   (i_byte_slice),
      .i_byte_frame   (i_byte_frame),
      .i_byte_marker  (i_byte_marker),
      .o_bs_req       (bs_req),
      .i_bs_ready     (i_bs_ready),
      .o_bs_beat      (bs_beat),
      .i_bs_beat_ready(i_bs_beat_ready),
      .i_bs_rsp       (i_bs_rsp),
      .o_ring_wrptr   (wrptr),
      .o_row_done     (row_done),
      .o_frame_done   (frame_done),
      .o_error        (error),
      .o_too_big      (too_big),
      .o_busy         (busy)
  );

endmodule
