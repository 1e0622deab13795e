// Deblocking unit testbench
module tb_dbf;
  import pv_pkg::*;

  localparam int SLOT = 800;
  localparam int RECORD_CYCLE = 700;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int IDLE_TIMEOUT = 200_000;
  localparam logic [31:0] REC_BASE0 = 32'h0010_0000;
  localparam logic [31:0] REC_BASE1 = 32'h0023_4000;
  localparam logic [31:0] REC_BASE2 = 32'h0031_F000;

  typedef struct {
    int bubble;
    int kind;
    int t8;
    int ref_bits;
    int qp;
    int nz[16];
    int mvx[16];
    int mvy[16];
    logic [127:0] unfiltered[24];
    logic [127:0] expected[24];
  } mb_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  pv_cfg_t cfg;
  pv_frame_t frame;
  logic frame_start;
  logic frame_end;
  pv_strobe_t s4;
  slot_cycle_t slot_cycle;
  logic bank;
  pv_mb_rec_t rec;
  pv_recon_wr_t recon_wr;
  pv_wr_req_t rec_req;
  logic rec_ready;
  pv_wr_beat_t rec_beat;
  logic rec_beat_ready;
  pv_wr_rsp_t rec_rsp;
  logic rec_overflow;
  logic rec_idle;
  logic done;

  pv_dbf u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_frame         (frame),
      .i_frame_start   (frame_start),
      .i_frame_end     (frame_end),
      .i_s4            (s4),
      .i_slot_cycle    (slot_cycle),
      .i_bank          (bank),
      .i_rec           (rec),
      .i_recon_wr      (recon_wr),
      .o_rec_req       (rec_req),
      .i_rec_ready     (rec_ready),
      .o_rec_beat      (rec_beat),
      .i_rec_beat_ready(rec_beat_ready),
      .i_rec_rsp       (rec_rsp),
      .o_rec_overflow  (rec_overflow),
      .o_rec_idle      (rec_idle),
      .o_done          (done)
  );

  always #1 clk = ~clk;

  // Test state
  mb_t mbs[$];
  int cols;
  int rows;
  int idc;
  int alpha;
  int beta;
  int chroma_offset;
  int slice_rows;
  int rec_buf;
  int ready_pct;
  int stop;
  int errors = 0;
  int cycle = 0;
  bit stall_bus = 1'b0;
  logic [127:0] mem[logic [31:0]];
  int write_count[logic [31:0]];
  logic [31:0] burst_addr[$];
  int burst_len[$];
  int rsp_due[$];
  int beat_in_burst = 0;
  int done_cycle = -1;
  int done_seen = 0;
  int overflow_seen = 0;
  bit expect_done = 1'b0;

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) $display("tb_dbf: error at cycle %0d: %s", cycle, msg);
  endtask

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog expired after %0d cycles", cycle);
      $finish;
    end
  end

  // Accept write requests and beats with random ready
  always @(posedge clk) begin
    if (!rst_n) begin
      rec_ready <= 1'b0;
      rec_beat_ready <= 1'b0;
    end else begin
      rec_ready <= !stall_bus && ($urandom_range(99) < ready_pct);
      rec_beat_ready <= !stall_bus && ($urandom_range(99) < ready_pct);
    end
  end

  always @(posedge clk) begin
    if (rst_n && rec_req.valid && rec_ready) begin
      if ((32'(rec_req.addr[11:0]) + (32'(rec_req.len) + 1) * 16) > 4096)
        fail($sformatf("burst at %h crosses 4 KB", rec_req.addr));
      if (rec_req.addr[3:0] != 4'h0) fail($sformatf("unaligned burst at %h", rec_req.addr));
      burst_addr.push_back(rec_req.addr);
      burst_len.push_back(int'(rec_req.len) + 1);
    end
  end

  always @(posedge clk) begin
    logic [31:0] addr;
    if (rst_n && rec_beat.valid && rec_beat_ready) begin
      if (burst_addr.size() == 0) begin
        fail("beat without an accepted request");
      end else begin
        addr = burst_addr[0] + 32'(beat_in_burst * 16);
        if (rec_beat.strb != '1) fail("partial strobe");
        if (write_count.exists(addr)) fail($sformatf("row at %h written twice", addr));
        write_count[addr] = 1;
        mem[addr] = rec_beat.data;
        beat_in_burst++;
        if (rec_beat.last != (beat_in_burst == burst_len[0]))
          fail($sformatf("last flag wrong at beat %0d of %0d", beat_in_burst, burst_len[0]));
        if (beat_in_burst == burst_len[0]) begin
          void'(burst_addr.pop_front());
          void'(burst_len.pop_front());
          beat_in_burst = 0;
          rsp_due.push_back(cycle + int'($urandom_range(30)));
        end
      end
    end
  end

  // The bus port is reset with the block, so open bursts are forgotten
  always @(posedge clk) begin
    if (!rst_n) begin
      burst_addr.delete();
      burst_len.delete();
      rsp_due.delete();
      beat_in_burst = 0;
    end
  end

  // Answer every burst in order after a random delay
  always @(posedge clk) begin
    rec_rsp <= '0;
    if (rst_n && rsp_due.size() > 0 && rsp_due[0] <= cycle) begin
      rec_rsp.valid <= 1'b1;
      void'(rsp_due.pop_front());
    end
  end

  // Check the done pulse and overflow
  always @(posedge clk) begin
    if (rst_n && done) begin
      if (!expect_done) fail("done without a macroblock");
      if (done_seen > 0 && done_cycle != int'(slot_cycle))
        fail($sformatf("done moved from cycle %0d to %0d", done_cycle, slot_cycle));
      if (slot_cycle >= slot_cycle_t'(STAGE_DONE_CYCLE)) fail("done after cycle 780");
      done_cycle = int'(slot_cycle);
      done_seen++;
    end
    if (rst_n && rec_overflow) overflow_seen++;
  end

  // Load the cases written by the model
  int fd;
  int num_cases;

  task automatic read_case();
    int  code;
    int  total;
    mb_t mb;
    code = $fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d",
        cols,
        rows,
        idc,
        alpha,
        beta,
        chroma_offset,
        slice_rows,
        rec_buf,
        ready_pct,
        stop
    );
    if (code != 10) begin
      $display("TEST FAILED: case header unreadable");
      $finish;
    end
    mbs.delete();
    total = cols * rows;
    for (int m = 0; m < total; m++) begin
      code = $fscanf(fd, "%d %d %d %d %d", mb.bubble, mb.kind, mb.t8, mb.ref_bits, mb.qp);
      for (int b = 0; b < 16; b++) code += $fscanf(fd, "%d", mb.nz[b]);
      for (int b = 0; b < 16; b++) code += $fscanf(fd, "%d %d", mb.mvx[b], mb.mvy[b]);
      for (int r = 0; r < 24; r++) code += $fscanf(fd, "%h", mb.unfiltered[r]);
      if (code != 5 + 16 + 32 + 24) begin
        $display("TEST FAILED: macroblock %0d unreadable", m);
        $finish;
      end
      mbs.push_back(mb);
    end
    for (int m = 0; m < total; m++) begin
      for (int r = 0; r < 24; r++) code = $fscanf(fd, "%h", mbs[m].expected[r]);
    end
  endtask

  function automatic logic [31:0] row_addr(int tile, int row);
    logic [31:0] base;
    base = (rec_buf == 0) ? REC_BASE0 : (rec_buf == 1) ? REC_BASE1 : REC_BASE2;
    if (row < 16) return base + 32'(tile * 256 + row * 16);
    return base + 32'(cols * rows * 256 + tile * 128 + (row - 16) * 16);
  endfunction

  function automatic pv_mb_rec_t make_record(int m);
    pv_mb_rec_t value;
    value = '0;
    value.valid = 1'b1;
    value.mb_idx = mb_idx_t'(m);
    value.mb_col = mb_col_t'(m % cols);
    value.mb_row = mb_row_t'(m / cols);
    value.kind = mb_kind_e'(mbs[m].kind);
    value.transform_8x8 = mbs[m].t8[0];
    value.ref_idx = 4'(mbs[m].ref_bits);
    value.qp = qp_t'(mbs[m].qp);
    for (int b = 0; b < 16; b++) begin
      value.luma_nz[b] = 5'(mbs[m].nz[b]);
      value.mv[b].x = MV_W'(mbs[m].mvx[b]);
      value.mv[b].y = MV_W'(mbs[m].mvy[b]);
    end
    return value;
  endfunction

  task automatic apply_reset();
    rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // Run one picture through S3 and S4 slots
  task automatic run_frame(int stall_slots, int reset_slot);
    int items[$];
    int slots;
    int recon_cycle[24];
    int s3_item;
    int s4_item;
    int waited;
    int expected_done;
    logic [5:0] qp_dummy;

    cfg = '0;
    cfg.mb_cols = mb_col_t'(cols);
    cfg.mb_rows = mb_row_t'(rows);
    cfg.deblock_idc = 2'(idc);
    cfg.alpha_offset_div2 = 4'(alpha);
    cfg.beta_offset_div2 = 4'(beta);
    cfg.chroma_qp_offset = 5'(chroma_offset);
    cfg.slice_rows = mb_row_t'(slice_rows);
    cfg.slot_cycles = slot_cycle_t'(SLOT);
    cfg.rec_base0 = REC_BASE0;
    cfg.rec_base1 = REC_BASE1;
    cfg.rec_base2 = REC_BASE2;
    frame = '0;
    frame.rec_buf = 2'(rec_buf);
    mem.delete();
    write_count.delete();
    qp_dummy = '0;

    // Build the S3 order, with bubbles and two priming bubbles
    items = {-1, -1};
    for (int m = 0; m < stop; m++) begin
      if (mbs[m].bubble != 0) items.push_back(-1);
      items.push_back(m);
    end
    items.push_back(-1);
    slots = items.size();
    expected_done = 0;
    done_seen = 0;
    overflow_seen = 0;

    @(posedge clk);
    frame_start <= 1'b1;
    @(posedge clk);
    frame_start <= 1'b0;

    for (int slot = 0; slot < slots; slot++) begin
      s3_item = items[slot];
      s4_item = (slot > 0) ? items[slot-1] : -1;
      if (stall_slots > 0) stall_bus = (slot < stall_slots);
      for (int r = 0; r < 24; r++) recon_cycle[r] = 30 + r * 25 + int'($urandom_range(20));
      for (int c = 0; c < SLOT; c++) begin
        s4 <= '0;
        rec <= '0;
        recon_wr <= '0;
        slot_cycle <= slot_cycle_t'(c);
        if (c == 0) begin
          bank <= !bank;
          s4.start <= 1'b1;
          s4.bubble <= (s4_item < 0);
          if (s4_item >= 0) begin
            s4.mb_idx <= mb_idx_t'(s4_item);
            s4.mb_col <= mb_col_t'(s4_item % cols);
            s4.mb_row <= mb_row_t'(s4_item / cols);
            s4.slice_top <= (s4_item / cols == 0) ||
                (slice_rows != 0 && (s4_item / cols) % slice_rows == 0);
            s4.qp <= qp_dummy;
            expected_done++;
          end
        end
        expect_done = (s4_item >= 0);
        if (slot == reset_slot && c == SLOT / 3) begin
          $display("tb_dbf: reset in slot %0d with %0d bursts open", slot, burst_addr.size());
          s4 <= '0;
          rst_n <= 1'b0;
          repeat (4) @(posedge clk);
          rst_n <= 1'b1;
          @(posedge clk);
          return;
        end
        if (s3_item >= 0) begin
          for (int r = 0; r < 24; r++) begin
            if (recon_cycle[r] == c) begin
              recon_wr.valid <= 1'b1;
              recon_wr.row   <= 5'(r);
              recon_wr.pix   <= mbs[s3_item].unfiltered[r];
            end
          end
          if (c == RECORD_CYCLE) rec <= make_record(s3_item);
        end
        @(posedge clk);
      end
      if (slot % 16 == 15) $display("tb_dbf: slot %0d of %0d", slot + 1, slots);
    end

    // The last macroblock has left S4
    s4 <= '0;
    frame_end <= 1'b1;
    @(posedge clk);
    frame_end <= 1'b0;
    stall_bus = 1'b0;
    waited = 0;
    @(posedge clk);
    while (!rec_idle && waited < IDLE_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    if (!rec_idle) fail("o_rec_idle never rose after frame end");
    if (done_seen != expected_done)
      fail($sformatf("%0d done pulses for %0d macroblocks", done_seen, expected_done));
    $display("tb_dbf: frame drained %0d cycles after its end, done at slot cycle %0d", waited,
             done_cycle);
  endtask

  // Compare memory with the model
  task automatic check_memory(bit allow_missing, output int missing);
    logic [31:0] addr;
    int wrong;
    wrong   = 0;
    missing = 0;
    for (int m = 0; m < stop; m++) begin
      for (int r = 0; r < 24; r++) begin
        addr = row_addr(m, r);
        if (!mem.exists(addr)) begin
          missing++;
          if (!allow_missing) fail($sformatf("macroblock %0d row %0d never written", m, r));
        end else if (mem[addr] !== mbs[m].expected[r]) begin
          wrong++;
          fail($sformatf(
               "macroblock %0d row %0d: got %h expected %h", m, r, mem[addr], mbs[m].expected[r]));
        end
      end
    end
    if (mem.size() + missing != stop * 24 || mem.size() != write_count.size())
      fail($sformatf(
           "%0d rows written outside the coded macroblocks", mem.size() + missing - stop * 24));
    $display("tb_dbf: %0d rows compared, %0d wrong, %0d missing", stop * 24 - missing, wrong,
             missing);
  endtask

  initial begin
    string builddir;
    int missing;
    int code;
    cfg = '0;
    frame = '0;
    frame_start = 1'b0;
    frame_end = 1'b0;
    s4 = '0;
    slot_cycle = '0;
    bank = 1'b0;
    rec = '0;
    recon_wr = '0;
    rec_rsp = '0;
    if (!$value$plusargs("builddir=%s", builddir)) builddir = ".";
    fd = $fopen({builddir, "/cases.txt"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s/cases.txt", builddir);
      $finish;
    end
    code = $fscanf(fd, "%d", num_cases);
    $display("tb_dbf: %0d cases from the model", num_cases);

    for (int k = 0; k < num_cases; k++) begin
      read_case();
      apply_reset();
      $display("tb_dbf: case %0d, %0dx%0d macroblocks, idc %0d, offsets %0d %0d, chroma offset %0d",
               k, cols, rows, idc, alpha, beta, chroma_offset);
      $display("tb_dbf:   slices of %0d rows, ready %0d%%, frame ends after %0d macroblocks",
               slice_rows, ready_pct, stop);

      // Cut the larger pictures short with a reset, then run them whole
      if (cols * rows > 40) begin
        run_frame(0, 9 + k);
        mem.delete();
        write_count.delete();
      end

      run_frame(0, -1);
      if (overflow_seen != 0) fail("overflow with a moving bus");
      check_memory(1'b0, missing);

      // Hold the bus through the first case to fill the write buffer
      if (k == 0) begin
        $display("tb_dbf: case 0 again with the bus stalled for the whole frame");
        apply_reset();
        run_frame(1_000_000, -1);
        if (overflow_seen == 0) fail("no overflow with the bus stalled");
        check_memory(1'b1, missing);
        if (missing == 0) fail("overflow reported but nothing dropped");
        $display("tb_dbf: %0d overflow pulses", overflow_seen);
      end
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // Stop at the first error on +stop_on_error
  tb_stop_on_error u_stop_on_error (.i_failed(errors != 0));

endmodule
