// 8x8 engine testbench

module tb_xfm8;
  import pv_pkg::*;
  import pv_s3_pkg::*;

  localparam int NUM_CASES = 600;
  localparam int CASE_WORDS = 2 + 4 * 64;
  localparam int SRC_BASE = 2;
  localparam int PRED_BASE = SRC_BASE + 64;
  localparam int LEVEL_BASE = PRED_BASE + 64;
  localparam int RECON_BASE = LEVEL_BASE + 64;
  localparam int WATCHDOG = NUM_CASES * 16 + 200;
  localparam int LEVEL_LATENCY = 17;
  localparam int RECON_LATENCY = 21;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  logic [15:0] cases[NUM_CASES*CASE_WORDS];

  // Clamp every address before the read, because Verilator may read the array before it applies a
  // guard around the read, and the driver computes a negative beat in its idle cycles
  function automatic int word(int index, int offset);
    logic in_range;
    int   address;
    in_range = index >= 0 && index < NUM_CASES && offset >= 0 && offset < CASE_WORDS;
    address  = in_range ? index * CASE_WORDS + offset : 0;
    return in_range ? int'(cases[address]) : 0;
  endfunction

  // DUT connections
  logic                            in_valid;
  logic        [ 1:0]              in_beat;
  logic        [ 9:0]              in_tag;
  logic        [15:0][  PIX_W-1:0] in_src;
  logic        [15:0][  PIX_W-1:0] in_pred;
  logic        [ 2:0]              in_rem;
  logic        [ 3:0]              in_div;
  logic        [ 9:0]              in_deadzone;
  logic                            level_valid;
  logic        [ 1:0]              level_beat;
  logic        [ 9:0]              level_tag;
  logic signed [15:0][LEVEL_W-1:0] level;
  logic                            recon_valid;
  logic        [ 1:0]              recon_beat;
  logic        [ 9:0]              recon_tag;
  logic        [15:0][  PIX_W-1:0] recon;

  pv_xfm_blk8 #(
      .TAG_W(10)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_valid      (in_valid),
      .i_beat       (in_beat),
      .i_tag        (in_tag),
      .i_src        (in_src),
      .i_pred       (in_pred),
      .i_rem        (in_rem),
      .i_div        (in_div),
      .i_deadzone   (in_deadzone),
      .o_level_valid(level_valid),
      .o_level_beat (level_beat),
      .o_level_tag  (level_tag),
      .o_level      (level),
      .o_recon_valid(recon_valid),
      .o_recon_beat (recon_beat),
      .o_recon_tag  (recon_tag),
      .o_recon      (recon)
  );

  // Check levels and samples against the vectors, block by block in order
  int level_next = 0;
  int recon_next = 0;
  int level_beats = 0;
  int recon_beats = 0;
  int errors = 0;
  int failing[$];

  always_ff @(posedge clk) begin
    if (rst_n && level_valid) begin
      int index;
      int due;
      index = level_next;
      due   = start_of(index) + LEVEL_LATENCY + int'(level_beat);
      if (cycle_r != due) begin
        errors++;
        if (errors < 10)
          $display(
              "  levels of block %0d beat %0d at cycle %0d, expected %0d",
              index,
              level_beat,
              cycle_r,
              due
          );
      end
      if (level_tag != 10'(index) || level_beat != 2'(level_beats % 4)) begin
        errors++;
        if (errors < 10)
          $display(
              "  levels of block %0d came with tag %0d beat %0d", index, level_tag, level_beat
          );
      end
      for (int p = 0; p < 16; p++) begin
        int position;
        logic signed [15:0] expected;
        logic signed [15:0] actual;
        position = 16 * int'(level_beat) + p;
        expected = 16'(word(index, LEVEL_BASE + position));
        actual   = 16'($signed(level[p]));
        if (actual != expected) begin
          errors++;
          if (errors < 10)
            $display(
                "  block %0d level %0d: %0d, expected %0d (qp %0d dead zone %0d)",
                index,
                position,
                actual,
                expected,
                word(
                    index, 0
                ),
                word(
                    index, 1
                )
            );
        end
      end
      level_beats++;
      if (level_beat == 2'd3) level_next++;
    end
    if (rst_n && recon_valid) begin
      int index;
      int due;
      index = recon_next;
      due   = start_of(index) + RECON_LATENCY + int'(recon_beat);
      if (cycle_r != due) begin
        errors++;
        if (errors < 10)
          $display(
              "  samples of block %0d beat %0d at cycle %0d, expected %0d",
              index,
              recon_beat,
              cycle_r,
              due
          );
      end
      if (recon_tag != 10'(index) || recon_beat != 2'(recon_beats % 4)) begin
        errors++;
        if (errors < 10)
          $display(
              "  samples of block %0d came with tag %0d beat %0d", index, recon_tag, recon_beat
          );
      end
      for (int p = 0; p < 16; p++) begin
        int position;
        position = 16 * int'(recon_beat) + p;
        if (int'(recon[p]) != word(index, RECON_BASE + position)) begin
          errors++;
          if (errors < 10)
            $display(
                "  block %0d sample %0d: %0d, expected %0d (qp %0d)",
                index,
                position,
                recon[p],
                word(
                    index, RECON_BASE + position
                ),
                word(
                    index, 0
                )
            );
        end
      end
      recon_beats++;
      if (recon_beat == 2'd3) begin
        recon_next++;
        if (recon_next % 100 == 0)
          $display("tb_xfm8: %0d blocks reconstructed, %0d mismatches so far", recon_next, errors);
      end
    end
  end

  // Drive the blocks from a cycle schedule, back to back or with a random gap
  int schedule[$];
  int cycle_r;
  int start_cycle[NUM_CASES];

  function automatic int start_of(int index);
    logic in_range;
    int   address;
    in_range = index >= 0 && index < NUM_CASES;
    address  = in_range ? index : 0;
    return in_range ? start_cycle[address] : 0;
  endfunction

  always_ff @(posedge clk) begin
    int entry;
    int index;
    int beat;
    if (!rst_n) cycle_r <= 0;
    else cycle_r <= cycle_r + 1;
    entry = (rst_n && cycle_r < schedule.size()) ? schedule[cycle_r] : -1;
    index = entry / 4;
    beat  = entry % 4;
    in_valid <= entry >= 0;
    if (entry >= 0 && beat == 0) start_cycle[index] <= cycle_r + 1;
    in_beat <= 2'(beat);
    // Only the first beat carries the parameters
    if (entry >= 0 && beat == 0) begin
      in_tag      <= 10'(index);
      in_rem      <= 3'(word(index, 0) % 6);
      in_div      <= 4'(word(index, 0) / 6);
      in_deadzone <= 10'(word(index, 1));
    end else begin
      in_tag      <= 10'($urandom);
      in_rem      <= 3'($urandom % 6);
      in_div      <= 4'($urandom % 9);
      in_deadzone <= 10'($urandom);
    end
    for (int p = 0; p < 16; p++) begin
      in_src[p] <= (entry >= 0) ? PIX_W'(word(index, SRC_BASE + 16 * beat + p)) : PIX_W'($urandom);
      in_pred[p] <= (entry >= 0) ? PIX_W'(word(
          index, PRED_BASE + 16 * beat + p
      )) : PIX_W'($urandom);
    end
  end

  string builddir;

  initial begin
    if (!$value$plusargs("builddir=%s", builddir)) builddir = ".";
    $display("tb_xfm8: loading vectors from %s", builddir);
    $readmemh({builddir, "/cases.hex"}, cases);
    if ($isunknown(cases[NUM_CASES*CASE_WORDS-1])) begin
      $display("TEST FAILED: vectors missing from %s", builddir);
      $finish;
    end
    in_valid = 1'b0;
    in_beat = '0;
    in_tag = '0;
    in_src = '0;
    in_pred = '0;
    in_rem = '0;
    in_div = '0;
    in_deadzone = '0;
    // Leave a gap after one block in three, up to the engine latency
    for (int index = 0; index < NUM_CASES; index++) begin
      for (int beat = 0; beat < 4; beat++) schedule.push_back(4 * index + beat);
      if (index % 3 == 2) repeat ($urandom % 30) schedule.push_back(-1);
    end
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    $display("tb_xfm8: reset released, driving %0d blocks in %0d cycles", NUM_CASES,
             schedule.size());
    wait (cycle_r >= schedule.size());
    repeat (40) @(posedge clk);
    $display("tb_xfm8: %0d blocks with levels, %0d reconstructed, %0d mismatches", level_next,
             recon_next, errors);
    if (level_next != NUM_CASES || recon_next != NUM_CASES)
      $display(
          "TEST FAILED: %0d and %0d of %0d blocks came out", level_next, recon_next, NUM_CASES
      );
    else if (errors != 0) $display("TEST FAILED: %0d mismatches", errors);
    else $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED: watchdog at %0d cycles", WATCHDOG);
    $finish;
  end

  // Stop at the first error on +stop_on_error
  tb_stop_on_error u_stop_on_error (.i_failed(errors != 0));

endmodule
