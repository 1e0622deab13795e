// pv_ctl unit testbench
`timescale 1ns / 1ps

module tb_ctl;
  import pv_pkg::*;

  localparam int ACC_RO = 0;
  localparam int ACC_RW = 1;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int MAP_DESCS = 10;
  localparam int TAKE_SWEEP = 4;

  // Valid frame configuration used as the base of every case
  localparam logic [31:0] GOOD_STRIDE = 32'd256;
  localparam logic [31:0] GOOD_REC0 = 32'h1000_0000;
  localparam logic [31:0] GOOD_REC1 = 32'h1010_0000;
  localparam logic [31:0] GOOD_REC2 = 32'h1020_0000;
  localparam logic [31:0] GOOD_RING_BASE = 32'h2000_0000;
  localparam logic [31:0] GOOD_RING_SIZE = 32'h0001_0000;
  localparam logic [31:0] GOOD_LUMA = 32'h3000_0000;
  localparam logic [31:0] GOOD_CHROMA = 32'h3000_8000;
  localparam logic [31:0] GOOD_MAP = 32'h3001_0000;
  localparam logic [31:0] FIRST_RING_BASE = 32'h3000_0000;
  localparam logic [31:0] FIRST_RING_SIZE = 32'h0001_0000;
  localparam logic [31:0] SECOND_RING_BASE = 32'h3020_0000;
  localparam logic [31:0] SECOND_RING_SIZE = 32'h0000_6000;
  localparam logic [31:0] PUSH_FORCE_IDR = 32'(1 << DESC_PUSH_FORCE_IDR);
  localparam logic [31:0] PUSH_MAP_EN = 32'(1 << DESC_PUSH_MAP_EN);

  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic                        psel = 1'b0;
  logic                        penable = 1'b0;
  logic                        pwrite = 1'b0;
  logic       [APB_ADDR_W-1:0] paddr = '0;
  logic       [APB_DATA_W-1:0] pwdata = '0;
  logic       [           3:0] pstrb = '0;
  logic       [APB_DATA_W-1:0] prdata;
  logic                        pready;
  logic                        pslverr;
  logic                        row_toggle = 1'b0;
  logic                        irq;
  logic                        frame_req = 1'b0;
  logic                        frame_go;
  pv_cfg_t                     cfg;
  pv_frame_t                   frame;
  logic       [    MB_ROW_W:0] rows_ready;
  logic                        frame_end = 1'b0;
  logic                        force_idr = 1'b0;
  pv_events_t                  events = '0;
  logic       [          31:0] ring_wrptr = '0;
  logic       [          31:0] last_frame_bits = '0;
  logic       [          31:0] ring_rdptr;
  logic                        enable;
  logic                        ring_restart;

  int                          errors = 0;
  int                          checks = 0;
  longint                      cycle = 0;
  int                          go_count = 0;
  pv_cfg_t                     go_cfg;
  pv_frame_t                   go_frame;
  logic                        go_seen_q = 1'b0;
  logic       [           7:0] cleared_with_event = '0;
  longint                      access_cycle = 0;
  longint                      go_cycle = 0;
  logic                        enable_model = 1'b0;
  logic                        enable_model_q = 1'b0;
  int                          restart_pulses = 0;
  longint                      restart_cycle = 0;

  // Register table from the C header
  int                          num_regs = 0;
  int                          reg_offset         [64];
  int                          reg_access         [64];
  logic       [          31:0] reg_reset          [64];
  logic       [          31:0] reg_writable       [64];

  // Reference state of the frame sequence
  logic                        ref_idr_pending;
  int                          ref_pics_since_idr;
  int                          ref_idr_count;
  int                          ref_frame_num;
  int                          ref_next_rec;
  int                          ref_rec;
  int                          ref_ref0;
  int                          ref_idr_pic_id;
  logic       [          31:0] ref_pic_size;
  logic       [          31:0] ref_crop;
  logic       [          31:0] ref_coding;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  pv_ctl dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_apb_psel      (psel),
      .i_apb_penable   (penable),
      .i_apb_pwrite    (pwrite),
      .i_apb_paddr     (paddr),
      .i_apb_pwdata    (pwdata),
      .i_apb_pstrb     (pstrb),
      .i_apb_pprot     (3'b000),
      .o_apb_prdata    (prdata),
      .o_apb_pready    (pready),
      .o_apb_pslverr   (pslverr),
      .i_isp_row_toggle(row_toggle),
      .o_irq           (irq),
      .i_frame_req     (frame_req),
      .o_frame_go      (frame_go),
      .o_cfg           (cfg),
      .o_frame         (frame),
      .o_rows_ready    (rows_ready),
      .i_frame_end     (frame_end),
      .i_force_idr     (force_idr),
      .i_events        (events),
      .i_ring_wrptr    (ring_wrptr),
      .i_last_frame_bits(last_frame_bits),
      .o_ring_rdptr    (ring_rdptr),
      .o_enable        (enable),
      .o_ring_restart  (ring_restart)
  );

  // Capture the configuration in the cycle after each frame start
  always @(posedge clk) begin
    go_seen_q <= frame_go && rst_n;
    if (go_seen_q) begin
      go_count <= go_count + 1;
      go_cfg   <= cfg;
      go_frame <= frame;
    end
  end

  // Follow ENABLE from the CTRL writes, which reset clears
  always @(posedge clk) if (!rst_n) enable_model = 1'b0;

  // Expect o_ring_restart in exactly the first cycle of each ENABLE rise, and note each start
  always @(negedge clk) begin
    if (rst_n) begin
      if (ring_restart) begin
        restart_pulses++;
        restart_cycle = cycle;
      end
      if (ring_restart !== (enable_model && !enable_model_q))
        check(1'b0, $sformatf(
              "o_ring_restart %b with ENABLE %b after %b", ring_restart, enable_model,
              enable_model_q));
      if (frame_go) go_cycle = cycle;
    end
    enable_model_q = enable_model;
  end

  // Stop a hung run
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

  task automatic check(input logic condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("[%0d] ERROR: %s", cycle, message);
    end
  endtask

  task automatic tick(input int count = 1);
    repeat (count) @(negedge clk);
  endtask

  // APB transfer, driven on the falling edge
  task automatic apb_xfer(input logic write, input logic [APB_ADDR_W-1:0] address,
                          input logic [31:0] data, input logic [3:0] strobe,
                          output logic [31:0] rdata, output logic err);
    int wait_states;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    pstrb = write ? strobe : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    access_cycle = cycle;
    wait_states = 0;
    #1;
    while (!pready) begin
      @(negedge clk);
      #1;
      wait_states++;
    end
    check(wait_states == 0, $sformatf(
          "APB access to 0x%03x took %0d wait states", address, wait_states));
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    #1;
    if (write && address == REG_CTRL && strobe[0] && rst_n) enable_model = data[0];
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic apb_write(input logic [APB_ADDR_W-1:0] address, input logic [31:0] data,
                           input logic expect_err = 1'b0);
    logic [31:0] rdata;
    logic err;
    apb_xfer(1'b1, address, data, 4'hF, rdata, err);
    check(err == expect_err, $sformatf(
          "write 0x%03x: PSLVERR %0b, expected %0b", address, err, expect_err));
  endtask

  task automatic apb_read(input logic [APB_ADDR_W-1:0] address, output logic [31:0] data);
    logic err;
    apb_xfer(1'b0, address, 32'h0, 4'h0, data, err);
    check(!err, $sformatf("read 0x%03x: unexpected PSLVERR", address));
  endtask

  task automatic expect_reg(input logic [APB_ADDR_W-1:0] address, input logic [31:0] expected,
                            input string what);
    logic [31:0] value;
    apb_read(address, value);
    check(value === expected, $sformatf(
          "%s: 0x%03x reads 0x%08x, expected 0x%08x", what, address, value, expected));
  endtask

  // Load the register table written by gen.sh
  task automatic load_table();
    string builddir;
    int fd;
    int offset;
    int access;
    logic [31:0] reset_value;
    logic [31:0] writable;
    if (!$value$plusargs("builddir=%s", builddir)) builddir = ".";
    fd = $fopen({builddir, "/regs.txt"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s/regs.txt", builddir);
      $finish;
    end
    while (num_regs < 64 && $fscanf(
        fd, "%h %d %h %h\n", offset, access, reset_value, writable
    ) == 4) begin
      reg_offset[num_regs] = offset;
      reg_access[num_regs] = access;
      reg_reset[num_regs] = reset_value;
      reg_writable[num_regs] = writable;
      num_regs++;
    end
    $fclose(fd);
    $display("[%0d] loaded %0d registers from the C header", cycle, num_regs);
    if (num_regs != 40) begin
      $display("TEST FAILED: register table has %0d entries", num_regs);
      $finish;
    end
  endtask

  function automatic int table_index(input int offset);
    for (int i = 0; i < num_regs; i++) if (reg_offset[i] == offset) return i;
    return -1;
  endfunction

  task automatic do_reset(input int cycles = 5);
    @(negedge clk);
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    frame_req = 1'b0;
    frame_end = 1'b0;
    force_idr = 1'b0;
    events = '0;
    repeat (cycles) begin
      @(posedge clk);
      #1;
      check(!pready, "PREADY high during reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
    tick(4);
  endtask

  // Write a valid configuration and enable the block
  task automatic setup_good(input logic enable_block = 1'b1);
    apb_write(REG_PIC_SIZE, 32'h0009_000B);
    apb_write(REG_CROP, 32'h0);
    apb_write(REG_CODING, 32'h0000_2800);
    apb_write(REG_SEARCH, 32'h002D_5D00);
    apb_write(REG_GOP, 32'h0000_001E);
    apb_write(REG_SLICE, 32'h0);
    apb_write(REG_QP, 32'h0000_1C1C);
    apb_write(REG_QP_LIMITS, 32'h0000_3300);
    apb_write(REG_SLOT, 32'd800);
    apb_write(REG_DEBLOCK, 32'h0);
    apb_write(REG_SRC_STRIDE, GOOD_STRIDE);
    apb_write(REG_REC_BASE0, GOOD_REC0);
    apb_write(REG_REC_BASE1, GOOD_REC1);
    apb_write(REG_REC_BASE2, GOOD_REC2);
    apb_write(REG_RING_BASE, GOOD_RING_BASE);
    apb_write(REG_RING_SIZE, GOOD_RING_SIZE);
    apb_write(REG_DESC_LUMA, GOOD_LUMA);
    apb_write(REG_DESC_CHROMA, GOOD_CHROMA);
    if (enable_block) begin
      apb_write(REG_CTRL, 32'h0);
      apb_write(REG_CTRL, 32'h1);
      ref_enable_rise();
    end
  endtask

  // Mirror the IDR rules of the algorithm specification
  task automatic ref_reset();
    ref_idr_pending = 1'b0;
    ref_pics_since_idr = 0;
    ref_idr_count = 0;
    ref_frame_num = 0;
    ref_next_rec = 0;
    ref_rec = 0;
    ref_ref0 = 0;
    ref_idr_pic_id = 0;
    ref_pic_size = 32'h0009_000B;
    ref_crop = 32'h0;
    ref_coding = 32'h0000_2800;
  endtask

  task automatic ref_enable_rise();
    ref_idr_pending = 1'b1;
  endtask

  // Issue one frame and compare its information with the reference
  task automatic run_frame(input logic force_desc, input int idr_period, input int refs,
                           input logic [31:0] pic_size, input logic [31:0] crop,
                           input logic [31:0] coding, input string what);
    int   start_count;
    logic expect_idr;
    int   expect_refs;
    int   prev_rec;
    int   prev_ref0;
    start_count = go_count;
    apb_write(REG_ROW_CREDIT, 32'd200);
    apb_write(REG_DESC_PUSH, {31'd0, force_desc});
    @(negedge clk);
    frame_req = 1'b1;
    for (int i = 0; i < 50 && go_count == start_count; i++) tick(1);
    frame_req = 1'b0;
    tick(1);
    check(go_count == start_count + 1, $sformatf("%s: frame did not start", what));

    expect_idr = ref_idr_pending || force_desc || (idr_period != 0 &&
                                                    ref_pics_since_idr == idr_period) ||
                 pic_size != ref_pic_size || crop != ref_crop || coding != ref_coding;
    prev_rec = ref_rec;
    prev_ref0 = ref_ref0;
    if (expect_idr) begin
      ref_frame_num = 0;
      ref_idr_pic_id = ref_idr_count;
      ref_idr_count = (ref_idr_count + 1) % 65536;
      expect_refs = 0;
      ref_pics_since_idr = 1;
    end else begin
      ref_frame_num = (ref_frame_num + 1) % 16;
      expect_refs   = (refs < ref_pics_since_idr) ? refs : ref_pics_since_idr;
      ref_pics_since_idr++;
    end
    ref_idr_pending = 1'b0;
    ref_ref0 = prev_rec;
    ref_rec = ref_next_rec;
    ref_next_rec = (ref_next_rec + 1) % 3;
    ref_pic_size = pic_size;
    ref_crop = crop;
    ref_coding = coding;

    check(go_frame.idr == expect_idr, $sformatf(
          "%s: idr %0b, expected %0b", what, go_frame.idr, expect_idr));
    check(int'(go_frame.frame_num) == ref_frame_num, $sformatf(
          "%s: frame_num %0d, expected %0d", what, go_frame.frame_num, ref_frame_num));
    if (expect_idr) begin
      check(int'(go_frame.idr_pic_id) == ref_idr_pic_id, $sformatf(
            "%s: idr_pic_id %0d, expected %0d", what, go_frame.idr_pic_id, ref_idr_pic_id));
    end
    check(int'(go_frame.num_refs_active) == expect_refs, $sformatf(
          "%s: num_refs_active %0d, expected %0d", what, go_frame.num_refs_active, expect_refs));
    check(int'(go_frame.rec_buf) == ref_rec, $sformatf(
          "%s: rec_buf %0d, expected %0d", what, go_frame.rec_buf, ref_rec));
    check(int'(go_frame.ref0_buf) == ref_ref0, $sformatf(
          "%s: ref0_buf %0d, expected %0d", what, go_frame.ref0_buf, ref_ref0));
    check(int'(go_frame.ref1_buf) == prev_ref0, $sformatf(
          "%s: ref1_buf %0d, expected %0d", what, go_frame.ref1_buf, prev_ref0));
    check(go_frame.src_luma == GOOD_LUMA && go_frame.src_chroma == GOOD_CHROMA, $sformatf(
          "%s: source addresses wrong", what));
    $display("[%0d] %s: %s frame_num %0d refs %0d rec %0d", cycle, what, go_frame.idr ? "IDR" : "P",
             go_frame.frame_num, go_frame.num_refs_active, go_frame.rec_buf);

    // Finish the frame
    tick(3);
    frame_end = 1'b1;
    tick(1);
    frame_end = 1'b0;
    tick(2);
  endtask

  // Expect a configuration error for the current live values
  task automatic expect_config_error(input string what, input int rows,
                                     input logic [31:0] push = 32'h0);
    logic [31:0] count_before;
    logic [31:0] count_after;
    logic [31:0] level_before;
    logic [31:0] status;
    logic [31:0] credit;
    int start_count;
    apb_write(REG_ROW_CREDIT, 32'd100);
    apb_write(REG_IRQ_STATUS, 32'hFF);
    apb_read(REG_FRAME_COUNT, count_before);
    apb_write(REG_DESC_PUSH, push);
    tick(3);
    apb_read(REG_DESC_LEVEL, level_before);
    start_count = go_count;
    @(negedge clk);
    frame_req = 1'b1;
    tick(12);
    frame_req = 1'b0;
    tick(2);
    check(go_count == start_count, $sformatf("%s: frame started with an invalid configuration", what
          ));
    apb_read(REG_IRQ_STATUS, status);
    check(status[IRQ_CONFIG_ERROR] && status[IRQ_FRAME_DONE], $sformatf(
          "%s: IRQ_STATUS 0x%02x lacks CONFIG_ERROR or FRAME_DONE", what, status));
    apb_read(REG_FRAME_COUNT, count_after);
    check(count_after == count_before + 1, $sformatf(
          "%s: FRAME_COUNT %0d, expected %0d", what, count_after, count_before + 1));
    apb_read(REG_ROW_CREDIT, credit);
    check(credit == 32'(rows > 100 ? 0 : 100 - rows), $sformatf(
          "%s: credit %0d after rejecting %0d rows", what, credit, rows));
    expect_reg(REG_DESC_LEVEL, level_before - 1, {what, ": descriptor not removed"});
    apb_write(REG_IRQ_STATUS, 32'hFF);
  endtask

  // Expect a frame to start for the current live values
  task automatic expect_good(input string what, input logic [31:0] push = 32'h0);
    int start_count;
    logic [31:0] status;
    apb_write(REG_ROW_CREDIT, 32'd100);
    apb_write(REG_IRQ_STATUS, 32'hFF);
    apb_write(REG_DESC_PUSH, push);
    start_count = go_count;
    @(negedge clk);
    frame_req = 1'b1;
    tick(12);
    frame_req = 1'b0;
    check(go_count == start_count + 1, $sformatf("%s: valid configuration rejected", what));
    apb_read(REG_IRQ_STATUS, status);
    check(!status[IRQ_CONFIG_ERROR], $sformatf("%s: CONFIG_ERROR set", what));
    frame_end = 1'b1;
    tick(1);
    frame_end = 1'b0;
    tick(2);
  endtask

  // Test steps
  task automatic test_reset_values();
    logic [31:0] value;
    $display("[%0d] reset values of all %0d registers", cycle, num_regs);
    for (int i = 0; i < num_regs; i++) begin
      apb_read(APB_ADDR_W'(reg_offset[i]), value);
      check(value === reg_reset[i], $sformatf(
            "reset value of 0x%03x is 0x%08x, expected 0x%08x", reg_offset[i], value, reg_reset[i]
            ));
    end
  endtask

  task automatic test_read_write();
    logic [31:0] value;
    logic [31:0] pattern;
    logic [31:0] rdata;
    logic [31:0] expected;
    logic err;
    $display("[%0d] read and write of every RW register with full and partial strobes", cycle);
    for (int i = 0; i < num_regs; i++) begin
      if (reg_access[i] != ACC_RW || reg_offset[i] == REG_CTRL || reg_offset[i] == REG_ROW_CREDIT)
        continue;
      for (int p = 0; p < 3; p++) begin
        pattern = (p == 0) ? 32'hFFFF_FFFF : (p == 1) ? 32'h5A5A_A5A5 : $urandom;
        apb_write(APB_ADDR_W'(reg_offset[i]), pattern);
        apb_read(APB_ADDR_W'(reg_offset[i]), value);
        check(value == (pattern & reg_writable[i]), $sformatf(
              "0x%03x wrote 0x%08x read 0x%08x", reg_offset[i], pattern, value));
      end
      // One byte at a time
      apb_write(APB_ADDR_W'(reg_offset[i]), 32'h0);
      expected = 32'h0;
      for (int b = 0; b < 4; b++) begin
        pattern = $urandom;
        apb_xfer(1'b1, APB_ADDR_W'(reg_offset[i]), pattern, 4'(1 << b), rdata, err);
        check(!err, "partial write error");
        expected[8*b+:8] = pattern[8*b+:8] & reg_writable[i][8*b+:8];
        apb_read(APB_ADDR_W'(reg_offset[i]), value);
        check(value == expected, $sformatf(
              "0x%03x strobe %0d read 0x%08x expected 0x%08x", reg_offset[i], b, value, expected));
      end
      apb_write(APB_ADDR_W'(reg_offset[i]), reg_reset[i]);
    end

    $display("[%0d] writes to read-only registers are ignored without error", cycle);
    for (int i = 0; i < num_regs; i++) begin
      if (reg_access[i] != ACC_RO) continue;
      apb_write(APB_ADDR_W'(reg_offset[i]), 32'hFFFF_FFFF);
      apb_read(APB_ADDR_W'(reg_offset[i]), value);
      check(value == reg_reset[i], $sformatf("RO 0x%03x changed to 0x%08x", reg_offset[i], value));
    end
    expect_reg(REG_DESC_LEVEL, 32'd0, "RO write");
    expect_reg(REG_DESC_PUSH, 32'd0, "DESC_PUSH reads 0");

    $display("[%0d] unmapped addresses return PSLVERR", cycle);
    for (int address = 0; address < 4096; address += 4) begin
      if (table_index(address) >= 0) continue;
      if (address > 12'h0C0 && address % 256 != 0 && address != 12'hFFC) continue;
      apb_xfer(1'b0, APB_ADDR_W'(address), 32'h0, 4'h0, rdata, err);
      check(err, $sformatf("read of unmapped 0x%03x without PSLVERR", address));
      apb_xfer(1'b1, APB_ADDR_W'(address), 32'hFFFF_FFFF, 4'hF, rdata, err);
      check(err, $sformatf("write of unmapped 0x%03x without PSLVERR", address));
    end
    apb_xfer(1'b0, 12'h022, 32'h0, 4'h0, rdata, err);
    check(err, "misaligned read without PSLVERR");
    expect_reg(REG_PIC_SIZE, 32'h0009_000B, "unmapped writes left PIC_SIZE alone");
  endtask

  task automatic test_irq();
    logic [31:0] value;
    $display("[%0d] interrupt causes, W1C and o_irq", cycle);
    apb_write(REG_IRQ_ENABLE, 32'h0);
    @(negedge clk);
    events.row_done = 1'b1;
    events.bus_error = 1'b1;
    events.slot_overrun = 1'b1;
    tick(1);
    events = '0;
    events.deadline_miss = 1'b1;
    events.frame_abandoned = 1'b1;
    events.frame_done = 1'b1;
    events.config_error = 1'b1;
    tick(1);
    events = '0;
    tick(2);
    expect_reg(REG_IRQ_STATUS, 32'h0000_00FB, "every event cause");
    check(!irq, "o_irq high with every cause disabled");
    apb_write(REG_IRQ_ENABLE, 32'h0000_0008);
    tick(2);
    check(irq, "o_irq low with BUS_ERROR enabled and set");
    apb_write(REG_IRQ_STATUS, 32'h0000_0009);
    expect_reg(REG_IRQ_STATUS, 32'h0000_00F2, "W1C of bits 0 and 3");
    tick(2);
    check(!irq, "o_irq still high after clearing BUS_ERROR");

    // Clear with the strobe of byte 0 off
    begin
      logic [31:0] rdata;
      logic err;
      apb_xfer(1'b1, REG_IRQ_STATUS, 32'hFF, 4'b1110, rdata, err);
      expect_reg(REG_IRQ_STATUS, 32'h0000_00F2, "W1C ignored without byte enable");
    end

    // A cause set in the cycle of its clear stays set
    fork
      apb_write(REG_IRQ_STATUS, 32'h0000_00FF);
      begin
        @(negedge clk);
        @(negedge clk);
        events.row_done = 1'b1;
        @(negedge clk);
        events.row_done = 1'b0;
      end
    join
    expect_reg(REG_IRQ_STATUS, 32'h0000_0001, "event in the cycle of the clear");
    apb_write(REG_IRQ_STATUS, 32'h0000_00FF);
    expect_reg(REG_IRQ_STATUS, 32'h0, "all cleared");
    apb_write(REG_IRQ_ENABLE, 32'h0);

    // Error information and counters
    $display("[%0d] ERROR_INFO and ROW_DONE_COUNT", cycle);
    @(negedge clk);
    events.rd_err.valid = 1'b1;
    events.rd_err.kind = ERR_LATE;
    events.rd_err.client = 2'd2;
    events.rd_err.mb_idx = 13'd1234;
    events.row_done = 1'b1;
    tick(1);
    events = '0;
    events.rd_err.kind = ERR_DECERR;
    events.rd_err.client = 2'd1;
    events.rd_err.mb_idx = 13'd77;
    tick(1);
    events = '0;
    tick(1);
    expect_reg(REG_ERROR_INFO, (32'd3 << 16) | (32'd2 << 13) | 32'd1234, "ERROR_INFO");
    @(negedge clk);
    events.rd_err.valid = 1'b1;
    events.rd_err.kind = ERR_SLVERR;
    events.rd_err.client = 2'(RD_MAP);
    events.rd_err.mb_idx = 13'd8159;
    tick(1);
    events = '0;
    tick(1);
    expect_reg(REG_ERROR_INFO, (32'd1 << 16) | (32'd3 << 13) | 32'd8159, "ERROR_INFO map client");
    expect_reg(REG_ROW_DONE_COUNT, 32'd3, "ROW_DONE_COUNT after three row events");
    apb_read(REG_IRQ_STATUS, value);
    apb_write(REG_IRQ_STATUS, 32'hFF);
  endtask

  task automatic test_queue();
    logic [31:0] rdata;
    logic err;
    $display("[%0d] descriptor queue fill and overflow", cycle);
    for (int i = 0; i < 4; i++) apb_write(REG_DESC_PUSH, 32'h0);
    tick(3);
    expect_reg(REG_DESC_LEVEL, 32'd4, "four descriptors queued");
    expect_reg(REG_STATUS, 32'h0000_0040, "STATUS DESC_LEVEL");
    apb_xfer(1'b1, REG_DESC_PUSH, 32'h1, 4'hF, rdata, err);
    check(err, "push to a full queue without PSLVERR");
    tick(3);
    expect_reg(REG_DESC_LEVEL, 32'd4, "push to a full queue was dropped");
  endtask

  task automatic test_frames();
    logic [31:0] value;
    $display("[%0d] frame issue, shadow copy and IDR sequence", cycle);
    do_reset();
    ref_reset();
    setup_good();
    apb_write(REG_GOP, 32'd3);
    apb_write(REG_SEARCH, 32'h002D_5D01);
    apb_write(REG_ROW_CREDIT, 32'd200);

    // Nothing starts without a request, a descriptor or ENABLE
    @(negedge clk);
    frame_req = 1'b1;
    tick(20);
    check(go_count == 0, "frame started without a descriptor");
    frame_req = 1'b0;

    run_frame(1'b0, 3, 2, 32'h0009_000B, 32'h0, 32'h2800, "frame 0");
    check(
        go_cfg.src_stride == 16'(GOOD_STRIDE) && go_cfg.rec_base2 == GOOD_REC2 &&
          go_cfg.ring_base == GOOD_RING_BASE && go_cfg.ring_size == GOOD_RING_SIZE &&
          go_cfg.idr_period == 16'd3 && go_cfg.num_refs_minus1 && go_cfg.mb_cols == 7'd11 &&
          go_cfg.mb_rows == 7'd9 && go_cfg.level_idc == 8'd40 && go_cfg.qp_i == 6'd28 &&
          go_cfg.slot_cycles == 16'd800 && go_cfg.deadzone_intra == 10'd341 &&
          go_cfg.deadzone_inter == 10'd171 && go_cfg.search_x == 7'd93 && go_cfg.search_y == 6'd45,
        "shadowed configuration differs from the registers");
    check(rows_ready == 8'd9, $sformatf("rows_ready %0d with credit 200 and 9 rows", rows_ready));
    run_frame(1'b0, 3, 2, 32'h0009_000B, 32'h0, 32'h2800, "frame 1");
    run_frame(1'b0, 3, 2, 32'h0009_000B, 32'h0, 32'h2800, "frame 2");
    run_frame(1'b0, 3, 2, 32'h0009_000B, 32'h0, 32'h2800, "frame 3 period");
    run_frame(1'b0, 3, 2, 32'h0009_000B, 32'h0, 32'h2800, "frame 4");

    // Shadow holds while the live registers change
    apb_write(REG_QP, 32'h0000_2020);
    apb_write(REG_SLOT, 32'd1000);
    apb_write(REG_CROP, 32'h0000_0102);
    tick(5);
    check(cfg.qp_i == 6'd28 && cfg.slot_cycles == 16'd800 && cfg.crop_right == 3'd0,
          "shadow changed before the next frame start");
    run_frame(1'b0, 3, 2, 32'h0009_000B, 32'h0000_0102, 32'h2800, "frame 5 crop change");
    check(cfg.qp_i == 6'd32 && cfg.slot_cycles == 16'd1000 && cfg.crop_right == 3'd2,
          "shadow not copied at frame start");

    // A non-SPS change keeps P frames, a descriptor flag or an error forces IDR
    apb_write(REG_GOP, 32'd0);
    run_frame(1'b0, 0, 2, 32'h0009_000B, 32'h0000_0102, 32'h2800, "frame 6");
    apb_write(REG_QP, 32'h0000_2424);
    run_frame(1'b0, 0, 2, 32'h0009_000B, 32'h0000_0102, 32'h2800, "frame 7 qp change");
    run_frame(1'b1, 0, 2, 32'h0009_000B, 32'h0000_0102, 32'h2800, "frame 8 force flag");
    run_frame(1'b0, 0, 2, 32'h0009_000B, 32'h0000_0102, 32'h2800, "frame 9");
    @(negedge clk);
    force_idr = 1'b1;
    tick(1);
    force_idr = 1'b0;
    ref_idr_pending = 1'b1;
    run_frame(1'b0, 0, 2, 32'h0009_000B, 32'h0000_0102, 32'h2800, "frame 10 error");
    apb_write(REG_SEARCH, 32'h002D_5D00);
    run_frame(1'b0, 0, 1, 32'h0009_000B, 32'h0000_0102, 32'h2800, "frame 11 one ref");
    apb_write(REG_CODING, 32'h0100_2800);
    run_frame(1'b0, 0, 1, 32'h0009_000B, 32'h0000_0102, 32'h0100_2800, "frame 12 chroma qp");
    for (int i = 13; i < 30; i++) begin
      run_frame(1'b0, 0, 1, 32'h0009_000B, 32'h0000_0102, 32'h0100_2800, $sformatf("frame %0d", i));
    end

    // A rejected frame does not count as a picture
    apb_write(REG_SLOT, 32'd799);
    expect_config_error("rejected between P frames", 9);
    apb_write(REG_SLOT, 32'd800);
    run_frame(1'b0, 0, 1, 32'h0009_000B, 32'h0000_0102, 32'h0100_2800, "frame after reject");

    // Re-enable makes an IDR
    apb_write(REG_CTRL, 32'h0);
    apb_write(REG_CTRL, 32'h1);
    ref_enable_rise();
    run_frame(1'b0, 0, 1, 32'h0009_000B, 32'h0000_0102, 32'h0100_2800, "frame after enable");
    apb_write(REG_PIC_SIZE, 32'h0004_0006);
    run_frame(1'b0, 0, 1, 32'h0004_0006, 32'h0000_0102, 32'h0100_2800, "frame size change");

    // rows_ready follows the smaller of credit and MB_ROWS
    apb_write(REG_ROW_CREDIT, 32'd3);
    tick(3);
    check(rows_ready == 8'd3, $sformatf("rows_ready %0d with credit 3", rows_ready));
    apb_write(REG_ROW_CREDIT, 32'd0);
    apb_write(REG_DESC_PUSH, 32'h0);
    @(negedge clk);
    frame_req = 1'b1;
    tick(20);
    frame_req = 1'b0;
    apb_read(REG_FRAME_COUNT, value);
    check(go_count == 33, $sformatf("frame started without row credit (%0d starts)", go_count));
    check(value == 34, $sformatf("FRAME_COUNT %0d, expected 34", value));
  endtask

  task automatic test_config_errors();
    $display("[%0d] configuration checks", cycle);
    do_reset();
    ref_reset();
    setup_good();

    expect_good("baseline");
    apb_write(REG_PIC_SIZE, 32'h0009_0003);
    expect_config_error("MB_COLS 3", 9);
    apb_write(REG_PIC_SIZE, 32'h0009_0004);
    expect_good("MB_COLS 4");
    apb_write(REG_SRC_STRIDE, 32'd1920);
    apb_write(REG_PIC_SIZE, 32'h0009_0078);
    expect_good("MB_COLS 120");
    apb_write(REG_PIC_SIZE, 32'h0009_0079);
    expect_config_error("MB_COLS 121", 9);
    apb_write(REG_PIC_SIZE, 32'h0000_000B);
    expect_config_error("MB_ROWS 0", 0);
    apb_write(REG_PIC_SIZE, 32'h0044_000B);
    expect_good("MB_ROWS 68");
    apb_write(REG_PIC_SIZE, 32'h0045_000B);
    expect_config_error("MB_ROWS 69", 69);
    apb_write(REG_PIC_SIZE, 32'h0009_000B);
    apb_write(REG_SRC_STRIDE, GOOD_STRIDE);

    apb_write(REG_CODING, 32'h0000_2801);
    expect_good("PROFILE Main");
    apb_write(REG_CODING, 32'h0000_2802);
    expect_good("PROFILE High");
    apb_write(REG_CODING, 32'h0001_2802);
    expect_good("TRANSFORM_8X8 with PROFILE High");
    apb_write(REG_CODING, 32'h0001_2801);
    expect_config_error("TRANSFORM_8X8 with PROFILE Main", 9);
    apb_write(REG_CODING, 32'h0001_2800);
    expect_config_error("TRANSFORM_8X8 with PROFILE Baseline", 9);
    apb_write(REG_CODING, 32'h0000_2803);
    expect_config_error("PROFILE 3", 9);
    apb_write(REG_CODING, 32'h0C00_2800);
    expect_good("CHROMA_QP_OFFSET 12");
    apb_write(REG_CODING, 32'h1400_2800);
    expect_good("CHROMA_QP_OFFSET -12");
    apb_write(REG_CODING, 32'h0D00_2800);
    expect_config_error("CHROMA_QP_OFFSET 13", 9);
    apb_write(REG_CODING, 32'h1300_2800);
    expect_config_error("CHROMA_QP_OFFSET -13", 9);
    apb_write(REG_CODING, 32'h0000_2800);

    apb_write(REG_ESCAPE, 32'd5401);
    expect_good("watermark 5401 with PROFILE Baseline");
    apb_write(REG_CODING, 32'h0000_2801);
    expect_config_error("watermark 5401 with PROFILE Main", 9);
    apb_write(REG_ESCAPE, 32'd5400);
    expect_good("watermark 5400 with PROFILE Main");
    apb_write(REG_ESCAPE, 32'd0);
    expect_good("watermark 0 with PROFILE Main");
    apb_write(REG_ESCAPE, 32'd65535);
    expect_config_error("watermark 65535 with PROFILE Main", 9);
    apb_write(REG_CODING, 32'h0001_2802);
    expect_config_error("watermark 65535 with PROFILE High", 9);
    apb_write(REG_ESCAPE, 32'd5401);
    expect_config_error("watermark 5401 with PROFILE High", 9);
    apb_write(REG_ESCAPE, 32'd5400);
    expect_good("watermark 5400 with PROFILE High");
    apb_write(REG_CODING, 32'h0000_2800);

    apb_write(REG_SEARCH, 32'h0004_0400);
    expect_good("search 4x4");
    apb_write(REG_SEARCH, 32'h002D_0300);
    expect_config_error("SEARCH_X 3", 9);
    apb_write(REG_SEARCH, 32'h002D_5E00);
    expect_config_error("SEARCH_X 94", 9);
    apb_write(REG_SEARCH, 32'h0003_5D00);
    expect_config_error("SEARCH_Y 3", 9);
    apb_write(REG_SEARCH, 32'h002E_5D00);
    expect_config_error("SEARCH_Y 46", 9);
    apb_write(REG_SEARCH, 32'h002D_5D00);

    apb_write(REG_SLOT, 32'd799);
    expect_config_error("SLOT_CYCLES 799", 9);
    apb_write(REG_SLOT, 32'd65535);
    expect_good("SLOT_CYCLES 65535");
    apb_write(REG_SLOT, 32'd800);

    apb_write(REG_SRC_STRIDE, 32'd128);
    expect_config_error("SRC_STRIDE below width", 9);
    apb_write(REG_SRC_STRIDE, 32'd320);
    expect_config_error("SRC_STRIDE not a multiple of 128", 9);
    apb_write(REG_PIC_SIZE, 32'h0009_0008);
    apb_write(REG_SRC_STRIDE, 32'd128);
    expect_good("SRC_STRIDE equal to width");
    apb_write(REG_PIC_SIZE, 32'h0009_0009);
    apb_write(REG_CROP, 32'h0000_0007);
    expect_config_error("SRC_STRIDE below cropped width", 9);
    apb_write(REG_CROP, 32'h0);
    apb_write(REG_PIC_SIZE, 32'h0009_000B);
    apb_write(REG_SRC_STRIDE, GOOD_STRIDE);

    apb_write(REG_DESC_LUMA, GOOD_LUMA + 32'h40);
    expect_config_error("DESC_LUMA alignment", 9);
    apb_write(REG_DESC_LUMA, GOOD_LUMA);
    apb_write(REG_DESC_CHROMA, GOOD_CHROMA + 32'h4);
    expect_config_error("DESC_CHROMA alignment", 9);
    apb_write(REG_DESC_CHROMA, GOOD_CHROMA);
    apb_write(REG_REC_BASE0, GOOD_REC0 + 32'h800);
    expect_config_error("REC_BASE0 alignment", 9);
    apb_write(REG_REC_BASE0, GOOD_REC0);
    apb_write(REG_REC_BASE1, GOOD_REC1 + 32'h80);
    expect_config_error("REC_BASE1 alignment", 9);
    apb_write(REG_REC_BASE1, GOOD_REC1);
    apb_write(REG_REC_BASE2, GOOD_REC2 + 32'h10);
    expect_config_error("REC_BASE2 alignment", 9);
    apb_write(REG_REC_BASE2, GOOD_REC2);

    apb_write(REG_QP, 32'h0000_3333);
    expect_good("QP 51");
    apb_write(REG_QP, 32'h0000_1C34);
    expect_config_error("QP_I 52", 9);
    apb_write(REG_QP, 32'h0000_341C);
    expect_config_error("QP_P 52", 9);
    apb_write(REG_QP, 32'h0000_1C1C);
    apb_write(REG_QP_LIMITS, 32'h0000_3F00);
    expect_config_error("QP_MAX 63", 9);
    apb_write(REG_QP_LIMITS, 32'h0000_1E1F);
    expect_config_error("QP_MIN above QP_MAX", 9);
    apb_write(REG_QP_LIMITS, 32'h0000_1E1E);
    expect_good("QP_MIN equal to QP_MAX");
    apb_write(REG_QP_LIMITS, 32'h0000_3300);

    // Check the rate-control limits
    $display("[%0d] rate-control configuration checks", cycle);
    apb_write(REG_RC_TARGET, 32'd20000);
    apb_write(REG_RC_CPB, 32'd60000);
    apb_write(REG_RC_INIT, 32'd30000);
    apb_write(REG_RC_MB, 32'h0C00_0C81);
    apb_write(REG_QP, 32'h0001_1C1C);
    expect_good("CBR with every field set");
    check(go_cfg.rc_cbr && go_cfg.rc_init_bits == 32'd30000 && go_cfg.rc_mb_target == 20'hC81 &&
          go_cfg.rc_gain_shift == 5'd12, "CBR fields reach the frame configuration");
    apb_write(REG_RC_INIT, 32'd60000);
    expect_good("RC_INIT equal to RC_CPB");
    apb_write(REG_RC_INIT, 32'd60001);
    expect_config_error("RC_INIT above RC_CPB", 9);
    apb_write(REG_RC_INIT, 32'd30000);
    apb_write(REG_RC_TARGET, 32'd0);
    expect_config_error("RC_TARGET 0 with CBR", 9);
    apb_write(REG_RC_TARGET, 32'd20000);
    apb_write(REG_RC_CPB, 32'd0);
    expect_config_error("RC_CPB 0 with CBR", 9);
    apb_write(REG_RC_CPB, 32'd60000);
    apb_write(REG_RC_MB, 32'h0C00_0000);
    expect_config_error("MB_TARGET 0 with CBR", 9);
    apb_write(REG_QP, 32'h0000_1C1C);
    expect_good("MB_TARGET 0 with constant QP");
    apb_write(REG_RC_MB, 32'h0C00_0000);
    apb_write(REG_RC_TARGET, 32'd0);
    apb_write(REG_RC_CPB, 32'd0);
    apb_write(REG_RC_INIT, 32'd0);

    apb_write(REG_DEBLOCK, 32'h000A_0600);
    expect_good("deblock offsets 6 and -6");
    apb_write(REG_DEBLOCK, 32'h0000_0700);
    expect_config_error("ALPHA_OFFSET 7", 9);
    apb_write(REG_DEBLOCK, 32'h0009_0000);
    expect_config_error("BETA_OFFSET -7", 9);
    apb_write(REG_DEBLOCK, 32'h0000_0800);
    expect_config_error("ALPHA_OFFSET -8", 9);
    apb_write(REG_DEBLOCK, 32'h0);

    // Ring values are taken when ENABLE is set
    apb_write(REG_RING_BASE, GOOD_RING_BASE + 32'h100);
    expect_good("ring base written while enabled");
    apb_write(REG_CTRL, 32'h0);
    apb_write(REG_CTRL, 32'h1);
    expect_config_error("RING_BASE alignment", 9);
    apb_write(REG_RING_BASE, GOOD_RING_BASE);
    apb_write(REG_RING_SIZE, 32'h0);
    apb_write(REG_CTRL, 32'h0);
    apb_write(REG_CTRL, 32'h1);
    expect_config_error("RING_SIZE 0", 9);
    apb_write(REG_RING_SIZE, 32'h1800);
    apb_write(REG_CTRL, 32'h0);
    apb_write(REG_CTRL, 32'h1);
    expect_config_error("RING_SIZE alignment", 9);
    apb_write(REG_RING_SIZE, GOOD_RING_SIZE);
    apb_write(REG_CTRL, 32'h0);
    apb_write(REG_CTRL, 32'h1);
    expect_good("ring restored");
  endtask

  // Count the falling edges from a frame request to o_irq for a rejected descriptor
  task automatic config_error_latency(input logic [31:0] push, output int latency);
    apb_write(REG_ROW_CREDIT, 32'd100);
    apb_write(REG_IRQ_STATUS, 32'hFF);
    apb_write(REG_IRQ_ENABLE, 32'(1 << IRQ_CONFIG_ERROR));
    apb_write(REG_DESC_PUSH, push);
    tick(3);
    @(negedge clk);
    frame_req = 1'b1;
    latency   = 0;
    while (!irq && latency < 20) begin
      @(negedge clk);
      latency++;
    end
    frame_req = 1'b0;
    apb_write(REG_IRQ_ENABLE, 32'h0);
    apb_write(REG_IRQ_STATUS, 32'hFF);
  endtask

  task automatic test_map_config();
    logic [31:0] offsets[4] = '{32'h01, 32'h10, 32'h40, 32'h7F};
    int luma_latency;
    int map_latency;
    $display("[%0d] map address checks", cycle);
    do_reset();
    ref_reset();
    setup_good();

    // Accept aligned maps
    apb_write(REG_DESC_MAP, GOOD_MAP);
    expect_good("aligned map", PUSH_MAP_EN);
    check(go_frame.map_en && go_frame.map_addr == GOOD_MAP, $sformatf(
          "aligned map: map_en %0b map_addr %08x", go_frame.map_en, go_frame.map_addr));
    apb_write(REG_DESC_MAP, 32'hFFFF_FF80);
    expect_good("map in the last row of the address space", PUSH_MAP_EN);
    check(go_frame.map_en && go_frame.map_addr == 32'hFFFF_FF80, "top map: map fields");

    // Check the map address only with MAP_EN
    foreach (offsets[i]) begin
      apb_write(REG_DESC_MAP, GOOD_MAP + offsets[i]);
      expect_config_error($sformatf("map offset 0x%02x with MAP_EN", offsets[i]), 9, PUSH_MAP_EN);
      expect_good($sformatf("map offset 0x%02x without MAP_EN", offsets[i]));
      check(!go_frame.map_en, $sformatf("map offset 0x%02x without MAP_EN: map_en set", offsets[i]
            ));
      expect_good($sformatf("map offset 0x%02x with FORCE_IDR alone", offsets[i]), PUSH_FORCE_IDR);
      check(!go_frame.map_en && go_frame.idr, $sformatf(
            "map offset 0x%02x with FORCE_IDR alone: map_en %0b idr %0b", offsets[i],
            go_frame.map_en, go_frame.idr));
    end
    expect_config_error("unaligned map with MAP_EN and FORCE_IDR", 9, PUSH_MAP_EN | PUSH_FORCE_IDR);

    // Leave the next descriptor alone after a rejected map
    apb_write(REG_DESC_MAP, GOOD_MAP + 32'h80);
    expect_good("aligned map after a rejected one", PUSH_MAP_EN);
    check(go_frame.map_en && go_frame.map_addr == GOOD_MAP + 32'h80,
          "aligned map after a rejected one: map fields");

    // Reject an unaligned map in the same cycle as an unaligned source
    apb_write(REG_DESC_LUMA, GOOD_LUMA + 32'h40);
    config_error_latency(32'h0, luma_latency);
    apb_write(REG_DESC_LUMA, GOOD_LUMA);
    apb_write(REG_DESC_MAP, GOOD_MAP + 32'h40);
    config_error_latency(PUSH_MAP_EN, map_latency);
    $display("[%0d] CONFIG_ERROR reaches o_irq %0d cycles after the request for the luma address, %0d for the map",
             cycle, luma_latency, map_latency);
    check(luma_latency < 20 && map_latency == luma_latency, $sformatf(
          "map rejected after %0d cycles, luma after %0d", map_latency, luma_latency));
    apb_write(REG_DESC_MAP, GOOD_MAP);
  endtask

  // Start the frame of the queue head and compare its descriptor fields
  task automatic issue_queued(input logic [31:0] luma, input logic [31:0] map,
                              input logic [31:0] push, input logic expect_idr,
                              input string what);
    int start_count;
    start_count = go_count;

    // Drop the request after the start, because the queue holds further descriptors
    @(negedge clk);
    frame_req = 1'b1;
    for (int i = 0; i < 50 && !frame_go; i++) tick(1);
    tick(1);
    frame_req = 1'b0;
    tick(2);
    check(go_count == start_count + 1, $sformatf("%s: frame did not start", what));
    check(go_frame.src_luma == luma, $sformatf(
          "%s: src_luma %08x, expected %08x", what, go_frame.src_luma, luma));
    check(go_frame.map_en == push[DESC_PUSH_MAP_EN], $sformatf(
          "%s: map_en %0b, expected %0b", what, go_frame.map_en, push[DESC_PUSH_MAP_EN]));
    if (push[DESC_PUSH_MAP_EN]) begin
      check(go_frame.map_addr == map, $sformatf(
            "%s: map_addr %08x, expected %08x", what, go_frame.map_addr, map));
    end
    check(go_frame.idr == expect_idr, $sformatf(
          "%s: idr %0b, expected %0b", what, go_frame.idr, expect_idr));
    $display("[%0d] %s: %s, map %0s", cycle, what, go_frame.idr ? "IDR" : "P",
             go_frame.map_en ? $sformatf("at %08x", go_frame.map_addr) : "off");
    tick(3);
    frame_end = 1'b1;
    tick(1);
    frame_end = 1'b0;
    tick(2);
  endtask

  task automatic test_map_queue();
    logic [31:0] luma[MAP_DESCS];
    logic [31:0] map[MAP_DESCS];
    logic [31:0] push[MAP_DESCS] = '{
        PUSH_MAP_EN,
        32'h0,
        PUSH_MAP_EN | PUSH_FORCE_IDR,
        PUSH_FORCE_IDR,
        PUSH_MAP_EN,
        PUSH_MAP_EN,
        32'h0,
        PUSH_MAP_EN | PUSH_FORCE_IDR,
        32'h0,
        PUSH_MAP_EN
    };
    int pushed;
    int issued;
    $display("[%0d] map address and MAP_EN queued per descriptor", cycle);
    do_reset();
    ref_reset();
    setup_good();
    apb_write(REG_ROW_CREDIT, 32'd200);

    // Give each descriptor its own luma and map address, unaligned where MAP_EN is clear
    for (int i = 0; i < MAP_DESCS; i++) begin
      luma[i] = GOOD_LUMA + 32'h0001_0000 * i;
      map[i]  = GOOD_MAP + 32'h0000_0180 * i + (push[i][DESC_PUSH_MAP_EN] ? 32'h0 : 32'h44);
    end

    // Fill the queue, change the registers after each push, then drain it in steps
    pushed = 0;
    issued = 0;
    for (int batch = 0; batch < 4; batch++) begin
      while (pushed < MAP_DESCS && pushed - issued < 4 && (batch != 1 || pushed - issued < 3)) begin
        apb_write(REG_DESC_LUMA, luma[pushed]);
        apb_write(REG_DESC_MAP, map[pushed]);
        apb_write(REG_DESC_PUSH, push[pushed]);
        apb_write(REG_DESC_LUMA, 32'h5000_0000);
        apb_write(REG_DESC_MAP, 32'h5000_0040);
        pushed++;
      end
      tick(3);
      expect_reg(REG_DESC_LEVEL, 32'(pushed - issued), $sformatf("batch %0d queued", batch));
      for (int i = 0; i < 2 && issued < pushed; i++) begin
        issue_queued(luma[issued], map[issued], push[issued],
                     issued == 0 || push[issued][DESC_PUSH_FORCE_IDR],
                     $sformatf("descriptor %0d", issued));
        issued++;
      end
    end
    while (issued < pushed) begin
      issue_queued(luma[issued], map[issued], push[issued], push[issued][DESC_PUSH_FORCE_IDR],
                   $sformatf("descriptor %0d", issued));
      issued++;
    end
    check(pushed == MAP_DESCS, $sformatf("%0d of %0d descriptors pushed", pushed, MAP_DESCS));
    expect_reg(REG_DESC_LEVEL, 32'd0, "queue empty after every descriptor");

    // Push while a frame with a map runs, which leaves its frame information alone
    apb_write(REG_DESC_LUMA, GOOD_LUMA);
    apb_write(REG_DESC_MAP, GOOD_MAP);
    apb_write(REG_DESC_PUSH, PUSH_MAP_EN);
    @(negedge clk);
    frame_req = 1'b1;
    for (int i = 0; i < 50 && !frame_go; i++) tick(1);
    tick(1);
    frame_req = 1'b0;
    tick(1);
    apb_write(REG_DESC_MAP, GOOD_MAP + 32'h1000);
    apb_write(REG_DESC_PUSH, 32'h0);
    tick(3);
    check(frame.map_en && frame.map_addr == GOOD_MAP, $sformatf(
          "running frame: map_en %0b map_addr %08x after a push", frame.map_en, frame.map_addr));
    frame_end = 1'b1;
    tick(1);
    frame_end = 1'b0;
    tick(2);
    issue_queued(GOOD_LUMA, GOOD_MAP + 32'h1000, 32'h0, 1'b0, "descriptor pushed during a frame");
  endtask

  // Measure how many cycles a toggle takes to reach o_rows_ready
  task automatic toggle_latency(output int latency);
    logic [MB_ROW_W:0] previous;
    @(negedge clk);
    previous = rows_ready;
    row_toggle = ~row_toggle;
    latency = 0;
    while (rows_ready == previous && latency < 20) begin
      @(negedge clk);
      latency++;
    end
  endtask

  task automatic test_credit();
    logic [31:0] value;
    int latency;
    $display("[%0d] row credit with toggles", cycle);
    do_reset();
    setup_good(1'b0);
    for (int i = 0; i < 10; i++) begin
      row_toggle = ~row_toggle;
      tick(4);
    end
    tick(4);
    expect_reg(REG_ROW_CREDIT, 32'd10, "ten toggles");
    check(rows_ready == 8'd9, "rows_ready limited to MB_ROWS");

    // Saturation at 255 and 0
    apb_write(REG_ROW_CREDIT, 32'd253);
    for (int i = 0; i < 5; i++) begin
      row_toggle = ~row_toggle;
      tick(4);
    end
    tick(4);
    expect_reg(REG_ROW_CREDIT, 32'd255, "saturation at 255");
    apb_write(REG_ROW_CREDIT, 32'd5);
    @(negedge clk);
    frame_end = 1'b1;
    tick(1);
    frame_end = 1'b0;
    expect_reg(REG_ROW_CREDIT, 32'd0, "saturation at 0 after frame end");

    // A frame end subtracts MB_ROWS of the running frame
    apb_write(REG_ROW_CREDIT, 32'd20);
    @(negedge clk);
    frame_end = 1'b1;
    tick(1);
    frame_end = 1'b0;
    expect_reg(REG_ROW_CREDIT, 32'd11, "frame end subtracts 9");

    // Toggle and frame end in the same cycle both apply, whatever their alignment
    apb_write(REG_ROW_CREDIT, 32'd2);
    tick(2);
    toggle_latency(latency);
    $display("[%0d] toggle reaches rows_ready after %0d cycles", cycle, latency);
    check(latency >= 3 && latency <= 6, $sformatf("toggle latency %0d cycles", latency));
    for (int offset = -2; offset <= 2; offset++) begin
      apb_write(REG_ROW_CREDIT, 32'd50);
      tick(2);
      fork
        begin
          row_toggle = ~row_toggle;
        end
        begin
          // rows_ready follows the credit by one cycle
          tick(latency - 2 + offset);
          frame_end = 1'b1;
          tick(1);
          frame_end = 1'b0;
        end
      join
      tick(8);
      expect_reg(REG_ROW_CREDIT, 32'd42, $sformatf("toggle and frame end offset %0d", offset));
    end

    // A toggle in the cycle of a credit write is added to the written value
    for (int offset = -2; offset <= 2; offset++) begin
      apb_write(REG_ROW_CREDIT, 32'd50);
      tick(2);
      fork
        begin
          // The credit write lands on the seventh rising edge from here
          tick(8 - latency + offset);
          row_toggle = ~row_toggle;
        end
        begin
          logic [31:0] rdata;
          logic err;
          tick(4);
          apb_xfer(1'b1, REG_ROW_CREDIT, 32'd30, 4'hF, rdata, err);
        end
      join
      tick(8);
      apb_read(REG_ROW_CREDIT, value);
      check(value == ((offset < 0) ? 32'd30 : 32'd31), $sformatf(
            "toggle and write offset %0d: credit %0d", offset, value));
    end
  endtask

  task automatic test_reset_toggle_high();
    logic [31:0] value;
    logic [31:0] rdata;
    logic err;
    $display("[%0d] reset with the toggle line high", cycle);
    @(negedge clk);
    rst_n = 1'b0;
    row_toggle = 1'b1;
    tick(5);

    // Access in the first cycle after reset
    rst_n = 1'b1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = REG_ID;
    tick(1);
    penable = 1'b1;
    #1;
    check(pready, "PREADY low in the first access after reset");
    check(prdata == BLOCK_ID, $sformatf("first read after reset returned 0x%08x", prdata));
    check(!pslverr, "PSLVERR on the first access after reset");
    tick(1);
    psel = 1'b0;
    penable = 1'b0;
    tick(20);
    expect_reg(REG_ROW_CREDIT, 32'd0, "no credit from a line high at reset");
    row_toggle = 1'b0;
    tick(10);
    expect_reg(REG_ROW_CREDIT, 32'd1, "first real toggle after reset");
    apb_xfer(1'b0, REG_ROW_CREDIT, 32'h0, 4'h0, rdata, err);
    value = rdata;
    check(value == 32'd1, "credit read back");
  endtask

  task automatic test_reset_mid_traffic();
    $display("[%0d] reset in the middle of traffic", cycle);
    do_reset();
    setup_good();
    apb_write(REG_IRQ_ENABLE, 32'hFF);
    apb_write(REG_DESC_PUSH, 32'h0);
    apb_write(REG_ROW_CREDIT, 32'd7);
    @(negedge clk);
    events.bus_error = 1'b1;
    tick(1);
    events = '0;
    tick(3);
    check(irq, "o_irq before reset");

    // Drop reset into the access phase of a write
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = REG_QP;
    pwdata = 32'h0000_0505;
    pstrb = 4'hF;
    tick(1);
    penable = 1'b1;
    rst_n   = 1'b0;
    #1;
    tick(1);
    #1;
    check(!pready, "PREADY high in reset");
    psel = 1'b0;
    penable = 1'b0;
    tick(4);
    check(!irq, "o_irq high in reset");
    rst_n = 1'b1;
    tick(4);
    expect_reg(REG_QP, 32'h0000_1C1C, "QP back to reset value");
    expect_reg(REG_DESC_LEVEL, 32'd0, "queue empty after reset");
    expect_reg(REG_ROW_CREDIT, 32'd0, "credit 0 after reset");
    expect_reg(REG_IRQ_STATUS, 32'd0, "IRQ_STATUS 0 after reset");
    expect_reg(REG_CTRL, 32'd0, "ENABLE 0 after reset");
    test_reset_values();
  endtask

  task automatic test_ring();
    $display("[%0d] ring pointer and nearly-full cause", cycle);
    do_reset();
    setup_good();
    apb_write(REG_RING_RDPTR, 32'h100);
    check(ring_rdptr == 32'h100, "o_ring_rdptr");
    check(enable, "o_enable");
    ring_wrptr = 32'h80;
    apb_write(REG_RING_NEAR_FULL, 32'hFF81);
    tick(5);
    expect_reg(REG_IRQ_STATUS, 32'h0, "used 0xFF80 below 0xFF81");
    expect_reg(REG_RING_WRPTR, 32'h80, "RING_WRPTR");
    apb_write(REG_RING_NEAR_FULL, 32'hFF80);
    tick(5);
    expect_reg(REG_IRQ_STATUS, 32'h4, "used 0xFF80 at threshold");
    apb_write(REG_IRQ_STATUS, 32'h4);
    tick(5);
    expect_reg(REG_IRQ_STATUS, 32'h0, "cause set once per crossing");
    ring_wrptr = 32'h100;
    tick(5);
    ring_wrptr = 32'h8000;
    apb_write(REG_RING_NEAR_FULL, 32'h7F00);
    tick(5);
    expect_reg(REG_IRQ_STATUS, 32'h4, "used 0x7F00 without wrap");
    apb_write(REG_IRQ_STATUS, 32'h4);
    apb_write(REG_RING_NEAR_FULL, 32'h0);
    ring_wrptr = 32'h100;
    tick(3);
    ring_wrptr = 32'hFF00;
    tick(5);
    expect_reg(REG_IRQ_STATUS, 32'h0, "threshold 0 disables the cause");

    // Read the committed frame size through
    last_frame_bits = 32'h0001_2340;
    tick(2);
    expect_reg(REG_LAST_FRAME_BITS, 32'h0001_2340, "LAST_FRAME_BITS follows the input");
    last_frame_bits = '0;
  endtask

  // Drive the event of one cause, or move the write pointer across the threshold for RING_NEAR_FULL
  task automatic raise_cause(input int unsigned cause, input logic level);
    case (cause)
      IRQ_ROW_DONE: events.row_done = level;
      IRQ_FRAME_DONE: events.frame_done = level;
      IRQ_BUS_ERROR: events.bus_error = level;
      IRQ_DEADLINE_MISS: events.deadline_miss = level;
      IRQ_CONFIG_ERROR: events.config_error = level;
      IRQ_FRAME_ABANDONED: events.frame_abandoned = level;
      IRQ_SLOT_OVERRUN: events.slot_overrun = level;
      IRQ_RING_NEAR_FULL: if (level) ring_wrptr = 32'h100;
      default: ;
    endcase
  endtask

  // Set a cause with its event and wait until the bit is set and o_irq follows
  task automatic set_cause(input int unsigned cause);
    @(negedge clk);
    raise_cause(cause, 1'b1);
    @(negedge clk);
    raise_cause(cause, 1'b0);
    tick(3);
  endtask

  // Count the falling edges from an event to o_irq with the cause enabled and no clear
  task automatic cause_latency(input int unsigned cause, output int latency);
    apb_write(REG_IRQ_ENABLE, 32'(1 << cause));
    @(negedge clk);
    raise_cause(cause, 1'b1);
    latency = 0;
    while (!irq && latency < 8) begin
      @(negedge clk);
      raise_cause(cause, 1'b0);
      latency++;
    end
  endtask

  // Move the write pointer back below the threshold so that the next crossing counts
  task automatic rearm_ring();
    ring_wrptr = 32'h0;
    tick(4);
  endtask

  // Write 1 to the bit of a set cause while its event lands offset cycles from the write. The
  // write takes effect at the rising edge after the fifth falling edge, and lead is the number
  // of cycles the cause takes from its event to its bit.
  task automatic clear_meets_event(input int unsigned cause, input int offset, input int lead,
                                   output logic dipped);
    dipped = 1'b0;
    @(negedge clk);
    fork
      begin
        tick(3);
        apb_write(REG_IRQ_STATUS, 32'(1 << cause));
      end
      begin
        repeat (5 + offset - lead) @(negedge clk);
        raise_cause(cause, 1'b1);
        @(negedge clk);
        raise_cause(cause, 1'b0);
      end
      repeat (10) begin
        @(negedge clk);
        if (!irq) dipped = 1'b1;
      end
    join
  endtask

  task automatic test_irq_clear_race();
    int unsigned causes[8] = '{
        IRQ_ROW_DONE,
        IRQ_FRAME_DONE,
        IRQ_RING_NEAR_FULL,
        IRQ_BUS_ERROR,
        IRQ_DEADLINE_MISS,
        IRQ_CONFIG_ERROR,
        IRQ_FRAME_ABANDONED,
        IRQ_SLOT_OVERRUN
    };
    int latency;
    logic dipped;
    logic [31:0] status;
    $display("[%0d] every cause set in the cycle of its W1C clear", cycle);
    do_reset();
    setup_good();
    apb_write(REG_RING_RDPTR, 32'h0);
    apb_write(REG_RING_NEAR_FULL, 32'h100);
    foreach (causes[index]) begin
      automatic int unsigned cause = causes[index];
      apb_write(REG_IRQ_ENABLE, 32'h0);
      apb_write(REG_IRQ_STATUS, 32'hFF);
      if (cause == IRQ_RING_NEAR_FULL) rearm_ring();

      // Measure the cycles from the event to its bit through o_irq, which follows one cycle later
      cause_latency(cause, latency);
      check(latency >= 2 && latency < 8, $sformatf(
            "cause %0d: o_irq %0d falling edges after its event", cause, latency));
      if (cause == IRQ_RING_NEAR_FULL) rearm_ring();

      // Clear with the event one cycle before, in the same cycle and one cycle after
      for (int offset = -1; offset <= 1; offset++) begin
        apb_write(REG_IRQ_STATUS, 32'hFF);
        set_cause(cause);
        if (cause == IRQ_RING_NEAR_FULL) rearm_ring();
        apb_read(REG_IRQ_STATUS, status);
        check(status == 32'(1 << cause), $sformatf(
              "cause %0d: IRQ_STATUS %h before the clear", cause, status));
        clear_meets_event(cause, offset, latency - 2, dipped);
        tick(2);
        apb_read(REG_IRQ_STATUS, status);
        if (offset < 0)
          check(status == 32'h0, $sformatf(
                "cause %0d: event a cycle before the clear leaves IRQ_STATUS %h", cause, status));
        else
          check(status == 32'(1 << cause), $sformatf(
                "cause %0d: event %0d cycles after the clear leaves IRQ_STATUS %h",
                cause,
                offset,
                status
                ));
        if (offset == 0) begin
          check(!dipped, $sformatf("cause %0d: o_irq fell around a clear that met the event", cause
                ));
          cleared_with_event[cause] = !dipped && status == 32'(1 << cause);
        end
        if (cause == IRQ_RING_NEAR_FULL) rearm_ring();
      end
      $display(
          "[%0d] cause %0d: o_irq %0d cycles after its event, bit %0s after an event in the cycle of its clear",
          cycle, cause, latency, cleared_with_event[cause] ? "stays set" : "is lost");
    end
    apb_write(REG_IRQ_ENABLE, 32'h0);
    apb_write(REG_IRQ_STATUS, 32'hFF);
    check(cleared_with_event == 8'hFF, $sformatf(
          "causes that met their clear and stayed set %b, every one expected", cleared_with_event));
  endtask

  // Refresh column of the previous coded picture, as the algorithm specification moves it
  int ref_refresh_start;
  int ref_refresh_stop;

  task automatic check_refresh(input logic enabled, input int width, input int cols,
                               input string what);
    int start;
    int stop;
    int ref1_end;
    logic restart;
    if (go_frame.idr || !enabled) begin
      start = 0;
      stop = 0;
      ref1_end = 0;
      restart = 1'b0;
    end else begin
      start = ref_refresh_stop < cols ? ref_refresh_stop : 0;
      stop = start + width < cols ? start + width : cols;
      ref1_end = ref_refresh_start;
      restart = ref_refresh_stop == cols;
    end
    check(int'(go_frame.refresh.start) == start && int'(go_frame.refresh.stop) == stop,
          $sformatf("%s: refresh column [%0d, %0d), expected [%0d, %0d)", what,
                    go_frame.refresh.start, go_frame.refresh.stop, start, stop));
    check(int'(go_frame.refresh.ref_end[0]) == start && int'(go_frame.refresh.ref_end[1]) ==
          ref1_end, $sformatf("%s: refreshed areas %0d and %0d, expected %0d and %0d", what,
                              go_frame.refresh.ref_end[0], go_frame.refresh.ref_end[1], start,
                              ref1_end));
    check(go_frame.refresh.restart == restart, $sformatf(
          "%s: restart %0b, expected %0b", what, go_frame.refresh.restart, restart));
    $display("[%0d] %s: refresh column [%0d, %0d)%s", cycle, what, start, stop,
             restart ? " after a completed sweep" : "");
    ref_refresh_start = start;
    ref_refresh_stop = stop;
  endtask

  task automatic test_refresh();
    logic [31:0] gop;
    $display("[%0d] rolling intra refresh", cycle);
    do_reset();
    ref_reset();
    setup_good();
    apb_write(REG_SEARCH, 32'h002D_5D01);
    ref_refresh_start = 0;
    ref_refresh_stop = 0;

    // Reject REFRESH_COLS 0 with REFRESH_EN
    apb_write(REG_GOP, 32'h0001_0002);
    expect_config_error("REFRESH_COLS 0", 9);

    // Sweep 11 columns three at a time, with IDR_PERIOD 2 ignored
    gop = 32'h0031_0002;
    apb_write(REG_GOP, gop);
    for (int i = 0; i < 9; i++) begin
      run_frame(1'b0, 0, 2, 32'h0009_000B, 32'h0, 32'h2800, $sformatf("refresh frame %0d", i));
      check_refresh(1'b1, 3, 11, $sformatf("refresh frame %0d", i));
    end

    // Change the width mid-sweep without an IDR
    apb_write(REG_GOP, 32'h0051_0002);
    for (int i = 0; i < 4; i++) begin
      run_frame(1'b0, 0, 2, 32'h0009_000B, 32'h0, 32'h2800, $sformatf("width 5 frame %0d", i));
      check_refresh(1'b1, 5, 11, $sformatf("width 5 frame %0d", i));
    end

    // Restart the sweep after a forced IDR and after a full-width column
    run_frame(1'b1, 0, 2, 32'h0009_000B, 32'h0, 32'h2800, "refresh forced IDR");
    check_refresh(1'b1, 5, 11, "refresh forced IDR");
    apb_write(REG_GOP, 32'h00F1_0000);
    for (int i = 0; i < 3; i++) begin
      run_frame(1'b0, 0, 2, 32'h0009_000B, 32'h0, 32'h2800, $sformatf("width 15 frame %0d", i));
      check_refresh(1'b1, 15, 11, $sformatf("width 15 frame %0d", i));
    end

    // Turn refresh off and on, each an IDR because the PPS changes
    apb_write(REG_GOP, 32'h0030_0000);
    ref_idr_pending = 1'b1;
    run_frame(1'b0, 0, 2, 32'h0009_000B, 32'h0, 32'h2800, "refresh off");
    check_refresh(1'b0, 3, 11, "refresh off");
    run_frame(1'b0, 0, 2, 32'h0009_000B, 32'h0, 32'h2800, "refresh off P");
    check_refresh(1'b0, 3, 11, "refresh off P");
    apb_write(REG_GOP, 32'h0031_0000);
    ref_idr_pending = 1'b1;
    run_frame(1'b0, 0, 2, 32'h0009_000B, 32'h0, 32'h2800, "refresh on");
    check_refresh(1'b1, 3, 11, "refresh on");
    run_frame(1'b0, 0, 2, 32'h0009_000B, 32'h0, 32'h2800, "refresh on P");
    check_refresh(1'b1, 3, 11, "refresh on P");
  endtask

  // Program the valid 4x2 configuration of the ring cases with the first ring
  task automatic setup_small();
    apb_write(REG_PIC_SIZE, 32'h0002_0004);
    apb_write(REG_CODING, 32'h0000_2800);
    apb_write(REG_SRC_STRIDE, 32'd128);
    apb_write(REG_REC_BASE0, 32'h2000_0000);
    apb_write(REG_REC_BASE1, 32'h2010_0000);
    apb_write(REG_REC_BASE2, 32'h2020_0000);
    apb_write(REG_RING_BASE, FIRST_RING_BASE);
    apb_write(REG_RING_SIZE, FIRST_RING_SIZE);
    apb_write(REG_RING_RDPTR, 32'h0);
  endtask

  // Queue one descriptor of the 4x2 picture and credit both of its rows
  task automatic queue_small();
    apb_write(REG_ROW_CREDIT, 32'd2);
    apb_write(REG_DESC_LUMA, GOOD_LUMA);
    apb_write(REG_DESC_CHROMA, GOOD_CHROMA);
    apb_write(REG_DESC_PUSH, 32'h0);
  endtask

  // Set ENABLE and expect one o_ring_restart pulse in the cycle after the access phase
  task automatic enable_restart(input string what);
    int pulses;
    pulses = restart_pulses;
    apb_write(REG_CTRL, 32'h1);
    tick(2);
    check(restart_pulses == pulses + 1 && restart_cycle == access_cycle + 1, $sformatf(
          "%s: %0d o_ring_restart pulses, the last in cycle %0d, expected one in cycle %0d", what,
          restart_pulses - pulses, restart_cycle, access_cycle + 1));
  endtask

  // Wait for a frame start with the request held, then check that it carries the ring
  task automatic expect_ring_start(input int start_count, input logic [31:0] ring_base,
                                   input logic [31:0] ring_size, input string what);
    logic [31:0] status;
    for (int i = 0; i < 30 && go_count == start_count; i++) tick(1);
    frame_req = 1'b0;
    tick(1);
    check(go_count == start_count + 1, $sformatf("%s: frame not accepted", what));
    apb_read(REG_IRQ_STATUS, status);
    check(status == 32'h0, $sformatf("%s: IRQ_STATUS 0x%02x, expected 0", what, status));

    // Compare the ring only for an accepted frame, because go_cfg holds an older one otherwise
    if (go_count == start_count + 1) begin
      check(go_frame.idr, $sformatf("%s: first frame after ENABLE is not IDR", what));
      check(go_cfg.ring_base == ring_base && go_cfg.ring_size == ring_size, $sformatf(
            "%s: ring 0x%08x size 0x%05x, expected 0x%08x size 0x%05x", what, go_cfg.ring_base,
            go_cfg.ring_size, ring_base, ring_size));
      $display("[%0d] %s: accepted with ring 0x%08x size 0x%05x", cycle, what, go_cfg.ring_base,
               go_cfg.ring_size);
    end
    tick(3);
    frame_end = 1'b1;
    tick(1);
    frame_end = 1'b0;
    tick(2);
  endtask

  task automatic test_enable_ring();
    int start_count;
    int pulses;
    $display("[%0d] frame started by the ENABLE write takes the ring it samples", cycle);

    // Queue and credit the frame, then enable
    do_reset();
    setup_small();
    queue_small();
    start_count = go_count;
    @(negedge clk);
    frame_req = 1'b1;
    tick(10);
    check(go_count == start_count, "frame started before ENABLE");
    enable_restart("ENABLE after the queued frame");
    expect_ring_start(start_count, FIRST_RING_BASE, FIRST_RING_SIZE,
                      "frame queued before the ENABLE");

    // Code one frame with the first ring, then wait disabled with the next one queued
    do_reset();
    setup_small();
    enable_restart("ENABLE for the first ring");
    queue_small();
    start_count = go_count;
    @(negedge clk);
    frame_req = 1'b1;
    expect_ring_start(start_count, FIRST_RING_BASE, FIRST_RING_SIZE, "frame on the first ring");
    pulses = restart_pulses;
    apb_write(REG_CTRL, 32'h0);
    queue_small();
    start_count = go_count;
    @(negedge clk);
    frame_req = 1'b1;
    tick(10);
    check(go_count == start_count, "frame started while ENABLE was clear");

    // Move the ring and enable again
    apb_write(REG_RING_BASE, SECOND_RING_BASE);
    apb_write(REG_RING_SIZE, SECOND_RING_SIZE);
    check(restart_pulses == pulses, "o_ring_restart without an ENABLE rise");
    enable_restart("ENABLE for the second ring");
    expect_ring_start(start_count, SECOND_RING_BASE, SECOND_RING_SIZE,
                      "frame queued while disabled");

    // Write ENABLE again while it is set
    pulses = restart_pulses;
    apb_write(REG_CTRL, 32'h1);
    tick(3);
    check(restart_pulses == pulses, "o_ring_restart from a CTRL write that left ENABLE set");
  endtask

  // Enable with no credit, fill the queue and hold the frame request
  task automatic setup_full_queue();
    do_reset();
    setup_good();
    for (int i = 0; i < 4; i++) begin
      apb_write(REG_DESC_LUMA, GOOD_LUMA + 32'h0001_0000 * i);
      apb_write(REG_DESC_PUSH, 32'h0);
    end
    apb_write(REG_DESC_LUMA, GOOD_LUMA + 32'h0004_0000);
    tick(3);
    expect_reg(REG_DESC_LEVEL, 32'd4, "queue full before the take");
    @(negedge clk);
    frame_req = 1'b1;
    tick(4);
  endtask

  // Give one row credit and place one write with its access phase offset cycles from a
  // reference cycle take_delay cycles after the toggle and go_lag cycles before o_frame_go.
  // The registers are copied two cycles before o_frame_go and the descriptor leaves the
  // queue in the cycle of o_frame_go.
  task automatic write_around_take(input int take_delay, input int go_lag, input int offset,
                                   input logic [APB_ADDR_W-1:0] address, input logic [31:0] data,
                                   input string what, output logic err);
    int toggle_wait;
    int write_wait;
    int start_count;
    longint base;
    longint write_cycle;
    logic [31:0] rdata;
    start_count = go_count;

    // Delay whichever comes first, because apb_xfer reaches its access phase two cycles on
    toggle_wait = (take_delay + offset < 2) ? 2 - take_delay - offset : 0;
    write_wait  = toggle_wait + take_delay + offset - 2;
    @(negedge clk);
    base = cycle;
    fork
      begin
        repeat (toggle_wait) @(negedge clk);
        row_toggle = ~row_toggle;
      end
      begin
        repeat (write_wait) @(negedge clk);
        apb_xfer(1'b1, address, data, 4'hF, rdata, err);
        write_cycle = access_cycle;
      end
      begin
        for (int i = 0; i < 40 && !frame_go; i++) @(negedge clk);
        @(negedge clk);
        frame_req = 1'b0;
      end
    join
    tick(2);
    check(go_count == start_count + 1, $sformatf("%s: frame did not start", what));
    check(go_cycle - go_lag == base + toggle_wait + take_delay, $sformatf(
          "%s: reference cycle %0d, expected %0d", what, go_cycle - go_lag,
          base + toggle_wait + take_delay));
    check(write_cycle - (go_cycle - go_lag) == offset, $sformatf(
          "%s: access phase %0d cycles from the reference cycle, expected %0d", what,
          write_cycle - (go_cycle - go_lag), offset));
  endtask

  task automatic test_push_at_take();
    int start_count;
    longint toggle_cycle;
    int copy_delay;
    int take_delay;
    logic err;
    logic [31:0] status;
    string what;
    $display("[%0d] DESC_PUSH around the take from a full queue", cycle);

    // Find the copy and the take from the toggle through o_frame_go
    setup_full_queue();
    start_count = go_count;
    @(negedge clk);
    toggle_cycle = cycle;
    row_toggle   = ~row_toggle;
    for (int i = 0; i < 40 && go_count == start_count; i++) tick(1);
    frame_req = 1'b0;
    check(go_count == start_count + 1, "no frame start after one row credit");
    copy_delay = int'(go_cycle - 2 - toggle_cycle);
    take_delay = copy_delay + 2;
    $display("[%0d] registers copied %0d and descriptor taken %0d cycles after the toggle", cycle,
             copy_delay, take_delay);

    // Confirm the copy cycle by a register write just before it and in it
    setup_full_queue();
    write_around_take(copy_delay, 2, -1, REG_QP, 32'h0000_2020, "QP write before the copy", err);
    check(go_cfg.qp_i == 6'd32, $sformatf(
          "QP write a cycle before the copy: frame QP_I %0d, expected 32", go_cfg.qp_i));
    setup_full_queue();
    write_around_take(copy_delay, 2, 0, REG_QP, 32'h0000_2020, "QP write in the copy cycle", err);
    check(go_cfg.qp_i == 6'd28, $sformatf(
          "QP write in the copy cycle: frame QP_I %0d, expected 28", go_cfg.qp_i));

    // Push at each cycle around the take
    for (int offset = -TAKE_SWEEP; offset <= TAKE_SWEEP; offset++) begin
      what = $sformatf("push %0d cycles from the take", offset);
      setup_full_queue();
      write_around_take(take_delay, 0, offset, REG_DESC_PUSH, 32'h0, what, err);
      check(err == (offset < 0), $sformatf("%s: PSLVERR %0b, expected %0b", what, err, offset < 0));
      check(go_frame.src_luma == GOOD_LUMA, $sformatf(
            "%s: first frame took luma %08x, expected %08x", what, go_frame.src_luma, GOOD_LUMA));
      expect_reg(REG_DESC_LEVEL, (offset < 0) ? 32'd3 : 32'd4, {what, ": DESC_LEVEL"});
      apb_read(REG_STATUS, status);
      check(status[6:4] == ((offset < 0) ? 3'd3 : 3'd4), $sformatf(
            "%s: STATUS DESC_LEVEL %0d", what, status[6:4]));
      $display("[%0d] %s: PSLVERR %0b, %0d descriptors queued", cycle, what, err, status[6:4]);

      // Drain the queue in order
      tick(3);
      frame_end = 1'b1;
      tick(1);
      frame_end = 1'b0;
      tick(2);
      apb_write(REG_ROW_CREDIT, 32'd200);
      for (int i = 1; i < 4; i++) begin
        issue_queued(GOOD_LUMA + 32'h0001_0000 * i, 32'h0, 32'h0, 1'b0, $sformatf(
                     "%s, descriptor %0d", what, i));
      end
      if (offset >= 0)
        issue_queued(GOOD_LUMA + 32'h0004_0000, 32'h0, 32'h0, 1'b0, {what, ", pushed descriptor"});
      expect_reg(REG_DESC_LEVEL, 32'd0, {what, ": queue empty after the drain"});
      start_count = go_count;
      @(negedge clk);
      frame_req = 1'b1;
      tick(12);
      frame_req = 1'b0;
      check(go_count == start_count, $sformatf("%s: frame started from an empty queue", what));
    end
  endtask

  initial begin
    $display("[%0d] tb_ctl starting", cycle);
    load_table();
    ref_reset();
    do_reset();
    test_reset_values();
    test_read_write();
    test_irq();
    test_queue();
    test_frames();
    test_config_errors();
    test_refresh();
    test_map_config();
    test_map_queue();
    test_credit();
    test_reset_toggle_high();
    test_reset_mid_traffic();
    test_ring();
    test_irq_clear_race();
    test_enable_ring();
    test_push_at_take();
    tick(5);
    $display("[%0d] %0d checks, %0d errors", cycle, checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d of %0d checks failed", errors, checks);
    $finish;
  end

  // Stop at the first error on +stop_on_error
  tb_stop_on_error u_stop_on_error (.i_failed(errors != 0));

endmodule
