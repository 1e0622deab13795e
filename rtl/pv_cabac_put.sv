// CABAC bit writer
module pv_cabac_put
  import pv_pkg::*;
  import pv_cabac_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_flush,
    input  logic       i_rec_valid,
    input  cabac_rec_t i_rec,
    output logic       o_rec_pop,
    output pv_token_t  o_tok,
    input  logic       i_tok_ready
);

  localparam int unsigned WORD_W = 32;
  localparam int unsigned LEN_W = 6;
  localparam int unsigned ACC_W = 64;
  localparam int unsigned ACC_CNT_W = 7;

  typedef enum logic [1:0] {
    SEG_BITS  = 2'd0,
    SEG_TOKEN = 2'd1,
    SEG_ALIGN = 2'd2
  } seg_kind_e;

  // Expansion of runs into words
  logic                      run_active_r;
  logic                      run_active_nxt;
  logic      [    RUN_W-1:0] run_left_r;
  logic      [    RUN_W-1:0] run_left_nxt;
  logic                      run_bit_r;
  logic                      run_bit_nxt;
  logic      [    LIT_W-1:0] lit_r;
  logic      [    LIT_W-1:0] lit_nxt;
  logic      [LIT_LEN_W-1:0] lit_len_r;
  logic      [LIT_LEN_W-1:0] lit_len_nxt;

  // Segment register between expansion and accumulation
  logic                      seg_valid_r;
  seg_kind_e                 seg_kind_r;
  logic      [   WORD_W-1:0] seg_word_r;
  logic      [    LEN_W-1:0] seg_len_r;
  pv_token_t                 seg_tok_r;
  logic                      seg_load;
  seg_kind_e                 seg_kind_nxt;
  logic      [   WORD_W-1:0] seg_word_nxt;
  logic      [    LEN_W-1:0] seg_len_nxt;
  logic                      seg_take;

  // Accumulator and output
  logic      [    ACC_W-1:0] acc_r;
  logic      [    ACC_W-1:0] acc_nxt;
  logic      [ACC_CNT_W-1:0] acc_cnt_r;
  logic      [ACC_CNT_W-1:0] acc_cnt_nxt;
  logic      [          2:0] pos_r;
  logic      [          2:0] pos_nxt;
  pv_token_t                 out_r;
  pv_token_t                 out_nxt;
  logic                      out_free;
  logic                      out_load;

  function automatic logic [WORD_W-1:0] top_ones(input logic [LEN_W-1:0] count);
    return ~({WORD_W{1'b1}} >> count);
  endfunction

  function automatic logic [WORD_W-1:0] place(
      input logic [WORD_W-1:0] value, input logic [LEN_W-1:0] len, input logic [LEN_W-1:0] at);
    logic [WORD_W-1:0] aligned;
    aligned = (len == '0) ? '0 : value << (LEN_W'(WORD_W) - len);
    return aligned >> at;
  endfunction

  // Expand a record, or the rest of a long run, into one segment of up to 32 bits
  always_comb begin
    logic [  RUN_W:0] total;
    logic [LEN_W-1:0] lead_len;
    logic [LEN_W-1:0] run_now;
    o_rec_pop = 1'b0;
    seg_load = 1'b0;
    seg_kind_nxt = SEG_BITS;
    seg_word_nxt = '0;
    seg_len_nxt = '0;
    run_active_nxt = run_active_r;
    run_left_nxt = run_left_r;
    run_bit_nxt = run_bit_r;
    lit_nxt = lit_r;
    lit_len_nxt = lit_len_r;
    lead_len = LEN_W'(i_rec.lead);
    total = (RUN_W + 1)'(i_rec.lead) + (RUN_W + 1)'(i_rec.run_len) + (RUN_W + 1)'(i_rec.lit_len);
    run_now = '0;

    if (!seg_valid_r || seg_take) begin
      if (run_active_r) begin
        seg_load = 1'b1;
        if (run_left_r + RUN_W'(lit_len_r) <= RUN_W'(WORD_W)) begin
          run_now = LEN_W'(run_left_r);
          seg_word_nxt = (run_bit_r ? top_ones(run_now) : '0) |
              place(WORD_W'(lit_r), LEN_W'(lit_len_r), run_now);
          seg_len_nxt = run_now + LEN_W'(lit_len_r);
          run_active_nxt = 1'b0;
        end else if (run_left_r >= RUN_W'(WORD_W)) begin
          seg_word_nxt = run_bit_r ? '1 : '0;
          seg_len_nxt  = LEN_W'(WORD_W);
          run_left_nxt = run_left_r - RUN_W'(WORD_W);
        end else begin
          run_now = LEN_W'(run_left_r);
          seg_word_nxt = run_bit_r ? top_ones(run_now) : '0;
          seg_len_nxt = run_now;
          run_left_nxt = '0;
        end
      end else if (i_rec_valid) begin
        seg_load  = 1'b1;
        o_rec_pop = 1'b1;
        case (i_rec.kind)
          REC_BITS: begin
            if (total <= (RUN_W + 1)'(WORD_W)) begin
              run_now = LEN_W'(i_rec.run_len);
              seg_word_nxt = (i_rec.lead && i_rec.lead_bit) ? {1'b1, {(WORD_W - 1) {1'b0}}} : '0;
              if (!i_rec.lead_bit) seg_word_nxt = seg_word_nxt | (top_ones(run_now) >> lead_len);
              seg_word_nxt = seg_word_nxt |
                  place(WORD_W'(i_rec.lit), LEN_W'(i_rec.lit_len), lead_len + run_now);
              seg_len_nxt = LEN_W'(total);
            end else begin
              // Long runs leave over several cycles, literal bits last
              run_now = LEN_W'(WORD_W) - lead_len;
              seg_word_nxt = (i_rec.lead && i_rec.lead_bit) ? {1'b1, {(WORD_W - 1) {1'b0}}} : '0;
              if (!i_rec.lead_bit) seg_word_nxt = seg_word_nxt | (top_ones(run_now) >> lead_len);
              seg_len_nxt = LEN_W'(WORD_W);
              if (i_rec.run_len < RUN_W'(run_now)) begin
                run_now = LEN_W'(i_rec.run_len);
                seg_word_nxt = (i_rec.lead && i_rec.lead_bit) ? {1'b1, {(WORD_W - 1) {1'b0}}} : '0;
                if (!i_rec.lead_bit) seg_word_nxt = seg_word_nxt | (top_ones(run_now) >> lead_len);
                seg_len_nxt = lead_len + run_now;
              end
              run_active_nxt = 1'b1;
              run_left_nxt = i_rec.run_len - RUN_W'(run_now);
              run_bit_nxt = !i_rec.lead_bit;
              lit_nxt = i_rec.lit;
              lit_len_nxt = i_rec.lit_len;
            end
          end
          REC_ALIGN: seg_kind_nxt = SEG_ALIGN;
          default: begin
            if (i_rec.token.kind == TOK_RAW) begin
              seg_word_nxt = place(i_rec.token.value, i_rec.token.nbits, '0);
              seg_len_nxt  = i_rec.token.nbits;
            end else begin
              seg_kind_nxt = SEG_TOKEN;
            end
          end
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      seg_valid_r  <= 1'b0;
      run_active_r <= 1'b0;
    end else begin
      if (seg_load) seg_valid_r <= 1'b1;
      else if (seg_take) seg_valid_r <= 1'b0;
      run_active_r <= run_active_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (seg_load) begin
      seg_kind_r <= seg_kind_nxt;
      seg_word_r <= seg_word_nxt;
      seg_len_r  <= seg_len_nxt;
      seg_tok_r  <= i_rec.token;
    end
    run_left_r <= run_left_nxt;
    run_bit_r  <= run_bit_nxt;
    lit_r      <= lit_nxt;
    lit_len_r  <= lit_len_nxt;
  end

  // Append segments and hand the packer words of 32 bits, or less before a passed token
  assign out_free = !out_r.valid || i_tok_ready;

  always_comb begin
    logic [ACC_W-1:0] acc_base;
    logic [ACC_CNT_W-1:0] cnt_base;
    logic [LEN_W-1:0] align_len;
    logic [WORD_W-1:0] append_word;
    logic [LEN_W-1:0] append_len;
    acc_base = acc_r;
    cnt_base = acc_cnt_r;
    out_nxt  = out_r;
    if (i_tok_ready) out_nxt.valid = 1'b0;
    pos_nxt  = pos_r;
    seg_take = 1'b0;

    out_load = 1'b0;
    if (out_free) begin
      if (acc_cnt_r >= ACC_CNT_W'(WORD_W)) begin
        out_nxt = '0;
        out_load = 1'b1;
        out_nxt.valid = 1'b1;
        out_nxt.kind = TOK_RAW;
        out_nxt.nbits = LEN_W'(WORD_W);
        out_nxt.value = acc_r[ACC_W-1-:WORD_W];
        acc_base = acc_r << WORD_W;
        cnt_base = acc_cnt_r - ACC_CNT_W'(WORD_W);
      end else if (seg_valid_r && seg_kind_r == SEG_TOKEN && acc_cnt_r != '0) begin
        out_nxt = '0;
        out_load = 1'b1;
        out_nxt.valid = 1'b1;
        out_nxt.kind = TOK_RAW;
        out_nxt.nbits = LEN_W'(acc_cnt_r);
        out_nxt.value = acc_r[ACC_W-1-:WORD_W] >> (ACC_CNT_W'(WORD_W) - acc_cnt_r);
        acc_base = '0;
        cnt_base = '0;
      end else if (seg_valid_r && seg_kind_r == SEG_TOKEN) begin
        out_nxt = seg_tok_r;
        out_load = 1'b1;
        out_nxt.valid = 1'b1;
        seg_take = 1'b1;
        if (seg_tok_r.kind inside {TOK_NAL_START, TOK_NAL_END, TOK_PCM_ALIGN}) pos_nxt = '0;
      end
      if (out_load && out_nxt.kind == TOK_RAW) pos_nxt = pos_r + 3'(out_nxt.nbits);
    end

    // The alignment ones fill up to the next byte boundary of the stream
    align_len = LEN_W'(3'(3'd0 - 3'(pos_nxt + 3'(cnt_base))));
    append_word = (seg_kind_r == SEG_ALIGN) ? top_ones(align_len) : seg_word_r;
    append_len = (seg_kind_r == SEG_ALIGN) ? align_len : seg_len_r;
    acc_nxt = acc_base;
    acc_cnt_nxt = cnt_base;
    if (seg_valid_r && seg_kind_r != SEG_TOKEN && (32'(cnt_base) + 32'(append_len) <= ACC_W)) begin
      seg_take = 1'b1;
      acc_nxt = acc_base | ({append_word, {(ACC_W - WORD_W) {1'b0}}} >> cnt_base);
      acc_cnt_nxt = cnt_base + ACC_CNT_W'(append_len);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      acc_r     <= '0;
      acc_cnt_r <= '0;
      pos_r     <= '0;
      out_r     <= '0;
    end else begin
      acc_r     <= acc_nxt;
      acc_cnt_r <= acc_cnt_nxt;
      pos_r     <= pos_nxt;
      out_r     <= out_nxt;
    end
  end

  assign o_tok = out_r;

`ifndef SYNTHESIS
  // Output held until taken, accumulator bounded
  property p_out_held;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (out_r.valid && !i_tok_ready) |=> (out_r.valid && $stable(
        out_r.value
    ) && $stable(
        out_r.kind
    ));
  endproperty
  assert property (p_out_held);

  property p_acc_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(acc_cnt_r) <= ACC_W;
  endproperty
  assert property (p_acc_bounded);

  property p_raw_length;
    @(posedge i_clk) disable iff (!i_rst_n)
      (out_r.valid && out_r.kind == TOK_RAW) |-> (out_r.nbits >= 6'd1 && out_r.nbits <= 6'd32);
  endproperty
  assert property (p_raw_length);
`endif

endmodule
