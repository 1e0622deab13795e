// pv_slot unit testbench
`timescale 1ns / 1ps

module tb_slot;
  import pv_pkg::*;

  localparam int MAX_MB = 8192;
  localparam int NEVER = 1 << 30;
  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int PRIME = PRIME_SLOTS;
  localparam int DRAIN = DRAIN_SLOTS;

  typedef enum int {
    ACT_ROWS,
    ACT_RD_ERR,
    ACT_REC_ERR,
    ACT_REC_OVERFLOW,
    ACT_SKIP_DONE,
    ACT_ROW_DONE,
    ACT_FRAME_DONE,
    ACT_ABORT,
    ACT_REC_BUSY
  } action_kind_e;

  typedef struct {
    int           slot;
    int           slot_cycle;
    action_kind_e kind;
    int           value;
    err_kind_e    err_kind;
    int           client;
  } action_t;

  // Delivery of a map row
  typedef enum int {
    MAP_RANDOM,
    MAP_IN_TIME,
    MAP_LATE_CYCLE,
    MAP_MISSING,
    MAP_SLVERR,
    MAP_DECERR
  } map_mode_e;

  typedef struct {
    longint cycle;
    int     row;
    int     beat;
    logic   last;
    logic   err;
  } map_beat_t;

  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  pv_cfg_t                     cfg;
  pv_frame_t                   frame;
  logic                        frame_req;
  logic                        frame_go = 1'b0;
  logic           [MB_ROW_W:0] rows_ready = '0;
  logic                        frame_end;
  logic                        force_idr;
  logic                        frame_start;
  pv_strobe_t                  pre;
  pv_strobe_t                  s1;
  pv_strobe_t                  s2;
  pv_strobe_t                  s3;
  pv_strobe_t                  s4;
  slot_cycle_t                 slot_cycle;
  slot_num_t                   slot_num;
  logic                        bank;
  logic           [       3:0] done = '0;
  pv_rd_err_t                  rd_err = '0;
  logic                        rec_wr_err = 1'b0;
  logic                        rec_overflow = 1'b0;
  logic                        rec_idle = 1'b1;
  logic                        bs_abort = 1'b0;
  logic                        bs_row_done = 1'b0;
  logic                        bs_frame_done = 1'b0;
  pv_events_t                  events;
  pv_coder_cost_t              coder_cost = '0;
  pv_escape_t                  escape;
  pv_mb_bins_t                 coder_final = '0;
  pv_rd_req_t                  map_req;
  logic                        map_ready = 1'b1;
  pv_rd_beat_t                 map_beat = '0;

  longint                      cycle = 0;
  int                          errors = 0;
  int                          checks = 0;

  // Frame under test
  int                          cols;
  int                          rows;
  int                          slice_rows;
  int                          slot_cycles;
  int                          frame_qp;
  action_t                     actions                 [     $];
  logic                        in_frame = 1'b0;
  int                          frame_slot = -1;
  int                          end_slot = NEVER;
  logic                        frame_had_error;

  // Reference schedule
  int                          entry_slot              [MAX_MB];
  int                          kill_after              [MAX_MB];
  int                          stop_slot;
  int                          next_mb;
  logic                        slice_open;
  logic                        prev_s4_valid;
  int                          prev_s4_mb;
  int                          bubble_slots;

  // Stage done model
  int                          done_due                [     4];
  logic                        skip_done               [     4];
  logic                        stage_busy              [     4];
  logic                        stage_reported          [     4];
  logic                        overrun_expected;
  logic                        frame_done_checked;
  int                          injected_force = 0;

  // Slot counter history
  logic                        started = 1'b0;
  int                          last_slot_cycle;
  slot_num_t                   last_slot_num;
  logic                        last_bank;
  int                          slot_length;
  longint                      req_rise_cycle;
  longint                      end_start_cycle;
  longint                      rec_idle_rise_cycle = 0;
  logic                        req_q = 1'b0;

  // One-cycle event expectations
  logic                        exp_force_q = 1'b0;
  logic                        exp_bus_q = 1'b0;
  logic                        exp_late_q = 1'b0;
  logic                        exp_abort_q = 1'b0;
  logic                        exp_row_q = 1'b0;
  logic                        exp_bs_done_q = 1'b0;
  int                          count_force = 0;
  int                          count_overrun = 0;

  // Coder costs and expected escapes of the current frame
  // The final cost comes one cycle after the S3 record at cycle 684
  localparam int FINAL_CYCLE = 685;
  int   escape_fd;
  int   trace_count;
  int   trace_cost       [MAX_MB];
  int   trace_pcm_cost   [MAX_MB];
  int   trace_escape     [MAX_MB];
  int   trace_final      [MAX_MB];
  int   trace_backlog    [MAX_MB];
  logic s3_live = 1'b0;
  int   s3_mb = 0;
  int   decisions = 0;
  int   escapes = 0;
  int   bins_due = -1;
  int   backlog_due = -1;

  // QP map of the frame under test, and the plan of the next frame
  logic               map_en = 1'b0;
  logic        [31:0] map_addr = '0;
  int                 hold_percent = 0;
  map_mode_e          map_mode                [MAX_MB_ROWS];
  logic signed [ 7:0] map_bytes               [MAX_MB_ROWS] [MAP_ROW_BYTES];
  logic               plan_map_en = 1'b0;
  logic        [31:0] plan_map_addr = '0;
  int                 plan_hold_percent = 0;
  map_mode_e          plan_mode               [MAX_MB_ROWS];

  // Map requests and beats
  longint             frame_start_cycle = 0;
  slot_num_t          frame_start_num = '0;
  logic               map_requested           [MAX_MB_ROWS];
  longint             map_landed              [MAX_MB_ROWS];
  map_beat_t          beat_queue              [          $];
  longint             last_beat_cycle = 0;
  int                 hold_cycles = 0;
  pv_rd_req_t         last_req = '0;
  logic               last_req_waiting = 1'b0;
  int                 req_row = -1;
  int                 req_deadline_slot = 0;
  longint             map_err_cycle = -1;
  bit                 merge_source = 1'b0;
  longint             merge_cycle = -1;
  err_kind_e          map_err_kind = ERR_NONE;
  int                 map_err_mb = 0;

  // Late map row reported by pv_slot itself
  int                 late_mb = -1;
  longint             late_until = 0;
  logic               late_event_seen = 1'b0;
  logic               late_force_seen = 1'b0;

  // Map totals
  int                 map_requests = 0;
  int                 map_beats = 0;
  int                 map_late_rows = 0;
  int                 map_edge_rows = 0;
  int                 qp_low = 0;
  int                 qp_high = 0;
  int                 offset_clamped = 0;
  int                 map_mbs = 0;
  int                 late_rows;
  int                 edge_rows;
  pv_rd_err_t         exp_rd_err_q = '0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  pv_slot dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_frame        (frame),
      .o_frame_req    (frame_req),
      .i_frame_go     (frame_go),
      .i_rows_ready   (rows_ready),
      .o_frame_end    (frame_end),
      .o_force_idr    (force_idr),
      .o_frame_start  (frame_start),
      .o_pre          (pre),
      .o_s1           (s1),
      .o_s2           (s2),
      .o_s3           (s3),
      .o_s4           (s4),
      .o_slot_cycle   (slot_cycle),
      .o_slot_num     (slot_num),
      .o_bank         (bank),
      .i_s1_done      (done[0]),
      .i_s2_done      (done[1]),
      .i_s3_done      (done[2]),
      .i_s4_done      (done[3]),
      .i_rd_err       (rd_err),
      .i_rec_wr_err   (rec_wr_err),
      .i_rec_overflow (rec_overflow),
      .i_rec_idle     (rec_idle),
      .i_bs_abort     (bs_abort),
      .i_bs_wr_err    (1'b0),
      .i_bs_row_done  (bs_row_done),
      .i_bs_frame_done(bs_frame_done),
      .i_mb_bits_valid(1'b0),
      .i_mb_bits      (16'd0),
      .i_ring_wrptr   (32'd0),
      .i_ring_restart (1'b0),
      .o_s2_force_skip(),
      .o_filler_bytes (),
      .o_last_frame_bits(),
      .i_rec          ('0),
      .o_rec          (),
      .i_coder_cost   (coder_cost),
      .o_escape       (escape),
      .i_coder_final  (coder_final),
      .o_map_req      (map_req),
      .i_map_ready    (map_ready),
      .i_map_beat     (map_beat),
      .o_events       (events)
  );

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
      if (errors < 40) $display("[%0d] ERROR: %s", cycle, message);
    end
  endtask

  // Macroblock geometry from the frame size and slice height
  function automatic int mb_row(input int mb);
    return mb / cols;
  endfunction

  function automatic int mb_col(input int mb);
    return mb % cols;
  endfunction

  function automatic int slice_height();
    return (slice_rows == 0) ? rows : slice_rows;
  endfunction

  function automatic logic is_slice_last(input int mb);
    return mb_col(mb) == cols - 1 &&
        (mb_row(mb) == rows - 1 || mb_row(mb) % slice_height() == slice_height() - 1);
  endfunction

  // Map offset and QP of a macroblock
  function automatic int map_offset(input int mb);
    int entry;
    int limit;
    entry = int'(map_bytes[mb_row(mb)][mb_col(mb)]);
    limit = int'(MAP_OFFSET_MAX);
    if (entry > limit) return limit;
    if (entry < -limit) return -limit;
    return entry;
  endfunction

  function automatic int expected_qp(input int mb);
    int qp;
    if (!map_en) return frame_qp;
    qp = frame_qp + map_offset(mb);
    if (qp < 0) return 0;
    if (qp > 51) return 51;
    return qp;
  endfunction

  function automatic int map_beats_per_row();
    return (cols + 15) / 16;
  endfunction

  function automatic longint slot_start_cycle(input int slot);
    return frame_start_cycle + longint'(slot) * longint'(slot_cycles);
  endfunction

  // Map row requested in a slot: row 0 at priming, row r with (r, 0) in prefetch
  function automatic int map_row_due(input int slot);
    if (slot == 0) return 0;
    for (int row = 1; row < rows; row++) if (entry_slot[row*cols] == slot) return row;
    return -1;
  endfunction

  // A macroblock holds position 0 (prefetch), 1 (between) or 2 to 5 (S1 to S4)
  function automatic logic alive(input int mb, input int position, input int slot);
    if (entry_slot[mb] < 0 || entry_slot[mb] + position != slot) return 1'b0;
    if (kill_after[mb] < slot) return 1'b0;
    if (stop_slot < slot && entry_slot[mb] + 2 > stop_slot) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int find_mb(input int position, input int slot);
    for (int mb = 0; mb < next_mb; mb++) if (alive(mb, position, slot)) return mb;
    return -1;
  endfunction

  function automatic logic may_enter(input int slot);
    return next_mb < cols * rows && kill_after[next_mb] >= slot && stop_slot >= slot;
  endfunction

  task automatic check_strobe(input pv_strobe_t strobe, input int mb, input string stage);
    int qp;
    if (mb < 0) begin
      check(strobe.bubble, $sformatf(
            "slot %0d %s: macroblock %0d, expected a bubble", frame_slot, stage, strobe.mb_idx));
      return;
    end
    check(!strobe.bubble, $sformatf(
          "slot %0d %s: bubble, expected macroblock %0d", frame_slot, stage, mb));
    if (strobe.bubble) return;
    check(int'(strobe.mb_idx) == mb && int'(strobe.mb_col) == mb_col(mb
          ) && int'(strobe.mb_row) == mb_row(mb), $sformatf(
          "slot %0d %s: macroblock %0d (%0d,%0d), expected %0d",
          frame_slot,
          stage,
          strobe.mb_idx,
          strobe.mb_col,
          strobe.mb_row,
          mb
          ));
    check(strobe.slice_first == (mb_col(mb) == 0 && mb_row(mb) % slice_height() == 0), $sformatf(
          "slot %0d %s: slice_first of %0d", frame_slot, stage, mb));
    check(strobe.slice_top == (mb_row(mb) % slice_height() == 0), $sformatf(
          "slot %0d %s: slice_top of %0d", frame_slot, stage, mb));
    check(strobe.slice_last == is_slice_last(mb), $sformatf(
          "slot %0d %s: slice_last of %0d", frame_slot, stage, mb));
    check(strobe.frame_last == (mb == cols * rows - 1), $sformatf(
          "slot %0d %s: frame_last of %0d", frame_slot, stage, mb));
    // The prefetch QP is left open with a map, because the row may not have landed
    qp = expected_qp(mb);
    if (stage != "pre" || !map_en) begin
      check(int'(strobe.qp) == qp, $sformatf(
            "slot %0d %s: qp %0d of macroblock %0d, expected %0d",
            frame_slot,
            stage,
            strobe.qp,
            mb,
            qp
            ));
    end

    // Count the clipped and limited offsets once per macroblock
    if (stage == "S1" && map_en) begin
      map_mbs++;
      if (frame_qp + map_offset(mb) < 0) qp_low++;
      if (frame_qp + map_offset(mb) > 51) qp_high++;
      if (map_offset(mb) != int'(map_bytes[mb_row(mb)][mb_col(mb)])) offset_clamped++;
    end
  endtask

  // Step the reference schedule at each slot start of a frame
  task automatic model_slot();
    int expected[6];
    logic any_alive;
    logic close_expected;
    logic is_end;
    int due_row;

    // Check that the map row due in the last slot was requested
    if (map_en && frame_slot >= 1) begin
      due_row = map_row_due(frame_slot - 1);
      if (due_row >= 0 && kill_after[due_row*cols] > frame_slot - 1 &&
          stop_slot > frame_slot - 1) begin
        check(map_requested[due_row], $sformatf(
              "slot %0d: map row %0d not requested", frame_slot - 1, due_row));
      end
    end

    // Enter the next macroblock into prefetch
    if (may_enter(frame_slot)) begin
      if ((frame_slot == PRIME - 2 && next_mb == 0) ||
          (frame_slot == PRIME - 1 && next_mb == 1) ||
          (frame_slot >= PRIME && mb_row(
              next_mb
          ) < int'(rows_ready))) begin
        entry_slot[next_mb] = frame_slot;
        next_mb++;
      end else if (frame_slot >= PRIME) begin
        bubble_slots++;
      end
    end

    any_alive = 1'b0;
    for (int position = 0; position < 6; position++) begin
      expected[position] = find_mb(position, frame_slot);
      if (expected[position] >= 0) any_alive = 1'b1;
    end
    is_end = frame_slot >= PRIME && !any_alive && !may_enter(frame_slot);

    check_strobe(pre, (frame_slot >= PRIME) ? expected[0] : -1, "pre");
    check_strobe(s1, expected[2], "S1");
    check_strobe(s2, expected[3], "S2");
    check_strobe(s3, expected[4], "S3");
    check_strobe(s4, expected[5], "S4");

    // Close the slice after its last macroblock or at frame end
    close_expected = slice_open && ((prev_s4_valid && is_slice_last(prev_s4_mb)) || is_end);
    check(s4.close_slice == close_expected, $sformatf(
          "slot %0d: close_slice %0b, expected %0b", frame_slot, s4.close_slice, close_expected));
    if (close_expected) slice_open = 1'b0;
    if (expected[5] >= 0 && mb_col(
            expected[5]
        ) == 0 && mb_row(
            expected[5]
        ) % slice_height() == 0) begin
      slice_open = 1'b1;
    end
    prev_s4_valid = expected[5] >= 0;
    prev_s4_mb = expected[5];

    check(frame_end == is_end, $sformatf(
          "slot %0d: frame_end %0b, expected %0b", frame_slot, frame_end, is_end));
    check(events.frame_done == ((is_end && frame_had_error) || exp_bs_done_q), $sformatf(
          "slot %0d: frame_done event %0b", frame_slot, events.frame_done));
    frame_done_checked = 1'b1;
    if (is_end) begin
      end_slot = frame_slot;
      end_start_cycle = cycle;
      in_frame = 1'b0;
      $display("[%0d] frame ends at slot %0d with %0d waiting slots", cycle, frame_slot,
               bubble_slots);
    end
  endtask

  // Discard every macroblock from the given one on
  task automatic kill_from(input int first_mb);
    for (int mb = first_mb; mb < cols * rows; mb++) begin
      if (kill_after[mb] > frame_slot) kill_after[mb] = frame_slot;
    end
  endtask

  // A map row must be complete two cycles before the last cycle of the slot before S1
  task automatic map_landing();
    int row;
    if (!in_frame || !map_en || frame_slot < 1 || int'(slot_cycle) != slot_cycles - 2) return;
    row = -1;
    for (int r = 0; r < rows; r++) if (entry_slot[r*cols] == frame_slot - 1) row = r;
    if (row < 0 || kill_after[row*cols] <= frame_slot || stop_slot <= frame_slot) return;
    if (map_landed[row] == cycle - 1) map_edge_rows++;
    if (map_landed[row] >= 0) return;

    // Expect a late read of the row from pv_slot, in one of the next cycles
    late_mb = row * cols;
    late_until = cycle + 5;
    late_event_seen = 1'b0;
    late_force_seen = 1'b0;
    frame_had_error = 1'b1;
    injected_force++;
    map_late_rows++;
    kill_from(late_mb);
    if (merge_source) merge_cycle = cycle + 1;
    $display("[%0d] map row %0d not complete in slot %0d", cycle, row, frame_slot);
  endtask

  // Place the beats of a map row that was just taken
  task automatic schedule_map_row(input int row);
    int     beats;
    int     gap;
    longint latest;
    longint first;
    longint last;
    beats  = map_beats_per_row();
    latest = slot_start_cycle(req_deadline_slot) - 3;
    first  = cycle + 1 + longint'($urandom_range(0, 20));
    if (first <= last_beat_cycle) first = last_beat_cycle + 1;
    case (map_mode[row])
      MAP_IN_TIME: last = latest;
      MAP_LATE_CYCLE: last = latest + 1;
      MAP_MISSING: last = latest + 2 + 200;
      MAP_SLVERR, MAP_DECERR: begin
        last = first + beats - 1;
        if (latest - 20 > last) last += longint'($urandom_range(0, int'(latest - 20 - last)));
      end
      default: begin
        last = first + beats - 1;
        if (latest > last) last += longint'($urandom_range(0, int'(latest - last)));
      end
    endcase
    if (last - (beats - 1) < first) begin
      $display("[%0d] map row %0d taken too late for its plan", cycle, row);
      last = first + beats - 1;
    end
    gap = (last - 2 * (beats - 1) >= first && $urandom_range(0, 1) == 1) ? 2 : 1;
    for (int beat = 0; beat < beats; beat++) begin
      map_beat_t entry;
      entry.cycle = last - longint'((beats - 1 - beat) * gap);
      entry.row   = row;
      entry.beat  = beat;
      entry.last  = beat == beats - 1;
      entry.err   = map_mode[row] == MAP_SLVERR || map_mode[row] == MAP_DECERR;
      beat_queue.push_back(entry);
    end
    last_beat_cycle = last;

    // pv_mem reports a failed burst after its beats, a missing one after the deadline
    if (map_mode[row] == MAP_SLVERR || map_mode[row] == MAP_DECERR) begin
      map_err_cycle = last + 1 + longint'($urandom_range(0, 3));
      map_err_kind = map_mode[row] == MAP_SLVERR ? ERR_SLVERR : ERR_DECERR;
      map_err_mb = row * cols;
    end else if (map_mode[row] == MAP_MISSING) begin
      map_err_cycle = slot_start_cycle(req_deadline_slot) + 8;
      map_err_kind = ERR_LATE;
      map_err_mb = row * cols;
    end
  endtask

  // Check a new map request against the schedule
  task automatic check_map_request();
    int row;
    slot_num_t deadline;
    req_row = -1;
    if (!in_frame || !map_en) begin
      check(1'b0, $sformatf(
            "map request for macroblock %0d in a frame without a map", map_req.mb_idx));
      return;
    end
    row = map_row_due(frame_slot);
    if (row < 0 || map_requested[row]) begin
      check(1'b0, $sformatf(
            "slot %0d: map request for macroblock %0d not due", frame_slot, map_req.mb_idx));
      return;
    end
    map_requested[row] = 1'b1;
    map_requests++;
    req_row = row;
    req_deadline_slot = (row == 0) ? PRIME : frame_slot + 2;
    deadline = frame_start_num + slot_num_t'(req_deadline_slot);
    check(map_req.addr == map_addr + 32'(MAP_ROW_BYTES * row), $sformatf(
          "map row %0d: address %h, expected %h",
          row,
          map_req.addr,
          map_addr + 32'(MAP_ROW_BYTES * row)
          ));
    check(int'(map_req.len) == map_beats_per_row() - 1, $sformatf(
          "map row %0d: len %0d, expected %0d", row, map_req.len, map_beats_per_row() - 1));
    check(int'(map_req.mb_idx) == row * cols, $sformatf(
          "map row %0d: mb_idx %0d, expected %0d", row, map_req.mb_idx, row * cols));
    check(map_req.deadline == deadline, $sformatf(
          "map row %0d: deadline %0d, expected %0d", row, map_req.deadline, deadline));
  endtask

  // Request handshake and beats of the map client
  task automatic map_client();
    logic fresh;
    if (hold_cycles > 0) hold_cycles--;

    // A request not taken stays as it was
    if (last_req_waiting) begin
      check(map_req.valid && map_req == last_req, "map request dropped or changed before taken");
    end
    fresh = map_req.valid && !last_req_waiting;
    if (fresh) begin
      check_map_request();
      if ($urandom_range(0, 99) < hold_percent) hold_cycles = $urandom_range(1, 300);
    end
    map_ready = hold_cycles == 0;
    if (map_req.valid && map_ready && req_row >= 0) schedule_map_row(req_row);
    if (map_req.valid && map_ready) req_row = -1;
    last_req = map_req;
    last_req_waiting = map_req.valid && !map_ready;

    // Drive the beat due in this cycle
    map_beat = '0;
    if (beat_queue.size() > 0 && beat_queue[0].cycle == cycle) begin
      map_beat_t entry;
      entry = beat_queue.pop_front();
      map_beat.valid = 1'b1;
      map_beat.last = entry.last;
      map_beat.err = entry.err;
      for (int i = 0; i < 16; i++) begin
        map_beat.data[8*i+:8] = map_bytes[entry.row][16*entry.beat+i];
      end
      if (entry.last) map_landed[entry.row] = cycle;
      map_beats++;
    end
    check(beat_queue.size() == 0 || beat_queue[0].cycle > cycle, "map beat schedule out of order");
  endtask

  // Check every cycle on the falling edge, after the outputs settle
  always @(negedge clk) begin
    if (rst_n) begin
      // Slot counter
      check(
          pre.start == s1.start && s1.start == s2.start && s2.start == s3.start &&
            s3.start == s4.start,
          "strobes do not start together");
      if (s1.start) begin
        check(slot_cycle == '0, "start with slot_cycle not 0");
        if (started) begin
          check(slot_num == last_slot_num + 1'b1, "slot_num did not increment");
          check(bank != last_bank, "bank did not toggle");
          if (!frame_start) begin
            check(slot_length == slot_cycles, $sformatf(
                  "slot of %0d cycles, expected %0d", slot_length, slot_cycles));
          end
        end
        started = 1'b1;
        slot_length = 1;
        last_slot_num = slot_num;
        last_bank = bank;

        // Every stage that carried a macroblock must have reported done
        overrun_expected = 1'b0;
        for (int k = 0; k < 4; k++) begin
          if (stage_busy[k] && !stage_reported[k]) overrun_expected = 1'b1;
        end
        check(events.slot_overrun == overrun_expected, $sformatf(
              "slot_overrun event %0b, expected %0b", events.slot_overrun, overrun_expected));
        if (events.slot_overrun) count_overrun++;
        begin
          pv_strobe_t stage[4];
          stage = '{s1, s2, s3, s4};
          for (int k = 0; k < 4; k++) begin
            stage_busy[k] = !stage[k].bubble;
            stage_reported[k] = 1'b0;
            skip_done[k] = 1'b0;
            done_due[k] = stage[k].bubble ? -1 : 150 * (k + 1) + 100;
          end
        end
      end else if (started) begin
        check(int'(slot_cycle) == last_slot_cycle + 1, "slot_cycle did not count");
        check(slot_num == last_slot_num && bank == last_bank, "slot_num or bank moved in a slot");
        check(!events.slot_overrun, "slot_overrun outside a slot start");
        slot_length++;
      end
      last_slot_cycle = int'(slot_cycle);

      // Frame sequence
      check(!frame_start || s1.start, "frame_start without a slot start");
      if (frame_start) begin
        frame_slot = 0;
        in_frame = 1'b1;
        frame_start_cycle = cycle;
        frame_start_num = slot_num;
      end else if (s1.start && frame_slot >= 0) begin
        frame_slot++;
      end
      frame_done_checked = 1'b0;
      if (s1.start && in_frame) model_slot();
      else check(!frame_end, "frame_end outside the expected slot");
      if (!frame_done_checked) begin
        check(events.frame_done == exp_bs_done_q, "frame_done event without a cause");
      end

      // Frame request after the drain slots
      if (frame_req && !req_q) req_rise_cycle = cycle;
      req_q = frame_req;
      if (in_frame) check(!frame_req, "frame_req high during a frame");

      // Events one cycle after their cause, a late map row once in its window
      map_landing();
      if (late_mb >= 0 && force_idr && !exp_force_q && !late_force_seen) begin
        late_force_seen = 1'b1;
      end else begin
        check(force_idr == exp_force_q, "force_idr mismatch");
      end
      check(events.bus_error == exp_bus_q, "bus_error event mismatch");
      if (late_mb >= 0 && events.deadline_miss && !exp_late_q && !late_event_seen) begin
        late_event_seen = 1'b1;
        check(
            events.rd_err.valid && events.rd_err.kind == ERR_LATE &&
              int'(events.rd_err.client) == RD_MAP && int'(events.rd_err.mb_idx) == late_mb,
            $sformatf(
            "late map row reported as kind %0d, client %0d, macroblock %0d, expected %0d",
            events.rd_err.kind,
            events.rd_err.client,
            events.rd_err.mb_idx,
            late_mb
            ));
      end else begin
        check(events.deadline_miss == exp_late_q, "deadline_miss event mismatch");
        if (exp_rd_err_q.valid) begin
          check(events.rd_err == exp_rd_err_q, $sformatf(
                "read error reported as kind %0d, client %0d, macroblock %0d, expected %0d, %0d, %0d",
                events.rd_err.kind,
                events.rd_err.client,
                events.rd_err.mb_idx,
                exp_rd_err_q.kind,
                exp_rd_err_q.client,
                exp_rd_err_q.mb_idx
                ));
        end
      end
      if (late_mb >= 0 && cycle >= late_until) begin
        check(late_event_seen, $sformatf("no late report of map macroblock %0d", late_mb));
        check(late_force_seen, $sformatf("no force_idr for late map macroblock %0d", late_mb));
        late_mb = -1;
      end
      check(events.frame_abandoned == exp_abort_q, "frame_abandoned event mismatch");
      check(events.row_done == exp_row_q, "row_done event mismatch");
      check(!events.config_error, "config_error event from pv_slot");
      if (force_idr) count_force++;

      // Coder cost exchange of the macroblock in S3
      coder_cost  = '0;
      coder_final = '0;
      if (s3.start) begin
        s3_live = !s3.bubble;
        s3_mb   = int'(s3.mb_idx);
      end
      if (escape.valid) begin
        decisions++;
        check(s3_live && int'(slot_cycle) == ESCAPE_DECIDE_CYCLE && int'(escape.mb_idx) == s3_mb,
              $sformatf("decision for macroblock %0d at cycle %0d", escape.mb_idx, slot_cycle));
        check(s3_mb < trace_count && int'(escape.escape) == trace_escape[s3_mb], $sformatf(
              "macroblock %0d: escape %0b, expected %0d", s3_mb, escape.escape, trace_escape[s3_mb]
              ));
        if (escape.escape) escapes++;
      end
      if (s3_live && int'(slot_cycle) == ESCAPE_COST_CYCLE) begin
        coder_cost.valid  = 1'b1;
        coder_cost.mb_idx = mb_idx_t'(s3_mb);
        coder_cost.cycles = coder_cycles_t'(trace_cost[s3_mb]);
      end
      if (s3_live && int'(slot_cycle) == FINAL_CYCLE) begin
        coder_final.valid     = 1'b1;
        coder_final.mb_idx    = mb_idx_t'(s3_mb);
        coder_final.bin_count = coder_cycles_t'(trace_final[s3_mb] / 2);
        coder_final.cycles    = coder_cycles_t'(trace_final[s3_mb]);
        bins_due              = s3_mb;
      end else if (bins_due >= 0) begin
        check(
            dut.mb_bins.valid && int'(dut.mb_bins.mb_idx) == bins_due
              && int'(dut.mb_bins.bin_count) == trace_final[bins_due] / 2
              && int'(dut.mb_bins.cycles) == trace_final[bins_due],
            $sformatf("macroblock %0d: bins not reported", bins_due));
        backlog_due = bins_due;
        bins_due = -1;
      end else if (backlog_due >= 0) begin
        check(int'(dut.coder_backlog) == trace_backlog[backlog_due], $sformatf(
              "macroblock %0d: backlog %0d, expected %0d",
              backlog_due,
              dut.coder_backlog,
              trace_backlog[backlog_due]
              ));
        backlog_due = -1;
      end else begin
        check(!dut.mb_bins.valid, "bins reported without a final cost");
      end

      // Stage done pulses
      done = '0;
      for (int k = 0; k < 4; k++) begin
        if (done_due[k] == int'(slot_cycle) && !skip_done[k]) begin
          done[k] = 1'b1;
          stage_reported[k] = 1'b1;
        end
      end

      // Scripted actions of this cycle
      rd_err = '0;
      rec_wr_err = 1'b0;
      rec_overflow = 1'b0;
      bs_abort = 1'b0;
      bs_row_done = 1'b0;
      bs_frame_done = 1'b0;
      if (frame_slot >= 0) begin
        foreach (actions[i]) begin
          if (actions[i].slot == frame_slot && actions[i].slot_cycle == int'(slot_cycle)) begin
            apply_action(actions[i]);
          end
        end
      end

      // Map requests, beats and the error report of pv_mem
      map_client();
      if (map_err_cycle == cycle) begin
        apply_action(make_action(
                     frame_slot, int'(slot_cycle), ACT_RD_ERR, map_err_mb, map_err_kind, RD_MAP));
        map_err_cycle = -1;
      end

      // Source error for the macroblock before a late map row, in the cycle of the late report,
      // which the lower macroblock wins
      if (merge_cycle == cycle) begin
        apply_action(make_action(
                     frame_slot, int'(slot_cycle), ACT_RD_ERR, late_mb - 1, ERR_SLVERR, RD_SRC));
        late_mb = -1;
        injected_force--;
        merge_cycle = -1;
      end
    end
  end

  task automatic apply_action(input action_t action);
    case (action.kind)
      ACT_ROWS: rows_ready = (MB_ROW_W + 1)'(action.value);
      ACT_RD_ERR: begin
        rd_err.valid = 1'b1;
        rd_err.kind = action.err_kind;
        rd_err.client = 2'(action.client);
        rd_err.mb_idx = mb_idx_t'(action.value);
        frame_had_error = 1'b1;
        injected_force++;
        kill_from(action.value);
        $display("[%0d] read error for macroblock %0d, client %0d, in slot %0d", cycle,
                 action.value, action.client, frame_slot);
      end
      ACT_REC_ERR, ACT_REC_OVERFLOW: begin
        if (action.kind == ACT_REC_ERR) rec_wr_err = 1'b1;
        else rec_overflow = 1'b1;
        frame_had_error = 1'b1;
        injected_force++;
        if (stop_slot > frame_slot) stop_slot = frame_slot;
        $display("[%0d] reconstruction error in slot %0d", cycle, frame_slot);
      end
      ACT_SKIP_DONE: begin
        skip_done[action.value] = 1'b1;
        $display("[%0d] stage %0d done withheld in slot %0d", cycle, action.value + 1, frame_slot);
      end
      ACT_ROW_DONE: bs_row_done = 1'b1;
      ACT_FRAME_DONE: bs_frame_done = 1'b1;
      ACT_REC_BUSY: begin
        rec_idle = 1'b0;
        fork
          begin
            repeat (action.value) @(negedge clk);
            rec_idle = 1'b1;
            rec_idle_rise_cycle = cycle;
          end
        join_none
      end
      ACT_ABORT: begin
        bs_abort = 1'b1;
        injected_force++;
      end
      default: ;
    endcase
  endtask

  // Expected one-cycle events from the inputs of the previous cycle
  always @(posedge clk) begin
    exp_force_q <= rst_n && (rd_err.valid || rec_wr_err || rec_overflow || bs_abort);
    exp_bus_q <= rst_n && ((rd_err.valid && rd_err.kind != ERR_LATE) || rec_wr_err || rec_overflow);
    exp_late_q <= rst_n && rd_err.valid && rd_err.kind == ERR_LATE;
    exp_abort_q <= rst_n && bs_abort;
    exp_row_q <= rst_n && bs_row_done;
    exp_bs_done_q <= rst_n && bs_frame_done;
    exp_rd_err_q <= rst_n ? rd_err : '0;
  end

  // Run one frame to its end and through the drain slots
  task automatic run_frame(input string name, input int frame_cols, input int frame_rows,
                           input int frame_slices, input int frame_slot_cycles, input logic idr,
                           input int initial_rows);
    pv_cfg_t next_cfg;
    pv_frame_t next_frame;
    longint go_cycle;
    int limit;
    int trace_enable;
    int trace_watermark;
    int trace_slot_cycles;
    $display("[%0d] %s: %0dx%0d macroblocks, slice rows %0d, %0d cycles per slot", cycle, name,
             frame_cols, frame_rows, frame_slices, frame_slot_cycles);
    if (plan_map_en) $display("[%0d] map at %h", cycle, plan_map_addr);

    // Wait for the request
    limit = 0;
    while (!frame_req && limit < 20 * 65536) begin
      @(negedge clk);
      #1;
      limit++;
    end
    check(frame_req, $sformatf("%s: no frame request", name));
    if (end_slot != NEVER) begin
      longint expected_rise;
      expected_rise = end_start_cycle + longint'(DRAIN * slot_cycles);
      if (rec_idle_rise_cycle + 1 > expected_rise) expected_rise = rec_idle_rise_cycle + 1;
      check(req_rise_cycle == expected_rise, $sformatf(
            "%s: request rose %0d cycles after the last frame end, expected %0d",
            name,
            req_rise_cycle - end_start_cycle,
            expected_rise - end_start_cycle
            ));
    end

    // Issue the frame, the configuration follows one cycle later
    @(negedge clk);
    #1;
    frame_go = 1'b1;
    go_cycle = cycle;
    rows_ready = (MB_ROW_W + 1)'(initial_rows);
    cols = frame_cols;
    rows = frame_rows;
    slice_rows = frame_slices;
    for (int mb = 0; mb < MAX_MB; mb++) begin
      entry_slot[mb] = -1;
      kill_after[mb] = NEVER;
    end
    stop_slot = NEVER;
    next_mb = 0;
    slice_open = 1'b0;
    prev_s4_valid = 1'b0;
    bubble_slots = 0;
    end_slot = NEVER;
    frame_had_error = 1'b0;

    // Take the planned map and fill it with random entries
    check(beat_queue.size() == 0, $sformatf("%s: map beats of the last frame pending", name));
    beat_queue.delete();
    map_en = plan_map_en;
    map_addr = plan_map_addr;
    hold_percent = plan_hold_percent;
    for (int row = 0; row < MAX_MB_ROWS; row++) begin
      map_mode[row] = plan_mode[row];
      map_requested[row] = 1'b0;
      map_landed[row] = -1;
      for (int i = 0; i < MAP_ROW_BYTES; i++) map_bytes[row][i] = 8'($urandom);
    end
    last_beat_cycle = 0;
    map_err_cycle   = -1;
    if (hold_percent > 0) hold_cycles = $urandom_range(0, 400);
    @(negedge clk);
    #1;
    frame_go = 1'b0;
    next_cfg = cfg;
    next_cfg.mb_cols = mb_col_t'(frame_cols);
    next_cfg.mb_rows = mb_row_t'(frame_rows);
    next_cfg.slice_rows = mb_row_t'(frame_slices);
    next_cfg.slot_cycles = slot_cycle_t'(frame_slot_cycles);
    next_cfg.qp_i = 6'd30;
    next_cfg.qp_p = 6'd34;
    read_trace(trace_enable, trace_watermark, trace_slot_cycles);
    check(trace_slot_cycles == frame_slot_cycles, $sformatf(
          "%s: escape vectors for %0d-cycle slots", name, trace_slot_cycles));
    next_cfg.profile = trace_enable != 0 ? PROFILE_MAIN : PROFILE_BASELINE;
    next_cfg.escape_watermark = 16'(trace_watermark);
    next_frame = '0;
    next_frame.idr = idr;
    next_frame.map_en = plan_map_en;
    next_frame.map_addr = plan_map_addr;
    cfg = next_cfg;
    frame = next_frame;
    slot_cycles = frame_slot_cycles;
    frame_qp = idr ? 30 : 34;
    check(frame_start && cycle == go_cycle + 1, $sformatf(
          "%s: frame_start not in the cycle after go", name));

    // Wait for the end and the drain
    limit = 0;
    while ((in_frame || frame_slot < end_slot + DRAIN) && limit < 20000) begin
      @(negedge clk);
      if (s1.start) limit++;
    end
    check(!in_frame, $sformatf("%s: frame did not end", name));
    actions.delete();
    plan_map_en = 1'b0;
    plan_map_addr = '0;
    plan_hold_percent = 0;
    foreach (plan_mode[row]) plan_mode[row] = MAP_RANDOM;
  endtask

  // Plan a map for the next frame
  task automatic plan_map(input logic [31:0] addr, input int hold);
    plan_map_en = 1'b1;
    plan_map_addr = addr;
    plan_hold_percent = hold;
  endtask

  // Read the costs and expected decisions of the next frame
  task automatic read_trace(output int enable, output int watermark, output int trace_slot_cycles);
    int fields;
    fields = $fscanf(escape_fd, "%d %d %d %d\n", enable, watermark, trace_slot_cycles, trace_count);
    if (fields != 4) begin
      $display("TEST FAILED: escape vectors end early");
      $finish;
    end
    if (trace_count < 0 || trace_count > MAX_MB) begin
      $display("TEST FAILED: %0d escape vectors, at most %0d fit", trace_count, MAX_MB);
      $finish;
      return;
    end
    for (int mb = 0; mb < trace_count; mb++) begin
      fields = $fscanf(
          escape_fd,
          "%d %d %d %d %d\n",
          trace_cost[mb],
          trace_pcm_cost[mb],
          trace_escape[mb],
          trace_final[mb],
          trace_backlog[mb]
      );
      if (fields != 5) begin
        $display("TEST FAILED: escape vector %0d unreadable", mb);
        $finish;
      end
    end
    $display("[%0d] escape vectors: profile %0d, watermark %0d, %0d macroblocks", cycle, enable,
             watermark, trace_count);
  endtask

  function automatic action_t make_action(
      input int slot, input int slot_cycle, input action_kind_e kind, input int value,
      input err_kind_e err_kind = ERR_NONE, input int client = RD_CHROMA);
    action_t action;
    action.slot = slot;
    action.slot_cycle = slot_cycle;
    action.kind = kind;
    action.value = value;
    action.err_kind = err_kind;
    action.client = client;
    return action;
  endfunction

  initial begin
    cfg = '0;
    cfg.mb_cols = 7'd11;
    cfg.mb_rows = 7'd9;
    cfg.slot_cycles = 16'd800;
    cfg.qp_i = 6'd28;
    cfg.qp_p = 6'd28;
    frame = '0;
    slot_cycles = 800;
    for (int k = 0; k < 4; k++) begin
      done_due[k] = -1;
      skip_done[k] = 1'b0;
      stage_busy[k] = 1'b0;
      stage_reported[k] = 1'b0;
    end
    foreach (plan_mode[row]) plan_mode[row] = MAP_RANDOM;
    late_rows = 0;
    edge_rows = 0;
    begin
      int unsigned seed;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      $display("[%0d] tb_slot starting, seed %0d", cycle, seed);
    end
    begin
      string builddir;
      if (!$value$plusargs("builddir=%s", builddir)) builddir = ".";
      escape_fd = $fopen({builddir, "/escape.txt"}, "r");
      if (escape_fd == 0) begin
        $display("TEST FAILED: cannot open %s/escape.txt", builddir);
        $finish;
      end
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Small picture, every row ready
    run_frame("4x2 all rows", 4, 2, 0, 800, 1'b1, 2);
    check(end_slot == PRIME + 8 + 3, $sformatf("4x2 frame took %0d slots", end_slot));

    // Small picture, second row late
    actions.push_back(make_action(9, 400, ACT_ROWS, 2));
    run_frame("4x2 late row", 4, 2, 0, 800, 1'b0, 1);
    check(bubble_slots == 3, $sformatf("4x2 late row waited %0d slots, expected 3", bubble_slots));

    // Larger picture with slices and rows arriving slower than the encoder
    for (int r = 2; r <= 9; r++) actions.push_back(make_action(13 * (r - 1), 400, ACT_ROWS, r));
    actions.push_back(make_action(40, 10, ACT_ROW_DONE, 0));
    actions.push_back(make_action(41, 799, ACT_FRAME_DONE, 0));
    actions.push_back(make_action(60, 0, ACT_ABORT, 0));
    run_frame("11x9 slices of 2, late rows", 11, 9, 2, 800, 1'b1, 1);

    // Read error in the middle of a slice
    actions.push_back(make_action(30, 250, ACT_RD_ERR, 25, ERR_SLVERR));
    actions.push_back(make_action(31, 250, ACT_RD_ERR, 40, ERR_DECERR));
    run_frame("11x9 read error", 11, 9, 0, 800, 1'b0, 9);

    // Late read at a slot boundary, slices of 3
    actions.push_back(make_action(50, 799, ACT_RD_ERR, 44, ERR_LATE));
    run_frame("11x9 late read", 11, 9, 3, 800, 1'b1, 9);

    // Error that falls on the first macroblock of a slice
    actions.push_back(make_action(40, 100, ACT_RD_ERR, 33, ERR_SLVERR));
    run_frame("11x9 error at slice start", 11, 9, 3, 800, 1'b1, 9);

    // Reconstruction write error and overflow stop S1 entry
    actions.push_back(make_action(8, 300, ACT_REC_ERR, 0));
    run_frame("4x2 reconstruction error", 4, 2, 0, 800, 1'b1, 2);
    actions.push_back(make_action(20, 5, ACT_REC_OVERFLOW, 0));
    run_frame("11x9 reconstruction overflow", 11, 9, 1, 800, 1'b1, 9);

    // Error during priming ends the frame without a macroblock
    actions.push_back(make_action(1, 100, ACT_RD_ERR, 0, ERR_DECERR));
    run_frame("4x2 error in priming", 4, 2, 0, 800, 1'b1, 2);

    // Error for macroblock 1 during priming
    actions.push_back(make_action(4, 700, ACT_RD_ERR, 1, ERR_LATE));
    run_frame("4x2 error for macroblock 1", 4, 2, 0, 800, 1'b1, 2);

    // A stage that misses its done pulse
    $assertoff(0, tb_slot.dut.a_done_s2);
    $assertoff(0, tb_slot.dut.a_done_s4);
    actions.push_back(make_action(7, 10, ACT_SKIP_DONE, 1));
    actions.push_back(make_action(12, 10, ACT_SKIP_DONE, 3));
    run_frame("4x2 overrun", 4, 2, 0, 800, 1'b0, 2);
    check(count_overrun == 2, $sformatf("%0d overrun events, expected 2", count_overrun));
    $asserton(0, tb_slot.dut.a_done_s2);
    $asserton(0, tb_slot.dut.a_done_s4);

    // Pending reconstruction writes hold off the next request
    actions.push_back(make_action(14, 300, ACT_REC_BUSY, 4000));
    run_frame("4x2 reconstruction writes pending", 4, 2, 0, 800, 1'b0, 2);

    // Longer slot
    run_frame("4x2 longer slot", 4, 2, 1, 1000, 1'b0, 2);
    actions.push_back(make_action(2, 400, ACT_ROWS, 1));
    for (int r = 2; r <= 9; r++) actions.push_back(make_action(4 + 12 * r, 400, ACT_ROWS, r));
    run_frame("11x9 longer slot, rows late", 11, 9, 4, 1000, 1'b0, 0);

    // Escape every macroblock at watermark 0, then with bubbles at the largest watermark
    run_frame("11x9 watermark 0", 11, 9, 0, 800, 1'b1, 9);
    for (int r = 2; r <= 9; r++) actions.push_back(make_action(13 * (r - 1), 400, ACT_ROWS, r));
    run_frame("11x9 largest watermark, rows late", 11, 9, 1, 800, 1'b0, 1);
    run_frame("11x9 watermark above the largest", 11, 9, 0, 800, 1'b0, 9);
    check(decisions > 500 && escapes > 100 && escapes < decisions, $sformatf(
          "%0d decisions with %0d escapes", decisions, escapes));
    $display("[%0d] %0d escape decisions, %0d escapes", cycle, decisions, escapes);

    // Map rows of one beat, every row ready, request held off now and then
    plan_map(32'h1000_0000, 50);
    run_frame("4x3 map, slices of 1", 4, 3, 1, 800, 1'b1, 3);
    check(bubble_slots == 0 && map_late_rows == 0, "4x3 map frame waited or was cut");
    late_rows = map_late_rows;
    edge_rows = map_edge_rows;

    // Full-width rows of eight beats with rows late, row 1 landing in the last allowed cycle
    plan_map(32'h2345_6780, 50);
    plan_mode[1] = MAP_IN_TIME;
    actions.push_back(make_action(150, 400, ACT_ROWS, 2));
    actions.push_back(make_action(300, 400, ACT_ROWS, 3));
    run_frame("120x3 map, slices of 2, rows late", 120, 3, 2, 800, 1'b0, 1);
    check(map_late_rows == late_rows && map_edge_rows > edge_rows, $sformatf(
          "120x3 map frame: %0d rows late and %0d in the last cycle, expected 0 and 1",
          map_late_rows - late_rows,
          map_edge_rows - edge_rows
          ));
    late_rows = map_late_rows;
    edge_rows = map_edge_rows;

    // Two beats at the top of the address space, rows 0 and 2 in the last allowed cycle
    plan_map(32'hFFFF_FE00, 30);
    plan_mode[0] = MAP_IN_TIME;
    plan_mode[2] = MAP_IN_TIME;
    run_frame("17x4 map, slices of 3", 17, 4, 3, 800, 1'b0, 4);
    check(map_late_rows == late_rows && map_edge_rows >= edge_rows + 2, $sformatf(
          "17x4 map frame: %0d rows late and %0d in the last cycle, expected 0 and 2",
          map_late_rows - late_rows,
          map_edge_rows - edge_rows
          ));

    // An unaligned map address without MAP_EN is never read
    plan_map_addr = 32'h0000_1234;
    plan_hold_percent = 50;
    run_frame("11x4 map address without MAP_EN", 11, 4, 2, 800, 1'b0, 4);

    // Map row 2 lands one cycle late
    plan_map(32'h0040_0000, 0);
    plan_mode[2] = MAP_LATE_CYCLE;
    late_rows = map_late_rows;
    run_frame("11x4 map row 2 one cycle late", 11, 4, 2, 800, 1'b0, 4);
    check(map_late_rows == late_rows + 1, "map row 2 not found late");

    // Map row 1 still missing at its deadline, reported by pv_mem as well
    plan_map(32'h0040_0200, 50);
    plan_mode[1] = MAP_MISSING;
    late_rows = map_late_rows;
    run_frame("11x4 map row 1 missing", 11, 4, 0, 800, 1'b1, 4);
    check(map_late_rows == late_rows + 1, "map row 1 not found late");

    // SLVERR on map row 2, DECERR on map row 0
    plan_map(32'h0040_0400, 50);
    plan_mode[2] = MAP_SLVERR;
    run_frame("11x4 map row 2 SLVERR", 11, 4, 3, 800, 1'b0, 4);
    plan_map(32'h0040_0600, 0);
    plan_mode[0] = MAP_DECERR;
    run_frame("4x2 map row 0 DECERR", 4, 2, 0, 800, 1'b1, 2);

    // Map row 0 lands one cycle late during priming
    plan_map(32'h0040_0800, 0);
    plan_mode[0] = MAP_LATE_CYCLE;
    late_rows = map_late_rows;
    run_frame("4x2 map row 0 one cycle late", 4, 2, 0, 800, 1'b1, 2);
    check(map_late_rows == late_rows + 1, "map row 0 not found late");

    // Sixteen columns in one beat, longer slot
    plan_map(32'h0040_0A00, 50);
    actions.push_back(make_action(25, 600, ACT_ROWS, 2));
    actions.push_back(make_action(50, 600, ACT_ROWS, 3));
    run_frame("16x3 map, longer slot, rows late", 16, 3, 1, 1000, 1'b0, 1);

    // Map row 2 late in the cycle of a source error for the macroblock before it
    plan_map(32'h0040_0C00, 0);
    plan_mode[2] = MAP_LATE_CYCLE;
    merge_source = 1'b1;
    late_rows = map_late_rows;
    run_frame("11x4 map row 2 late beside a source error", 11, 4, 2, 800, 1'b0, 4);
    merge_source = 1'b0;
    check(map_late_rows == late_rows + 1, "map row 2 not found late beside the source error");

    check(map_requests > 0 && map_beats > 0 && qp_low > 0 && qp_high > 0 && offset_clamped > 0,
          "map frames reached no clipped QP or limited offset");
    $display("[%0d] %0d map requests, %0d beats, %0d late rows, %0d macroblocks with a map", cycle,
             map_requests, map_beats, map_late_rows, map_mbs);
    $display("[%0d] QP clipped at 0 in %0d, at 51 in %0d, offset limited in %0d", cycle, qp_low,
             qp_high, offset_clamped);

    repeat (10) @(negedge clk);
    check(count_force == injected_force, $sformatf(
          "%0d force_idr pulses, expected %0d", count_force, injected_force));
    $display("[%0d] %0d checks, %0d errors", cycle, checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d of %0d checks failed", errors, checks);
    $finish;
  end

  // Stop at the first error on +stop_on_error
  tb_stop_on_error u_stop_on_error (.i_failed(errors != 0));

endmodule
