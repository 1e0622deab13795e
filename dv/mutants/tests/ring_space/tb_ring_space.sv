// Ring writer space testbench
`timescale 1ns / 1ps
module tb_ring_space;
  import pv_pkg::*;

  localparam int unsigned RING_BASE = 32'h0004_0000;
  localparam int unsigned RING_SIZE = 4096;
  localparam int unsigned MAX_NAL = 300;
  localparam int unsigned RUN_CYCLES = 120_000;
  localparam int unsigned WATCHDOG = 400_000;
  localparam int unsigned STALL_PERIOD = 20_000;
  localparam int unsigned STALL_CYCLES = 6_000;

  logic               clk = 1'b0;
  logic               rst_n;
  logic               byte_valid;
  logic               byte_ready;
  logic        [ 7:0] byte_data;
  logic               byte_last;
  pv_wr_req_t         bs_req;
  logic               bs_ready;
  pv_wr_beat_t        bs_beat;
  logic               bs_beat_ready;
  pv_wr_rsp_t         bs_rsp;
  logic        [31:0] rdptr;
  logic        [31:0] wrptr;
  logic               row_done;
  logic               frame_done;
  logic               error;
  logic               too_big;
  logic               busy;

  always #1 clk = !clk;

  pv_cabac_ring u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_ring_base    (RING_BASE),
      .i_ring_size    (RING_SIZE),
      .i_ring_rdptr   (rdptr),
      .i_reset_offset (1'b0),
      .i_abandon      (1'b0),
      .i_byte_valid   (byte_valid),
      .o_byte_ready   (byte_ready),
      .i_byte_en      (1'b1),
      .i_byte         (byte_data),
      .i_byte_last    (byte_last),
      .i_byte_slice   (1'b1),
      .i_byte_frame   (1'b0),
      .i_byte_marker  (1'b0),
      .o_bs_req       (bs_req),
      .i_bs_ready     (bs_ready),
      .o_bs_beat      (bs_beat),
      .i_bs_beat_ready(bs_beat_ready),
      .i_bs_rsp       (bs_rsp),
      .o_ring_wrptr   (wrptr),
      .o_row_done     (row_done),
      .o_frame_done   (frame_done),
      .o_error        (error),
      .o_too_big      (too_big),
      .o_busy         (busy)
  );

  byte                mem           [RING_SIZE];
  byte                sent          [        $];
  int unsigned        aw_start      [        $];
  int unsigned        aw_beats      [        $];
  int                 b_due         [        $];
  int unsigned        beat;
  int unsigned        cycle;
  int unsigned        errors;
  int unsigned        nal_left;
  int unsigned        nals_sent;
  int unsigned        nals_done;
  int unsigned        bytes_done;
  int unsigned        beats_checked;
  int unsigned        fullest;
  int unsigned        full_stalls;
  int unsigned        read_delay;
  logic        [31:0] seen_wrptr;

  function automatic int unsigned ring_distance(int unsigned from, int unsigned to);
    return (to + RING_SIZE - from) % RING_SIZE;
  endfunction

  function automatic logic stalled(int unsigned at);
    return (at % STALL_PERIOD) < STALL_CYCLES;
  endfunction

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $finish;
  endtask

  // Send random NAL units
  always @(posedge clk) begin
    if (!rst_n) begin
      byte_valid <= 1'b0;
      byte_data  <= '0;
      byte_last  <= 1'b0;
      nal_left   <= 0;
      nals_sent  <= 0;
    end else if ((!byte_valid || byte_ready) && (cycle < RUN_CYCLES || nal_left != 0)) begin
      int unsigned left;
      byte value;
      left  = (nal_left == 0) ? $urandom_range(MAX_NAL, 1) : nal_left;
      value = byte'($urandom);
      byte_valid <= 1'b1;
      byte_data  <= value;
      byte_last  <= (left == 1);
      nal_left   <= left - 1;
      sent.push_back(value);
      if (left == 1) nals_sent <= nals_sent + 1;
    end else if (byte_ready) begin
      byte_valid <= 1'b0;
    end
  end

  // Count full-ring stalls
  always @(posedge clk) begin
    if (!rst_n) full_stalls <= 0;
    else if (byte_valid && !byte_ready && ring_distance(
            rdptr, wrptr
        ) > RING_SIZE - 2 * MAX_NAL) begin
      full_stalls <= full_stalls + 1;
    end
  end

  // Count commits and stray events
  always @(posedge clk) begin
    if (!rst_n) begin
      nals_done <= 0;
    end else begin
      if (row_done) nals_done <= nals_done + 1;
      if (frame_done || busy) begin
        $display("tb_ring_space: cycle %0d unexpected frame done or abandon", cycle);
        errors++;
      end
    end
  end

  // Accept writes and reject overruns
  // A strobed byte from rdptr up to wrptr overwrites data the reader has not freed yet.
  always @(posedge clk) begin
    if (!rst_n) begin
      bs_ready      <= 1'b0;
      bs_beat_ready <= 1'b0;
      bs_rsp        <= '0;
      beat          <= 0;
      beats_checked <= 0;
      aw_start.delete();
      aw_beats.delete();
      b_due.delete();
    end else begin
      bs_ready      <= ($urandom_range(99) < 60);
      bs_beat_ready <= ($urandom_range(99) < 75);
      bs_rsp        <= '0;
      if (bs_req.valid && bs_ready) begin
        if (bs_req.addr < RING_BASE || bs_req.addr + 16 * (int'(bs_req.len) + 1) > RING_BASE + RING_SIZE) begin
          $display("tb_ring_space: burst at %h outside the ring", bs_req.addr);
          errors++;
        end
        aw_start.push_back(bs_req.addr - RING_BASE);
        aw_beats.push_back(int'(bs_req.len) + 1);
      end
      if (bs_beat.valid && bs_beat_ready) begin
        if (aw_start.size() == 0) begin
          $display("tb_ring_space: write beat without a burst");
          errors++;
        end else begin
          logic overrun;
          overrun = 1'b0;
          for (int unsigned lane = 0; lane < 16; lane++) begin
            int unsigned offset;
            offset = (aw_start[0] + 16 * beat + lane) % RING_SIZE;
            if (bs_beat.strb[lane]) begin
              if (ring_distance(rdptr, offset) < ring_distance(rdptr, wrptr)) overrun = 1'b1;
              mem[offset] = bs_beat.data[8*lane+:8];
            end
          end
          if (bs_beat.last != (beat + 1 == aw_beats[0])) begin
            $display("tb_ring_space: last flag wrong on beat %0d of %0d", beat + 1, aw_beats[0]);
            errors++;
          end
          if (overrun) begin
            fail($sformatf(
                 "cycle %0d beat at ring offset %0d writes unread bytes %0d to %0d",
                 cycle,
                 (aw_start[0] + 16 * beat) % RING_SIZE,
                 rdptr,
                 wrptr
                 ));
          end
          beats_checked <= beats_checked + 1;
          if (beat + 1 == aw_beats[0]) begin
            void'(aw_start.pop_front());
            void'(aw_beats.pop_front());
            b_due.push_back(cycle + $urandom_range(40));
            beat <= 0;
          end else begin
            beat <= beat + 1;
          end
        end
      end
      if (b_due.size() != 0 && b_due[0] <= cycle) begin
        bs_rsp.valid <= 1'b1;
        void'(b_due.pop_front());
      end
    end
  end

  // Check commits and free the ring
  // The reader stalls from reset, so the first fill happens with rdptr at 0.
  always @(posedge clk) begin
    if (!rst_n) begin
      rdptr      <= '0;
      seen_wrptr <= '0;
      read_delay <= 0;
      bytes_done <= 0;
      fullest    <= 0;
    end else begin
      if (ring_distance(rdptr, wrptr) > fullest) fullest <= ring_distance(rdptr, wrptr);
      if (wrptr != seen_wrptr) begin
        int unsigned length;
        length = ring_distance(seen_wrptr, wrptr);
        if (length > sent.size()) begin
          fail($sformatf("commit of %0d bytes, only %0d were sent", length, sent.size()));
        end
        for (int unsigned i = 0; i < length; i++) begin
          byte expected;
          expected = sent.pop_front();
          if (mem[(seen_wrptr+i)%RING_SIZE] != expected) begin
            $display("tb_ring_space: byte %0d at offset %0d is %h, expected %h", bytes_done + i,
                     (seen_wrptr + i) % RING_SIZE, mem[(seen_wrptr+i)%RING_SIZE], expected);
            errors++;
          end
        end
        bytes_done <= bytes_done + length;
        seen_wrptr <= wrptr;
        read_delay <= $urandom_range(200);
      end else if (rdptr != seen_wrptr && !stalled(cycle)) begin
        if (read_delay == 0) rdptr <= seen_wrptr;
        else read_delay <= read_delay - 1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
    if (cycle % 20000 == 0 && cycle != 0) begin
      $display("tb_ring_space: cycle %0d, %0d NAL units sent, %0d bytes committed, fullest %0d",
               cycle, nals_sent, bytes_done, fullest);
    end
  end

  initial begin
    errors = 0;
    rst_n  = 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;

    // Run, then let the last NAL unit commit
    wait (cycle >= RUN_CYCLES);
    wait ((!byte_valid && sent.size() == 0) || cycle >= WATCHDOG);
    repeat (100) @(posedge clk);
    $display(
        "tb_ring_space: %0d NAL units, %0d bytes, %0d beats checked, fullest %0d of %0d, %0d full cycles",
        nals_sent, bytes_done, beats_checked, fullest, RING_SIZE, full_stalls);
    if (cycle >= WATCHDOG)
      fail($sformatf("watchdog at cycle %0d, %0d bytes left", cycle, sent.size()));
    else if (errors != 0) fail($sformatf("%0d errors", errors));
    else if (too_big || error) fail("unexpected ring error");
    else if (nals_done != nals_sent)
      fail($sformatf("%0d row done pulses for %0d NAL units", nals_done, nals_sent));
    else if (fullest < RING_SIZE - 256) fail("the ring never filled");
    else if (full_stalls == 0) fail("the source was never held back by a full ring");
    else
      $display(
          "TEST PASSED: %0d NAL units and %0d bytes committed in order", nals_sent, bytes_done
      );
    $finish;
  end

  // Stop at the first error on +stop_on_error
  tb_stop_on_error u_stop_on_error (.i_failed(errors != 0));

endmodule
