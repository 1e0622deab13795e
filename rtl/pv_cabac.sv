// Token FIFO, CABAC coder, NAL packer and ring writer
module pv_cabac
  import pv_pkg::*;
#(
    parameter int unsigned TOKEN_DEPTH = 32768
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    // Only the ring fields of the configuration are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  pv_cfg_t            i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               i_enable,
    input  pv_token_t          i_tok,
    output pv_wr_req_t         o_bs_req,
    input  logic               i_bs_ready,
    output pv_wr_beat_t        o_bs_beat,
    input  logic               i_bs_beat_ready,
    input  pv_wr_rsp_t         i_bs_rsp,
    input  logic        [31:0] i_ring_rdptr,
    output logic        [31:0] o_ring_wrptr,
    output logic               o_row_done,
    output logic               o_frame_done,
    output logic               o_abort
);

  localparam int unsigned TOK_W = $bits(pv_token_t) - 1;
  localparam int unsigned COUNT_W = $clog2(TOKEN_DEPTH + 1);
  localparam int unsigned AUX_ABANDON = 0;

  logic                    enable_r;
  logic                    reset_offset;

  // Token FIFO
  logic                    fifo_push;
  logic      [  TOK_W-1:0] fifo_wdata;
  logic                    fifo_full;
  logic                    fifo_pop;
  logic      [  TOK_W-1:0] fifo_rdata;
  logic                    fifo_empty;
  logic      [  TOK_W-1:0] fifo_next_data;
  logic                    fifo_next_valid;
  pv_token_t               next_tok;
  // The fill level is read only by the formal checks
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [COUNT_W-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  pv_token_t               head;
  pv_token_t               marker_tok;

  // Overflow handling at the input
  logic                    in_drop_r;
  logic                    marker_pending_r;
  logic                    in_frame_end;
  logic                    overflow;

  // Consumer
  logic                    drop_r;
  logic                    drop_marker_r;
  logic                    in_picture_r;
  logic                    head_frame_end;
  logic                    head_is_marker;
  logic                    dropping;
  logic                    nal_tok_valid;
  pv_token_t               nal_tok;
  logic                    nal_tok_ready;
  logic                    nal_flush;
  pv_token_t               coder_in;
  pv_token_t               coder_out;
  logic                    coder_out_ready;

  // Abandon control
  logic                    ring_error;
  logic                    ring_too_big;
  logic                    ring_busy;
  logic                    abandon_start;
  logic                    abandon_r;

  // Byte stream between packer and ring writer
  logic                    byte_valid;
  logic                    byte_ready;
  logic                    byte_en;
  logic      [        7:0] byte_data;
  logic                    byte_last;
  logic                    byte_slice;
  logic                    byte_frame;
  logic                    byte_marker;

  // Detect enable rising
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) enable_r <= 1'b0;
    else enable_r <= i_enable;
  end

  assign reset_offset = i_enable && !enable_r;

  // Classify the incoming token
  assign in_frame_end = (i_tok.kind == TOK_FRAME_END)
                        || ((i_tok.kind == TOK_NAL_END) && i_tok.value[NAL_END_FRAME]);
  assign overflow = i_tok.valid && !in_drop_r && fifo_full;

  always_comb begin
    marker_tok = '0;
    marker_tok.valid = 1'b1;
    marker_tok.kind = TOK_FRAME_END;
    marker_tok.aux[AUX_ABANDON] = 1'b1;
  end

  // Push tokens, or the abandon marker that replaces the dropped frame end
  always_comb begin
    fifo_push  = 1'b0;
    fifo_wdata = i_tok[TOK_W-1:0];
    if (marker_pending_r && !fifo_full) begin
      fifo_push  = 1'b1;
      fifo_wdata = marker_tok[TOK_W-1:0];
    end else if (i_tok.valid && !fifo_full) begin
      if (!in_drop_r) begin
        fifo_push = 1'b1;
      end else if (in_frame_end) begin
        fifo_push  = 1'b1;
        fifo_wdata = marker_tok[TOK_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_drop_r        <= 1'b0;
      marker_pending_r <= 1'b0;
    end else begin
      if (marker_pending_r && !fifo_full) marker_pending_r <= 1'b0;
      if (i_tok.valid && (in_drop_r || fifo_full)) begin
        if (in_frame_end) begin
          in_drop_r <= 1'b0;
          if (fifo_full || marker_pending_r) marker_pending_r <= 1'b1;
        end else begin
          in_drop_r <= 1'b1;
        end
      end
    end
  end

  pv_cabac_fifo #(
      .WIDTH(TOK_W),
      .DEPTH(TOKEN_DEPTH)
  ) u_token_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (fifo_push),
      .i_data      (fifo_wdata),
      .o_full      (fifo_full),
      .i_pop       (fifo_pop),
      .o_data      (fifo_rdata),
      .o_empty     (fifo_empty),
      .o_next_data (fifo_next_data),
      .o_next_valid(fifo_next_valid),
      .o_count     (fifo_count)
  );

  // Consume tokens, dropping up to the end of an abandoned picture
  always_comb begin
    head = '0;
    head[TOK_W-1:0] = fifo_rdata;
    head.valid = !fifo_empty;
  end

  assign head_frame_end = (head.kind == TOK_FRAME_END)
                          || ((head.kind == TOK_NAL_END) && head.value[NAL_END_FRAME]);
  assign head_is_marker = (head.kind == TOK_FRAME_END) && head.aux[AUX_ABANDON];
  assign dropping = drop_r || drop_marker_r;

  // Frame ends met while dropping still reach the ring writer as markers
  always_comb begin
    nal_tok = head;
    nal_tok_valid = head.valid && !abandon_start;
    if (dropping) begin
      nal_tok = marker_tok;
      nal_tok_valid = head.valid && head_frame_end && !abandon_start;
    end
  end

  // Show the coder the token behind the head only while nothing is dropped
  always_comb begin
    next_tok = '0;
    next_tok[TOK_W-1:0] = fifo_next_data;
    next_tok.valid = fifo_next_valid && !dropping && !abandon_start;
  end

  assign fifo_pop = head.valid && !abandon_start
                    && ((dropping && !head_frame_end) || nal_tok_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_r        <= 1'b0;
      drop_marker_r <= 1'b0;
      in_picture_r  <= 1'b0;
    end else begin
      if (fifo_pop) begin
        if (head_frame_end) in_picture_r <= 1'b0;
        else if (head.kind == TOK_NAL_START) in_picture_r <= 1'b1;
        if (head_frame_end && !drop_marker_r) drop_r <= 1'b0;
        if (head_is_marker) drop_marker_r <= 1'b0;
      end
      if (abandon_start && (in_picture_r || nal_tok_valid)) drop_r <= 1'b1;
      if (overflow) drop_marker_r <= 1'b1;
    end
  end

  // Start an abandon on overflow, bus error or a NAL unit larger than the ring
  assign abandon_start = (overflow || ring_error || ring_too_big) && !ring_busy && !abandon_r;
  assign nal_flush = abandon_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abandon_r <= 1'b0;
      o_abort   <= 1'b0;
    end else begin
      abandon_r <= abandon_start;
      o_abort   <= abandon_start;
    end
  end

  // Code CABAC tokens into raw bits, pass the others in order
  always_comb begin
    coder_in = nal_tok;
    coder_in.valid = nal_tok_valid;
  end

  pv_cabac_coder u_coder (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (nal_flush),
      .i_tok      (coder_in),
      .i_next_tok (next_tok),
      .o_tok_ready(nal_tok_ready),
      .o_tok      (coder_out),
      .i_tok_ready(coder_out_ready)
  );

  pv_cabac_nal u_nal (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (nal_flush),
      .i_tok_valid  (coder_out.valid),
      .i_tok        (coder_out),
      .o_tok_ready  (coder_out_ready),
      .o_byte_valid (byte_valid),
      .i_byte_ready (byte_ready),
      .o_byte_en    (byte_en),
      .o_byte       (byte_data),
      .o_byte_last  (byte_last),
      .o_byte_slice (byte_slice),
      .o_byte_frame (byte_frame),
      .o_byte_marker(byte_marker)
  );

  pv_cabac_ring u_ring (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ring_base    (i_cfg.ring_base),
      .i_ring_size    (i_cfg.ring_size),
      .i_ring_rdptr   (i_ring_rdptr),
      .i_reset_offset (reset_offset),
      .i_abandon      (abandon_start),
      .i_byte_valid   (byte_valid),
      .o_byte_ready   (byte_ready),
      .i_byte_en      (byte_en),
      .i_byte         (byte_data),
      .i_byte_last    (byte_last),
      .i_byte_slice   (byte_slice),
      .i_byte_frame   (byte_frame),
      .i_byte_marker  (byte_marker),
      .o_bs_req       (o_bs_req),
      .i_bs_ready     (i_bs_ready),
      .o_bs_beat      (o_bs_beat),
      .i_bs_beat_ready(i_bs_beat_ready),
      .i_bs_rsp       (i_bs_rsp),
      .o_ring_wrptr   (o_ring_wrptr),
      .o_row_done     (o_row_done),
      .o_frame_done   (o_frame_done),
      .o_error        (ring_error),
      .o_too_big      (ring_too_big),
      .o_busy         (ring_busy)
  );

`ifdef FORMAL
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (!(fifo_push && fifo_full));
      assert (32'(fifo_count) <= TOKEN_DEPTH);
    end
  end
`endif

`ifndef SYNTHESIS
  // Token FIFO handshakes
  property p_no_push_when_full;
    @(posedge i_clk) disable iff (!i_rst_n) !(fifo_push && fifo_full);
  endproperty
  assert property (p_no_push_when_full);

  property p_no_pop_when_empty;
    @(posedge i_clk) disable iff (!i_rst_n) !(fifo_pop && fifo_empty);
  endproperty
  assert property (p_no_pop_when_empty);

  property p_overflow_aborts;
    @(posedge i_clk) disable iff (!i_rst_n) overflow |=> drop_marker_r;
  endproperty
  assert property (p_overflow_aborts);
`endif

endmodule
