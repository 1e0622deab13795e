// Syntax token packer
module pv_syn_pack
  import pv_pkg::*;
  import pv_syn_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  syn_code_t        i_code,
    output logic             o_ready,
    input  logic             i_mb_clear,
    output logic      [15:0] o_mb_bits,
    output logic             o_idle,
    output pv_token_t        o_tok
);

  // Code register ahead of the packer
  // A control code holds off new codes until the packer has flushed it, so the packer never
  // sees a code while ctrl_pend_r is set.
  typedef struct packed {
    logic                    valid;
    logic                    ctrl;
    logic                    counted;
    tok_kind_e               kind;
    logic [CTRL_VALUE_W-1:0] ctrl_value;
    logic [CODE_LEN_W-1:0]   len;
    logic [6:0]              lead;
    logic [CODE_VALUE_W-1:0] value;
  } emit_t;

  emit_t emit_r;
  emit_t emit_nxt;
  logic ctrl_pend_r;
  logic [2:0] bit_pos_r;
  logic [2:0] align_bits;

  assign o_ready = !ctrl_pend_r && !(emit_r.valid && emit_r.ctrl);

  always_comb begin
    logic [38:0] eg;
    logic [CODE_LEN_W-1:0] len;
    logic [CODE_VALUE_W-1:0] value;
    eg = ue_code(i_code.value[EG_ARG_W-1:0]);
    len = i_code.exp_golomb ? eg[38:33] : i_code.len;
    value = i_code.exp_golomb ? eg[32:0] : i_code.value;
    emit_nxt = '0;
    if (i_code.valid && o_ready) begin
      emit_nxt.valid = 1'b1;
      emit_nxt.ctrl = i_code.ctrl;
      emit_nxt.counted = i_code.counted;
      emit_nxt.kind = i_code.kind;
      emit_nxt.ctrl_value = i_code.ctrl_value;
      emit_nxt.len = len;
      emit_nxt.lead = 7'd64 - 7'(len);
      emit_nxt.value = value;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) emit_r <= '0;
    else emit_r <= emit_nxt;
  end

  // Pad to the next byte boundary. Keep this subtraction at three bits, because inside the
  // 16-bit sum it would add minus the position.
  assign align_bits = 3'd0 - bit_pos_r;

  // Count the bits of the macroblock and track the byte position for I_PCM alignment
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bit_pos_r <= '0;
      o_mb_bits <= '0;
    end else begin
      if (i_mb_clear) o_mb_bits <= '0;
      if (emit_r.valid && emit_r.ctrl && emit_r.kind == TOK_NAL_START) bit_pos_r <= '0;
      if (emit_r.valid && !emit_r.ctrl) begin
        bit_pos_r <= bit_pos_r + 3'(emit_r.len);
        if (emit_r.counted) o_mb_bits <= o_mb_bits + 16'(emit_r.len);
      end
      if (emit_r.valid && emit_r.ctrl && emit_r.kind == TOK_PCM_ALIGN) begin
        bit_pos_r <= '0;
        o_mb_bits <= o_mb_bits + 16'(align_bits);
      end
    end
  end

  // Pack codes into tokens of 32 bits
  logic      [            63:0] acc_r;
  logic      [             6:0] fill_r;
  tok_kind_e                    ctrl_kind_r;
  logic      [CTRL_VALUE_W-1:0] ctrl_value_r;
  pv_token_t                    tok_nxt;
  logic      [            63:0] acc_nxt;
  logic      [             6:0] fill_nxt;

  always_comb begin
    logic [6:0] fill_left;
    tok_nxt  = '0;
    acc_nxt  = acc_r;
    fill_nxt = fill_r;
    if (fill_r >= 7'd32) begin
      tok_nxt.valid = 1'b1;
      tok_nxt.kind = TOK_RAW;
      tok_nxt.nbits = 6'd32;
      tok_nxt.value = acc_r[63:32];
      acc_nxt = {acc_r[31:0], 32'd0};
      fill_nxt = fill_r - 7'd32;
    end else if (ctrl_pend_r && fill_r != '0) begin
      tok_nxt.valid = 1'b1;
      tok_nxt.kind = TOK_RAW;
      tok_nxt.nbits = 6'(fill_r);
      tok_nxt.value = acc_r[63:32] >> (7'd32 - fill_r);
      acc_nxt = '0;
      fill_nxt = '0;
    end else if (ctrl_pend_r) begin
      tok_nxt.valid = 1'b1;
      tok_nxt.kind  = ctrl_kind_r;
      tok_nxt.value = 32'(ctrl_value_r);
    end
    fill_left = fill_nxt;
    if (emit_r.valid && !emit_r.ctrl) begin
      acc_nxt  = acc_nxt | ({31'd0, emit_r.value} << (emit_r.lead - fill_left));
      fill_nxt = fill_left + 7'(emit_r.len);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r <= '0;
      fill_r <= '0;
      ctrl_pend_r <= 1'b0;
      o_tok <= '0;
    end else begin
      acc_r  <= acc_nxt;
      fill_r <= fill_nxt;
      o_tok  <= tok_nxt;
      if (ctrl_pend_r && fill_r == '0) ctrl_pend_r <= 1'b0;
      if (emit_r.valid && emit_r.ctrl) ctrl_pend_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit_r.valid && emit_r.ctrl) begin
      ctrl_kind_r  <= emit_r.kind;
      ctrl_value_r <= emit_r.ctrl_value;
    end
  end

  assign o_idle = !emit_r.valid && !ctrl_pend_r;

`ifndef SYNTHESIS
  // Packer checks
  property p_fill_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) fill_r <= 7'd64;
  endproperty
  assert property (p_fill_bounded);

  property p_code_width;
    @(posedge i_clk) disable iff (!i_rst_n) emit_r.valid && !emit_r.ctrl |-> (emit_r.len <= 6'd33);
  endproperty
  assert property (p_code_width);

  property p_no_code_while_flushing;
    @(posedge i_clk) disable iff (!i_rst_n) emit_r.valid |-> !ctrl_pend_r;
  endproperty
  assert property (p_no_code_while_flushing);
`endif

endmodule
