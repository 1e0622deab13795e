// CABAC coder between the token FIFO and the NAL packer
module pv_cabac_coder
  import pv_pkg::*;
  import pv_cabac_tables_pkg::*;
  import pv_cabac_pkg::*;
#(
    parameter int unsigned CONTEXTS = NUM_CONTEXTS
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_flush,
    input  pv_token_t i_tok,
    input  pv_token_t i_next_tok,
    output logic      o_tok_ready,
    output pv_token_t o_tok,
    input  logic      i_tok_ready
);

  localparam int unsigned REC_W = $bits(cabac_rec_t);
  localparam int unsigned REC_DEPTH = 16;
  localparam int unsigned REC_COUNT_W = $clog2(REC_DEPTH + 1);
  localparam int unsigned STAGES_IN_FLIGHT = 5;
  localparam int unsigned MARKS_W = 4;
  localparam int unsigned AUX_ABANDON = 0;
  localparam int unsigned EXCESS_SUM_W = 40;
  localparam int unsigned BIN_WEIGHT = 3;
  localparam int unsigned MB_WEIGHT = 288;

  cabac_op_t                      bin_op;
  cabac_op_t                      ctx_op;
  cabac_ctx_t                     ctx_state;
  logic        [            31:0] lps_row;
  logic        [             5:0] trans_lps;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           init_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           ctx_wr_en;
  logic        [  CTX_ADDR_W-1:0] ctx_wr_addr;
  cabac_ctx_t                     ctx_wr;
  logic                           room;
  logic                           tok_take;

  // Record FIFO
  logic                           rec_push;
  cabac_rec_t                     rec_in;
  logic                           rec_full;
  logic                           rec_pop;
  logic        [       REC_W-1:0] rec_out;
  logic                           rec_empty;
  logic        [ REC_COUNT_W-1:0] rec_count;
  logic                           fifo_rst_n;

  // Output and frame ends in flight
  pv_token_t                      put_tok;
  logic                           put_ready;
  logic        [     MARKS_W-1:0] frames_in_r;
  logic        [     MARKS_W-1:0] marks_r;
  logic                           in_frame_end;
  logic                           out_frame_end;
  pv_token_t                      marker_tok;

  // Bin excess of the picture
  logic                           bin_step;
  logic                           mb_end;
  logic                           picture_end;
  logic signed [EXCESS_SUM_W-1:0] excess_step;
  logic signed [EXCESS_SUM_W-1:0] excess_r;
  logic        [    EXCESS_W-1:0] excess_field;
  cabac_op_t                      arith_op;

  // Issue only while the record FIFO can take everything in flight
  assign room = (32'(rec_count) + STAGES_IN_FLIGHT <= REC_DEPTH) && (marks_r == '0);

  pv_cabac_bin u_bin (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_tok      (i_tok),
      .i_next_tok (i_next_tok),
      .o_tok_ready(tok_take),
      .i_room     (room),
      .o_op       (bin_op)
  );

  assign o_tok_ready = tok_take;

  pv_cabac_ctx #(
      .CONTEXTS(CONTEXTS)
  ) u_ctx (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_op       (bin_op),
      .i_wr_en    (ctx_wr_en),
      .i_wr_addr  (ctx_wr_addr),
      .i_wr_ctx   (ctx_wr),
      .o_op       (ctx_op),
      .o_ctx      (ctx_state),
      .o_lps_row  (lps_row),
      .o_trans_lps(trans_lps),
      .o_init_busy(init_busy)
  );

  // Count the bin excess of the picture and write it into its closing TOK_NAL_END
  assign bin_step = ctx_op.valid && (ctx_op.kind inside {OP_REGULAR, OP_BYPASS, OP_TERMINATE});
  assign mb_end = ctx_op.valid && (ctx_op.kind == OP_TERMINATE)
                  && (ctx_op.token.kind == TOK_CABAC_TERM);
  assign picture_end = ctx_op.valid && (ctx_op.kind == OP_TOKEN)
                       && ((ctx_op.token.kind == TOK_FRAME_END)
                       || ((ctx_op.token.kind == TOK_NAL_END) && ctx_op.token.value[NAL_END_FRAME]));

  always_comb begin
    excess_step = '0;
    if (bin_step) excess_step = EXCESS_SUM_W'(BIN_WEIGHT);
    if (mb_end) excess_step = excess_step - EXCESS_SUM_W'(MB_WEIGHT);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || picture_end) excess_r <= '0;
    else excess_r <= excess_r + excess_step;
  end

  // Clamp to the token field, which a picture reaches only past 178 million bins
  always_comb begin
    excess_field = excess_r[EXCESS_W-1:0];
    if (excess_r[EXCESS_SUM_W-1]) excess_field = '0;
    else if (excess_r[EXCESS_SUM_W-2:EXCESS_W] != '0) excess_field = '1;
    arith_op = ctx_op;
    if (picture_end && ctx_op.token.kind == TOK_NAL_END) begin
      arith_op.token.value[EXCESS_LSB+:EXCESS_W] = excess_field;
    end
  end

  pv_cabac_arith u_arith (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_op       (arith_op),
      .i_ctx      (ctx_state),
      .i_lps_row  (lps_row),
      .i_trans_lps(trans_lps),
      .o_wr_en    (ctx_wr_en),
      .o_wr_addr  (ctx_wr_addr),
      .o_wr_ctx   (ctx_wr),
      .o_rec_valid(rec_push),
      .o_rec      (rec_in)
  );

  assign fifo_rst_n = i_rst_n && !i_flush;

  pv_fifo #(
      .WIDTH(REC_W),
      .DEPTH(REC_DEPTH)
  ) u_rec_fifo (
      .i_clk  (i_clk),
      .i_rst_n(fifo_rst_n),
      .i_push (rec_push),
      .i_data (rec_in),
      .o_full (rec_full),
      .i_pop  (rec_pop),
      .o_data (rec_out),
      .o_empty(rec_empty),
      .o_count(rec_count)
  );

  pv_cabac_put u_put (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_rec_valid(!rec_empty),
      .i_rec      (rec_out),
      .o_rec_pop  (rec_pop),
      .o_tok      (put_tok),
      .i_tok_ready(put_ready)
  );

  // Count frame ends between input and output, and replace those lost to a flush by markers
  always_comb begin
    marker_tok = '0;
    marker_tok.valid = 1'b1;
    marker_tok.kind = TOK_FRAME_END;
    marker_tok.aux[AUX_ABANDON] = 1'b1;
  end

  assign in_frame_end = tok_take && ((i_tok.kind == TOK_FRAME_END)
                        || ((i_tok.kind == TOK_NAL_END) && i_tok.value[NAL_END_FRAME]));
  assign out_frame_end = o_tok.valid && i_tok_ready && (marks_r == '0)
                         && ((o_tok.kind == TOK_FRAME_END)
                         || ((o_tok.kind == TOK_NAL_END) && o_tok.value[NAL_END_FRAME]));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frames_in_r <= '0;
      marks_r     <= '0;
    end else if (i_flush) begin
      frames_in_r <= '0;
      marks_r     <= marks_r + frames_in_r;
    end else begin
      frames_in_r <= frames_in_r + MARKS_W'(in_frame_end) - MARKS_W'(out_frame_end);
      if (marks_r != '0 && i_tok_ready) marks_r <= marks_r - 1'b1;
    end
  end

  always_comb begin
    o_tok = (marks_r != '0) ? marker_tok : put_tok;
    if (i_flush) o_tok.valid = 1'b0;
  end

  assign put_ready = i_tok_ready && (marks_r == '0);

`ifndef SYNTHESIS
  // Record FIFO never overflows, and frame ends in flight stay counted
  property p_rec_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) !(rec_push && rec_full);
  endproperty
  assert property (p_rec_no_overflow);

  property p_frames_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) (frames_in_r != '1) && (marks_r != '1);
  endproperty
  assert property (p_frames_bounded);
`endif

endmodule
