// FIFO testbench
module tb_fifo;

  localparam int unsigned CHECKERS = 9;
  localparam int unsigned CYCLES = 100000;
  localparam int unsigned WATCHDOG_CYCLES = CYCLES + 1000;

  logic i_clk;
  logic [CHECKERS-1:0] done;
  int errors[CHECKERS];

  initial i_clk = 1'b0;
  always #5 i_clk = !i_clk;

  // Check flop depths, the RAM path on flops and on macros
  tb_fifo_check #(
      .WIDTH (8),
      .DEPTH (5),
      .CYCLES(CYCLES)
  ) u_flops (
      .i_clk(i_clk),
      .o_done(done[0]),
      .o_errors(errors[0])
  );
  tb_fifo_check #(
      .WIDTH (65),
      .DEPTH (1),
      .CYCLES(CYCLES)
  ) u_single (
      .i_clk(i_clk),
      .o_done(done[1]),
      .o_errors(errors[1])
  );
  tb_fifo_check #(
      .WIDTH  (16),
      .DEPTH  (4),
      .USE_RAM(1'b1),
      .CYCLES (CYCLES)
  ) u_ram_short (
      .i_clk(i_clk),
      .o_done(done[2]),
      .o_errors(errors[2])
  );
  tb_fifo_check #(
      .WIDTH  (16),
      .DEPTH  (9),
      .USE_RAM(1'b1),
      .CYCLES (CYCLES)
  ) u_ram_flops (
      .i_clk(i_clk),
      .o_done(done[3]),
      .o_errors(errors[3])
  );
  tb_fifo_check #(
      .WIDTH (145),
      .DEPTH (32),
      .CYCLES(CYCLES)
  ) u_32x46 (
      .i_clk(i_clk),
      .o_done(done[4]),
      .o_errors(errors[4])
  );
  tb_fifo_check #(
      .WIDTH (129),
      .DEPTH (128),
      .CYCLES(CYCLES)
  ) u_128x64 (
      .i_clk(i_clk),
      .o_done(done[5]),
      .o_errors(errors[5])
  );
  tb_fifo_check #(
      .WIDTH (50),
      .DEPTH (300),
      .CYCLES(CYCLES)
  ) u_banked (
      .i_clk(i_clk),
      .o_done(done[6]),
      .o_errors(errors[6])
  );

  // Check a push beside a pop into a full queue, the shape of the descriptor queue too
  tb_fifo_check #(
      .WIDTH    (12),
      .DEPTH    (4),
      .POP_FREES(1'b1),
      .CYCLES   (CYCLES)
  ) u_pop_frees (
      .i_clk(i_clk),
      .o_done(done[7]),
      .o_errors(errors[7])
  );
  tb_fifo_check #(
      .WIDTH    (9),
      .DEPTH    (1),
      .POP_FREES(1'b1),
      .CYCLES   (CYCLES)
  ) u_pop_frees_single (
      .i_clk(i_clk),
      .o_done(done[8]),
      .o_errors(errors[8])
  );

  initial begin
    int total;

    $display("tb_fifo: %0d FIFO shapes against a reference queue", CHECKERS);
    for (int cycle = 0; cycle < WATCHDOG_CYCLES && done != '1; cycle++) @(posedge i_clk);
    if (done != '1) begin
      $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG_CYCLES);
      $finish;
    end

    total = 0;
    for (int index = 0; index < CHECKERS; index++) total += errors[index];
    if (total == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", total);
    $finish;
  end

endmodule
