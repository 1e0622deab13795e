// RAM wrapper testbench
module tb_ram;

  localparam int unsigned CHECKERS = 8;
  localparam int unsigned WATCHDOG_CYCLES = 20000;

  logic i_clk;
  logic [CHECKERS-1:0] done;
  int errors[CHECKERS];

  initial i_clk = 1'b0;
  always #5 i_clk = !i_clk;

  // Check flop, single-macro, banked, padded and single-port shapes
  tb_ram_check #(
      .WIDTH(32),
      .DEPTH(64)
  ) u_flops (
      .i_clk(i_clk),
      .o_done(done[0]),
      .o_errors(errors[0])
  );
  tb_ram_check #(
      .WIDTH(51),
      .DEPTH(120)
  ) u_128x64 (
      .i_clk(i_clk),
      .o_done(done[1]),
      .o_errors(errors[1])
  );
  tb_ram_check #(
      .WIDTH(128),
      .DEPTH(720)
  ) u_banked (
      .i_clk(i_clk),
      .o_done(done[2]),
      .o_errors(errors[2])
  );
  tb_ram_check #(
      .WIDTH(50),
      .DEPTH(1024)
  ) u_deep (
      .i_clk(i_clk),
      .o_done(done[3]),
      .o_errors(errors[3])
  );
  tb_ram_check #(
      .WIDTH(256),
      .DEPTH(64)
  ) u_64x64 (
      .i_clk(i_clk),
      .o_done(done[4]),
      .o_errors(errors[4])
  );
  tb_ram_check #(
      .WIDTH(145),
      .DEPTH(32)
  ) u_32x46 (
      .i_clk(i_clk),
      .o_done(done[5]),
      .o_errors(errors[5])
  );
  tb_ram_check #(
      .WIDTH(129),
      .DEPTH(128)
  ) u_wide (
      .i_clk(i_clk),
      .o_done(done[6]),
      .o_errors(errors[6])
  );
  tb_ram_check #(
      .WIDTH(64),
      .DEPTH(256),
      .SINGLE_PORT(1'b1)
  ) u_single (
      .i_clk(i_clk),
      .o_done(done[7]),
      .o_errors(errors[7])
  );

  initial begin
    int total;

    $display("tb_ram: %0d wrapper shapes under random traffic", CHECKERS);
    for (int cycle = 0; cycle < WATCHDOG_CYCLES && done != '1; cycle++) @(posedge i_clk);
    if (done != '1) begin
      $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG_CYCLES);
      $finish;
    end

    total = 0;
    for (int index = 0; index < CHECKERS; index++) total += errors[index];
    if (total == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d read mismatches", total);
    $finish;
  end

endmodule
