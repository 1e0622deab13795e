// Virtual coder backlog and the escape decision
module pv_slot_escape
  import pv_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_frame_start,
    input  logic                  i_enable,
    input  logic           [15:0] i_watermark,
    input  slot_cycle_t           i_slot_cycles,
    // Only the schedule fields of the strobe are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  pv_strobe_t            i_s3,
    /* verilator lint_on UNUSEDSIGNAL */
    input  slot_cycle_t           i_slot_cycle,
    input  pv_coder_cost_t        i_cost,
    output pv_escape_t            o_escape,
    input  pv_mb_bins_t           i_final,
    output pv_mb_bins_t           o_bins,
    output backlog_t              o_backlog
);

  localparam int unsigned SUM_W = BACKLOG_W + 2;

  typedef logic signed [SUM_W-1:0] sum_t;

  // Backlog two macroblocks back and the cost of the last one
  backlog_t      backlog_prev_r;
  coder_cycles_t cost_prev_r;
  mb_idx_t       next_idx_r;
  backlog_t      backlog_r;

  // Clamp a signed sum at zero
  function automatic backlog_t clamp(input sum_t value);
    if (value < 0) return '0;
    if (value > sum_t'({BACKLOG_W{1'b1}})) return '1;
    return BACKLOG_W'(value);
  endfunction

  // Add the pending costs for the check
  sum_t       pending_r;
  logic       check_r;
  mb_idx_t    check_idx_r;
  pv_escape_t escape_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_r  <= 1'b0;
      escape_r <= '0;
    end else begin
      check_r  <= i_cost.valid;
      escape_r <= '0;
      if (check_r) begin
        escape_r.valid  <= 1'b1;
        escape_r.mb_idx <= check_idx_r;
        escape_r.escape <= i_enable && pending_r > sum_t'(i_watermark);
      end
    end
    pending_r   <= sum_t'(backlog_prev_r) + sum_t'(cost_prev_r) + sum_t'(i_cost.cycles);
    check_idx_r <= i_cost.mb_idx;
  end

  assign o_escape = escape_r;

  // Move the backlog on by one macroblock
  sum_t backlog_next;

  assign backlog_next = sum_t'(backlog_prev_r) + sum_t'(cost_prev_r) - sum_t'(i_slot_cycles);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      backlog_prev_r <= '0;
      cost_prev_r    <= '0;
      next_idx_r     <= '0;
    end else if (i_frame_start) begin
      backlog_prev_r <= '0;
      cost_prev_r    <= '0;
      next_idx_r     <= '0;
    end else if (i_final.valid) begin
      backlog_prev_r <= clamp(backlog_next);
      cost_prev_r    <= i_final.cycles;
      next_idx_r     <= i_final.mb_idx + mb_idx_t'(1);
    end
  end

  // Report the backlog after each macroblock with its bins
  pv_mb_bins_t bins_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bins_r    <= '0;
      backlog_r <= '0;
    end else begin
      bins_r <= i_final;
      if (i_frame_start) backlog_r <= '0;
      else if (bins_r.valid) backlog_r <= clamp(backlog_next);
    end
  end

  assign o_bins    = bins_r;
  assign o_backlog = backlog_r;

  // The formal harness ties the cost exchange off, so these checks run in simulation only
`ifndef SYNTHESIS
`ifndef FORMAL
  logic          s3_busy_r;
  mb_idx_t       s3_idx_r;
  logic    [1:0] decided_r;
  logic    [1:0] finals_r;
  logic          escape_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_busy_r     <= 1'b0;
      decided_r     <= '0;
      finals_r      <= '0;
      escape_seen_r <= 1'b0;
    end else if (i_s3.start) begin
      s3_busy_r     <= !i_s3.bubble;
      s3_idx_r      <= i_s3.mb_idx;
      decided_r     <= '0;
      finals_r      <= '0;
      escape_seen_r <= 1'b0;
    end else begin
      if (o_escape.valid) begin
        decided_r     <= decided_r + 2'd1;
        escape_seen_r <= 1'b1;
      end
      if (i_final.valid) finals_r <= finals_r + 2'd1;
    end
  end

  // The cost comes at its fixed cycle for the macroblock in S3, in order
  a_cost_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cost.valid |-> s3_busy_r && i_slot_cycle == slot_cycle_t'(ESCAPE_COST_CYCLE)
        && i_cost.mb_idx == s3_idx_r && i_cost.mb_idx == next_idx_r);

  // The decision follows at its own fixed cycle
  a_decision_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_escape.valid |-> i_slot_cycle == slot_cycle_t'(ESCAPE_DECIDE_CYCLE)
        && o_escape.mb_idx == s3_idx_r);

  // Exactly one decision and one final cost per macroblock, none for a bubble
  a_decision_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_s3.start |-> decided_r == {1'b0, s3_busy_r} && finals_r == {1'b0, s3_busy_r});

  // The final cost comes after the decision, for the same macroblock
  a_final_after_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_final.valid |-> escape_seen_r && i_final.mb_idx == s3_idx_r);

  // The check keeps the backlog under the watermark less one slot. The configuration
  // changes in the frame start cycle, one cycle before the backlog is cleared.
  a_backlog_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_frame_start && i_enable && i_slot_cycles >= slot_cycle_t'(MIN_SLOT_CYCLES) |->
        backlog_r == '0 || sum_t'(backlog_r) <= sum_t'(i_watermark) - sum_t'(i_slot_cycles));
`endif
`endif

endmodule
