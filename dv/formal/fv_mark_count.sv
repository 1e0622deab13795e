// Entry count and mark tracker for FIFO proofs
module fv_mark_count #(
    parameter int unsigned COUNT_W = 3
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic               i_pop,
    input  logic               i_mark,
    output logic               o_mark,
    output logic [COUNT_W-1:0] o_held,
    output logic               o_marked,
    output logic [COUNT_W-1:0] o_ahead
);

  // Push a single marked entry at a time, all others clear
  assign o_mark = i_push && i_mark && !o_marked;

  // Count the entries and those ahead of the mark
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_held   <= '0;
      o_marked <= 1'b0;
      o_ahead  <= '0;
    end else begin
      o_held <= o_held + COUNT_W'(i_push) - COUNT_W'(i_pop);
      if (o_mark) begin
        o_marked <= 1'b1;
        o_ahead  <= o_held - COUNT_W'(i_pop);
      end else if (o_marked && i_pop) begin
        if (o_ahead == '0) o_marked <= 1'b0;
        else o_ahead <= o_ahead - COUNT_W'(1);
      end
    end
  end

endmodule
