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
  longint unsigned max_cycles = 64'd50_000_000;
  longint unsigned reset_at = 0;
  int unsigned toggle_high = 0;
  int unsigned force_idr_mask = 0;
  int unsigned extra_frames = 0;
  int unsigned change_at = 0;
  logic [31:0] irq_enable = 32'hFE;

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

  // Load a binary file into model memory
  task automatic load_file(string path, longint unsigned base);
    int fd;
    int value;
    longint unsigned addr;
    fd = $fopen(path, "rb");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s", path);
      $finish;
    end
    addr = base;
    value = $fgetc(fd);
    while (value >= 0) begin
      u_mem.mem[addr] = 8'(value);
      addr++;
      value = $fgetc(fd);
    end
    $fclose(fd);
    $display("tb: loaded %0d bytes of %s at %h", addr - base, path, base);
  endtask

  task automatic dump_memory(string path, longint unsigned base, longint unsigned bytes);
    int fd;
    fd = $fopen(path, "wb");
    for (longint unsigned i = 0; i < bytes; i++) $fwrite(fd, "%c", u_mem.mem[base+i]);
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
      $fwrite(stream_fd, "%c", u_mem.mem[ring_base+rdptr]);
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

  // ISP row announcements
  initial begin : isp
    int unsigned my_generation;
    forever begin
      wait (generation != 0);
      my_generation = generation;
      for (int unsigned frame = 0; frame < num_frames + extra_frames && my_generation == generation; frame++) begin
        wait (pushed > frame || my_generation != generation);
        for (int unsigned row = 0; row < mb_rows && my_generation == generation; row++) begin
          repeat ((row_gap > 8) ? row_gap : 8) @(posedge clk);
          if (my_generation == generation) row_toggle <= ~row_toggle;
        end
      end
      wait (my_generation != generation);
    end
  end

  // Stage entry and row completion log
  always @(posedge clk) begin
    if (rst_n && timing_fd != 0) begin
      if (dut.s1_strobe.start && !dut.s1_strobe.bubble) $fwrite(timing_fd, "S1 %0d %0d\n", dut.s1_strobe.mb_idx, cycle);
      if (dut.s2_strobe.start && !dut.s2_strobe.bubble) $fwrite(timing_fd, "S2 %0d %0d\n", dut.s2_strobe.mb_idx, cycle);
      if (dut.s3_strobe.start && !dut.s3_strobe.bubble) $fwrite(timing_fd, "S3 %0d %0d\n", dut.s3_strobe.mb_idx, cycle);
      if (dut.s4_strobe.start && !dut.s4_strobe.bubble) $fwrite(timing_fd, "S4 %0d %0d\n", dut.s4_strobe.mb_idx, cycle);
      if (dut.s1_strobe.start) $fwrite(timing_fd, "SLOT %0d\n", cycle);
      if (dut.frame_start) $fwrite(timing_fd, "FRAMESTART %0d\n", cycle);
      if (dut.bs_row_done) $fwrite(timing_fd, "ROWDONE %0d\n", cycle);
      if (dut.mb_rec.valid)
        $fwrite(timing_fd, "REC %0d kind %0d ref %0d cbp %0d qp %0d i16 %0d chroma %0d\n",
                dut.mb_rec.mb_idx, dut.mb_rec.kind, dut.mb_rec.ref_idx[0], dut.mb_rec.cbp, dut.mb_rec.qp, dut.mb_rec.i16_mode,
                dut.mb_rec.chroma_mode);
    end
  end

  // Software: program, queue frames, drain the ring, collect reconstructions
  task automatic run_software(int stream_fd, output logic completed);
    logic [31:0] value;
    logic [31:0] wrptr;
    logic [31:0] rdptr;
    logic [31:0] frames_done;
    logic [31:0] last_frames_done;
    longint unsigned quiet;
    int unsigned total_frames;
    total_frames = num_frames + extra_frames;
    completed = 1'b0;
    program_registers();
    apb_write(REG_IRQ_ENABLE, irq_enable);
    apb_write(REG_RING_RDPTR, 32'h0);
    apb_write(REG_CTRL, 32'h1);
    rdptr = 0;
    last_frames_done = 0;
    while (1) begin
      // Queue frames while there is room
      if (pushed < total_frames) begin
        apb_read(REG_DESC_LEVEL, value);

        // Hold this descriptor until every earlier frame has started, so the new values apply from it on
        if (change_at != 0 && pushed == change_at && value[2:0] == 3'd0) begin
          program_registers("regs_change.txt");
          change_at = 0;
          apb_read(REG_DESC_LEVEL, value);
        end
        if (value[2:0] < 3'd4 && !(change_at != 0 && pushed == change_at)) begin
          apb_write(REG_DESC_LUMA, 32'(src_base + (pushed % num_frames) * frame_bytes));
          apb_write(REG_DESC_CHROMA, 32'(src_base + (pushed % num_frames) * frame_bytes + luma_bytes));
          apb_write(REG_DESC_PUSH, 32'((force_idr_mask >> pushed) & 1));
          pushed++;
          $display("tb: cycle %0d queued frame %0d", cycle, pushed - 1);
        end
      end

      // Drain committed bytes
      apb_read(REG_RING_WRPTR, wrptr);
      drain_ring(stream_fd, rdptr, wrptr);
      apb_write(REG_RING_RDPTR, rdptr);

      // Save each reconstruction once the next frame has ended
      apb_read(REG_FRAME_COUNT, frames_done);
      poll_interrupts(frames_done);
      while (last_frames_done < frames_done) begin
        $display("tb: cycle %0d frame %0d done", cycle, last_frames_done);
        if (last_frames_done >= 1) begin
          dump_memory($sformatf("%s/rec_%0d.bin", out_dir, last_frames_done - 1),
                      rec_base[(last_frames_done - 1) % 3], rec_bytes);
        end
        last_frames_done++;
      end
      if (frames_done >= total_frames) break;
      if (reset_at != 0 && cycle >= reset_at && generation == 1) return;
      repeat (200) @(posedge clk);
    end

    // Wait for the last writes to settle
    quiet = 0;
    while (quiet < 3000) begin
      @(posedge clk);
      quiet = (awvalid || wvalid || u_mem.bresp_queue.size() != 0) ? 0 : quiet + 1;
    end
    apb_read(REG_RING_WRPTR, wrptr);
    drain_ring(stream_fd, rdptr, wrptr);
    poll_interrupts(frames_done);
    dump_memory($sformatf("%s/rec_%0d.bin", out_dir, total_frames - 1), rec_base[(total_frames - 1) % 3], rec_bytes);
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
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("toggle_high=%d", toggle_high));
    void'($value$plusargs("force_idr_mask=%h", force_idr_mask));
    void'($value$plusargs("change_at=%d", change_at));

    timing_fd = $fopen({out_dir, "/timing.txt"}, "w");
    events_fd = $fopen({out_dir, "/events.txt"}, "w");
    load_file({case_dir, "/source.bin"}, src_base);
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
    $fclose(status_fd);
    if (failures == 0 && completed) $display("SIM DONE cycles=%0d", cycle);
    else $display("TEST FAILED: %0d testbench checks failed", failures);
    $finish;
  end

endmodule
