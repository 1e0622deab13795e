// Intra 8x8 loop testbench

module tb_intra8;
  import pv_pkg::*;
  import pv_s3_pkg::*;

  localparam int MAX_CASES = 256;
  localparam int CASE_WORDS = 848;
  localparam int TOP_BASE = 10;
  localparam int TOP_RIGHT_BASE = 26;
  localparam int LEFT_BASE = 34;
  localparam int CORNER_WORD = 50;
  localparam int SRC_BASE = 64;
  localparam int BLOCK_BASE = 320;
  localparam int MODES_BASE = 832;
  localparam int HITS_BASE = 836;
  localparam int COST_WORD = 840;
  localparam int QP_WORD = 841;

  // Latency of the 8x8 engine from an input beat to its reconstruction beat
  localparam int ENGINE_LATENCY = 21;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  logic [31:0] cases[MAX_CASES*CASE_WORDS];
  logic [31:0] case_count[1];

  // Clamp every address before the read, because the engine stand-in can run before the first
  // case is current and Verilator may read the array before it applies a guard around the read
  function automatic int word(int index, int offset);
    logic in_range;
    int   address;
    in_range = index >= 0 && index < MAX_CASES && offset >= 0 && offset < CASE_WORDS;
    address  = in_range ? index * CASE_WORDS + offset : 0;
    return in_range ? int'(cases[address]) : 0;
  endfunction

  // Inputs of the loop
  logic                                        start;
  logic                                        top_avail;
  logic                                        left_avail;
  logic                                        right_avail;
  logic                                        corner_ok;
  logic                                        column_edge;
  logic     [      15:0][PIX_W-1:0]            top;
  logic     [       7:0][PIX_W-1:0]            top_right;
  logic     [      15:0][PIX_W-1:0]            left;
  logic     [ PIX_W-1:0]                       corner;
  logic     [      15:0][     15:0][PIX_W-1:0] src;
  logic                                        left_i4;
  logic     [       3:0][      3:0]            left_modes;
  logic                                        top_i4;
  logic     [       3:0][      3:0]            top_modes;
  logic     [       6:0]                       lambda;

  // Generator and engine traffic
  logic                                        gen_valid;
  i8_edge_t                                    gen_edge;
  logic     [       3:0]                       gen_mode;
  logic     [       1:0]                       gen_quarter;
  logic     [      15:0][PIX_W-1:0]            gen_pred;
  logic                                        code_valid;
  logic     [       1:0]                       code_beat;
  logic     [      15:0][PIX_W-1:0]            code_src;
  logic     [      15:0][PIX_W-1:0]            code_pred;
  logic                                        recon_valid;
  logic     [       1:0]                       recon_beat;
  logic     [      15:0][PIX_W-1:0]            recon;
  logic                                        done;
  logic     [       3:0][      3:0]            modes;
  logic     [       3:0]                       hits;
  logic     [COST_W-1:0]                       cost;
  logic     [      15:0][     15:0][PIX_W-1:0] pred_rows;

  pv_intra_pred u_pred (
      .i_clk       (clk),
      .i_top_avail (1'b0),
      .i_left_avail(1'b0),
      .i_top       ('0),
      .i_left      ('0),
      .i_corner    ('0),
      .i_top_cb    ('0),
      .i_left_cb   ('0),
      .i_corner_cb ('0),
      .i_top_cr    ('0),
      .i_left_cr   ('0),
      .i_corner_cr ('0),
      .i_chroma    (1'b0),
      .i_i4        (1'b0),
      .i_edge      ('0),
      .i_i4_mode   ('0),
      .i_i8        (gen_valid),
      .i_i8_edge   (gen_edge),
      .i_i8_mode   (gen_mode),
      .i_i8_quarter(gen_quarter),
      .i_mode      ('0),
      .i_row       ('0),
      .o_pred      (gen_pred)
  );

  pv_intra_i8 u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_start      (start),
      .i_top_avail  (top_avail),
      .i_left_avail (left_avail),
      .i_right_avail(right_avail),
      .i_corner_ok  (corner_ok),
      .i_column_edge(column_edge),
      .i_top        (top),
      .i_top_right  (top_right),
      .i_left       (left),
      .i_corner     (corner),
      .i_src        (src),
      .i_left_i4    (left_i4),
      .i_left_modes (left_modes),
      .i_top_i4     (top_i4),
      .i_top_modes  (top_modes),
      .i_lambda     (lambda),
      .o_gen_valid  (gen_valid),
      .o_gen_edge   (gen_edge),
      .o_gen_mode   (gen_mode),
      .o_gen_quarter(gen_quarter),
      .i_gen_pred   (gen_pred),
      .o_code_valid (code_valid),
      .o_code_beat  (code_beat),
      .o_code_src   (code_src),
      .o_code_pred  (code_pred),
      .i_recon_valid(recon_valid),
      .i_recon_beat (recon_beat),
      .i_recon      (recon),
      .o_done       (done),
      .o_modes      (modes),
      .o_hits       (hits),
      .o_cost       (cost),
      .o_pred_rows  (pred_rows)
  );

  int errors = 0;
  int current = 0;

  task automatic report(input string text);
    errors++;
    if (errors < 12) $display("  case %0d: %s", current, text);
  endtask

  // Stand in for the reconstruction engine with the model's blocks, each beat
  // returned ENGINE_LATENCY cycles after it went in
  int code_count;
  int cycle;
  int due_cycle[$];
  int due_block[$];
  int due_beat[$];

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      code_count  <= 0;
      recon_valid <= 1'b0;
      due_cycle.delete();
      due_block.delete();
      due_beat.delete();
    end else begin
      recon_valid <= 1'b0;
      if (code_valid) begin
        int block;
        block = code_count / 4;
        if (block > 3) report("more than four blocks sent to the engine");
        else if (int'(code_beat) != code_count % 4)
          report($sformatf("beat %0d out of order", code_beat));
        else begin
          for (int p = 0; p < 16; p++) begin
            int position;
            int expected_pred;
            int expected_src;
            position = 16 * int'(code_beat) + p;
            expected_pred = word(current, BLOCK_BASE + 128 * block + position);
            expected_src = word(
              current,
              SRC_BASE + 16 * (8 * (block / 2) + position / 8) + 8 * (block % 2) + position % 8
            );
            if (int'(code_pred[p]) != expected_pred)
              report($sformatf(
                     "block %0d pred %0d is %0d, expected %0d",
                     block,
                     position,
                     code_pred[p],
                     expected_pred
                     ));
            if (int'(code_src[p]) != expected_src)
              report($sformatf(
                     "block %0d src %0d is %0d, expected %0d",
                     block,
                     position,
                     code_src[p],
                     expected_src
                     ));
          end
          due_cycle.push_back(cycle + ENGINE_LATENCY);
          due_block.push_back(block);
          due_beat.push_back(int'(code_beat));
        end
        code_count <= code_count + 1;
      end
      if (due_cycle.size() > 0 && due_cycle[0] == cycle + 1) begin
        int block;
        int beat;
        block = due_block.pop_front();
        beat  = due_beat.pop_front();
        void'(due_cycle.pop_front());
        recon_valid <= 1'b1;
        recon_beat  <= 2'(beat);
        for (int p = 0; p < 16; p++)
        recon[p] <= PIX_W'(word(current, BLOCK_BASE + 128 * block + 64 + 16 * beat + p));
      end
    end
  end

  always_ff @(posedge clk) cycle <= rst_n ? cycle + 1 : 0;

  // Count generator cycles to check the windows
  int gen_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n || start) gen_cycles <= 0;
    else if (gen_valid) gen_cycles <= gen_cycles + 1;
  end

  task automatic load_case(input int index);
    int flags;
    flags       = word(index, 0);
    top_avail   = flags[0];
    left_avail  = flags[1];
    right_avail = flags[2];
    corner_ok   = flags[5];
    column_edge = flags[6];
    left_i4     = flags[3];
    top_i4      = flags[4];
    lambda      = 7'(word(index, 1));
    for (int k = 0; k < 4; k++) begin
      left_modes[k] = 4'(word(index, 2 + k));
      top_modes[k]  = 4'(word(index, 6 + k));
    end
    for (int k = 0; k < 16; k++) begin
      top[k]  = PIX_W'(word(index, TOP_BASE + k));
      left[k] = PIX_W'(word(index, LEFT_BASE + k));
    end
    for (int k = 0; k < 8; k++) top_right[k] = PIX_W'(word(index, TOP_RIGHT_BASE + k));
    corner = PIX_W'(word(index, CORNER_WORD));
    for (int y = 0; y < 16; y++) begin
      for (int x = 0; x < 16; x++) src[y][x] = PIX_W'(word(index, SRC_BASE + 16 * y + x));
    end
  endtask

  task automatic check_case(input int index);
    for (int b = 0; b < 4; b++) begin
      if (int'(modes[b]) != word(index, MODES_BASE + b))
        report($sformatf(
               "block %0d mode %0d, expected %0d", b, modes[b], word(index, MODES_BASE + b)));
      if (int'(hits[b]) != word(index, HITS_BASE + b))
        report($sformatf("block %0d hit %0d, expected %0d", b, hits[b], word(index, HITS_BASE + b)
               ));
    end
    if (int'(cost) != word(index, COST_WORD))
      report($sformatf("cost %0d, expected %0d", cost, word(index, COST_WORD)));
    for (int y = 0; y < 16; y++) begin
      for (int x = 0; x < 16; x++) begin
        int b;
        int expected;
        b = 2 * (y / 8) + x / 8;
        expected = word(index, BLOCK_BASE + 128 * b + 8 * (y % 8) + x % 8);
        if (int'(pred_rows[y][x]) != expected)
          report($sformatf(
                 "kept prediction (%0d, %0d) is %0d, expected %0d", x, y, pred_rows[y][x], expected
                 ));
      end
    end
    if (code_count != 16)
      report($sformatf("%0d beats sent to the engine, expected 16", code_count));
    if (gen_cycles != I8_BLOCKS * I8_MODES * I8_QUARTERS)
      report($sformatf("%0d generator cycles", gen_cycles));
  endtask

  string builddir;
  int count;

  initial begin
    rst_n = 1'b0;
    start = 1'b0;
    if (!$value$plusargs("builddir=%s", builddir)) builddir = ".";
    $display("tb_intra8: loading vectors from %s", builddir);
    $readmemh({builddir, "/i8_count.hex"}, case_count);
    count = int'(case_count[0]);
    if (count <= 0 || count > MAX_CASES) begin
      $display("TEST FAILED: no vectors in %s", builddir);
      $finish;
    end
    $readmemh({builddir, "/i8_cases.hex"}, cases, 0, count * CASE_WORDS - 1);
    load_case(0);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int index = 0; index < count; index++) begin
      int timeout;
      current = index;
      load_case(index);
      @(posedge clk);
      start <= 1'b1;
      @(posedge clk);
      start <= 1'b0;
      timeout = 0;
      while (!done && timeout < 2 * I8_BLOCKS * I8_PERIOD) begin
        @(posedge clk);
        timeout++;
      end
      if (!done) report("no done");
      else if (timeout != I8_BLOCKS * I8_PERIOD + 1)
        report($sformatf("done after %0d cycles", timeout));
      repeat (ENGINE_LATENCY + 4) @(posedge clk);
      check_case(index);
      if (index % 16 == 15)
        $display("tb_intra8: %0d of %0d cases run, %0d errors", index + 1, count, errors);
    end
    if (errors == 0) $display("TEST PASSED: %0d intra 8x8 macroblocks", count);
    else $display("TEST FAILED: %0d errors in %0d macroblocks", errors, count);
    $finish;
  end

  // Stop at the first error on +stop_on_error
  tb_stop_on_error u_stop_on_error (.i_failed(errors != 0));

endmodule
