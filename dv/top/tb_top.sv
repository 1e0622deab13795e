// Top-level testbench
`timescale 1ns / 1ps
module tb_top;
  import pv_pkg::*;

  localparam int unsigned MEM_BYTES = 1 << 24;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic mem_rst_n = 1'b0;

  always #1.25 clk = ~clk;

  // DUT ports
  logic                  psel = 1'b0;
  logic                  penable = 1'b0;
  logic                  pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic [APB_DATA_W-1:0] pwdata = '0;
  logic [3:0]            pstrb = '0;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic [AXI_ID_W-1:0]   awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0]  awlen;
  logic [2:0]            awsize;
  logic [1:0]            awburst;
  logic                  awlock;
  logic [3:0]            awcache;
  logic [2:0]            awprot;
  logic                  awvalid;
  logic                  awready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  wvalid;
  logic                  wready;
  logic [AXI_ID_W-1:0]   bid;
  logic [1:0]            bresp;
  logic                  bvalid;
  logic                  bready;
  logic [AXI_ID_W-1:0]   arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0]  arlen;
  logic [2:0]            arsize;
  logic [1:0]            arburst;
  logic                  arlock;
  logic [3:0]            arcache;
  logic [2:0]            arprot;
  logic                  arvalid;
  logic                  arready;
  logic [AXI_ID_W-1:0]   rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0]            rresp;
  logic                  rlast;
  logic                  rvalid;
  logic                  rready;
  logic                  row_toggle = 1'b0;
  logic                  irq;

  pv_top dut (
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
    .o_axi_awid      (awid),
    .o_axi_awaddr    (awaddr),
    .o_axi_awlen     (awlen),
    .o_axi_awsize    (awsize),
    .o_axi_awburst   (awburst),
    .o_axi_awlock    (awlock),
    .o_axi_awcache   (awcache),
    .o_axi_awprot    (awprot),
    .o_axi_awvalid   (awvalid),
    .i_axi_awready   (awready),
    .o_axi_wdata     (wdata),
    .o_axi_wstrb     (wstrb),
    .o_axi_wlast     (wlast),
    .o_axi_wvalid    (wvalid),
    .i_axi_wready    (wready),
    .i_axi_bid       (bid),
    .i_axi_bresp     (bresp),
    .i_axi_bvalid    (bvalid),
    .o_axi_bready    (bready),
    .o_axi_arid      (arid),
    .o_axi_araddr    (araddr),
    .o_axi_arlen     (arlen),
    .o_axi_arsize    (arsize),
    .o_axi_arburst   (arburst),
    .o_axi_arlock    (arlock),
    .o_axi_arcache   (arcache),
    .o_axi_arprot    (arprot),
    .o_axi_arvalid   (arvalid),
    .i_axi_arready   (arready),
    .i_axi_rid       (rid),
    .i_axi_rdata     (rdata),
    .i_axi_rresp     (rresp),
    .i_axi_rlast     (rlast),
    .i_axi_rvalid    (rvalid),
    .o_axi_rready    (rready),
    .i_isp_row_toggle(row_toggle),
    .o_irq           (irq)
  );

  tb_axi_mem #(
    .MEM_BYTES(MEM_BYTES)
  ) u_mem (
    .clk       (clk),
    .rst_n     (mem_rst_n),
    .port_rst_n(rst_n),
    .awid      (awid),
    .awaddr    (awaddr),
    .awlen     (awlen),
    .awsize    (awsize),
    .awburst   (awburst),
    .awvalid   (awvalid),
    .awready   (awready),
    .wdata     (wdata),
    .wstrb     (wstrb),
    .wlast     (wlast),
    .wvalid    (wvalid),
    .wready    (wready),
    .bid       (bid),
    .bresp     (bresp),
    .bvalid    (bvalid),
    .bready    (bready),
    .arid      (arid),
    .araddr    (araddr),
    .arlen     (arlen),
    .arsize    (arsize),
    .arburst   (arburst),
    .arvalid   (arvalid),
    .arready   (arready),
    .rid       (rid),
    .rdata     (rdata),
    .rresp     (rresp),
    .rlast     (rlast),
    .rvalid    (rvalid),
    .rready    (rready)
  );

  // Case parameters
  string case_dir = ".";
  string out_dir = ".";
  int unsigned num_frames = 1;
  int unsigned mb_rows = 9;
  longint unsigned src_base = 64'h0010_0000;
  longint unsigned frame_bytes = 0;
  longint unsigned luma_bytes = 0;
  longint unsigned rec_base[3];
  longint unsigned rec_bytes = 0;
  longint unsigned ring_base = 64'h00F0_0000;
  longint unsigned ring_size = 64'h0001_0000;
  int unsigned row_gap = 0;
  int unsigned slow_frame = 0;
  int unsigned slow_row = 0;
  int unsigned slow_gap = 0;
  longint unsigned max_cycles = 64'd50_000_000;
  longint unsigned reset_at = 0;
  int unsigned toggle_high = 0;
  int unsigned force_idr_mask = 0;
  int unsigned extra_frames = 0;
  int unsigned change_at = 0;
  string change_list = "";
  int unsigned change_frames[$];
  string change_files[$];
  logic [31:0] irq_enable = 32'hFE;
  string frame_list = "";
  longint unsigned list_luma[$];
  longint unsigned list_chroma[$];
  int unsigned list_rows[$];
  longint unsigned list_rec_bytes[$];
  int unsigned irq_check = 0;
  int unsigned ring_near_full = 0;
  string meet_list = "";
  int unsigned meet_frame[$];
  int unsigned meet_cause[$];
  int unsigned meet_cycles[$];
  int unsigned meet_repeat[$];
  int unsigned meet_phase[$];
  int unsigned bad_desc = 0;
  int unsigned hold_from = 0;
  string start_list = "";
  int unsigned start_frame[$];
  int start_offset[$];
  string start_file[$];
  string map_list = "";
  longint unsigned map_base = 64'h00C0_0000;
  longint unsigned map_addr[$];
  logic map_en[$];
  int unsigned desc_level_max = 0;
  string enable_list = "";
  int unsigned enable_frame[$];
  longint unsigned enable_ring_base[$];
  longint unsigned enable_ring_size[$];
  bit dumped[int unsigned];
  longint unsigned drained = 0;

  longint unsigned cycle = 0;
  int unsigned pushed = 0;
  int unsigned generation = 0;
  int unsigned failures = 0;
  int timing_fd;
  int events_fd;

  always @(posedge clk) cycle <= cycle + 1;

  // Watchdog
  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  task automatic check(logic ok, string what);
    if (!ok) begin
      $display("CHECK FAILED at cycle %0d: %s", cycle, what);
      failures++;
    end
  endtask

  // Open an input file, stopping the test if it is missing
  function automatic int open_input(string path, string mode = "r");
    int fd;
    fd = $fopen(path, mode);
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s", path);
      $finish;
    end
    return fd;
  endfunction

  // Per-frame source, rows and reconstruction size
  function automatic longint unsigned frame_luma(int unsigned frame);
    if (frame_list != "") return list_luma[frame];
    return src_base + (frame % num_frames) * frame_bytes;
  endfunction

  function automatic longint unsigned frame_chroma(int unsigned frame);
    if (frame_list != "") return list_chroma[frame];
    return src_base + (frame % num_frames) * frame_bytes + luma_bytes;
  endfunction

  function automatic int unsigned frame_rows(int unsigned frame);
    if (frame_list != "") return list_rows[frame];
    return mb_rows;
  endfunction

  function automatic longint unsigned frame_rec_bytes(int unsigned frame);
    if (frame_list != "") return list_rec_bytes[frame];
    return rec_bytes;
  endfunction

  // Descriptor map fields; a map address that is not a multiple of 128 makes the frame rejected
  function automatic logic frame_map_en(int unsigned frame);
    return frame < map_en.size() ? map_en[frame] : 1'b0;
  endfunction

  function automatic logic frame_rejected(int unsigned frame);
    return frame_map_en(frame) && map_addr[frame] % MAP_ROW_BYTES != 0;
  endfunction

  // Index of the ENABLE write that starts a frame, or -1 when the frame is queued with ENABLE set
  function automatic int enable_index(int unsigned frame);
    foreach (enable_frame[k]) if (enable_frame[k] == frame) return k;
    return -1;
  endfunction

  // Reconstruction buffer of a frame, counting the frames that start after reset
  function automatic longint unsigned frame_rec_base(int unsigned frame);
    int unsigned started;
    started = 0;
    for (int unsigned k = 0; k < frame; k++) if (!frame_rejected(k)) started++;
    return rec_base[started % 3];
  endfunction

  task automatic dump_frame(int unsigned frame);
    if (frame_rejected(frame) || dumped.exists(frame)) return;
    dump_memory($sformatf("%s/rec_%0d.bin", out_dir, frame), frame_rec_base(frame), frame_rec_bytes(frame));
    dumped[frame] = 1'b1;
  endtask

  task automatic read_frame_list(string path);
    int fd;
    longint unsigned luma;
    longint unsigned chroma;
    int unsigned rows;
    longint unsigned bytes;
    fd = open_input(path);
    while ($fscanf(fd, "%h %h %d %d\n", luma, chroma, rows, bytes) == 4) begin
      list_luma.push_back(luma);
      list_chroma.push_back(chroma);
      list_rows.push_back(rows);
      list_rec_bytes.push_back(bytes);
    end
    $fclose(fd);
    $display("tb: %0d frames listed in %s", list_luma.size(), path);
  endtask

  // Read the register files to apply before given frames, one frame and file name a line
  task automatic read_change_list(string path);
    int fd;
    int unsigned frame;
    string name;
    fd = open_input(path);
    while ($fscanf(fd, "%d %s\n", frame, name) == 2) begin
      change_frames.push_back(frame);
      change_files.push_back(name);
    end
    $fclose(fd);
    $display("tb: %0d register changes listed in %s", change_frames.size(), path);
  endtask

  // Read the clear windows, one a line: first frame, cause, cycles, windows and phase
  task automatic read_meet_list(string path);
    int fd;
    int unsigned frame;
    int unsigned cause;
    int unsigned cycles;
    int unsigned windows;
    int unsigned phase;
    fd = open_input(path);
    while ($fscanf(fd, "%d %d %d %d %d\n", frame, cause, cycles, windows, phase) == 5) begin
      if (cause >= 8) begin
        $display("TEST FAILED: cause %0d in %s is not an interrupt cause", cause, path);
        $finish;
      end
      meet_frame.push_back(frame);
      meet_cause.push_back(cause);
      meet_cycles.push_back(cycles);
      meet_repeat.push_back(windows);
      meet_phase.push_back(phase);
    end
    $fclose(fd);
    $display("tb: %0d clear windows listed in %s", meet_frame.size(), path);
  endtask

  // Read the writes timed against a frame start: frame, cycle offset from the start and file
  task automatic read_start_list(string path);
    int fd;
    int unsigned frame;
    int offset;
    string name;
    fd = open_input(path);
    while ($fscanf(fd, "%d %d %s\n", frame, offset, name) == 3) begin
      start_frame.push_back(frame);
      start_offset.push_back(offset);
      start_file.push_back(name);
    end
    $fclose(fd);
    $display("tb: %0d writes at a frame start listed in %s", start_frame.size(), path);
  endtask

  // Read the frames started by setting ENABLE, one a line: frame, RING_BASE and RING_SIZE
  task automatic read_enable_list(string path);
    int fd;
    int unsigned frame;
    longint unsigned base;
    longint unsigned size;
    fd = open_input(path);
    while ($fscanf(fd, "%d %h %h\n", frame, base, size) == 3) begin
      enable_frame.push_back(frame);
      enable_ring_base.push_back(base);
      enable_ring_size.push_back(size);
    end
    $fclose(fd);
    $display("tb: %0d frames started by ENABLE listed in %s", enable_frame.size(), path);
  endtask

  // Read the map field of every descriptor, one a line: DESC_MAP value and MAP_EN
  task automatic read_map_list(string path);
    int fd;
    longint unsigned address;
    int unsigned enable;
    fd = open_input(path);
    while ($fscanf(fd, "%h %d\n", address, enable) == 2) begin
      map_addr.push_back(address);
      map_en.push_back(enable != 0);
    end
    $fclose(fd);
    $display("tb: %0d descriptor maps listed in %s", map_addr.size(), path);
  endtask

  // APB transfers, driven on the falling edge
  task automatic apb_access(input logic write, input logic [APB_ADDR_W-1:0] address,
                            input logic [31:0] data, output logic [31:0] rd, output logic err);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    while (!pready) @(negedge clk);
    rd = prdata;
    err = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(input logic [APB_ADDR_W-1:0] address, input logic [31:0] data);
    logic [31:0] rd;
    logic err;
    apb_access(1'b1, address, data, rd, err);
    check(!err, $sformatf("PSLVERR on write to %h", address));
  endtask

  task automatic apb_read(input logic [APB_ADDR_W-1:0] address, output logic [31:0] data);
    logic err;
    apb_access(1'b0, address, 32'h0, data, err);
    check(!err, $sformatf("PSLVERR on read of %h", address));
  endtask

  // Clamp every model memory address before the access, because Verilator may read the array
  // before it applies a guard around the read
  function automatic int unsigned mem_index(longint unsigned address);
    return address < longint'(MEM_BYTES) ? 32'(address) : 0;
  endfunction

  function automatic logic [7:0] mem_byte(longint unsigned address);
    return address < longint'(MEM_BYTES) ? u_mem.mem[mem_index(address)] : 8'h00;
  endfunction

  // Load a binary file into model memory
  task automatic load_file(string path, longint unsigned base);
    int fd;
    int value;
    longint unsigned addr;
    fd = open_input(path, "rb");
    addr = base;
    value = $fgetc(fd);
    while (value >= 0) begin
      if (addr < longint'(MEM_BYTES)) u_mem.mem[mem_index(addr)] = 8'(value);
      addr++;
      value = $fgetc(fd);
    end
    $fclose(fd);
    $display("tb: loaded %0d bytes of %s at %h", addr - base, path, base);
  endtask

  task automatic dump_memory(string path, longint unsigned base, longint unsigned bytes);
    int fd;
    fd = $fopen(path, "wb");
    for (longint unsigned i = 0; i < bytes; i++) $fwrite(fd, "%c", mem_byte(base + i));
    $fclose(fd);
  endtask

  // Apply the register writes of a file
  task automatic program_registers(string name = "regs.txt");
    int fd;
    int count;
    logic [31:0] address;
    logic [31:0] data;
    fd = $fopen({case_dir, "/", name}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s", name);
      $finish;
    end
    while ($fscanf(fd, "%h %h\n", address, data) == 2) begin
      apb_write(APB_ADDR_W'(address), data);
      count++;
    end
    $fclose(fd);
    $display("tb: cycle %0d wrote %0d registers from %s", cycle, count, name);
  endtask

  // Copy committed bytes out of the ring
  task automatic drain_ring(int stream_fd, ref logic [31:0] rdptr, input logic [31:0] wrptr);
    while (rdptr != wrptr) begin
      check(!u_mem.poisoned.exists(ring_base + rdptr), $sformatf("ring byte %h published after a failed write", rdptr));
      $fwrite(stream_fd, "%c", mem_byte(ring_base + rdptr));
      drained++;
      rdptr = (rdptr + 1 == 32'(ring_size)) ? 0 : rdptr + 1;
    end
  endtask

  // Log and clear interrupt causes
  task automatic poll_interrupts(logic [31:0] frames_done);
    logic [31:0] status;
    logic [31:0] info;
    apb_read(REG_IRQ_STATUS, status);
    if (status == 0) return;
    if ((status & ~32'(1 << IRQ_ROW_DONE)) != 0) begin
      apb_read(REG_ERROR_INFO, info);
      repeat (2) @(posedge clk);
      if ((status & irq_enable) != 0) check(irq == 1'b1, $sformatf("o_irq low with IRQ_STATUS %h", status));
      $fwrite(events_fd, "IRQ %0d %h %h %0d\n", cycle, status, info, frames_done);
      $display("tb: cycle %0d IRQ_STATUS %h ERROR_INFO %h", cycle, status, info);
    end
    apb_write(REG_IRQ_STATUS, status);
  endtask

  // Follow IRQ_ENABLE as the block takes it, and count o_irq pulses while ROW_DONE is cleared
  logic [31:0] enable_after = '0;
  logic [31:0] enable_before = '0;
  logic row_clear_after = 1'b0;
  logic row_clear_before = 1'b0;
  logic irq_seen = 1'b0;
  int unsigned hammer_active = 0;
  int unsigned irq_rises = 0;
  int unsigned clears_survived = 0;
  logic [31:0] hammer_count = '0;
  logic [3:0] walked = '0;

  always @(posedge clk) begin
    // o_irq sampled here was registered at the last edge from the state after the edge before
    if (rst_n && irq && enable_before == 0) check(1'b0, "o_irq high while every cause is masked");
    if (hammer_active != 0 && irq && !irq_seen) irq_rises++;
    if (hammer_active != 0 && irq && row_clear_before) clears_survived++;
    irq_seen = irq;

    // Shift the writes the block took at this edge
    enable_before = enable_after;
    row_clear_before = row_clear_after;
    row_clear_after = psel && penable && pready && pwrite && paddr == REG_IRQ_STATUS && pwdata[IRQ_ROW_DONE];
    if (!rst_n) enable_after = '0;
    else if (psel && penable && pready && pwrite && paddr == REG_IRQ_ENABLE) enable_after = pwdata;
  end

  // Walk one set cause through masked, unmasked, cleared and masked again
  task automatic irq_walk(int unsigned cause, logic [31:0] status, int stream_fd, ref logic [31:0] rdptr);
    logic [31:0] value;
    logic [31:0] wrptr;
    logic [31:0] previous;
    logic [31:0] latest;
    logic [APB_ADDR_W-1:0] counter;
    int unsigned faults;
    logic fell;

    check(irq == 1'b0, $sformatf("o_irq high with cause %0d set and masked", cause));

    // Unmask and expect o_irq one cycle after the write
    apb_write(REG_IRQ_ENABLE, 32'(1 << cause));
    check(irq == 1'b0, $sformatf("o_irq rose in the cycle cause %0d was unmasked", cause));
    @(negedge clk);
    check(irq == 1'b1, $sformatf("o_irq low one cycle after cause %0d was unmasked", cause));
    apb_read(REG_IRQ_ENABLE, value);
    check(value == 32'(1 << cause), $sformatf("IRQ_ENABLE reads %h after writing cause %0d", value, cause));

    // Empty the ring first, so that the near-full condition cannot set the bit again
    if (cause == IRQ_RING_NEAR_FULL) begin
      apb_read(REG_RING_WRPTR, wrptr);
      drain_ring(stream_fd, rdptr, wrptr);
      apb_write(REG_RING_RDPTR, rdptr);
      repeat (2) @(negedge clk);
    end

    // Clear with write-one and expect o_irq to fall one cycle later
    counter = (cause == IRQ_ROW_DONE) ? REG_ROW_DONE_COUNT : (cause == IRQ_FRAME_DONE) ? REG_FRAME_COUNT : REG_RING_WRPTR;
    apb_read(counter, previous);
    faults = u_mem.rd_failed + u_mem.wr_failed;
    apb_write(REG_IRQ_STATUS, 32'(1 << cause));
    check(irq == 1'b1, $sformatf("o_irq fell in the cycle cause %0d was cleared", cause));
    @(negedge clk);
    fell = !irq;
    apb_read(REG_IRQ_STATUS, value);
    apb_read(counter, latest);

    // Expect the bit clear unless the cause fired again in the meantime
    if (previous == latest && faults == u_mem.rd_failed + u_mem.wr_failed) begin
      check(fell, $sformatf("o_irq high one cycle after cause %0d was cleared", cause));
      check(!value[cause], $sformatf("cause %0d still set after write-one-to-clear", cause));
    end else if (!fell) begin
      check(value[cause], $sformatf("o_irq high after the clear of cause %0d, which reads clear", cause));
    end
    check((value & status & ~32'(1 << cause)) == (status & ~32'(1 << cause)),
          $sformatf("clearing cause %0d changed IRQ_STATUS from %h to %h", cause, status, value));

    // Mask again
    apb_write(REG_IRQ_ENABLE, 32'h0);
    @(negedge clk);
    check(irq == 1'b0, $sformatf("o_irq high one cycle after cause %0d was masked", cause));
    $display("tb: cycle %0d cause %0d walked: masked, unmasked, cleared (IRQ_STATUS %h then %h)", cycle, cause, status,
             value);
  endtask

  // Read, log and clear causes, and walk each of the first four causes once
  task automatic irq_service(logic [31:0] frames_done, int stream_fd, ref logic [31:0] rdptr);
    logic [31:0] status;
    logic [31:0] info;
    apb_read(REG_IRQ_STATUS, status);
    if (status == 0) return;
    if ((status & ~32'(1 << IRQ_ROW_DONE)) != 0) begin
      apb_read(REG_ERROR_INFO, info);
      $fwrite(events_fd, "IRQ %0d %h %h %0d\n", cycle, status, info, frames_done);
      $display("tb: cycle %0d IRQ_STATUS %h ERROR_INFO %h", cycle, status, info);
    end
    if (hammer_active != 0) begin
      apb_write(REG_IRQ_STATUS, status & ~32'(1 << IRQ_ROW_DONE));
      return;
    end
    for (int unsigned cause = 0; cause < 4; cause++) begin
      if (status[cause] && !walked[cause]) begin
        irq_walk(cause, status, stream_fd, rdptr);
        walked[cause] = 1'b1;
        status[cause] = 1'b0;
      end
    end
    apb_write(REG_IRQ_STATUS, status);
  endtask

  // Enable ROW_DONE alone for the clear phase. Retry the count if a slice lands between the reads
  task automatic irq_hammer_start();
    logic [31:0] first;
    do begin
      apb_read(REG_ROW_DONE_COUNT, first);
      apb_write(REG_IRQ_STATUS, 32'(1 << IRQ_ROW_DONE));
      apb_read(REG_ROW_DONE_COUNT, hammer_count);
    end while (first != hammer_count);
    hammer_active = 1;
    apb_write(REG_IRQ_ENABLE, 32'(1 << IRQ_ROW_DONE));
    $display("tb: cycle %0d clearing ROW_DONE in every other cycle from %0d slices on", cycle, hammer_count);
  endtask

  // Write one to the given bits in every other cycle
  task automatic irq_clear_burst(logic [31:0] bits, int unsigned cycles);
    @(negedge clk);
    pwrite = 1'b1;
    paddr = REG_IRQ_STATUS;
    pwdata = bits;
    pstrb = 4'hF;
    repeat (cycles / 2) begin
      psel = 1'b1;
      penable = 1'b0;
      @(negedge clk);
      penable = 1'b1;
      @(negedge clk);
    end
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // Check one o_irq pulse per slice, including slices that met a clear in the same cycle
  task automatic irq_hammer_finish();
    logic [31:0] slices;
    irq_clear_burst(32'(1 << IRQ_ROW_DONE), 8);
    apb_read(REG_ROW_DONE_COUNT, slices);
    hammer_active = 0;
    apb_write(REG_IRQ_ENABLE, 32'h0);
    $display("tb: %0d slices while clearing ROW_DONE, %0d o_irq pulses, %0d set in the cycle of a clear",
             slices - hammer_count, irq_rises, clears_survived);
    check(walked == 4'hF, $sformatf("causes walked %b, four expected", walked));
    check(slices - hammer_count > 0, "no slice committed while ROW_DONE was being cleared");
    check(irq_rises == slices - hammer_count,
          $sformatf("%0d o_irq pulses for %0d slices", irq_rises, slices - hammer_count));
    check(clears_survived > 0, "no ROW_DONE event fell in the cycle of a clear");
  endtask

  // Follow the clears of the cause under test, and count o_irq pulses and clears an event survived
  logic [31:0] meet_mask = '0;
  logic meet_clear_after = 1'b0;
  logic meet_clear_before = 1'b0;
  logic meet_irq_seen = 1'b0;
  int unsigned meet_active = 0;
  int unsigned meet_rises = 0;
  int unsigned meet_met = 0;
  longint unsigned meet_first_rise = 0;
  int unsigned meet_events[8];
  int unsigned meet_pulses[8];
  int unsigned meet_survived[8];
  int unsigned meet_windows[8];

  always @(posedge clk) begin
    if (meet_active != 0 && irq && !meet_irq_seen) begin
      meet_rises++;
      if (meet_first_rise == 0) meet_first_rise = cycle;
    end
    if (meet_active != 0 && irq && meet_clear_before) meet_met++;
    meet_irq_seen = irq;
    meet_clear_before = meet_clear_after;
    meet_clear_after = psel && penable && pready && pwrite && paddr == REG_IRQ_STATUS && (pwdata & meet_mask) != 0;
  end

  // Count the events of one cause from a source other than IRQ_STATUS
  task automatic meet_count(int unsigned cause, output longint unsigned count);
    logic [31:0] value;
    case (cause)
      IRQ_ROW_DONE: begin
        apb_read(REG_ROW_DONE_COUNT, value);
        count = value;
      end
      IRQ_FRAME_DONE, IRQ_CONFIG_ERROR: begin
        apb_read(REG_FRAME_COUNT, value);
        count = value;
      end
      IRQ_BUS_ERROR: count = u_mem.rd_failed + u_mem.wr_failed;
      IRQ_FRAME_ABANDONED: count = u_mem.wr_failed;
      default: count = 0;
    endcase
  endtask

  // Unmask one cause alone and clear it in every other cycle, then match its pulses to its events
  task automatic irq_meet_window(int unsigned index, int stream_fd, ref logic [31:0] rdptr);
    int unsigned cause;
    longint unsigned previous;
    longint unsigned opening;
    longint unsigned closing;
    longint unsigned expected;
    logic [31:0] wrptr;
    logic [31:0] used;
    logic [31:0] info;
    cause = meet_cause[index];
    for (int unsigned window = 0; window < meet_repeat[index]; window++) begin
      // Empty the ring, so the near-full threshold is crossed at most once in the window
      apb_read(REG_RING_WRPTR, wrptr);
      drain_ring(stream_fd, rdptr, wrptr);
      apb_write(REG_RING_RDPTR, rdptr);

      // Clear the cause and take its count, again if an event falls between the reads
      do begin
        meet_count(cause, previous);
        apb_write(REG_IRQ_STATUS, 32'(1 << cause));
        meet_count(cause, opening);
      end while (previous != opening);
      apb_read(REG_RING_WRPTR, wrptr);
      used = (wrptr >= rdptr) ? wrptr - rdptr : wrptr + 32'(ring_size) - rdptr;
      if (cause == IRQ_RING_NEAR_FULL) check(used < ring_near_full, $sformatf("ring holds %0d bytes as a clear window opens", used));

      // Clear in every other cycle, on even or odd cycles of the run whatever came before
      meet_mask = 32'(1 << cause);
      meet_rises = 0;
      meet_met = 0;
      meet_first_rise = 0;
      meet_active = 1;
      apb_write(REG_IRQ_ENABLE, 32'(1 << cause));
      while (cycle % 2 != longint'(meet_phase[index])) @(negedge clk);
      irq_clear_burst(32'(1 << cause), meet_cycles[index]);

      // Close the window and count what happened in it
      meet_count(cause, closing);
      apb_read(REG_RING_WRPTR, wrptr);
      apb_write(REG_IRQ_ENABLE, 32'h0);
      repeat (3) @(posedge clk);
      meet_active = 0;
      meet_mask = '0;
      case (cause)
        IRQ_RING_NEAR_FULL: begin
          used = (wrptr >= rdptr) ? wrptr - rdptr : wrptr + 32'(ring_size) - rdptr;
          expected = (used >= ring_near_full) ? 1 : 0;
        end
        IRQ_CONFIG_ERROR: expected = (bad_desc != 0 && opening <= num_frames && closing > num_frames) ? 1 : 0;
        default: expected = closing - opening;
      endcase

      // Take the pulses as they come for a late read, whose deadline misses cannot be counted here
      if (cause == IRQ_DEADLINE_MISS) expected = 0;
      else
        check(meet_rises == expected,
              $sformatf("cause %0d: %0d o_irq pulses for %0d events in a clear window", cause, meet_rises, expected));
      meet_events[cause] += 32'(expected);
      meet_pulses[cause] += meet_rises;
      meet_survived[cause] += meet_met;
      meet_windows[cause]++;
      $display(
          "tb: cycle %0d cause %0d clear window %0d: %0d events, %0d o_irq pulses, %0d in the cycle of a clear, first o_irq rise at cycle %0d",
          cycle, cause, window, expected, meet_rises, meet_met, meet_first_rise);

      // Log an error cause seen in the window, which the clears kept from the interrupt poll
      if (cause >= IRQ_BUS_ERROR && meet_rises != 0) begin
        apb_read(REG_ERROR_INFO, info);
        apb_read(REG_FRAME_COUNT, wrptr);
        $fwrite(events_fd, "IRQ %0d %h %h %0d\n", meet_first_rise, 32'(1 << cause), info, wrptr);
      end
    end
    apb_write(REG_IRQ_ENABLE, irq_enable);
  endtask

  // Check that every cause under test had events. The runner runs the clears at both parities and
  // checks there that an event met one, because a single event meets a clear at one parity only.
  task automatic irq_meet_finish();
    for (int unsigned cause = 0; cause < 8; cause++) begin
      if (meet_windows[cause] == 0) continue;
      if (cause == IRQ_DEADLINE_MISS)
        $display("tb: meet cause %0d: %0d events, %0d o_irq pulses, %0d in the cycle of a clear, events not counted",
                 cause, meet_events[cause], meet_pulses[cause], meet_survived[cause]);
      else
        $display("tb: meet cause %0d: %0d events, %0d o_irq pulses, %0d in the cycle of a clear", cause,
                 meet_events[cause], meet_pulses[cause], meet_survived[cause]);
      if (cause == IRQ_DEADLINE_MISS)
        check(meet_pulses[cause] > 0, $sformatf("no o_irq pulse of cause %0d in its clear windows", cause));
      else check(meet_events[cause] > 0, $sformatf("no event of cause %0d in its clear windows", cause));
    end
  endtask

  // Internal signals of the log
  pv_strobe_t  probe_s1;
  pv_strobe_t  probe_s2;
  pv_strobe_t  probe_s3;
  pv_strobe_t  probe_s4;
  logic        probe_frame_start;
  logic        probe_row_done;
  pv_mb_bins_t probe_bins;
  pv_mb_rec_t  probe_rec;

`ifdef PV_GATE
  // Take them from the bit nets of the synthesized netlist
  `include "gate_probes.svh"
`else
  assign probe_s1 = dut.s1_strobe;
  assign probe_s2 = dut.s2_strobe;
  assign probe_s3 = dut.s3_strobe;
  assign probe_s4 = dut.s4_strobe;
  assign probe_frame_start = dut.frame_start;
  assign probe_row_done = dut.bs_row_done;
  assign probe_bins = dut.u_slot.mb_bins;
  assign probe_rec = dut.mb_rec;
`endif

  // Count frame starts, and catch the cycle in which a write timed against one is taken
  int unsigned starts_seen = 0;
  longint unsigned last_start = 0;
  int unsigned released = 0;
  int unsigned start_delay = 0;
  logic start_armed = 1'b0;
  logic [APB_ADDR_W-1:0] start_address = '0;
  longint unsigned start_write_cycle = 0;

  always @(posedge clk) begin
    if (rst_n && probe_frame_start) begin
      starts_seen++;
      last_start = cycle;
    end
    if (start_armed && psel && penable && pready && pwrite && paddr == start_address) start_write_cycle = cycle;
  end

  // Toggle the first row of a held frame, which starts it, and time a write against that start
  task automatic release_frame(int unsigned frame);
    int index;
    int fd;
    int lead;
    int unsigned seen;
    longint unsigned toggled;
    longint unsigned waited;
    logic [31:0] address;
    logic [31:0] data;
    index = -1;
    foreach (start_frame[k]) if (start_frame[k] == frame) index = k;

    // Let the previous frame drain, so only the toggle holds this one back
    repeat (4000) @(posedge clk);
    lead = 0;
    if (index >= 0) begin
      fd = $fopen({case_dir, "/", start_file[index]}, "r");
      if (fd == 0 || $fscanf(fd, "%h %h\n", address, data) != 2) begin
        $display("TEST FAILED: cannot read %s", start_file[index]);
        $finish;
      end
      $fclose(fd);
      lead = int'(start_delay) + start_offset[index];
      check(start_delay != 0, $sformatf("frame %0d: no start delay measured before the timed write", frame));
      check(lead >= 2, $sformatf("frame %0d: the timed write would come %0d cycles after the toggle", frame, lead));
    end
    seen = starts_seen;

    @(posedge clk);
    row_toggle <= ~row_toggle;
    toggled = cycle;
    $fwrite(timing_fd, "TOGGLE %0d 0 %0d\n", frame, cycle);
    released = frame + 1;

    // Drive the write so that it is taken exactly lead cycles after the toggle
    if (index >= 0 && lead >= 2) begin
      start_address = APB_ADDR_W'(address);
      start_write_cycle = 0;
      start_armed = 1'b1;
      repeat (lead - 2) @(posedge clk);
      @(negedge clk);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b1;
      paddr = APB_ADDR_W'(address);
      pwdata = data;
      pstrb = 4'hF;
      @(negedge clk);
      penable = 1'b1;
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
    end

    // Wait for the start and compare its delay with the first held frame's
    waited = 0;
    while (starts_seen == seen && waited < 100000) begin
      @(posedge clk);
      waited++;
    end
    check(starts_seen != seen, $sformatf("frame %0d did not start after its first row", frame));
    if (start_delay == 0) start_delay = 32'(last_start - toggled);
    check(last_start - toggled == longint'(start_delay),
          $sformatf("frame %0d started %0d cycles after its first row, %0d before", frame, last_start - toggled,
                    start_delay));
    $display("tb: cycle %0d frame %0d started %0d cycles after its first row", cycle, frame, last_start - toggled);
    if (index >= 0) begin
      start_armed = 1'b0;
      check(start_write_cycle != 0 && longint'(start_write_cycle) - longint'(last_start) == longint'(start_offset[index]),
            $sformatf("frame %0d: write taken at cycle %0d, start at %0d", frame, start_write_cycle, last_start));
      $fwrite(timing_fd, "STARTWRITE %0d %0d %0d %h\n", frame, start_write_cycle, last_start, address);
      $display("tb: cycle %0d write to %h taken at cycle %0d, frame %0d started at %0d", cycle, address,
               start_write_cycle, frame, last_start);
    end
  endtask

  // ISP row announcements
  initial begin : isp
    int unsigned my_generation;
    forever begin
      wait (generation != 0);
      my_generation = generation;
      for (int unsigned frame = 0; frame < num_frames + extra_frames + bad_desc && my_generation == generation; frame++) begin
        wait (pushed > frame || my_generation != generation);
        if (enable_index(frame) >= 0) continue;
        for (int unsigned row = 0; row < frame_rows(frame) && my_generation == generation; row++) begin
          if (row == 0 && hold_from != 0 && frame >= hold_from) begin
            wait (released > frame || my_generation != generation);
            continue;
          end
          // Hold back one row when asked
          if (slow_gap != 0 && frame == slow_frame && row == slow_row) repeat (slow_gap) @(posedge clk);
          else repeat ((row_gap > 8) ? row_gap : 8) @(posedge clk);
          if (my_generation == generation) begin
            row_toggle <= ~row_toggle;
            if (timing_fd != 0) $fwrite(timing_fd, "TOGGLE %0d %0d %0d\n", frame, row, cycle);
          end
        end
      end
      wait (my_generation != generation);
    end
  end

  // Stage entry, row completion and bin count log
  always @(posedge clk) begin
    if (rst_n && timing_fd != 0) begin
      if (probe_s1.start && !probe_s1.bubble) $fwrite(timing_fd, "S1 %0d %0d\n", probe_s1.mb_idx, cycle);
      if (probe_s2.start && !probe_s2.bubble) $fwrite(timing_fd, "S2 %0d %0d\n", probe_s2.mb_idx, cycle);
      if (probe_s3.start && !probe_s3.bubble) $fwrite(timing_fd, "S3 %0d %0d\n", probe_s3.mb_idx, cycle);
      if (probe_s4.start && !probe_s4.bubble) $fwrite(timing_fd, "S4 %0d %0d\n", probe_s4.mb_idx, cycle);
      if (probe_s1.start) $fwrite(timing_fd, "SLOT %0d\n", cycle);
      if (probe_frame_start) $fwrite(timing_fd, "FRAMESTART %0d\n", cycle);
      if (probe_row_done) $fwrite(timing_fd, "ROWDONE %0d\n", cycle);
      if (probe_bins.valid)
        $fwrite(timing_fd, "BINS %0d %0d %0d\n", probe_bins.mb_idx, probe_bins.bin_count, probe_bins.cycles);
      if (probe_rec.valid)
        $fwrite(timing_fd, "REC %0d kind %0d ref %0d cbp %0d qp %0d i16 %0d chroma %0d\n",
                probe_rec.mb_idx, probe_rec.kind, probe_rec.ref_idx[0], probe_rec.cbp, probe_rec.qp, probe_rec.i16_mode,
                probe_rec.chroma_mode);

      // Map bursts, with their beat count, and the last beat of each
      if (arvalid && arready && arid == AXI_ID_W'(RD_MAP))
        $fwrite(timing_fd, "MAPREAD %0d %h %0d\n", cycle, araddr, int'(arlen) + 1);
      if (rvalid && rready && rlast && rid == AXI_ID_W'(RD_MAP)) $fwrite(timing_fd, "MAPLAST %0d\n", cycle);
    end
  end

  // Wait until the bus has been quiet for the given number of cycles
  task automatic wait_quiet(int unsigned cycles);
    longint unsigned quiet;
    quiet = 0;
    while (quiet < cycles) begin
      @(posedge clk);
      quiet = (awvalid || wvalid || u_mem.bresp_queue.size() != 0) ? 0 : quiet + 1;
    end
  endtask

  // Drain an ended frame once its last NAL unit has landed, and log LAST_FRAME_BITS, RING_WRPTR and
  // the bytes drained so far.
  // The quiet period exceeds the row latency limit, and the drain repeats while a full ring held
  // writes back, so a late slice or filler cannot follow the read.
  task automatic settle_frame(int unsigned frame, int stream_fd, ref logic [31:0] rdptr);
    logic [31:0] wrptr;
    logic [31:0] bits;
    do begin
      wait_quiet(8000);
      apb_read(REG_RING_WRPTR, wrptr);
      drain_ring(stream_fd, rdptr, wrptr);
      apb_write(REG_RING_RDPTR, rdptr);
      wait_quiet(8000);
      apb_read(REG_RING_WRPTR, wrptr);
    end while (wrptr != rdptr);
    apb_read(REG_LAST_FRAME_BITS, bits);
    $fwrite(events_fd, "BITS %0d %0d %0d %0d\n", frame, bits, wrptr, drained);
    $display("tb: cycle %0d frame %0d settled, LAST_FRAME_BITS %0d, RING_WRPTR %0d", cycle, frame, bits, wrptr);
  endtask

  // Queue and credit a frame with ENABLE clear, move the ring and set ENABLE, which starts the frame.
  // At start-up the ring is written first and ENABLE is still clear from reset.
  task automatic enable_start(int unsigned frame, ref logic [31:0] rdptr);
    int index;
    index = enable_index(frame);
    if (frame != 0) begin
      apb_write(REG_CTRL, 32'h0);
      $display("tb: cycle %0d ENABLE cleared", cycle);
    end else begin
      apb_write(REG_RING_BASE, 32'(enable_ring_base[index]));
      apb_write(REG_RING_SIZE, 32'(enable_ring_size[index]));
      apb_write(REG_RING_RDPTR, 32'h0);
    end

    // Credit every row of the frame at once, then queue it
    apb_write(REG_ROW_CREDIT, frame_rows(frame));
    for (int unsigned row = 0; row < frame_rows(frame); row++)
      $fwrite(timing_fd, "TOGGLE %0d %0d %0d\n", frame, row, cycle);
    apb_write(REG_DESC_LUMA, 32'(frame_luma(frame)));
    apb_write(REG_DESC_CHROMA, 32'(frame_chroma(frame)));
    apb_write(REG_DESC_PUSH, 32'((force_idr_mask >> frame) & 1));
    pushed++;
    $display("tb: cycle %0d queued frame %0d with %0d rows credited", cycle, frame, frame_rows(frame));

    // Move the ring and start
    if (frame != 0) begin
      apb_write(REG_RING_BASE, 32'(enable_ring_base[index]));
      apb_write(REG_RING_SIZE, 32'(enable_ring_size[index]));
      apb_write(REG_RING_RDPTR, 32'h0);
    end
    apb_write(REG_CTRL, 32'h1);
    ring_base = enable_ring_base[index];
    ring_size = enable_ring_size[index];
    rdptr = 0;
    $display("tb: cycle %0d ENABLE set with the ring at %h, %0d bytes", cycle, ring_base, ring_size);
  endtask

  // Software: program, queue frames, drain the ring, collect reconstructions
  task automatic run_software(int stream_fd, output logic completed);
    logic [31:0] value;
    logic [31:0] wrptr;
    logic [31:0] rdptr;
    logic [31:0] frames_done;
    logic [31:0] last_frames_done;
    longint unsigned quiet;
    int unsigned total_frames;
    int unsigned meet_next;
    total_frames = num_frames + extra_frames;
    completed = 1'b0;
    meet_next = 0;
    released = hold_from;
    if (irq_check != 0) begin
      apb_read(REG_IRQ_STATUS, value);
      check(value == 0, $sformatf("IRQ_STATUS %h after reset", value));
      apb_read(REG_IRQ_ENABLE, value);
      check(value == 0, $sformatf("IRQ_ENABLE %h after reset", value));
      irq_enable = 0;
    end
    program_registers();
    if (ring_near_full != 0) apb_write(REG_RING_NEAR_FULL, ring_near_full);
    apb_write(REG_IRQ_ENABLE, irq_enable);
    apb_write(REG_RING_RDPTR, 32'h0);
    rdptr = 0;
    if (enable_index(0) >= 0) enable_start(0, rdptr);
    else apb_write(REG_CTRL, 32'h1);
    last_frames_done = 0;
    while (1) begin
      // With ENABLE cleared and set between frames, queue each frame once the one before has settled
      if (enable_frame.size() != 0) begin
        apb_read(REG_FRAME_COUNT, value);
        if (pushed < total_frames && value >= pushed) begin
          if (pushed > 0) settle_frame(pushed - 1, stream_fd, rdptr);
          if (enable_index(pushed) >= 0) begin
            // Save the last reconstruction of the run before the next run writes the buffers
            dump_frame(pushed - 1);
            enable_start(pushed, rdptr);
          end else begin
            apb_write(REG_DESC_LUMA, 32'(frame_luma(pushed)));
            apb_write(REG_DESC_CHROMA, 32'(frame_chroma(pushed)));
            apb_write(REG_DESC_PUSH, 32'((force_idr_mask >> pushed) & 1));
            pushed++;
            $display("tb: cycle %0d queued frame %0d", cycle, pushed - 1);
          end
        end
      end else if (pushed < total_frames) begin
        apb_read(REG_DESC_LEVEL, value);

        // Hold this descriptor until every earlier frame has started, so the new values apply from it on
        if (change_frames.size() != 0 && pushed == change_frames[0] && value[2:0] == 3'd0) begin
          program_registers(change_files[0]);
          void'(change_frames.pop_front());
          void'(change_files.pop_front());
          apb_read(REG_DESC_LEVEL, value);
        end
        if (value[2:0] < 3'd4 && !(change_frames.size() != 0 && pushed == change_frames[0])) begin
          apb_write(REG_DESC_LUMA, 32'(frame_luma(pushed)));
          apb_write(REG_DESC_CHROMA, 32'(frame_chroma(pushed)));
          if (pushed < map_addr.size()) apb_write(REG_DESC_MAP, 32'(map_addr[pushed]));
          apb_write(REG_DESC_PUSH, 32'((force_idr_mask >> pushed) & 1) | 32'(frame_map_en(pushed)) << DESC_PUSH_MAP_EN);
          pushed++;
          $display("tb: cycle %0d queued frame %0d", cycle, pushed - 1);

          // Note how full the queue got
          if (map_list != "") begin
            apb_read(REG_DESC_LEVEL, value);
            if (value[2:0] > desc_level_max) desc_level_max = value[2:0];
          end
        end
      end else if (bad_desc != 0 && pushed == total_frames) begin
        // Queue a last frame whose luma address is not a multiple of 128, which must be rejected
        apb_read(REG_DESC_LEVEL, value);
        if (value[2:0] < 3'd4) begin
          apb_write(REG_DESC_LUMA, 32'(frame_luma(0)) + 32'd64);
          apb_write(REG_DESC_CHROMA, 32'(frame_chroma(0)));
          apb_write(REG_DESC_PUSH, 32'h0);
          pushed++;
          $display("tb: cycle %0d queued frame %0d with a misaligned luma address", cycle, pushed - 1);
        end
      end

      // Drain committed bytes
      apb_read(REG_RING_WRPTR, wrptr);
      drain_ring(stream_fd, rdptr, wrptr);
      apb_write(REG_RING_RDPTR, rdptr);

      // Save each reconstruction once the next frame has ended
      apb_read(REG_FRAME_COUNT, frames_done);
      if (irq_check != 0) begin
        irq_service(frames_done, stream_fd, rdptr);
        if (walked == 4'hF && hammer_active == 0) irq_hammer_start();
      end else begin
        poll_interrupts(frames_done);
      end
      while (last_frames_done < frames_done) begin
        $display("tb: cycle %0d frame %0d done", cycle, last_frames_done);
        if (last_frames_done >= 1) dump_frame(last_frames_done - 1);
        last_frames_done++;
      end

      // Open the clear windows due from this frame on, after the reconstructions are saved
      while (meet_next < meet_frame.size() && frames_done >= meet_frame[meet_next]) begin
        irq_meet_window(meet_next, stream_fd, rdptr);
        meet_next++;
      end

      // Start the next held frame once its descriptor is queued and the frame before has ended
      if (hold_from != 0 && released < total_frames && pushed > released && frames_done >= released)
        release_frame(released);
      if (frames_done >= total_frames + bad_desc) break;
      if (reset_at != 0 && cycle >= reset_at && generation == 1) return;
      if (hammer_active != 0) irq_clear_burst(32'(1 << IRQ_ROW_DONE), 4000);
      else repeat (200) @(posedge clk);
    end

    // Wait for the last writes to settle
    quiet = 0;
    while (quiet < 3000) begin
      @(posedge clk);
      quiet = (awvalid || wvalid || u_mem.bresp_queue.size() != 0) ? 0 : quiet + 1;
    end
    apb_read(REG_RING_WRPTR, wrptr);
    drain_ring(stream_fd, rdptr, wrptr);
    if (enable_frame.size() != 0) settle_frame(total_frames - 1, stream_fd, rdptr);
    if (irq_check != 0) begin
      irq_service(frames_done, stream_fd, rdptr);
      if (hammer_active != 0) irq_hammer_finish();
      else check(1'b0, $sformatf("run ended before the clear phase, causes walked %b", walked));
    end else begin
      poll_interrupts(frames_done);
    end
    check(meet_next == meet_frame.size(), $sformatf("run ended after %0d of %0d clear windows", meet_next,
                                                    meet_frame.size()));
    irq_meet_finish();
    dump_frame(total_frames - 1);
    completed = 1'b1;
  endtask

  initial begin : main
    int stream_fd;
    int status_fd;
    logic completed;
    logic [31:0] value;
    logic err;

    void'($value$plusargs("case=%s", case_dir));
    void'($value$plusargs("out=%s", out_dir));
    void'($value$plusargs("frames=%d", num_frames));
    void'($value$plusargs("extra_frames=%d", extra_frames));
    void'($value$plusargs("mb_rows=%d", mb_rows));
    void'($value$plusargs("src_base=%h", src_base));
    void'($value$plusargs("frame_bytes=%d", frame_bytes));
    void'($value$plusargs("luma_bytes=%d", luma_bytes));
    void'($value$plusargs("rec_base0=%h", rec_base[0]));
    void'($value$plusargs("rec_base1=%h", rec_base[1]));
    void'($value$plusargs("rec_base2=%h", rec_base[2]));
    void'($value$plusargs("rec_bytes=%d", rec_bytes));
    void'($value$plusargs("ring_base=%h", ring_base));
    void'($value$plusargs("ring_size=%h", ring_size));
    void'($value$plusargs("row_gap=%d", row_gap));
    void'($value$plusargs("slow_frame=%d", slow_frame));
    void'($value$plusargs("slow_row=%d", slow_row));
    void'($value$plusargs("slow_gap=%d", slow_gap));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("toggle_high=%d", toggle_high));
    void'($value$plusargs("force_idr_mask=%h", force_idr_mask));
    if ($value$plusargs("change_at=%d", change_at) && change_at != 0) begin
      change_frames.push_back(change_at);
      change_files.push_back("regs_change.txt");
    end
    void'($value$plusargs("change_list=%s", change_list));
    void'($value$plusargs("frame_list=%s", frame_list));
    void'($value$plusargs("irq_check=%d", irq_check));
    void'($value$plusargs("ring_near_full=%d", ring_near_full));
    void'($value$plusargs("meet_list=%s", meet_list));
    void'($value$plusargs("bad_desc=%d", bad_desc));
    void'($value$plusargs("hold_from=%d", hold_from));
    void'($value$plusargs("start_list=%s", start_list));
    void'($value$plusargs("map_list=%s", map_list));
    void'($value$plusargs("map_base=%h", map_base));
    void'($value$plusargs("enable_list=%s", enable_list));
    if (frame_list != "") read_frame_list(frame_list);
    if (change_list != "") read_change_list(change_list);
    if (meet_list != "") read_meet_list(meet_list);
    if (start_list != "") read_start_list(start_list);
    if (map_list != "") read_map_list(map_list);
    if (enable_list != "") read_enable_list(enable_list);

    timing_fd = $fopen({out_dir, "/timing.txt"}, "w");
    events_fd = $fopen({out_dir, "/events.txt"}, "w");
    load_file({case_dir, "/source.bin"}, src_base);
    if (map_list != "") load_file({case_dir, "/maps.bin"}, map_base);
    row_toggle = toggle_high[0];

    // Reset the block and the memory together
    repeat (10) @(posedge clk);
    mem_rst_n <= 1'b1;
    rst_n <= 1'b1;
    $display("tb: reset released at cycle %0d", cycle);

    stream_fd = $fopen({out_dir, "/stream.264"}, "wb");
    generation = 1;
    run_software(stream_fd, completed);

    if (!completed) begin
      // Reset the block alone in mid-frame, then start over
      $display("tb: cycle %0d reset in mid-frame", cycle);
      $fwrite(timing_fd, "RESET %0d\n", cycle);
      $fwrite(events_fd, "RESET %0d\n", cycle);
      @(negedge clk);
      rst_n = 1'b0;
      generation = 2;
      pushed = 0;
      repeat (8) @(negedge clk);
      rst_n = 1'b1;

      // Access the registers in the first cycle after reset
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b0;
      paddr = REG_ID;
      @(negedge clk);
      penable = 1'b1;
      check(pready == 1'b1, "PREADY in the first access after reset");
      check(prdata == BLOCK_ID, "ID register after reset");
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
      $fclose(stream_fd);
      stream_fd = $fopen({out_dir, "/stream.264"}, "wb");
      run_software(stream_fd, completed);
    end
    $fclose(stream_fd);
    $fclose(timing_fd);
    $fclose(events_fd);

    check(u_mem.errors == 0, "AXI protocol errors in the memory model");
    check(u_mem.max_reads_in_flight <= MAX_READS_IN_FLIGHT, "reads in flight");
    status_fd = $fopen({out_dir, "/sim_status.txt"}, "w");
    $fwrite(status_fd, "cycles %0d\nfailures %0d\nmax_reads_in_flight %0d\nread_beats %0d\nwrite_beats %0d\n",
            cycle, failures, u_mem.max_reads_in_flight, u_mem.rd_beats, u_mem.wr_beats);
    $fwrite(status_fd, "desc_level_max %0d\n", desc_level_max);
    $fclose(status_fd);
    if (failures == 0 && completed) $display("SIM DONE cycles=%0d", cycle);
    else $display("TEST FAILED: %0d testbench checks failed", failures);
    $finish;
  end

endmodule
