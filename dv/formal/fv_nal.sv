// NAL packer proof harness
module fv_nal
  import pv_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_flush,
    input logic      i_tok_valid,
    input pv_token_t i_tok,
    input logic      i_byte_ready
);

  logic       tok_ready;
  logic       byte_valid;
  logic       byte_en;
  logic [7:0] byte_data;
  logic       byte_last;
  logic       byte_slice;
  logic       byte_frame;
  logic       byte_marker;
  logic       init_r = 1'b1;
  logic       nal_open_r;

  // Start from reset
  always @(posedge i_clk) init_r <= 1'b0;

  // Track whether the accepted tokens have a NAL unit open
  always @(posedge i_clk) begin
    if (!i_rst_n || i_flush) nal_open_r <= 1'b0;
    else if (i_tok_valid && tok_ready && i_tok.kind == TOK_NAL_START) nal_open_r <= 1'b1;
    else if (i_tok_valid && tok_ready && i_tok.kind == TOK_NAL_END) nal_open_r <= 1'b0;
  end

  // Constrain the tokens to the order pv_syn writes them in
  always @(*) begin
    if (init_r) assume (!i_rst_n);
    if (i_tok_valid && i_tok.kind == TOK_RAW) assume (i_tok.nbits >= 6'd1 && i_tok.nbits <= 6'd32);
    if (i_tok_valid && (i_tok.kind == TOK_NAL_START || i_tok.kind == TOK_FRAME_END))
      assume (!nal_open_r);
    if (i_tok_valid && (i_tok.kind == TOK_RAW || i_tok.kind == TOK_PCM_ALIGN || i_tok.kind == TOK_NAL_END)) begin
      assume (nal_open_r);
    end
  end

  pv_cabac_nal u_nal (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_tok_valid  (i_tok_valid),
      .i_tok        (i_tok),
      .o_tok_ready  (tok_ready),
      .o_byte_valid (byte_valid),
      .i_byte_ready (i_byte_ready),
      .o_byte_en    (byte_en),
      .o_byte       (byte_data),
      .o_byte_last  (byte_last),
      .o_byte_slice (byte_slice),
      .o_byte_frame (byte_frame),
      .o_byte_marker(byte_marker)
  );

endmodule
