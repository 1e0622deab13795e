// FIFO checker
module tb_fifo_check #(
    parameter  int unsigned WIDTH     = 32,
    parameter  int unsigned DEPTH     = 16,
    parameter  bit          USE_RAM   = (DEPTH * WIDTH > 4096),
    parameter  bit          POP_FREES = 1'b0,
    parameter  int unsigned CYCLES    = 20000,
    localparam int unsigned COUNT_W   = $clog2(DEPTH + 1)
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors
);

  localparam int unsigned PROFILES = 6;
  localparam int unsigned MIN_RESETS = 8;

  logic                      rst_n;
  logic                      push;
  logic        [  WIDTH-1:0] push_data;
  logic                      full;
  logic                      pop;
  logic        [  WIDTH-1:0] head;
  logic                      empty;
  logic        [COUNT_W-1:0] count;

  logic        [  WIDTH-1:0] model         [       $];
  bit                        both_seen     [ DEPTH+1];
  string                     name;
  int                        profile;
  int                        phase_left;
  int                        reset_left;
  int                        since_reset;
  int                        resets;
  int                        resets_busy;
  int                        first_pushes;
  int                        first_pops;
  int                        pushes;
  int                        pops;
  int                        stream_cycles;
  int                        stream_pops;
  int                        full_cycles;
  int                        full_swaps;
  int                        empty_cycles;
  int                        checks;
  int                        levels_missed;
  int unsigned               push_percent  [PROFILES];
  int unsigned               pop_percent   [PROFILES];

  pv_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .USE_RAM(USE_RAM),
      .POP_FREES(POP_FREES)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_push (push),
      .i_data (push_data),
      .o_full (full),
      .i_pop  (pop),
      .o_data (head),
      .o_empty(empty),
      .o_count(count)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = WIDTH'({word, $urandom()});
    end
    return word;
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  task automatic report(string what);
    if (o_errors < 8) $display("tb_fifo: %s %s", name, what);
    o_errors++;
  endtask

  // Compare flags, count and head with the model
  task automatic check_outputs(int cycle);
    int size;
    size = model.size();
    checks++;
    if (32'(count) != size)
      report($sformatf("cycle %0d count %0d, expected %0d", cycle, count, size));
    if (empty !== (size == 0))
      report($sformatf("cycle %0d empty %b at %0d entries", cycle, empty, size));
    if (full !== (size == int'(DEPTH))) begin
      report($sformatf("cycle %0d full %b at %0d entries", cycle, full, size));
    end
    if (size > 0 && head !== model[0]) begin
      report($sformatf("cycle %0d head %h, expected %h", cycle, head, model[0]));
    end
  endtask

  initial begin
    // Set the push and pop rates of each traffic profile
    push_percent = '{100, 90, 20, 50, 100, 0};
    pop_percent = '{100, 20, 90, 50, 0, 100};

    name = $sformatf("%0dx%0d %s%s", DEPTH, WIDTH, USE_RAM ? "RAM" : "flops",
                     POP_FREES ? " with POP_FREES" : "");
    o_done = 1'b0;
    o_errors = 0;
    rst_n = 1'b0;
    push = 1'b0;
    pop = 1'b0;
    push_data = '0;
    profile = 0;
    phase_left = 0;
    reset_left = 2;
    since_reset = 0;
    resets = 0;
    resets_busy = 0;
    first_pushes = 0;
    first_pops = 0;
    pushes = 0;
    pops = 0;
    stream_cycles = 0;
    stream_pops = 0;
    full_cycles = 0;
    full_swaps = 0;
    empty_cycles = 0;
    checks = 0;
    for (int level = 0; level <= int'(DEPTH); level++) both_seen[level] = 1'b0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge i_clk);
      if (cycle >= 1) check_outputs(cycle);
      if (model.size() == int'(DEPTH)) full_cycles++;
      if (model.size() == 0) empty_cycles++;

      // Pick the next traffic profile
      if (phase_left == 0) begin
        profile = $urandom_range(0, PROFILES - 1);
        phase_left = $urandom_range(4, 3 * DEPTH + 20);
      end
      phase_left--;

      // Reset under traffic now and then
      if (reset_left == 0 && cycle > 10 && $urandom_range(0, 300 + 6 * DEPTH) == 0) begin
        reset_left = $urandom_range(1, 3);
        resets++;
        if (model.size() > 0) resets_busy++;
      end

      // Drive random traffic, also into reset
      if (reset_left > 0) begin
        rst_n = 1'b0;
        push = chance(50);
        pop = chance(50);
        push_data = random_word();
        model.delete();
        reset_left--;
        since_reset = 0;
        continue;
      end

      rst_n = 1'b1;
      pop = (model.size() > 0) && chance(pop_percent[profile]);
      push = (model.size() < int'(DEPTH) || (POP_FREES && pop)) && chance(push_percent[profile]);
      push_data = random_word();

      // Stream on the flags of the FIFO itself, so a bubble shows as a missed pop
      if (profile == 0) begin
        pop  = (model.size() > 0) && !empty;
        push = (model.size() < int'(DEPTH) || (POP_FREES && pop)) && (!full || (POP_FREES && pop));
      end

      // Push in the first cycle after a reset and pop in the second
      if (since_reset == 0) begin
        push = 1'b1;
        first_pushes++;
        profile = 0;
        phase_left = 3;
      end else if (since_reset == 1 && pop) begin
        first_pops++;
      end
      since_reset++;

      if (push && pop) both_seen[model.size()] = 1'b1;
      if (push && pop && model.size() == int'(DEPTH)) full_swaps++;
      if (profile == 0 && model.size() > 0) begin
        stream_cycles++;
        if (pop) stream_pops++;
      end

      // Update the model for the coming edge
      if (pop) begin
        void'(model.pop_front());
        pops++;
      end
      if (push) begin
        model.push_back(push_data);
        pushes++;
      end
    end

    // Refuse a run that missed a fill level, the full FIFO or a reset case
    levels_missed = 0;
    for (int level = 1; level < int'(DEPTH); level++) begin
      if (!both_seen[level]) levels_missed++;
    end
    if (levels_missed != 0)
      report($sformatf("push and pop together missed at %0d levels", levels_missed));
    if (full_cycles == 0 || empty_cycles == 0) report("never full or never empty");
    if (POP_FREES && full_swaps == 0) report("never pushed beside a pop while full");
    if (!POP_FREES && full_swaps != 0) report("pushed while full");
    if (resets_busy < int'(MIN_RESETS) || first_pushes < int'(MIN_RESETS) || first_pops == 0) begin
      report($sformatf(
             "%0d resets under traffic, %0d pushes and %0d pops after reset",
             resets_busy,
             first_pushes,
             first_pops
             ));
    end
    if (stream_pops != stream_cycles) begin
      report($sformatf("%0d pops in %0d streaming cycles", stream_pops, stream_cycles));
    end

    $display("tb_fifo: %s done, %0d pushes, %0d pops, %0d checks, %0d full and %0d empty cycles",
             name, pushes, pops, checks, full_cycles, empty_cycles);
    if (POP_FREES) $display("tb_fifo: %s %0d pushes beside a pop while full", name, full_swaps);
    $display(
        "tb_fifo: %s %0d resets (%0d under traffic), %0d pops in %0d streaming cycles, %0d errors",
        name, resets, resets_busy, stream_pops, stream_cycles, o_errors);
    o_done = 1'b1;
  end

  // Stop at the first error on +stop_on_error
  tb_stop_on_error u_stop_on_error (
      .i_failed(o_errors != 0),
      .i_name  (name)
  );

endmodule
