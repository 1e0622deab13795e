// RAM wrapper checker
module tb_ram_check #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    parameter bit SINGLE_PORT = 1'b0,
    parameter int unsigned CYCLES = 4000,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors
);

  logic               wr_en;
  logic  [ADDR_W-1:0] wr_addr;
  logic  [ WIDTH-1:0] wr_data;
  logic               rd_en;
  logic  [ADDR_W-1:0] rd_addr;
  logic  [ WIDTH-1:0] rd_data;

  logic  [ WIDTH-1:0] model              [DEPTH];
  bit                 known              [DEPTH];
  logic  [ WIDTH-1:0] expected;
  bit                 expected_known;
  bit                 read_last;
  string              name;
  int                 reads_checked;
  int                 holds_checked;
  int                 collisions_checked;

  // Build the wrapper under test
  if (SINGLE_PORT) begin : g_sp
    pv_ram_sp #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .i_clk    (i_clk),
        .i_en     (wr_en || rd_en),
        .i_wr     (wr_en),
        .i_addr   (wr_en ? wr_addr : rd_addr),
        .i_wr_data(wr_data),
        .o_rd_data(rd_data)
    );
  end else begin : g_1r1w
    pv_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .i_clk    (i_clk),
        .i_wr_en  (wr_en),
        .i_wr_addr(wr_addr),
        .i_wr_data(wr_data),
        .i_rd_en  (rd_en),
        .i_rd_addr(rd_addr),
        .o_rd_data(rd_data)
    );
  end

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = WIDTH'({word, $urandom()});
    end
    return word;
  endfunction

  function automatic logic [ADDR_W-1:0] random_address();
    return ADDR_W'($urandom_range(0, DEPTH - 1));
  endfunction

  initial begin
    name = $sformatf("%0dx%0d", DEPTH, WIDTH);
    if (SINGLE_PORT) name = {name, " single-port"};
    o_done = 1'b0;
    o_errors = 0;
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    expected = '0;
    expected_known = 1'b0;
    read_last = 1'b0;
    reads_checked = 0;
    holds_checked = 0;
    collisions_checked = 0;
    for (int address = 0; address < DEPTH; address++) known[address] = 1'b0;

    for (int cycle = 0; cycle < DEPTH + CYCLES; cycle++) begin
      @(negedge i_clk);

      // Compare the word of the last read or the held word
      if (expected_known) begin
        if (rd_data !== expected) begin
          if (o_errors < 5) begin
            $display("tb_ram: %s cycle %0d read %h, expected %h", name, cycle, rd_data, expected);
          end
          o_errors++;
        end
        if (read_last) reads_checked++;
        else holds_checked++;
      end

      // Fill every address first, then mix reads, writes and idle cycles
      if (cycle < DEPTH) begin
        wr_en   = 1'b1;
        wr_addr = ADDR_W'(cycle);
        rd_en   = !SINGLE_PORT && ($urandom_range(0, 1) == 0);
        rd_addr = random_address();
      end else if (SINGLE_PORT) begin
        wr_en   = ($urandom_range(0, 2) == 0);
        wr_addr = random_address();
        rd_en   = !wr_en && ($urandom_range(0, 3) != 0);
        rd_addr = wr_addr;
      end else begin
        wr_en   = ($urandom_range(0, 2) != 0);
        wr_addr = random_address();
        rd_en   = ($urandom_range(0, 2) != 0);
        rd_addr = ($urandom_range(0, 3) == 0) ? wr_addr : random_address();
      end
      wr_data = random_word();

      // Expect old data on a collision
      if (rd_en) begin
        expected = model[rd_addr];
        expected_known = known[rd_addr];
        if (wr_en && wr_addr == rd_addr && known[rd_addr]) collisions_checked++;
      end
      read_last = rd_en;
      if (wr_en) begin
        model[wr_addr] = wr_data;
        known[wr_addr] = 1'b1;
      end
    end

    // Refuse a run that checked too little
    if (reads_checked < int'(CYCLES) / 3 || holds_checked < int'(CYCLES) / 10 ||
        (!SINGLE_PORT && collisions_checked < int'(CYCLES) / 20)) begin
      $display("tb_ram: %s too few checks", name);
      o_errors++;
    end
    $display("tb_ram: %s done, %0d reads, %0d held cycles, %0d collisions, %0d errors", name,
             reads_checked, holds_checked, collisions_checked, o_errors);
    o_done = 1'b1;
  end

  // Stop at the first error on +stop_on_error
  tb_stop_on_error u_stop_on_error (
      .i_failed(o_errors != 0),
      .i_name  (name)
  );

endmodule
