// FIFO proof harness
module fv_fifo (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic [1:0] i_push,
    input logic [1:0] i_pop,
    input logic [1:0] i_mark
);

  localparam int unsigned COUNT_W = 3;

  logic init_r = 1'b1;

  always @(posedge i_clk) init_r <= 1'b0;

  always @(*) begin
    if (init_r) assume (!i_rst_n);
  end

  // Check a five-entry flop FIFO and a seven-entry FIFO on the RAM wrapper
  for (genvar shape = 0; shape < 2; shape++) begin : g_shape
    localparam int unsigned DEPTH = (shape == 0) ? 5 : 7;

    logic               full;
    logic               empty;
    logic               head;
    logic [COUNT_W-1:0] count;
    logic               mark;
    logic [COUNT_W-1:0] held_r;
    logic               marked_r;
    logic [COUNT_W-1:0] ahead_r;

    // Keep to legal transfers
    always @(*) begin
      if (i_push[shape]) assume (!full);
      if (i_pop[shape]) assume (!empty);
    end

    // Count the entries and those ahead of the mark
    fv_mark_count #(
        .COUNT_W(COUNT_W)
    ) u_count (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_push  (i_push[shape]),
        .i_pop   (i_pop[shape]),
        .i_mark  (i_mark[shape]),
        .o_mark  (mark),
        .o_held  (held_r),
        .o_marked(marked_r),
        .o_ahead (ahead_r)
    );

    // Check count and flags, and that the mark leaves after exactly the entries ahead of it
    always @(posedge i_clk) begin
      if (i_rst_n && !init_r) begin
        assert (count == held_r);
        assert (empty == (held_r == '0));
        assert (full == (32'(held_r) == DEPTH));
        if (!empty) assert (head == (marked_r && ahead_r == '0));
      end
    end

    // Reach a pop of the mark from a full FIFO
    always @(posedge i_clk) begin
      if (i_rst_n && !init_r) cover (full && head && i_pop[shape]);
    end

    pv_fifo #(
        .WIDTH  (1),
        .DEPTH  (DEPTH),
        .USE_RAM(shape == 1)
    ) u_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (i_push[shape]),
        .i_data (mark),
        .o_full (full),
        .i_pop  (i_pop[shape]),
        .o_data (head),
        .o_empty(empty),
        .o_count(count)
    );
  end

endmodule
