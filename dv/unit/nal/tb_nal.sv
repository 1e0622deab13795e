// NAL packer and ring writer testbench
`timescale 1ns / 1ps
module tb_nal;
  import pv_pkg::*;

  localparam int unsigned RING_BASE = 32'h0001_0000;
  localparam int unsigned RING_SIZE = 4096;
  localparam int unsigned MAX_TOKENS = 65536;
  localparam int unsigned MAX_NALS = 1024;
  localparam int unsigned MAX_NAL_BYTES = 16384;
  localparam int unsigned WATCHDOG = 2_000_000;
  localparam int unsigned STALL_FROM = 40_000;
  localparam int unsigned STALL_TO = 70_000;

  logic               clk = 1'b0;
  logic               rst_n;
  pv_cfg_t            cfg;
  logic               enable;
  pv_token_t          tok;
  pv_wr_req_t         bs_req;
  logic               bs_ready;
  pv_wr_beat_t        bs_beat;
  logic               bs_beat_ready;
  pv_wr_rsp_t         bs_rsp;
  logic        [31:0] rdptr;
  logic        [31:0] wrptr;
  logic               row_done;
  logic               frame_done;
  logic               abort;

  always #1 clk = !clk;

  // A small token FIFO, so the ring stall overflows it
  pv_cabac #(
      .TOKEN_DEPTH(1024)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_enable       (enable),
      .i_tok          (tok),
      .o_bs_req       (bs_req),
      .i_bs_ready     (bs_ready),
      .o_bs_beat      (bs_beat),
      .i_bs_beat_ready(bs_beat_ready),
      .i_bs_rsp       (bs_rsp),
      .i_ring_rdptr   (rdptr),
      .o_ring_wrptr   (wrptr),
      .o_row_done     (row_done),
      .o_frame_done   (frame_done),
      .o_abort        (abort)
  );

  // Stimulus and expectations from the model
  logic  [ 3:0] tok_kind        [MAX_TOKENS];
  logic  [ 5:0] tok_nbits       [MAX_TOKENS];
  logic  [31:0] tok_value       [MAX_TOKENS];
  logic  [ 7:0] tok_aux         [MAX_TOKENS];
  int           num_tokens;
  int           tok_phase_end   [         3];
  int           nal_phase_end   [         3];
  int           pic_phase_end   [         3];
  int           phase_first;
  int           phase_end;
  int           nal_pic         [  MAX_NALS];
  int           nal_slice       [  MAX_NALS];
  int           nal_len         [  MAX_NALS];
  byte          nal_data        [  MAX_NALS] [];
  int           num_nals;
  int           num_pictures;

  // Memory and software state
  byte          mem             [ RING_SIZE];
  int           cycle;
  int           errors;
  int           next_token;
  int           exp_idx;
  int           aborts;
  int           aborts_at_match;
  int           frames_done;
  int           rows_done;
  int           slices_seen;
  int           nals_seen;
  int           skipped;
  int           bursts;
  int           beats;
  int           err_bursts;
  int           cause_overflow;
  int           cause_error;
  int           cause_too_big;
  int           forced_aborts;
  int           markers_seen;
  logic  [31:0] seen_wrptr;
  int           rdptr_delay;
  string        builddir;

  // Write channel model
  logic  [31:0] aw_addr_q       [         $];
  int           aw_len_q        [         $];
  int           b_due_q         [         $];
  logic         b_err_q         [         $];
  int           beat_idx;

  // Clamp every address before the read, because Verilator may read the array before it applies a
  // guard around the read
  function automatic int token_address(int index);
    return index >= 0 && index < MAX_TOKENS ? index : 0;
  endfunction

  function automatic int nal_address(int index);
    return index >= 0 && index < MAX_NALS ? index : 0;
  endfunction

  function automatic int hex_nibble(byte c);
    if (c >= "0" && c <= "9") return int'(c - "0");
    return int'(c - "a") + 10;
  endfunction

  task automatic load_files();
    int fd;
    int code;
    int kind;
    int nbits;
    int value;
    int aux;
    int pic;
    int slice_flag;
    int len;
    int phase;
    string hex;
    fd = $fopen({builddir, "/tokens.txt"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open tokens.txt");
      $finish;
    end
    num_tokens = 0;
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%h %h %h %h %d\n", kind, nbits, value, aux, phase);
      if (code != 5) break;
      if (num_tokens >= MAX_TOKENS || phase < 0 || phase > 2) begin
        $display("TEST FAILED: token %0d of phase %0d does not fit", num_tokens, phase);
        $finish;
        break;
      end
      tok_kind[num_tokens]  = 4'(kind);
      tok_nbits[num_tokens] = 6'(nbits);
      tok_value[num_tokens] = 32'(value);
      tok_aux[num_tokens]   = 8'(aux);
      num_tokens++;
      tok_phase_end[phase] = num_tokens;
    end
    $fclose(fd);
    fd = $fopen({builddir, "/nals.txt"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open nals.txt");
      $finish;
    end
    num_nals = 0;
    num_pictures = 0;
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%d %d %d %s %d\n", pic, slice_flag, len, hex, phase);
      if (code != 5) break;
      if (num_nals >= MAX_NALS || phase < 0 || phase > 2) begin
        $display("TEST FAILED: NAL unit %0d of phase %0d does not fit", num_nals, phase);
        $finish;
        break;
      end
      nal_pic[num_nals]   = pic;
      nal_slice[num_nals] = slice_flag;
      nal_len[num_nals]   = len;
      nal_data[num_nals]  = new[len];
      for (int i = 0; i < len; i++) begin
        nal_data[num_nals][i] = byte'(hex_nibble(hex[2*i]) * 16 + hex_nibble(hex[2*i+1]));
      end
      if (pic + 1 > num_pictures) num_pictures = pic + 1;
      num_nals++;
      nal_phase_end[phase] = num_nals;
      pic_phase_end[phase] = num_pictures;
    end
    $fclose(fd);
    $display("tb_nal: %0d tokens, %0d NAL units, %0d pictures, main run %0d pictures", num_tokens,
             num_nals, num_pictures, pic_phase_end[0]);
  endtask

  function automatic bit nal_matches(int index, int start, int len);
    int entry;
    entry = nal_address(index);
    if (nal_len[entry] != len) return 1'b0;
    for (int i = 0; i < len; i++) begin
      if (mem[(start+i)%RING_SIZE] != nal_data[entry][i]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Compare one committed NAL unit with the expected stream
  task automatic check_commit(int start, int len);
    int found;
    nals_seen++;
    if (exp_idx < num_nals && nal_matches(exp_idx, start, len)) begin
      if (nal_slice[nal_address(exp_idx)] != 0) slices_seen++;
      exp_idx++;
      aborts_at_match = aborts;
      return;
    end
    found = -1;
    if (aborts != aborts_at_match) begin
      for (int k = exp_idx + 1; k < num_nals && found < 0; k++) begin
        if (nal_matches(k, start, len)) found = k;
      end
    end
    if (found < 0) begin
      $display("tb_nal: cycle %0d committed NAL of %0d bytes at %0d does not match NAL %0d", cycle,
               len, start, exp_idx);
      errors++;
      return;
    end
    skipped += found - exp_idx;
    if (nal_slice[nal_address(found)] != 0) slices_seen++;
    exp_idx = found + 1;
    aborts_at_match = aborts;
  endtask

  int frames_base;
  int rows_base;
  int slices_base;
  int aborts_base;

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $finish;
  endtask

  // Reset and run
  initial begin
    if (!$value$plusargs("builddir=%s", builddir)) builddir = ".";
    cycle = 0;
    load_files();
    phase_first = 0;
    phase_end = tok_phase_end[0];
    cfg = '0;
    cfg.ring_base = RING_BASE;
    cfg.ring_size = RING_SIZE;
    rst_n = 1'b0;
    enable = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    enable <= 1'b1;
    $display("tb_nal: reset released, driving tokens");
  end

  // Token driver with random gaps
  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      tok <= '0;
      next_token <= phase_first;
    end else begin
      tok <= '0;
      if (next_token < phase_end && ($urandom_range(99) < 12)) begin
        tok.valid <= 1'b1;
        tok.kind <= tok_kind_e'(tok_kind[token_address(next_token)]);
        tok.nbits <= tok_nbits[token_address(next_token)];
        tok.value <= tok_value[token_address(next_token)];
        tok.aux <= tok_aux[token_address(next_token)];
        next_token <= next_token + 1;
      end
    end
  end

  // Memory responder with back-pressure and injected errors
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bs_ready <= 1'b0;
      bs_beat_ready <= 1'b0;
      bs_rsp <= '0;
      beat_idx <= 0;
      aw_addr_q.delete();
      aw_len_q.delete();
      b_due_q.delete();
      b_err_q.delete();
    end else begin
      bs_ready <= ($urandom_range(99) < 60);
      bs_beat_ready <= ($urandom_range(99) < 75);
      bs_rsp <= '0;
      if (bs_req.valid && bs_ready) begin
        if (bs_req.addr < RING_BASE || bs_req.addr + 16 * (bs_req.len + 1) > RING_BASE + RING_SIZE) begin
          $display("tb_nal: burst at %h outside the ring", bs_req.addr);
          errors++;
        end
        if ((bs_req.addr & 32'hFFF) + 16 * (bs_req.len + 1) > 4096) begin
          $display("tb_nal: burst at %h crosses 4 KB", bs_req.addr);
          errors++;
        end
        aw_addr_q.push_back(bs_req.addr);
        aw_len_q.push_back(int'(bs_req.len));
        bursts++;
      end
      if (bs_beat.valid && bs_beat_ready) begin
        if (aw_addr_q.size() == 0) begin
          $display("tb_nal: write beat without a burst");
          errors++;
        end else begin
          for (int lane = 0; lane < 16; lane++) begin
            if (bs_beat.strb[lane]) begin
              mem[(aw_addr_q[0]-RING_BASE+16*beat_idx+lane)%RING_SIZE] = bs_beat.data[8*lane+:8];
            end
          end
          beats++;
          if (bs_beat.last != (beat_idx == aw_len_q[0])) begin
            $display("tb_nal: last flag wrong on beat %0d of %0d", beat_idx, aw_len_q[0] + 1);
            errors++;
          end
          if (beat_idx == aw_len_q[0]) begin
            void'(aw_addr_q.pop_front());
            void'(aw_len_q.pop_front());
            beat_idx <= 0;
            b_due_q.push_back(cycle + int'($urandom_range(40)));
            b_err_q.push_back(bursts == 60 || bursts == 150 || bursts == 151);
          end else begin
            beat_idx <= beat_idx + 1;
          end
        end
      end
      if (b_due_q.size() != 0 && b_due_q[0] <= cycle) begin
        bs_rsp.valid <= 1'b1;
        bs_rsp.err   <= b_err_q[0];
        if (b_err_q[0]) err_bursts++;
        void'(b_due_q.pop_front());
        void'(b_err_q.pop_front());
      end
    end
  end

  // Software reader: take committed NAL units, free the ring after a delay
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rdptr <= '0;
      seen_wrptr <= '0;
      rdptr_delay <= 0;
    end else begin
      if (wrptr != seen_wrptr) begin
        check_commit(int'(seen_wrptr), int'((wrptr + RING_SIZE - seen_wrptr) % RING_SIZE));
        seen_wrptr  <= wrptr;
        rdptr_delay <= int'($urandom_range(300));
      end else if (rdptr != seen_wrptr && !(cycle >= STALL_FROM && cycle < STALL_TO)) begin
        if (rdptr_delay == 0) rdptr <= seen_wrptr;
        else rdptr_delay <= rdptr_delay - 1;
      end
    end
  end

  // Events
  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (u_dut.abandon_start) begin
        if (u_dut.overflow) cause_overflow++;
        if (u_dut.ring_error) cause_error++;
        if (u_dut.ring_too_big) cause_too_big++;
        $display("tb_nal: cycle %0d abandon, overflow %0d bus error %0d too big %0d", cycle,
                 u_dut.overflow, u_dut.ring_error, u_dut.ring_too_big);
      end
      if (abort) aborts++;
      if (frame_done) frames_done++;
      if (row_done) rows_done++;
      if (cycle % 20000 == 0) begin
        $display("tb_nal: cycle %0d tokens %0d/%0d NAL units %0d frames %0d", cycle, next_token,
                 num_tokens, nals_seen, frames_done);
      end
    end
  end

  // Abandon once while a frame end is inside the CABAC coder, which must then pass it on as a marker
  initial begin
    wait (rst_n === 1'b1);
    while (forced_aborts == 0 && cycle < STALL_FROM) begin
      @(negedge clk);
      if (cycle > 2000 && u_dut.u_coder.frames_in_r != '0 && !u_dut.ring_busy && !u_dut.abandon_r) begin
        $display("tb_nal: cycle %0d abandon forced with a frame end inside the coder", cycle);
        force u_dut.abandon_start = 1'b1;
        @(negedge clk);
        release u_dut.abandon_start;
        forced_aborts++;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && u_dut.u_coder.marks_r != '0 && u_dut.u_coder.i_tok_ready) markers_seen++;
  end

  // Finish when every picture is done, or on the watchdog
  initial begin
    errors = 0;
    aborts = 0;
    aborts_at_match = 0;
    frames_done = 0;
    rows_done = 0;
    slices_seen = 0;
    nals_seen = 0;
    skipped = 0;
    exp_idx = 0;
    bursts = 0;
    beats = 0;
    err_bursts = 0;
    cause_overflow = 0;
    cause_error = 0;
    cause_too_big = 0;
    forced_aborts = 0;
    markers_seen = 0;
    wait (rst_n === 1'b1);
    wait (frames_done == pic_phase_end[0] || cycle >= WATCHDOG);
    repeat (2000) @(posedge clk);
    $display("tb_nal: main run, %0d NAL units committed, %0d skipped, %0d aborts, %0d error bursts",
             nals_seen, skipped, aborts, err_bursts);
    $display("tb_nal: main run, %0d bursts, %0d beats, %0d frames done, %0d rows done", bursts,
             beats, frames_done, rows_done);
    $display("tb_nal: main run, %0d forced aborts, %0d markers from the coder", forced_aborts,
             markers_seen);
    if (cycle >= WATCHDOG) begin
      fail($sformatf(
           "watchdog at cycle %0d, %0d of %0d frames done", cycle, frames_done, pic_phase_end[0]));
    end else if (errors != 0) begin
      fail($sformatf("%0d mismatches", errors));
    end else if (frames_done != pic_phase_end[0]) begin
      fail($sformatf("%0d frame done pulses for %0d pictures", frames_done, pic_phase_end[0]));
    end else if (rows_done != slices_seen) begin
      fail($sformatf("%0d row done pulses for %0d slice NAL units", rows_done, slices_seen));
    end else if (exp_idx != nal_phase_end[0] && aborts == aborts_at_match) begin
      fail($sformatf("stream ended at NAL %0d of %0d without an abort", exp_idx, nal_phase_end[0]));
    end else if (forced_aborts == 0 || markers_seen == 0) begin
      fail($sformatf("no frame end left the coder as a marker (%0d forced aborts)", forced_aborts));
    end else if (cause_overflow == 0 || cause_error == 0 || cause_too_big == 0) begin
      fail($sformatf(
           "abandon causes not all exercised (overflow %0d, bus error %0d, too big %0d)",
           cause_overflow,
           cause_error,
           cause_too_big
           ));
    end
    $display("tb_nal: main run passed, %0d NAL units matched the model", nals_seen);

    // Reset in mid-traffic, with a NAL unit open and bursts in flight
    exp_idx = nal_phase_end[0];
    aborts_at_match = aborts;
    phase_end = tok_phase_end[1];
    wait ((next_token >= (tok_phase_end[0] + tok_phase_end[1]) / 2 && u_dut.u_ring.outstanding_r != '0)
          || cycle >= WATCHDOG);
    $display(
        "tb_nal: cycle %0d reset with token %0d of %0d sent, %0d bursts outstanding, %0d NAL units committed",
        cycle, next_token, tok_phase_end[1], u_dut.u_ring.outstanding_r,
        exp_idx - nal_phase_end[0]);
    if (exp_idx >= nal_phase_end[1]) fail("the traffic before the reset ended too early");
    phase_first = tok_phase_end[1];
    phase_end   = tok_phase_end[2];
    rst_n  <= 1'b0;
    enable <= 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    enable <= 1'b1;

    // Clean pictures after the reset, every NAL unit in order from ring offset 0
    exp_idx = nal_phase_end[1];
    aborts_at_match = aborts;
    skipped = 0;
    frames_base = frames_done;
    rows_base = rows_done;
    slices_base = slices_seen;
    aborts_base = aborts;
    wait (frames_done - frames_base == pic_phase_end[2] - pic_phase_end[1] || cycle >= WATCHDOG);
    repeat (2000) @(posedge clk);
    $display(
        "tb_nal: after reset, %0d of %0d NAL units, %0d frames done, %0d rows done, %0d aborts",
        exp_idx - nal_phase_end[1], nal_phase_end[2] - nal_phase_end[1], frames_done - frames_base,
        rows_done - rows_base, aborts - aborts_base);
    if (cycle >= WATCHDOG) begin
      fail($sformatf("watchdog at cycle %0d after the reset", cycle));
    end else if (errors != 0) begin
      fail($sformatf("%0d mismatches", errors));
    end else if (exp_idx != nal_phase_end[2] || skipped != 0 || aborts != aborts_base) begin
      fail("the pictures after the reset did not all commit in order");
    end else if (frames_done - frames_base != pic_phase_end[2] - pic_phase_end[1]) begin
      fail("frame done count after the reset");
    end else if (rows_done - rows_base != slices_seen - slices_base) begin
      fail("row done count after the reset");
    end
    $display(
        "TEST PASSED: %0d NAL units matched the model, %0d pictures, reset in mid-traffic recovered",
        nals_seen, num_pictures);
    $finish;
  end

  // Stop at the first error on +stop_on_error
  tb_stop_on_error u_stop_on_error (.i_failed(errors != 0));

endmodule
