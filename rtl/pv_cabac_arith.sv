// CABAC arithmetic engine
module pv_cabac_arith
  import pv_pkg::*;
  import pv_cabac_tables_pkg::*;
  import pv_cabac_pkg::*;
#(
    parameter int unsigned OUTSTANDING_W = RUN_W
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_flush,
    input  cabac_op_t                   i_op,
    input  cabac_ctx_t                  i_ctx,
    input  logic       [          31:0] i_lps_row,
    input  logic       [           5:0] i_trans_lps,
    output logic                        o_wr_en,
    output logic       [CTX_ADDR_W-1:0] o_wr_addr,
    output cabac_ctx_t                  o_wr_ctx,
    output logic                        o_rec_valid,
    output cabac_rec_t                  o_rec
);

  localparam int unsigned RANGE_W = 9;
  localparam int unsigned LOW_W = 10;
  localparam int unsigned CHUNK_W = 9;
  localparam int unsigned SHIFT_W = 4;
  localparam logic [RANGE_W-1:0] RANGE_INIT = 9'd510;
  localparam logic [SHIFT_W-1:0] FLUSH_BITS = 4'd9;
  localparam longint unsigned OUTSTANDING_MAX = (64'd1 << OUTSTANDING_W) - 64'd17;

  typedef enum logic [2:0] {
    LOW_NONE   = 3'd0,
    LOW_ADD    = 3'd1,
    LOW_BYPASS = 3'd2,
    LOW_FLUSH  = 3'd3,
    LOW_PASS   = 3'd4,
    LOW_INIT   = 3'd5
  } low_kind_e;

  typedef struct packed {
    low_kind_e          kind;
    logic [RANGE_W-1:0] add;
    logic [SHIFT_W-1:0] shift;
    cabac_op_e          op_kind;
    pv_token_t          token;
  } low_op_t;

  typedef struct packed {
    low_kind_e          kind;
    logic               carry;
    logic [CHUNK_W-1:0] chunk;
    logic [SHIFT_W-1:0] count;
    cabac_op_e          op_kind;
    pv_token_t          token;
  } bits_op_t;

  // Range stage
  logic       [      RANGE_W-1:0] range_r;
  logic       [      RANGE_W-1:0] range_nxt;
  low_op_t                        low_op_r;
  low_op_t                        low_op_nxt;
  logic       [              7:0] range_lps;
  logic       [      RANGE_W-1:0] range_mps;
  logic                           is_lps;
  logic       [      RANGE_W-1:0] range_sel;
  logic       [      SHIFT_W-1:0] renorm;

  // Low stage
  logic       [        LOW_W-1:0] low_r;
  logic       [        LOW_W-1:0] low_nxt;
  bits_op_t                       bits_op_r;
  bits_op_t                       bits_op_nxt;

  // Outstanding bits
  logic                           first_r;
  logic                           first_nxt;
  logic                           pending_r;
  logic                           pending_nxt;
  logic       [OUTSTANDING_W-1:0] outstanding_r;
  logic       [OUTSTANDING_W-1:0] outstanding_nxt;
  cabac_rec_t                     rec;
  logic                           rec_valid;

  function automatic logic [SHIFT_W-1:0] leading_zeros(input logic [RANGE_W-1:0] value);
    logic [SHIFT_W-1:0] count;
    count = SHIFT_W'(RANGE_W);
    for (int bit_idx = 0; bit_idx < RANGE_W; bit_idx++) begin
      if (value[bit_idx]) count = SHIFT_W'(RANGE_W - 1 - bit_idx);
    end
    return count;
  endfunction

  // Pick the LPS range and renormalize
  assign range_lps = i_lps_row[8*range_r[7:6]+:8];
  assign range_mps = range_r - RANGE_W'(range_lps);
  assign is_lps = (i_op.bin != i_ctx.mps);

  always_comb begin
    range_sel = range_r;
    case (i_op.kind)
      OP_REGULAR:   range_sel = is_lps ? RANGE_W'(range_lps) : range_mps;
      OP_TERMINATE: range_sel = range_r - RANGE_W'(2);
      default:      range_sel = range_r;
    endcase
  end

  assign renorm = leading_zeros(range_sel);

  always_comb begin
    range_nxt = range_r;
    low_op_nxt = '0;
    low_op_nxt.op_kind = i_op.kind;
    low_op_nxt.token = i_op.token;
    o_wr_en = 1'b0;
    o_wr_addr = i_op.ctx;
    o_wr_ctx = i_ctx;
    if (i_op.valid) begin
      case (i_op.kind)
        OP_REGULAR: begin
          range_nxt = range_sel << renorm;
          low_op_nxt.kind = LOW_ADD;
          low_op_nxt.add = is_lps ? range_mps : '0;
          low_op_nxt.shift = renorm;
          o_wr_en = 1'b1;
          if (is_lps) begin
            o_wr_ctx.state = i_trans_lps;
            if (i_ctx.state == '0) o_wr_ctx.mps = !i_ctx.mps;
          end else if (i_ctx.state < 6'd62) begin
            o_wr_ctx.state = i_ctx.state + 1'b1;
          end
        end
        OP_BYPASS: begin
          low_op_nxt.kind  = LOW_BYPASS;
          low_op_nxt.add   = i_op.bin ? range_r : '0;
          low_op_nxt.shift = SHIFT_W'(1);
        end
        OP_TERMINATE: begin
          if (i_op.bin) begin
            // The flush sets the range to 2 and renormalizes by 7, which leaves 256
            range_nxt = RANGE_W'(256);
            low_op_nxt.kind = LOW_FLUSH;
            low_op_nxt.add = range_sel;
          end else begin
            range_nxt = range_sel << renorm;
            low_op_nxt.kind = LOW_ADD;
            low_op_nxt.shift = renorm;
          end
        end
        OP_ENGINE_INIT: begin
          range_nxt = RANGE_INIT;
          low_op_nxt.kind = LOW_INIT;
        end
        OP_TOKEN, OP_ALIGN: low_op_nxt.kind = LOW_PASS;
        default: low_op_nxt.kind = LOW_NONE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      range_r  <= RANGE_INIT;
      low_op_r <= '0;
    end else begin
      range_r  <= range_nxt;
      low_op_r <= low_op_nxt;
    end
  end

  // Add to the low register and shift out its top bits with the carry
  always_comb begin
    logic [  LOW_W:0] sum;
    logic [LOW_W+7:0] shifted;
    logic [LOW_W+1:0] doubled;
    low_nxt = low_r;
    bits_op_nxt = '0;
    bits_op_nxt.kind = low_op_r.kind;
    bits_op_nxt.op_kind = low_op_r.op_kind;
    bits_op_nxt.token = low_op_r.token;
    sum = (LOW_W + 1)'(low_r) + (LOW_W + 1)'(low_op_r.add);
    shifted = (LOW_W + 8)'(sum) << low_op_r.shift;
    doubled = {1'b0, low_r, 1'b0} + (LOW_W + 2)'(low_op_r.add);
    case (low_op_r.kind)
      LOW_ADD: begin
        low_nxt = shifted[LOW_W-1:0];
        bits_op_nxt.carry = shifted[LOW_W+32'(low_op_r.shift)];
        bits_op_nxt.chunk = CHUNK_W'(shifted[LOW_W+:8]) & ~({CHUNK_W{1'b1}} << low_op_r.shift);
        bits_op_nxt.count = low_op_r.shift;
      end
      LOW_BYPASS: begin
        low_nxt = doubled[LOW_W-1:0];
        bits_op_nxt.carry = doubled[LOW_W+1];
        bits_op_nxt.chunk = CHUNK_W'(doubled[LOW_W]);
        bits_op_nxt.count = SHIFT_W'(1);
      end
      LOW_FLUSH: begin
        low_nxt = '0;
        bits_op_nxt.carry = sum[LOW_W];
        bits_op_nxt.chunk = sum[LOW_W-1:1];
        bits_op_nxt.count = FLUSH_BITS;
      end
      LOW_INIT: low_nxt = '0;
      default:  ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      low_r     <= '0;
      bits_op_r <= '0;
    end else begin
      low_r     <= low_nxt;
      bits_op_r <= bits_op_nxt;
    end
  end

  // Resolve the outstanding bits against the carry and the new bits. The low register is kept
  // unbiased and a carry settles the pending run, which writes the same bits as PutBit in
  // ITU-T Rec. H.264, clause 9.3.4.3.
  always_comb begin
    logic [CHUNK_W-1:0] mask;
    logic [CHUNK_W-1:0] zeros;
    logic               have_zero;
    logic [SHIFT_W-1:0] ones_after;
    logic               flush;
    logic [SHIFT_W-1:0] count;
    logic [CHUNK_W-1:0] chunk;
    logic               carry;
    count = bits_op_r.count;
    chunk = bits_op_r.chunk;
    carry = bits_op_r.carry;
    flush = (bits_op_r.kind == LOW_FLUSH);
    mask = ~({CHUNK_W{1'b1}} << count);
    zeros = ~chunk & mask;
    have_zero = (zeros != '0);
    ones_after = '0;
    for (int bit_idx = CHUNK_W - 1; bit_idx >= 0; bit_idx--) begin
      if (zeros[bit_idx]) ones_after = SHIFT_W'(bit_idx);
    end

    rec = '0;
    rec.kind = REC_BITS;
    rec.token = bits_op_r.token;
    rec_valid = 1'b0;
    first_nxt = first_r;
    pending_nxt = pending_r;
    outstanding_nxt = outstanding_r;

    case (bits_op_r.kind)
      LOW_ADD, LOW_BYPASS, LOW_FLUSH: begin
        if (pending_r && (have_zero || flush || carry)) begin
          rec.lead = 1'b1;
          rec.lead_bit = carry;
          if (have_zero || flush) begin
            rec.run_len = RUN_W'(outstanding_r);
          end else if (outstanding_r != '0) begin
            // The carry leaves the last of the run as the new pending zero
            rec.run_len = RUN_W'(outstanding_r - 1'b1);
          end
        end

        if (flush) begin
          rec.lit = LIT_W'({chunk, 1'b1});
          rec.lit_len = LIT_LEN_W'(count + 1'b1);
          pending_nxt = 1'b0;
          outstanding_nxt = '0;
        end else if (have_zero) begin
          rec.lit = LIT_W'(chunk >> (ones_after + 1'b1));
          rec.lit_len = LIT_LEN_W'(count - ones_after - 1'b1);
          pending_nxt = 1'b1;
          outstanding_nxt = OUTSTANDING_W'(ones_after);
        end else if (pending_r && !carry) begin
          outstanding_nxt = outstanding_r + OUTSTANDING_W'(count);
        end else if (pending_r && outstanding_r != '0) begin
          outstanding_nxt = OUTSTANDING_W'(count);
        end else begin
          // After a carry into a lone pending bit nothing earlier can change
          rec.lit = LIT_W'(chunk);
          rec.lit_len = LIT_LEN_W'(count);
          pending_nxt = 1'b0;
          outstanding_nxt = '0;
        end

        // Drop the first bit, whose weight lies above the decoder's 9-bit window
        if (first_r && (rec.lead || rec.lit_len != '0)) begin
          first_nxt = 1'b0;
          if (rec.lead) rec.lead = 1'b0;
          else rec.lit_len = rec.lit_len - 1'b1;
        end
        rec_valid = rec.lead || (rec.run_len != '0) || (rec.lit_len != '0);
      end
      LOW_PASS: begin
        rec.kind  = (bits_op_r.op_kind == OP_ALIGN) ? REC_ALIGN : REC_TOKEN;
        rec_valid = 1'b1;
      end
      LOW_INIT: begin
        first_nxt = 1'b1;
        pending_nxt = 1'b0;
        outstanding_nxt = '0;
      end
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      first_r       <= 1'b1;
      pending_r     <= 1'b0;
      outstanding_r <= '0;
    end else begin
      first_r       <= first_nxt;
      pending_r     <= pending_nxt;
      outstanding_r <= outstanding_nxt;
    end
  end

  assign o_rec_valid = rec_valid;
  assign o_rec = rec;

`ifdef FORMAL
  // Check only after the first reset, because the checker registers start undefined
  logic                     checks_on_r = 1'b0;
  logic [OUTSTANDING_W-1:0] fv_shifted_r;

  always @(posedge i_clk) begin
    if (!i_rst_n) checks_on_r <= 1'b1;
  end

  // Count the bits shifted out of the low register since the engine started
  always @(posedge i_clk) begin
    if (!i_rst_n || i_flush || bits_op_r.kind == LOW_INIT) fv_shifted_r <= '0;
    else if (bits_op_r.kind inside {LOW_ADD, LOW_BYPASS, LOW_FLUSH}
             && 64'(fv_shifted_r) + 64'(bits_op_r.count) <= OUTSTANDING_MAX)
      fv_shifted_r <= fv_shifted_r + OUTSTANDING_W'(bits_op_r.count);
    else if (bits_op_r.kind inside {LOW_ADD, LOW_BYPASS, LOW_FLUSH})
      fv_shifted_r <= OUTSTANDING_W'(OUTSTANDING_MAX);
  end

  always @(posedge i_clk) begin
    if (checks_on_r && i_rst_n) begin
      assert (range_r >= RANGE_W'(256) && range_r <= RANGE_W'(510));
      if (64'(fv_shifted_r) < OUTSTANDING_MAX) assert (outstanding_r <= fv_shifted_r);
    end
  end
`endif

`ifndef SYNTHESIS
  logic [OUTSTANDING_W-1:0] shifted_r;

  // Count the bits shifted out of the low register since the engine started
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || bits_op_r.kind == LOW_INIT) shifted_r <= '0;
    else if (bits_op_r.kind inside {LOW_ADD, LOW_BYPASS, LOW_FLUSH}
             && 64'(shifted_r) + 64'(bits_op_r.count) <= OUTSTANDING_MAX)
      shifted_r <= shifted_r + OUTSTANDING_W'(bits_op_r.count);
    else if (bits_op_r.kind inside {LOW_ADD, LOW_BYPASS, LOW_FLUSH})
      shifted_r <= OUTSTANDING_W'(OUTSTANDING_MAX);
  end

  // Normalized range after every bin
  property p_range_normalized;
    @(posedge i_clk) disable iff (!i_rst_n) range_r >= RANGE_W'(256) && range_r <= RANGE_W'(510);
  endproperty
  assert property (p_range_normalized);

  // Outstanding bits never exceed the bits shifted out since the engine started
  property p_outstanding_bounded;
    @(posedge i_clk) disable iff (!i_rst_n)
      (64'(shifted_r) < OUTSTANDING_MAX) |-> (outstanding_r <= shifted_r);
  endproperty
  assert property (p_outstanding_bounded);

  property p_outstanding_in_counter;
    @(posedge i_clk) disable iff (!i_rst_n) 64'(outstanding_r) <= OUTSTANDING_MAX;
  endproperty
  assert property (p_outstanding_in_counter);

  // A carry always finds a pending zero, and the dropped first bit is a zero
  property p_carry_has_pending;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (bits_op_r.kind inside {LOW_ADD, LOW_BYPASS, LOW_FLUSH} && bits_op_r.carry) |-> pending_r;
  endproperty
  assert property (p_carry_has_pending);

  property p_first_bit_zero;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (first_r && !first_nxt) |-> (pending_r ? !bits_op_r.carry : !bits_op_r.chunk[bits_op_r.count-1]);
  endproperty
  assert property (p_first_bit_zero);
`endif

endmodule
