// Rate controller testbench
module tb_slot_rc;
  import pv_pkg::*;

  localparam int SLOT = 800;
  localparam int BINS_CYCLE = 686;
  localparam int COUNT_CYCLE = 777;
  localparam int DRAIN = 2;
  localparam int MAX_RUNS = 24;
  localparam int MAX_PICS = 320;
  localparam int MAX_MB = 128;
  localparam int MAX_ELEMS = 256;
  localparam longint WATCHDOG_CYCLES = 64'd120_000_000;

  // Words of a run, a picture and a macroblock in the vector arrays
  localparam int RUN_WORDS = 16;
  localparam int RUN_PROFILE = 0;
  localparam int RUN_COLS = 1;
  localparam int RUN_ROWS = 2;
  localparam int RUN_CPB = 3;
  localparam int RUN_TARGET = 4;
  localparam int RUN_INIT = 5;
  localparam int RUN_MB_TARGET = 6;
  localparam int RUN_SHIFT = 7;
  localparam int RUN_QP_I = 8;
  localparam int RUN_QP_P = 9;
  localparam int RUN_QP_MIN = 10;
  localparam int RUN_QP_MAX = 11;
  localparam int RUN_RING = 12;
  localparam int RUN_CBR = 13;
  localparam int RUN_RING_RESTART = 14;
  localparam int RUN_FIRST = 15;

  localparam int PIC_WORDS = 16;
  localparam int PIC_IDR = 0;
  localparam int PIC_QP = 1;
  localparam int PIC_STREAM = 2;
  localparam int PIC_FILLER = 3;
  localparam int PIC_UNITS = 4;
  localparam int PIC_DELAY = 5;
  localparam int PIC_REFRESH = 6;
  localparam int PIC_CPB = 7;
  localparam int PIC_TARGET = 8;
  localparam int PIC_MB_TARGET = 9;
  localparam int PIC_SHIFT = 10;
  localparam int PIC_QP_I = 11;
  localparam int PIC_QP_P = 12;
  localparam int PIC_QP_MIN = 13;
  localparam int PIC_QP_MAX = 14;
  localparam int PIC_RUN = 15;

  localparam int MB_WORDS = 9;
  localparam int MB_BITS = 0;
  localparam int MB_BINS = 1;
  localparam int MB_PCM = 2;
  localparam int MB_QP = 3;
  localparam int MB_SEARCH_QP = 4;
  localparam int MB_FORCED = 5;
  localparam int MB_LEVEL = 6;
  localparam int MB_OFFSET = 7;

  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  pv_cfg_t                    cfg;
  pv_frame_t                  frame;
  logic                       frame_start = 1'b0;
  logic                       frame_end = 1'b0;
  logic                       cand_valid = 1'b0;
  mb_idx_t                    cand_idx = '0;
  map_offset_t                cand_offset = '0;
  map_offset_t                s1_offset = '0;
  logic                       issue = 1'b0;
  mb_idx_t                    s1_idx = '0;
  mb_idx_t                    s2_idx = '0;
  qp_t                        qp_s3;
  qp_t                        qp_s1;
  logic                       force_skip;
  logic                       bits_valid = 1'b0;
  logic        [        15:0] bits = '0;
  mb_idx_t                    bits_idx = '0;
  logic                       bins_valid = 1'b0;
  logic        [        15:0] bin_count = '0;
  logic                       bins_pcm = 1'b0;
  mb_idx_t                    bins_idx = '0;
  logic        [        31:0] ring_wrptr = '0;
  logic                       ring_restart = 1'b0;
  logic                       bs_frame_done = 1'b0;
  logic        [FILLER_W-1:0] filler_bytes;
  logic                       hold_start;
  logic        [        31:0] last_frame_bits;

  longint                     cycle = 0;
  int                         errors = 0;
  int                         checks = 0;
  int                         offset_checks = 0;

  // Vectors from the reference model
  longint                     runs_data            [        MAX_RUNS * RUN_WORDS];
  string                      run_name             [                    MAX_RUNS];
  longint                     pics                 [        MAX_PICS * PIC_WORDS];
  longint                     mbs                  [MAX_PICS * MAX_MB * MB_WORDS];
  int                         runs = 0;
  int                         pictures = 0;
  int                         cols;
  int                         rows;
  int                         ring_bytes = 65536;

  // Commits in picture order
  longint                     commit_due           [                    MAX_PICS];
  int                         committed = 0;
  int                         ended = 0;
  int                         bubbles = 0;
  int                         held_slots = 0;

  pv_slot_rc u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cfg            (cfg),
      .i_frame          (frame),
      .i_frame_start    (frame_start),
      .i_frame_end      (frame_end),
      .i_cand_valid     (cand_valid),
      .i_cand_idx       (cand_idx),
      .i_cand_offset    (cand_offset),
      .i_issue          (issue),
      .i_s1_idx         (s1_idx),
      .i_s1_offset      (s1_offset),
      .i_s2_idx         (s2_idx),
      .o_qp_s3          (qp_s3),
      .o_qp_s1          (qp_s1),
      .o_force_skip     (force_skip),
      .i_bits_valid     (bits_valid),
      .i_bits           (bits),
      .i_bits_idx       (bits_idx),
      .i_bins_valid     (bins_valid),
      .i_bins           (bin_count),
      .i_bins_pcm       (bins_pcm),
      .i_bins_idx       (bins_idx),
      .i_ring_wrptr     (ring_wrptr),
      .i_ring_restart   (ring_restart),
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

  // Clamp every address before the read, because the settle pass before reset runs on random
  // state and Verilator may read the array before it applies a guard around the read
  function automatic longint run_word(int run, int offset);
    logic in_range;
    int   address;
    in_range = run >= 0 && run < MAX_RUNS && offset >= 0 && offset < RUN_WORDS;
    address  = in_range ? run * RUN_WORDS + offset : 0;
    return in_range ? runs_data[address] : 0;
  endfunction

  function automatic longint pic_word(int pic, int offset);
    logic in_range;
    int   address;
    in_range = pic >= 0 && pic < MAX_PICS && offset >= 0 && offset < PIC_WORDS;
    address  = in_range ? pic * PIC_WORDS + offset : 0;
    return in_range ? pics[address] : 0;
  endfunction

  function automatic longint mb_word(int pic, int mb, int offset);
    logic in_range;
    int   address;
    in_range = pic >= 0 && pic < MAX_PICS && mb >= 0 && mb < MAX_MB && offset >= 0 &&
        offset < MB_WORDS;
    address = in_range ? (pic * MAX_MB + mb) * MB_WORDS + offset : 0;
    return in_range ? mbs[address] : 0;
  endfunction

  function automatic longint due_at(int pic);
    logic in_range;
    int   address;
    in_range = pic >= 0 && pic < MAX_PICS;
    address  = in_range ? pic : 0;
    return in_range ? commit_due[address] : 0;
  endfunction

  // Committed bytes of a picture, its slices and its filler units
  function automatic int pic_bytes(int pic);
    return int'(pic_word(pic, PIC_STREAM) + pic_word(pic, PIC_UNITS));
  endfunction

  task automatic check(input logic condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      if (errors < 40) $display("[%0d] ERROR: %s", cycle, message);
    end
  endtask

  // Offset of a macroblock from the vectors, or a random one where the port carries nothing.
  // The random offsets come from a linear congruential generator of their own, so that the
  // bubbles of every run stay those of the runs without a map.
  int unsigned offset_state = 32'd7;

  function automatic map_offset_t offset_of(int pic, int mb, logic valid);
    if (valid) return map_offset_t'(mb_word(pic, mb, MB_OFFSET));
    offset_state = offset_state * 32'd1103515245 + 32'd12345;
    return map_offset_t'(int'((offset_state >> 16) % (2 * MAP_OFFSET_MAX + 1)) - MAP_OFFSET_MAX);
  endfunction

  task automatic fail_load(input string message);
    $display("TEST FAILED: %s", message);
    $finish;
  endtask

  // Read the runs, pictures and macroblocks written by rc_vectors.py
  task automatic load_vectors();
    string builddir;
    string tag;
    string name;
    int fd;
    int fields;
    longint values[16];
    int mb;
    int total;
    if (!$value$plusargs("builddir=%s", builddir)) builddir = ".";
    fd = $fopen({builddir, "/rc_vectors.txt"}, "r");
    if (fd == 0) fail_load($sformatf("cannot open %s/rc_vectors.txt", builddir));
    foreach (mbs[i]) mbs[i] = -1;
    total = 0;
    while (!$feof(
        fd
    )) begin
      fields = $fscanf(fd, "%s", tag);
      if (fields != 1) break;
      if (tag == "R") begin
        fields = $fscanf(
            fd,
            "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
            name,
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
            values[10],
            values[11],
            values[12],
            values[13],
            values[14]
        );
        if (fields != 16) fail_load($sformatf("run line %0d has %0d fields", runs, fields));
        if (runs >= MAX_RUNS) fail_load($sformatf("more than %0d runs", MAX_RUNS));
        if (values[1] <= 0 || values[2] <= 0 || values[1] * values[2] > MAX_MB) begin
          fail_load($sformatf("%0dx%0d macroblocks do not fit", values[1], values[2]));
        end
        if (runs > 0 && values[14] == 0 && values[12] < run_word(runs - 1, RUN_RING)) begin
          fail_load($sformatf("run %s has a smaller ring than the run before", name));
        end
        for (int i = 0; i < RUN_FIRST; i++) runs_data[runs*RUN_WORDS+i] = values[i];
        runs_data[runs*RUN_WORDS+RUN_FIRST] = pictures;
        run_name[runs] = name;
        runs++;
      end else if (tag == "P") begin
        fields = $fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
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
            values[10],
            values[11],
            values[12],
            values[13],
            values[14],
            values[15]
        );
        if (fields != 16) fail_load($sformatf("picture line %0d has %0d fields", pictures, fields));
        if (runs < 1) fail_load("picture before the first run");
        if (pictures >= MAX_PICS) fail_load($sformatf("more than %0d pictures", MAX_PICS));
        for (int i = 0; i < PIC_RUN; i++) pics[pictures*PIC_WORDS+i] = values[i+1];
        pics[pictures*PIC_WORDS+PIC_RUN] = runs - 1;
        pictures++;
      end else if (tag == "M") begin
        fields = $fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d",
            mb,
            values[0],
            values[1],
            values[2],
            values[3],
            values[4],
            values[5],
            values[6],
            values[7]
        );
        if (fields != 9) fail_load($sformatf("macroblock line %0d has %0d fields", total, fields));
        if (pictures < 1 || mb < 0 || mb >= MAX_MB) begin
          fail_load($sformatf("macroblock %0d outside a picture", mb));
        end
        for (int i = 0; i < MB_WORDS - 1; i++) begin
          mbs[((pictures-1)*MAX_MB+mb)*MB_WORDS+i] = values[i];
        end
        total++;
      end else begin
        fail_load($sformatf("unknown vector line %s", tag));
      end
    end
    $fclose(fd);
    $display("[%0d] loaded %0d runs, %0d pictures and %0d macroblocks", cycle, runs, pictures,
             total);
  endtask

  // Set the registers of a run
  task automatic apply_run(input int run);
    cols = int'(run_word(run, RUN_COLS));
    rows = int'(run_word(run, RUN_ROWS));
    ring_bytes = int'(run_word(run, RUN_RING));
    cfg = '0;
    cfg.mb_cols = mb_col_t'(cols);
    cfg.mb_rows = mb_row_t'(rows);
    cfg.profile = profile_e'(run_word(run, RUN_PROFILE));
    cfg.transform_8x8 = cfg.profile == PROFILE_HIGH;
    if (cfg.profile != PROFILE_BASELINE) cfg.escape_watermark = 16'd5400;
    cfg.rc_cbr = run_word(run, RUN_CBR) != 0;
    cfg.rc_cpb_bits = 32'(run_word(run, RUN_CPB));
    cfg.rc_target_bits = 32'(run_word(run, RUN_TARGET));
    cfg.rc_init_bits = 32'(run_word(run, RUN_INIT));
    cfg.rc_mb_target = RC_MB_TARGET_W'(run_word(run, RUN_MB_TARGET));
    cfg.rc_gain_shift = RC_SHIFT_W'(run_word(run, RUN_SHIFT));
    cfg.qp_i = qp_t'(run_word(run, RUN_QP_I));
    cfg.qp_p = qp_t'(run_word(run, RUN_QP_P));
    cfg.qp_min = qp_t'(run_word(run, RUN_QP_MIN));
    cfg.qp_max = qp_t'(run_word(run, RUN_QP_MAX));
    cfg.slot_cycles = slot_cycle_t'(SLOT);
    cfg.ring_size = 32'(ring_bytes);
    $display(
        "[%0d] run %s, PROFILE %0d, RC_CBR %0d, %0dx%0d macroblocks, RC_CPB %0d, GAIN_SHIFT %0d",
        cycle, run_name[(run>=0&&run<MAX_RUNS)?run : 0], cfg.profile, cfg.rc_cbr, cols, rows,
        cfg.rc_cpb_bits, cfg.rc_gain_shift);
  endtask

  // Set the registers of a picture in the cycle of its frame start, as the shadow copy does
  task automatic apply_picture(input int k);
    cfg.refresh_en = pic_word(k, PIC_REFRESH) != 0;
    cfg.rc_cpb_bits = 32'(pic_word(k, PIC_CPB));
    cfg.rc_target_bits = 32'(pic_word(k, PIC_TARGET));
    cfg.rc_mb_target = RC_MB_TARGET_W'(pic_word(k, PIC_MB_TARGET));
    cfg.rc_gain_shift = RC_SHIFT_W'(pic_word(k, PIC_SHIFT));
    cfg.qp_i = qp_t'(pic_word(k, PIC_QP_I));
    cfg.qp_p = qp_t'(pic_word(k, PIC_QP_P));
    cfg.qp_min = qp_t'(pic_word(k, PIC_QP_MIN));
    cfg.qp_max = qp_t'(pic_word(k, PIC_QP_MAX));
    if (k > 0 && pic_word(k, PIC_RUN) == pic_word(k - 1, PIC_RUN)) begin
      for (int i = PIC_REFRESH; i <= PIC_QP_MAX; i++) begin
        if (pic_word(k, i) != pic_word(k - 1, i)) begin
          $display("[%0d] picture %0d: registers change, REFRESH_EN %0d, RC_CPB %0d, RC_TARGET %0d",
                   cycle, k, cfg.refresh_en, cfg.rc_cpb_bits, cfg.rc_target_bits);
          break;
        end
      end
    end
  endtask

  // Commit each picture to the ring after its delay, in two pointer steps, and clear the
  // pointer in the cycle after a ring restart
  always @(posedge clk) begin
    bs_frame_done <= 1'b0;
    if (ring_restart) ring_wrptr <= '0;
    if (committed < ended && cycle == due_at(committed) - 20) begin
      ring_wrptr <=
          32'((longint'(ring_wrptr) + longint'(pic_word(committed, PIC_STREAM) / 2)) % ring_bytes);
    end
    if (committed < ended && cycle == due_at(committed)) begin
      ring_wrptr <= 32'((longint'(ring_wrptr) + longint'(pic_bytes(
          committed
      )) - pic_word(
          committed, PIC_STREAM
      ) / 2) % ring_bytes);
      bs_frame_done <= 1'b1;
      committed <= committed + 1;
    end
  end

  // Check the size of every committed picture
  int sizes_seen = 0;

  always @(posedge clk) begin
    if (bs_frame_done) begin
      @(negedge clk);
      check(last_frame_bits == 32'(8 * pic_bytes(sizes_seen)), $sformatf(
            "picture %0d: LAST_FRAME_BITS %0d, expected %0d",
            sizes_seen,
            last_frame_bits,
            8 * pic_bytes(
                sizes_seen
            )
            ));
      sizes_seen++;
    end
  end

  // Set ENABLE again, which raises the ring restart for one cycle and then clears the pointer
  task automatic restart_ring();
    check(committed == ended, $sformatf(
          "ring restart with %0d pictures not committed", ended - committed));
    $display("[%0d] ring restart at write pointer %0d, into a ring of %0d bytes", cycle,
             ring_wrptr, ring_bytes);
    ring_restart = 1'b1;
    @(negedge clk);
    ring_restart = 1'b0;
    @(negedge clk);
    check(ring_wrptr == '0, $sformatf("write pointer %0d after the ring restart", ring_wrptr));
  endtask

  // Run one picture through the positions of pv_slot, with random bubbles
  task automatic run_picture(input int k, input logic restart);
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

    // Start the picture with its registers
    @(negedge clk);
    apply_picture(k);
    frame.idr = pic_word(k, PIC_IDR) != 0;
    frame.rc_restart = restart;
    frame_start = 1'b1;
    @(negedge clk);
    frame_start = 1'b0;

    for (int slot = 0; slot <= last_slot; slot++) begin
      for (int c = 0; c < SLOT; c++) begin
        // Hold the S2 macroblock, which enters S3 at the boundary
        entrant = slot - 6;
        cand_valid = entrant >= 0 && entrant < count && elems[entrant] >= 0;
        cand_idx = cand_valid ? mb_idx_t'(elems[entrant]) : '0;
        cand_offset = offset_of(k, cand_valid ? elems[entrant] : 0, cand_valid);

        // Drive an S1 offset that only the boundary cycle carries
        s1_offset = offset_of(k, 0, 1'b0);

        // Report the bins of the S3 macroblock, after its final record
        entrant = slot - 7;
        bins_valid = 1'b0;
        if (c == BINS_CYCLE && entrant >= 0 && entrant < count && elems[entrant] >= 0) begin
          mb = elems[entrant];
          if (mb_word(k, mb, MB_BINS) >= 0) begin
            bins_valid = 1'b1;
            bin_count  = 16'(mb_word(k, mb, MB_BINS));
            bins_pcm   = mb_word(k, mb, MB_PCM) != 0;
            bins_idx   = mb_idx_t'(mb);
          end
        end

        // Report the bit count of the S4 macroblock
        entrant = slot - 8;
        bits_valid = 1'b0;
        if (c == COUNT_CYCLE && entrant >= 0 && entrant < count && elems[entrant] >= 0) begin
          mb = elems[entrant];
          if (mb_word(k, mb, MB_BITS) >= 0) begin
            bits_valid = 1'b1;
            bits = 16'(mb_word(k, mb, MB_BITS));
            bits_idx = mb_idx_t'(mb);
          end
        end

        // Check the boundary
        issue = 1'b0;
        if (c == SLOT - 1) begin
          entrant = slot + 1 - 7;
          issue = entrant >= 0 && entrant < count && elems[entrant] >= 0;
          entrant = slot + 1 - 5;
          s1_idx = (entrant >= 0 && entrant < count && elems[entrant] >= 0) ?
              mb_idx_t'(elems[entrant]) : '0;
          s1_offset =
              offset_of(k, int'(s1_idx), entrant >= 0 && entrant < count && elems[entrant] >= 0);
          entrant = slot + 1 - 6;
          s2_idx = (entrant >= 0 && entrant < count && elems[entrant] >= 0) ?
              mb_idx_t'(elems[entrant]) : '0;
          #0.5;
          entrant = slot + 1 - 7;
          if (issue) begin
            mb = elems[entrant];
            offset_checks += mb_word(k, mb, MB_OFFSET) != 0;
            check(longint'(qp_s3) == mb_word(k, mb, MB_QP), $sformatf(
                  "picture %0d macroblock %0d: QP %0d, expected %0d at level %0d and offset %0d",
                  k,
                  mb,
                  qp_s3,
                  mb_word(
                      k, mb, MB_QP
                  ),
                  mb_word(
                      k, mb, MB_LEVEL
                  ),
                  mb_word(
                      k, mb, MB_OFFSET
                  )
                  ));
          end
          entrant = slot + 1 - 5;
          if (entrant >= 0 && entrant < count && elems[entrant] >= 0) begin
            mb = elems[entrant];
            offset_checks += mb_word(k, mb, MB_OFFSET) != 0;
            check(longint'(qp_s1) == mb_word(k, mb, MB_SEARCH_QP), $sformatf(
                  "picture %0d macroblock %0d: S1 QP %0d, expected %0d at offset %0d",
                  k,
                  mb,
                  qp_s1,
                  mb_word(
                      k, mb, MB_SEARCH_QP
                  ),
                  mb_word(
                      k, mb, MB_OFFSET
                  )
                  ));
          end
          entrant = slot + 1 - 6;
          if (entrant >= 0 && entrant < count && elems[entrant] >= 0) begin
            mb = elems[entrant];
            check(longint'(force_skip) == mb_word(k, mb, MB_FORCED), $sformatf(
                  "picture %0d macroblock %0d: forced skip %0b, expected %0d",
                  k,
                  mb,
                  force_skip,
                  mb_word(
                      k, mb, MB_FORCED
                  )
                  ));
          end
        end
        @(negedge clk);
      end
    end

    // End the picture and check its filler
    frame_end = 1'b1;
    #0.5;
    check(longint'(filler_bytes) == pic_word(k, PIC_FILLER), $sformatf(
          "picture %0d: %0d filler bytes, expected %0d", k, filler_bytes, pic_word(k, PIC_FILLER)));
    commit_due[k] = cycle + pic_word(k, PIC_DELAY);
    if (k > 0 && commit_due[k] < due_at(k - 1) + 40) commit_due[k] = due_at(k - 1) + 40;
    ended = k + 1;
    @(negedge clk);
    frame_end = 1'b0;
  endtask

  initial begin
    int   run;
    logic restart;

    $display("[%0d] tb_slot_rc starting", cycle);
    load_vectors();
    apply_run(0);
    frame = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    run = 0;
    for (int k = 0; k < pictures; k++) begin
      // Start a new run once every picture of the run before it is committed
      restart = k == 0;
      if (k > 0 && pic_word(k, PIC_RUN) != run) begin
        while (committed < k) @(negedge clk);
        repeat (SLOT) @(negedge clk);
        run = int'(pic_word(k, PIC_RUN));
        apply_run(run);
        if (run_word(run, RUN_RING_RESTART) != 0) restart_ring();
        restart = 1'b1;
      end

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
      $display("[%0d] picture %0d, %s, picture QP %0d, %0d committed", cycle, k, pic_word(
               k, PIC_IDR) != 0 ? "IDR" : "P", pic_word(k, PIC_QP), committed);
      run_picture(k, restart);
    end

    // Let every commit land
    while (committed < pictures) @(negedge clk);
    repeat (5) @(negedge clk);
    check(sizes_seen == pictures, $sformatf("%0d sizes seen of %0d", sizes_seen, pictures));
    $display("[%0d] %0d bubbles, %0d slots held for commits", cycle, bubbles, held_slots);
    $display("[%0d] %0d checks, %0d of the QP checks with a map offset, %0d errors", cycle, checks,
             offset_checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d of %0d checks failed", errors, checks);
    $finish;
  end

  // Stop at the first error on +stop_on_error
  tb_stop_on_error u_stop_on_error (.i_failed(errors != 0));

endmodule
