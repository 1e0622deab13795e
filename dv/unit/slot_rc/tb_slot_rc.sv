// Rate controller testbench
module tb_slot_rc;
  import pv_pkg::*;

  localparam int SLOT = 800;
  localparam int COUNT_CYCLE = 777;
  localparam int DRAIN = 2;
  localparam int MAX_PICS = 32;
  localparam int MAX_MB = 128;
  localparam int MAX_ELEMS = 256;
  localparam int RING_BYTES = 65536;
  localparam longint WATCHDOG_CYCLES = 64'd60_000_000;

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  pv_cfg_t                  cfg;
  pv_frame_t                frame;
  logic                     frame_start = 1'b0;
  logic                     frame_end = 1'b0;
  logic                     cand_valid = 1'b0;
  mb_idx_t                  cand_idx = '0;
  logic                     issue = 1'b0;
  mb_idx_t                  s1_idx = '0;
  mb_idx_t                  s2_idx = '0;
  qp_t                      qp_s3;
  qp_t                      qp_s1;
  logic                     force_skip;
  logic                     bits_valid = 1'b0;
  logic      [        15:0] bits = '0;
  mb_idx_t                  bits_idx = '0;
  logic      [        31:0] ring_wrptr = '0;
  logic                     bs_frame_done = 1'b0;
  logic      [FILLER_W-1:0] filler_bytes;
  logic                     hold_start;
  logic      [        31:0] last_frame_bits;

  longint                   cycle = 0;
  int                       errors = 0;
  int                       checks = 0;

  // Vectors from the reference model
  int                       cols;
  int                       rows;
  int                       pictures = 0;
  int                       pic_idr              [MAX_PICS];
  int                       pic_qp               [MAX_PICS];
  int                       pic_stream           [MAX_PICS];
  int                       pic_filler           [MAX_PICS];
  int                       pic_units            [MAX_PICS];
  int                       pic_delay            [MAX_PICS];
  int                       mb_count             [MAX_PICS] [MAX_MB];
  int                       mb_qp                [MAX_PICS] [MAX_MB];
  int                       mb_search_qp         [MAX_PICS] [MAX_MB];
  int                       mb_forced            [MAX_PICS] [MAX_MB];

  // Commits in picture order
  longint                   commit_due           [MAX_PICS];
  int                       committed = 0;
  int                       ended = 0;
  int                       bubbles = 0;
  int                       held_slots = 0;

  pv_slot_rc u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cfg            (cfg),
      .i_frame          (frame),
      .i_frame_start    (frame_start),
      .i_frame_end      (frame_end),
      .i_cand_valid     (cand_valid),
      .i_cand_idx       (cand_idx),
      .i_issue          (issue),
      .i_s1_idx         (s1_idx),
      .i_s2_idx         (s2_idx),
      .o_qp_s3          (qp_s3),
      .o_qp_s1          (qp_s1),
      .o_force_skip     (force_skip),
      .i_bits_valid     (bits_valid),
      .i_bits           (bits),
      .i_bits_idx       (bits_idx),
      .i_bins_valid     (1'b0),
      .i_bins           (16'd0),
      .i_bins_pcm       (1'b0),
      .i_bins_idx       ('0),
      .i_ring_wrptr     (ring_wrptr),
      .i_bs_frame_done  (bs_frame_done),
      .o_filler_bytes   (filler_bytes),
      .o_hold_start     (hold_start),
      .o_last_frame_bits(last_frame_bits)
  );

  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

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

  // Read the registers and pictures written by rc_vectors.py
  task automatic load_vectors();
    string builddir;
    string tag;
    int fd;
    int fields;
    int values[11];
    int mb;
    if (!$value$plusargs("builddir=%s", builddir)) builddir = ".";
    fd = $fopen({builddir, "/rc_vectors.txt"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s/rc_vectors.txt", builddir);
      $finish;
    end
    cfg   = '0;
    frame = '0;
    while (!$feof(
        fd
    )) begin
      fields = $fscanf(fd, "%s", tag);
      if (fields != 1) break;
      if (tag == "R") begin
        fields = $fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d %d %d",
            values[0],
            values[1],
            values[2],
            values[3],
            values[4],
            values[5],
            values[6],
            values[7],
            values[8],
            values[9],
            values[10]
        );
        cols = values[0];
        rows = values[1];
        if (cols <= 0 || rows <= 0 || cols * rows > MAX_MB) begin
          $display("TEST FAILED: %0dx%0d macroblocks do not fit", cols, rows);
          $finish;
          return;
        end
        cfg.mb_cols = mb_col_t'(cols);
        cfg.mb_rows = mb_row_t'(rows);
        cfg.profile = PROFILE_BASELINE;
        cfg.rc_cbr = 1'b1;
        cfg.rc_cpb_bits = values[2];
        cfg.rc_target_bits = values[3];
        cfg.rc_init_bits = values[4];
        cfg.rc_mb_target = RC_MB_TARGET_W'(values[5]);
        cfg.rc_gain_shift = RC_SHIFT_W'(values[6]);
        cfg.qp_i = qp_t'(values[7]);
        cfg.qp_p = qp_t'(values[8]);
        cfg.qp_min = qp_t'(values[9]);
        cfg.qp_max = qp_t'(values[10]);
        cfg.slot_cycles = slot_cycle_t'(SLOT);
        cfg.ring_size = RING_BYTES;
      end else if (tag == "P") begin
        fields = $fscanf(
            fd,
            "%d %d %d %d %d %d %d",
            values[0],
            values[1],
            values[2],
            values[3],
            values[4],
            values[5],
            values[6]
        );
        if (pictures >= MAX_PICS) begin
          $display("TEST FAILED: more than %0d pictures", MAX_PICS);
          $finish;
          return;
        end
        pic_idr[pictures] = values[1];
        pic_qp[pictures] = values[2];
        pic_stream[pictures] = values[3];
        pic_filler[pictures] = values[4];
        pic_units[pictures] = values[5];
        pic_delay[pictures] = values[6];
        pictures++;
      end else if (tag == "M") begin
        fields = $fscanf(fd, "%d %d %d %d %d", mb, values[0], values[1], values[2], values[3]);
        if (pictures < 1 || mb < 0 || mb >= MAX_MB) begin
          $display("TEST FAILED: macroblock %0d outside a picture", mb);
          $finish;
          return;
        end
        mb_count[pictures-1][mb] = values[0];
        mb_qp[pictures-1][mb] = values[1];
        mb_search_qp[pictures-1][mb] = values[2];
        mb_forced[pictures-1][mb] = values[3];
      end else begin
        $display("TEST FAILED: unknown vector line %s", tag);
        $finish;
      end
    end
    $fclose(fd);
    $display("[%0d] loaded %0d pictures of %0dx%0d macroblocks", cycle, pictures, cols, rows);
  endtask

  // Commit each picture to the ring after its delay, in two pointer steps
  always @(posedge clk) begin
    bs_frame_done <= 1'b0;
    if (committed < ended && cycle == commit_due[committed] - 20) begin
      ring_wrptr <= (ring_wrptr + 32'(pic_stream[committed] / 2)) % RING_BYTES;
    end
    if (committed < ended && cycle == commit_due[committed]) begin
      ring_wrptr <= (ring_wrptr + 32'(pic_stream[committed] - pic_stream[committed] / 2 +
                                      pic_units[committed])) % RING_BYTES;
      bs_frame_done <= 1'b1;
      committed <= committed + 1;
    end
  end

  // Check the size of every committed picture
  int sizes_seen = 0;

  always @(posedge clk) begin
    if (bs_frame_done) begin
      @(negedge clk);
      check(last_frame_bits == 32'(8 * (pic_stream[sizes_seen] + pic_units[sizes_seen])), $sformatf(
            "picture %0d: LAST_FRAME_BITS %0d, expected %0d",
            sizes_seen,
            last_frame_bits,
            8 * (pic_stream[sizes_seen] + pic_units[sizes_seen])
            ));
      sizes_seen++;
    end
  end

  // Run one picture through the positions of pv_slot, with random bubbles
  task automatic run_picture(input int k);
    int elems[MAX_ELEMS];
    int count;
    int last_slot;
    int entrant;
    int mb;
    int total;

    // Lay out the macroblocks, with bubbles after the first two
    total = cols * rows;
    count = 0;
    for (int n = 0; n < total; n++) begin
      if (n >= 2 && $urandom_range(0, 99) < 12) begin
        repeat ($urandom_range(
            1, 2
        )) begin
          // Keep room for the macroblocks still to come
          if (count + total - n < MAX_ELEMS) begin
            elems[count++] = -1;
            bubbles++;
          end
        end
      end
      elems[count++] = n;
    end
    last_slot = count - 1 + 8;

    // Start the picture
    @(negedge clk);
    frame.idr = pic_idr[k] != 0;
    frame.rc_restart = k == 0;
    frame_start = 1'b1;
    @(negedge clk);
    frame_start = 1'b0;

    for (int slot = 0; slot <= last_slot; slot++) begin
      for (int c = 0; c < SLOT; c++) begin
        // Hold the S2 macroblock, which enters S3 at the boundary
        entrant = slot - 6;
        cand_valid = entrant >= 0 && entrant < count && elems[entrant] >= 0;
        cand_idx = cand_valid ? mb_idx_t'(elems[entrant]) : '0;

        // Report the count of the S4 macroblock
        entrant = slot - 8;
        bits_valid = 1'b0;
        if (c == COUNT_CYCLE && entrant >= 0 && entrant < count && elems[entrant] >= 0) begin
          mb = elems[entrant];
          bits_valid = 1'b1;
          bits = 16'(mb_count[k][mb]);
          bits_idx = mb_idx_t'(mb);
        end

        // Check the boundary
        issue = 1'b0;
        if (c == SLOT - 1) begin
          entrant = slot + 1 - 7;
          issue = entrant >= 0 && entrant < count && elems[entrant] >= 0;
          entrant = slot + 1 - 5;
          s1_idx = (entrant >= 0 && entrant < count && elems[entrant] >= 0) ?
              mb_idx_t'(elems[entrant]) : '0;
          entrant = slot + 1 - 6;
          s2_idx = (entrant >= 0 && entrant < count && elems[entrant] >= 0) ?
              mb_idx_t'(elems[entrant]) : '0;
          #0.5;
          entrant = slot + 1 - 7;
          if (issue) begin
            mb = elems[entrant];
            check(int'(qp_s3) == mb_qp[k][mb], $sformatf(
                  "picture %0d macroblock %0d: QP %0d, expected %0d", k, mb, qp_s3, mb_qp[k][mb]));
          end
          entrant = slot + 1 - 5;
          if (entrant >= 0 && entrant < count && elems[entrant] >= 0) begin
            mb = elems[entrant];
            check(int'(qp_s1) == mb_search_qp[k][mb], $sformatf(
                  "picture %0d macroblock %0d: S1 QP %0d, expected %0d",
                  k,
                  mb,
                  qp_s1,
                  mb_search_qp[k][mb]
                  ));
          end
          entrant = slot + 1 - 6;
          if (entrant >= 0 && entrant < count && elems[entrant] >= 0) begin
            mb = elems[entrant];
            check(int'(force_skip) == mb_forced[k][mb], $sformatf(
                  "picture %0d macroblock %0d: forced skip %0b, expected %0d",
                  k,
                  mb,
                  force_skip,
                  mb_forced[k][mb]
                  ));
          end
        end
        @(negedge clk);
      end
    end

    // End the picture and check its filler
    frame_end = 1'b1;
    #0.5;
    check(int'(filler_bytes) == pic_filler[k], $sformatf(
          "picture %0d: %0d filler bytes, expected %0d", k, filler_bytes, pic_filler[k]));
    commit_due[k] = cycle + longint'(pic_delay[k]);
    if (k > 0 && commit_due[k] < commit_due[k-1] + 40) commit_due[k] = commit_due[k-1] + 40;
    ended = k + 1;
    @(negedge clk);
    frame_end = 1'b0;
  endtask

  initial begin
    $display("[%0d] tb_slot_rc starting", cycle);
    load_vectors();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    for (int k = 0; k < pictures; k++) begin
      // Wait for the drain slots, then for the commit of the picture before the previous one
      repeat (DRAIN * SLOT) @(negedge clk);
      while (hold_start) begin
        held_slots++;
        check(k >= 2 && committed < k - 1, $sformatf(
              "picture %0d held with %0d pictures committed", k, committed));
        repeat (SLOT) @(negedge clk);
      end
      if (k >= 2) begin
        check(committed >= k - 1, $sformatf(
              "picture %0d starts before picture %0d is committed", k, k - 2));
      end
      $display("[%0d] picture %0d, %s, picture QP %0d, %0d committed", cycle, k,
               pic_idr[k] ? "IDR" : "P", pic_qp[k], committed);
      run_picture(k);
    end

    // Let every commit land
    while (committed < pictures) @(negedge clk);
    repeat (5) @(negedge clk);
    check(sizes_seen == pictures, $sformatf("%0d sizes seen of %0d", sizes_seen, pictures));
    $display("[%0d] %0d bubbles, %0d slots held for commits", cycle, bubbles, held_slots);
    $display("[%0d] %0d checks, %0d errors", cycle, checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d of %0d checks failed", errors, checks);
    $finish;
  end

  // Stop at the first error on +stop_on_error
  tb_stop_on_error u_stop_on_error (.i_failed(errors != 0));

endmodule
