// pv_slot QP map testbench
`timescale 1ns / 1ps

module tb_slot_map;
  import pv_pkg::*;

  localparam int SLOT = 800;
  localparam int PRIME = PRIME_SLOTS;
  localparam int MAX_ROWS = 8;
  localparam int NONE = -1;
  localparam int WATCHDOG_CYCLES = 3000000;

  typedef struct {
    longint                cycle;
    logic [AXI_DATA_W-1:0] data;
    logic                  last;
  } beat_t;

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
  pv_events_t                  events;
  pv_rd_req_t                  map_req;
  logic                        map_ready = 1'b1;
  pv_rd_beat_t                 map_beat = '0;
  pv_coder_cost_t              coder_cost = '0;
  pv_mb_bins_t                 coder_final = '0;
  logic                        s3_live = 1'b0;
  mb_idx_t                     s3_mb = '0;

  longint                      cycle = 0;
  int                          errors = 0;
  int                          checks = 0;

  // Frame under test
  int                          cols;
  int                          rows;
  logic                        map_en;
  int                          base_qp;
  logic           [      31:0] map_base;
  int                          map_bytes        [MAX_ROWS] [MAP_ROW_BYTES];
  int                          edge_row;
  int                          late_row;
  logic                        late_far;
  int                          latency;
  logic                        in_frame = 1'b0;
  longint                      start_cycle;
  slot_num_t                   start_slot;

  // Results of the frame
  int                          requests;
  int                          s1_count;
  int                          s3_count;
  int                          late_seen;
  int                          force_seen;
  int                          low_clips = 0;
  int                          high_clips = 0;
  int                          edge_rows = 0;

  // Map memory, in order as one AXI ID returns it
  beat_t                       beats            [       $];
  longint                      next_free = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  pv_slot dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cfg            (cfg),
      .i_frame          (frame),
      .o_frame_req      (frame_req),
      .i_frame_go       (frame_go),
      .i_rows_ready     (rows_ready),
      .o_frame_end      (frame_end),
      .o_force_idr      (force_idr),
      .o_frame_start    (frame_start),
      .o_pre            (pre),
      .o_s1             (s1),
      .o_s2             (s2),
      .o_s3             (s3),
      .o_s4             (s4),
      .o_slot_cycle     (slot_cycle),
      .o_slot_num       (slot_num),
      .o_bank           (bank),
      .i_s1_done        (done[0]),
      .i_s2_done        (done[1]),
      .i_s3_done        (done[2]),
      .i_s4_done        (done[3]),
      .i_rd_err         ('0),
      .o_map_req        (map_req),
      .i_map_ready      (map_ready),
      .i_map_beat       (map_beat),
      .i_rec_wr_err     (1'b0),
      .i_rec_overflow   (1'b0),
      .i_rec_idle       (1'b1),
      .i_bs_abort       (1'b0),
      .i_bs_wr_err      (1'b0),
      .i_bs_row_done    (1'b0),
      .i_bs_frame_done  (1'b0),
      .i_mb_bits_valid  (1'b0),
      .i_mb_bits        (16'd0),
      .i_ring_wrptr     (32'd0),
      .i_ring_restart   (1'b0),
      .o_s2_force_skip  (),
      .o_filler_bytes   (),
      .o_last_frame_bits(),
      .i_rec            ('0),
      .o_rec            (),
      .i_coder_cost     (coder_cost),
      .o_escape         (),
      .i_coder_final    (coder_final),
      .o_events         (events)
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

  // Expected values from the map contract
  function automatic int clamp_offset(input int value);
    if (value < -51) return -51;
    if (value > 51) return 51;
    return value;
  endfunction

  function automatic int expected_qp(input int mb);
    int qp;
    if (!map_en) return base_qp;
    qp = base_qp + clamp_offset(map_bytes[mb/cols][mb%cols]);
    if (qp < 0) return 0;
    if (qp > 51) return 51;
    return qp;
  endfunction

  // First cycle of the slot in which macroblock mb enters S1
  function automatic longint s1_cycle(input int mb);
    return start_cycle + longint'((PRIME + mb) * SLOT);
  endfunction

  // Queue the beats of a map row, the last one in the cycle the frame asks for
  task automatic answer(input int row, input int len);
    longint last;
    longint first;
    longint due;
    beat_t  beat;
    due = s1_cycle(row * cols);
    if (row == edge_row) last = due - 3;
    else if (row == late_row) last = late_far ? due + 8 * SLOT : due - 2;
    else if (cycle + latency > next_free) last = cycle + latency + len;
    else last = next_free + len;
    first = last - len;
    check(first > cycle && first >= next_free, $sformatf(
          "row %0d: beats cannot start at cycle %0d after the request at %0d", row, first, cycle));
    for (int b = 0; b <= len; b++) begin
      beat.cycle = first + b;
      beat.last  = b == len;
      for (int k = 0; k < 16; k++) begin
        beat.data[8*k+:8] = 8'(row < MAX_ROWS ? map_bytes[row][16*b+k] : 0);
      end
      beats.push_back(beat);
    end
    next_free = last + 1;
  endtask

  // Drive the map beats and the stage completions
  always @(negedge clk) begin
    #1;
    map_beat <= '0;
    if (beats.size() != 0 && beats[0].cycle == cycle) begin
      map_beat.valid <= 1'b1;
      map_beat.data  <= beats[0].data;
      map_beat.last  <= beats[0].last;
      void'(beats.pop_front());
    end
    done <= {
      s4.start && !s4.bubble, s3.start && !s3.bubble, s2.start && !s2.bubble, s1.start && !s1.bubble
    };

    // Give the escape check a small coder cost for every S3 macroblock
    if (s3.start) begin
      s3_live <= !s3.bubble;
      s3_mb   <= s3.mb_idx;
    end
    coder_cost  <= '0;
    coder_final <= '0;
    if (s3_live && int'(slot_cycle) == ESCAPE_COST_CYCLE) begin
      coder_cost.valid  <= 1'b1;
      coder_cost.mb_idx <= s3_mb;
      coder_cost.cycles <= coder_cycles_t'(100);
    end
    if (s3_live && int'(slot_cycle) == ESCAPE_DECIDE_CYCLE + 1) begin
      coder_final.valid     <= 1'b1;
      coder_final.mb_idx    <= s3_mb;
      coder_final.bin_count <= coder_cycles_t'(50);
      coder_final.cycles    <= coder_cycles_t'(100);
    end
  end

  // Check the map client and the QP of every stage
  always @(negedge clk) begin
    if (rst_n) begin
      if (frame_start) begin
        in_frame    = 1'b1;
        start_cycle = cycle;
        start_slot  = slot_num;
        requests    = 0;
        s1_count    = 0;
        s3_count    = 0;
        late_seen   = 0;
        force_seen  = 0;
      end

      if (map_req.valid && map_ready) begin
        int     row;
        longint want_cycle;
        row = requests;
        want_cycle = (row == 0) ? start_cycle + 1 : s1_cycle(row * cols) - 2 * SLOT + 1;
        check(map_en && in_frame, "map read without a map");
        check(row < rows, $sformatf("map row %0d of %0d rows", row, rows));
        check(cycle == want_cycle, $sformatf(
              "map row %0d requested at cycle %0d, expected %0d", row, cycle, want_cycle));
        check(map_req.addr == map_base + 32'(MAP_ROW_BYTES * row), $sformatf(
              "map row %0d address %h", row, map_req.addr));
        check(int'(map_req.len) == (cols - 1) / 16, $sformatf(
              "map row %0d burst length %0d for %0d columns", row, map_req.len, cols));
        check(int'(map_req.mb_idx) == row * cols, $sformatf(
              "map row %0d mb_idx %0d", row, map_req.mb_idx));
        check(map_req.deadline == start_slot + slot_num_t'(PRIME + row * cols), $sformatf(
              "map row %0d deadline %0d, S1 entry of its first macroblock in slot %0d",
              row,
              map_req.deadline,
              start_slot + slot_num_t'(PRIME + row * cols)
              ));
        requests++;
        answer(row, int'(map_req.len));
      end

      if (s1.start && !s1.bubble) begin
        check(cycle == s1_cycle(int'(s1.mb_idx)), $sformatf(
              "macroblock %0d enters S1 at cycle %0d", s1.mb_idx, cycle));
        check(int'(s1.qp) == expected_qp(int'(s1.mb_idx)), $sformatf(
              "S1 QP %0d of macroblock %0d, expected %0d",
              s1.qp,
              s1.mb_idx,
              expected_qp(
                  int'(s1.mb_idx)
              )
              ));
        check(late_row == NONE || int'(s1.mb_idx) < late_row * cols, $sformatf(
              "macroblock %0d enters S1 after the late map row %0d", s1.mb_idx, late_row));
        if (map_en && base_qp + clamp_offset(map_bytes[s1.mb_row][s1.mb_col]) < 0) low_clips++;
        if (map_en && base_qp + clamp_offset(map_bytes[s1.mb_row][s1.mb_col]) > 51) high_clips++;
        if (s1.mb_col == '0 && int'(s1.mb_row) == edge_row) edge_rows++;
        s1_count++;
      end

      if (s2.start && !s2.bubble) begin
        check(int'(s2.qp) == expected_qp(int'(s2.mb_idx)), $sformatf(
              "S2 QP %0d of macroblock %0d, expected %0d",
              s2.qp,
              s2.mb_idx,
              expected_qp(
                  int'(s2.mb_idx)
              )
              ));
      end

      if (s3.start && !s3.bubble) begin
        check(int'(s3.qp) == expected_qp(int'(s3.mb_idx)), $sformatf(
              "S3 QP %0d of macroblock %0d, expected %0d",
              s3.qp,
              s3.mb_idx,
              expected_qp(
                  int'(s3.mb_idx)
              )
              ));
        s3_count++;
      end

      if (events.deadline_miss) begin
        int late_idx;
        late_idx = late_row * cols;
        check(late_row != NONE, "deadline miss without a late map row");
        check(
            events.rd_err.valid && events.rd_err.kind == ERR_LATE &&
              events.rd_err.client == 2'(RD_MAP) && int'(events.rd_err.mb_idx) == late_idx,
            $sformatf(
            "late report client %0d macroblock %0d, expected client %0d macroblock %0d",
            events.rd_err.client,
            events.rd_err.mb_idx,
            RD_MAP,
            late_idx
            ));
        check(cycle == s1_cycle(late_idx), $sformatf(
              "late report at cycle %0d, expected %0d", cycle, s1_cycle(late_idx)));
        late_seen++;
      end
      check(!events.bus_error, "bus error without a failed read");
      if (force_idr) force_seen++;
      if (frame_end) in_frame = 1'b0;
    end
  end

  // Fill the map of a frame, with the clamp edges in the first columns
  task automatic fill_map(input int frame_cols);
    int edges[8] = '{-128, -52, -51, -1, 0, 51, 52, 127};
    for (int row = 0; row < MAX_ROWS; row++) begin
      for (int col = 0; col < MAP_ROW_BYTES; col++) begin
        map_bytes[row][col] = $urandom_range(255) - 128;
        if (col < 8) map_bytes[row][col] = edges[(col+row)%8];
      end
    end
    if (frame_cols < 8) map_bytes[0][frame_cols-1] = 127;
  endtask

  // Run one frame with a map, or without one
  task automatic run_frame(input string name, input int frame_cols, input int frame_rows,
                           input logic idr, input int qp, input logic with_map, input int on_edge,
                           input int late, input logic far = 1'b0);
    pv_cfg_t   next_cfg;
    pv_frame_t next_frame;
    int        limit;
    $display("[%0d] frame: %s, %0dx%0d, QP %0d, %s", cycle, name, frame_cols, frame_rows, qp,
             with_map ? "map" : "no map");

    // Wait for the request
    limit = 0;
    while (!frame_req && limit < 20 * SLOT) begin
      @(negedge clk);
      limit++;
    end
    check(frame_req, $sformatf("%s: no frame request", name));

    // Issue the frame, the configuration follows one cycle later
    @(negedge clk);
    #2;
    frame_go = 1'b1;
    rows_ready = (MB_ROW_W + 1)'(frame_rows);
    cols = frame_cols;
    rows = frame_rows;
    map_en = with_map;
    base_qp = qp;
    edge_row = on_edge;
    late_row = late;
    late_far = far;
    map_base = 32'h4000_0000 + 32'($urandom_range(1023) * MAP_ROW_BYTES * MAX_ROWS);
    fill_map(frame_cols);
    @(negedge clk);
    #2;
    frame_go = 1'b0;
    next_cfg = cfg;
    next_cfg.mb_cols = mb_col_t'(frame_cols);
    next_cfg.mb_rows = mb_row_t'(frame_rows);
    next_cfg.qp_i = qp_t'(qp);
    next_cfg.qp_p = qp_t'(qp);
    next_frame = '0;
    next_frame.idr = idr;
    next_frame.map_en = with_map;
    // Give a frame without a map an unaligned address, which must not be read
    next_frame.map_addr = with_map ? map_base : map_base + 32'd4;
    cfg = next_cfg;
    frame = next_frame;

    // Wait for the end
    limit = 0;
    while (!(frame_start === 1'b0 && !in_frame) && limit < (frame_cols * frame_rows + 20) * SLOT)
    begin
      @(negedge clk);
      limit++;
    end
    check(!in_frame, $sformatf("%s: frame did not end", name));

    // Count the results
    if (late == NONE) begin
      check(s1_count == frame_cols * frame_rows && s3_count == frame_cols * frame_rows, $sformatf(
            "%s: %0d macroblocks in S1 and %0d in S3", name, s1_count, s3_count));
      check(requests == (with_map ? frame_rows : 0), $sformatf("%s: %0d map reads", name, requests
            ));
      check(late_seen == 0 && force_seen == 0, $sformatf("%s: late report", name));
    end else begin
      check(s1_count == late * frame_cols, $sformatf(
            "%s: %0d macroblocks in S1 before the late row, expected %0d",
            name,
            s1_count,
            late * frame_cols
            ));
      check(requests == late + 1, $sformatf("%s: %0d map reads", name, requests));
      check(late_seen == 1 && force_seen == 1, $sformatf(
            "%s: %0d late reports and %0d forced IDR pulses", name, late_seen, force_seen));
    end
  endtask

  initial begin
    cfg = '0;
    cfg.mb_cols = 7'd20;
    cfg.mb_rows = 7'd3;
    cfg.slot_cycles = 16'(SLOT);
    cfg.qp_i = 6'd26;
    cfg.qp_p = 6'd26;
    frame = '0;
    cols = 20;
    rows = 3;
    edge_row = NONE;
    late_row = NONE;
    latency = 40;
    $display("[%0d] tb_slot_map starting", cycle);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Maps of one to eight beats, a row landing on the last allowed cycle, and QP clips
    run_frame("IDR with a map, row 1 on the edge", 20, 3, 1'b1, 26, 1'b1, 1, NONE);
    run_frame("P without a map", 20, 3, 1'b0, 30, 1'b0, NONE, NONE);
    latency = 300;
    run_frame("1920-wide strip, high clips", 120, 2, 1'b0, 50, 1'b1, 1, NONE);
    latency = 5;
    run_frame("low clips, row 2 on the edge", 17, 3, 1'b0, 3, 1'b1, 2, NONE);
    run_frame("narrowest picture", 4, 2, 1'b0, 20, 1'b1, 0, NONE);

    // A late row, then a late row whose beats arrive in the next frame
    run_frame("row 2 late", 20, 4, 1'b0, 28, 1'b1, 1, 2);
    run_frame("row 1 late past the frame", 20, 3, 1'b1, 28, 1'b1, NONE, 1, 1'b1);
    run_frame("after the stale row", 20, 3, 1'b1, 28, 1'b1, 2, NONE);
    run_frame("P without a map after maps", 20, 3, 1'b0, 28, 1'b0, NONE, NONE);

    check(low_clips > 0 && high_clips > 0, $sformatf(
          "%0d low and %0d high clips", low_clips, high_clips));
    check(edge_rows == 6, $sformatf("%0d rows landed on the last allowed cycle", edge_rows));
    check(beats.size() == 0, $sformatf("%0d map beats never delivered", beats.size()));
    repeat (10) @(negedge clk);
    $display("[%0d] %0d S1 QP clips at 0, %0d at 51", cycle, low_clips, high_clips);
    $display("[%0d] %0d checks, %0d errors", cycle, checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d of %0d checks failed", errors, checks);
    $finish;
  end

  // Stop at the first error on +stop_on_error
  tb_stop_on_error u_stop_on_error (.i_failed(errors != 0));

endmodule
