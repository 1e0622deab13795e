// Chroma store testbench
module tb_chroma_store;
  import pv_pkg::*;
  import pv_s3_pkg::*;

  localparam int ROUNDS = 400;
  localparam int BLOCKS = 8;
  localparam logic [4:0] DC_TAG = 5'd17;
  localparam logic [4:0] FIRST_AC_TAG = 5'd19;
  localparam int WATCHDOG = ROUNDS * 200;

  typedef logic [15:0][PIX_W-1:0] block_t;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic rst_n = 1'b0;
  logic intra;
  logic level_valid;
  logic [4:0] level_tag;
  levels_t level;
  logic inv_read;
  logic [4:0] inv_tag;
  levels_t inv_level;
  logic recon_valid;
  logic [2:0] recon_block;
  block_t recon;
  logic pass_intra;
  logic pass_none;
  logic replay_level_read;
  logic [4:0] replay_level_tag;
  logic replay_recon_read;
  logic [2:0] replay_recon_block;
  logic replay_level_valid;
  logic [4:0] replay_level_tag_out;
  levels_t replay_level;
  levels_t replay_dc;
  logic replay_recon_valid;
  logic [4:0] replay_recon_index;
  block_t replay_recon;

  pv_xfm_chroma u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_intra             (intra),
      .i_level_valid       (level_valid),
      .i_level_tag         (level_tag),
      .i_level             (level),
      .i_inv_read          (inv_read),
      .i_inv_tag           (inv_tag),
      .o_inv_level         (inv_level),
      .i_recon_valid       (recon_valid),
      .i_recon_block       (recon_block),
      .i_recon             (recon),
      .i_pass_intra        (pass_intra),
      .i_pass_none         (pass_none),
      .i_replay_level_read (replay_level_read),
      .i_replay_level_tag  (replay_level_tag),
      .i_replay_recon_read (replay_recon_read),
      .i_replay_recon_block(replay_recon_block),
      .o_replay_level_valid(replay_level_valid),
      .o_replay_level_tag  (replay_level_tag_out),
      .o_replay_level      (replay_level),
      .o_replay_dc         (replay_dc),
      .o_replay_recon_valid(replay_recon_valid),
      .o_replay_recon_index(replay_recon_index),
      .o_replay_recon      (replay_recon)
  );

  // Expected contents, one set per alternative
  levels_t expected_ac[2][BLOCKS];
  levels_t expected_dc[2];
  block_t expected_recon[2][BLOCKS];

  int errors = 0;
  int checks = 0;

  function automatic levels_t random_levels();
    levels_t result;
    for (int p = 0; p < 16; p++) result[p] = LEVEL_W'($urandom);
    return result;
  endfunction

  function automatic block_t random_block();
    block_t result;
    for (int p = 0; p < 16; p++) result[p] = PIX_W'($urandom);
    return result;
  endfunction

  // Put the idle inputs in a random state, with tags that a write could carry
  task automatic idle();
    level_valid        <= 1'b0;
    level_tag          <= $urandom_range(3) == 0 ? DC_TAG : 5'($urandom);
    level              <= random_levels();
    inv_read           <= 1'b0;
    inv_tag            <= 5'($urandom);
    recon_valid        <= 1'b0;
    recon_block        <= 3'($urandom);
    recon              <= random_block();
    replay_level_read  <= 1'b0;
    replay_level_tag   <= 5'($urandom);
    replay_recon_read  <= 1'b0;
    replay_recon_block <= 3'($urandom);
  endtask

  task automatic fail(input string text);
    errors++;
    if (errors < 8) $display("  %s", text);
  endtask

  // Write the levels and blocks of one alternative in a random order, the DC anywhere among them
  task automatic fill(input logic alternative);
    int order[BLOCKS+1];
    for (int k = 0; k <= BLOCKS; k++) order[k] = k;
    order.shuffle();
    intra <= alternative;
    foreach (order[k]) begin
      idle();
      if ($urandom_range(1) == 0) begin
        @(posedge clk);
        idle();
      end
      level_valid <= 1'b1;
      level       <= random_levels();
      if (order[k] == BLOCKS) level_tag <= DC_TAG;
      else level_tag <= FIRST_AC_TAG + 5'(order[k]);
      if (order[k] < BLOCKS) begin
        recon_valid <= 1'b1;
        recon_block <= 3'(order[k]);
        recon       <= random_block();
      end
      @(posedge clk);
      if (order[k] == BLOCKS) begin
        for (int p = 0; p < 8; p++) expected_dc[alternative][p] = level[p];
      end else begin
        expected_ac[alternative][order[k]] = level;
        expected_recon[alternative][order[k]] = recon;
      end
    end
    idle();
    @(posedge clk);
  endtask

  // Read one alternative back through the loop port
  task automatic read_loop(input logic alternative);
    intra <= alternative;
    for (int b = 0; b < BLOCKS; b++) begin
      idle();
      inv_read <= 1'b1;
      inv_tag  <= FIRST_AC_TAG + 5'(b);
      @(posedge clk);
      idle();
      @(negedge clk);
      checks++;
      if (inv_level !== expected_ac[alternative][b])
        fail($sformatf("loop read of alternative %0d block %0d differs", alternative, b));
    end
  endtask

  // Replay the chosen alternative as the pass does and check every output
  task automatic replay(input logic alternative, input logic none);
    levels_t expected;
    pass_intra <= alternative;
    pass_none  <= none;
    for (int b = 0; b < BLOCKS; b++) begin
      idle();
      replay_level_read  <= 1'b1;
      replay_level_tag   <= FIRST_AC_TAG + 5'(b);
      replay_recon_read  <= 1'b1;
      replay_recon_block <= 3'(b);
      @(posedge clk);
      idle();
      @(negedge clk);
      checks++;
      expected = none ? '0 : expected_ac[alternative][b];
      if (!replay_level_valid || replay_level_tag_out != FIRST_AC_TAG + 5'(b)
          || replay_level !== expected)
        fail($sformatf("replayed level of alternative %0d block %0d differs", alternative, b));
      if (!replay_recon_valid || replay_recon_index != {2'b10, 3'(b)}
          || replay_recon !== expected_recon[alternative][b])
        fail($sformatf("replayed block %0d of alternative %0d differs", b, alternative));
    end
    @(posedge clk);
    @(negedge clk);
    expected = '0;
    if (!none) begin
      for (int p = 0; p < 8; p++) expected[p] = expected_dc[alternative][p];
    end
    checks++;
    if (replay_dc !== expected)
      fail($sformatf("replayed DC of alternative %0d differs", alternative));
    if (replay_level_valid || replay_recon_valid) fail("replay valid without a read");
  endtask

  initial begin
    int round;
    $display("tb_chroma_store: %0d rounds of both alternatives", ROUNDS);
    intra      = 1'b0;
    pass_intra = 1'b0;
    pass_none  = 1'b0;
    idle();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Fill both alternatives, check the loop port, then replay one of them
    for (round = 0; round < ROUNDS; round++) begin
      fill(1'b0);
      fill(1'b1);
      read_loop(1'($urandom));
      replay(1'($urandom), $urandom_range(3) == 0);
      if ((round + 1) % 100 == 0)
        $display("tb_chroma_store: %0d rounds, %0d checks, %0d errors", round + 1, checks, errors);
    end
    if (errors != 0) $display("TEST FAILED: %0d mismatches in %0d checks", errors, checks);
    else $display("TEST PASSED: %0d checks", checks);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED: watchdog expired");
    $finish;
  end

  // Stop at the first error on +stop_on_error
  tb_stop_on_error u_stop_on_error (.i_failed(errors != 0));

endmodule
