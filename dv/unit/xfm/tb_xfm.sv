// Transform unit testbench

module tb_xfm;
  import pv_pkg::*;
  import pv_s3_pkg::*;

  localparam int NUM_CASES = 360;
  localparam int CASE_WORDS = 2000;
  localparam int PARAM_BASE = 0;
  localparam int MV_BASE = 16;
  localparam int SRC_BASE = 48;
  localparam int FME_BASE = SRC_BASE + 384;
  localparam int INTRA_BASE = FME_BASE + 256;
  localparam int COEF_BASE = INTRA_BASE + 384;
  localparam int RECON_BASE = COEF_BASE + 512;
  localparam int SUMMARY_BASE = RECON_BASE + 384;
  localparam int CHROMA_W = 48;
  localparam int CHROMA_H = 40;
  localparam int SLOT = 320;
  localparam int BUBBLE_EVERY = 9;
  localparam int NUM_SLOTS = NUM_CASES + NUM_CASES / (BUBBLE_EVERY - 1) + 4;
  localparam int MC_CYCLE = INTRA_MC_CYCLE;
  // Drive the rows and the requests earlier than pv_intra does, to fit the
  // short slot. pv_xfm times its work from the requests alone.
  localparam int CHROMA_ROW_CYCLE = 60;
  localparam int CHROMA_INTER_REQUEST = 72;
  localparam int CHROMA_INTRA_REQUEST = 104;
  localparam int PRED_CYCLE = 110;
  localparam int CODE_CYCLE = 140;
  localparam int FME_CYCLE = 260;
  localparam int WATCHDOG = (NUM_SLOTS + 4) * SLOT;
  localparam int CWIN_READS = 48;
  localparam int CWIN_FIRST = MC_CYCLE + 3;
  // Luma rows of the 8x8 pass leave at cycles 611 and 621 of the S3 schedule, 31 and 41
  // cycles after the code request at 580
  localparam int BLK8_ROWS_FIRST = 31;
  localparam int BLK8_ROWS_SECOND = 41;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  logic [31:0] cases[NUM_CASES*CASE_WORDS];
  logic [7:0] refs[2*2*CHROMA_H*CHROMA_W];
  int slot_case[NUM_SLOTS];

  // Slot timing
  int slot_r;
  int cyc_r;
  logic bank_r;
  logic running;
  int cur;
  int next;

  // Clamp every address before the read, because the settle pass before reset runs on random
  // state and Verilator may read the array before it applies a guard around the read
  function automatic int slot_entry(int slot);
    logic in_range;
    int   address;
    in_range = slot >= 0 && slot < NUM_SLOTS;
    address  = in_range ? slot : 0;
    return in_range ? slot_case[address] : -1;
  endfunction

  assign cur  = slot_entry(slot_r);
  assign next = slot_entry(slot_r + 1);

  function automatic int word(int index, int offset);
    logic in_range;
    int   address;
    in_range = index >= 0 && index < NUM_CASES && offset >= 0 && offset < CASE_WORDS;
    address  = in_range ? index * CASE_WORDS + offset : 0;
    return in_range ? int'(cases[address]) : 0;
  endfunction

  // DUT connections
  pv_cfg_t cfg;
  pv_frame_t frame;
  pv_strobe_t s3;
  pv_pred_wr_t pred_wr;
  pv_s3_req_t s3_req;
  pv_s3_rsp_t s3_rsp;
  pv_win_req_t cwin_req;
  pv_cwin_rsp_t cwin_rsp;
  pv_src_req_t src_req;
  pv_src_rsp_t src_rsp;
  pv_coef_wr_t coef_wr;
  pv_recon_wr_t recon_wr;
  logic done;

  pv_xfm u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_frame      (frame),
      .i_frame_start(1'b0),
      .i_s3         (s3),
      .i_slot_cycle (slot_cycle_t'(cyc_r)),
      .i_bank       (bank_r),
      .i_pred_wr    (pred_wr),
      .i_s3_req     (s3_req),
      .o_s3_rsp     (s3_rsp),
      .o_cwin_req   (cwin_req),
      .i_cwin_rsp   (cwin_rsp),
      .o_src_req    (src_req),
      .i_src_rsp    (src_rsp),
      .o_coef_wr    (coef_wr),
      .o_recon_wr   (recon_wr),
      .o_done       (done)
  );

  // Drive configuration, strobe and requests from the slot position
  always_comb begin
    cfg   = '0;
    frame = '0;
    s3    = '0;
    if (cur >= 0) begin
      cfg.chroma_qp_offset = 5'(word(cur, PARAM_BASE + 2));
      cfg.deadzone_intra   = 10'(word(cur, PARAM_BASE + 3));
      cfg.deadzone_inter   = 10'(word(cur, PARAM_BASE + 4));
      s3.mb_col            = mb_col_t'(word(cur, PARAM_BASE + 5));
      s3.mb_row            = mb_row_t'(word(cur, PARAM_BASE + 6));
      s3.qp                = qp_t'(word(cur, PARAM_BASE + 1));
    end
    s3.start  = running && cyc_r == 0;
    s3.bubble = cur < 0;
  end

  always_comb begin
    s3_req  = '0;
    pred_wr = '0;
    if (running && cur >= 0) begin
      res_mode_e mode;
      mode = res_mode_e'(word(cur, PARAM_BASE));
      if (cyc_r == MC_CYCLE && mode != RES_INTRA16 && mode != RES_INTRA4) begin
        s3_req.mc_valid = 1'b1;
        s3_req.mc_ref   = 4'(word(cur, PARAM_BASE + 7));
        for (int b = 0; b < 16; b++) begin
          s3_req.mc_mv[b].x = MV_W'(word(cur, MV_BASE + 2 * b));
          s3_req.mc_mv[b].y = MV_W'(word(cur, MV_BASE + 2 * b + 1));
        end
      end
      // Intra chroma rows for the loop, as pv_intra sends them
      if (cyc_r >= CHROMA_ROW_CYCLE && cyc_r < CHROMA_ROW_CYCLE + 8
          && (mode == RES_INTRA16 || mode == RES_INTRA4)) begin
        s3_req.pred_valid = 1'b1;
        s3_req.pred_row   = 5'(CHROMA_INTRA_ROW + cyc_r - CHROMA_ROW_CYCLE);
        for (int j = 0; j < 16; j++) begin
          s3_req.pred[j] = 8'(word(cur, INTRA_BASE + 16 * (16 + cyc_r - CHROMA_ROW_CYCLE) + j));
        end
      end
      if (cyc_r == CHROMA_INTER_REQUEST || cyc_r == CHROMA_INTRA_REQUEST) begin
        s3_req.chroma_valid = 1'b1;
        s3_req.chroma_intra = cyc_r == CHROMA_INTRA_REQUEST;
      end
      // Luma prediction rows of an intra pass, as pv_intra sends them
      if (cyc_r >= PRED_CYCLE && cyc_r < PRED_CYCLE + 16 && (mode == RES_INTRA16 || mode == RES_INTRA4))
      begin
        s3_req.pred_valid = 1'b1;
        s3_req.pred_row   = 5'(cyc_r - PRED_CYCLE);
        for (int j = 0; j < 16; j++) begin
          s3_req.pred[j] = 8'(word(cur, INTRA_BASE + 16 * (cyc_r - PRED_CYCLE) + j));
        end
      end
      if (cyc_r == CODE_CYCLE) begin
        s3_req.code_valid    = 1'b1;
        s3_req.mode          = mode;
        s3_req.transform_8x8 = word(cur, PARAM_BASE + 10) != 0;
      end
    end
    if (running && next >= 0 && cyc_r >= FME_CYCLE && cyc_r < FME_CYCLE + 16) begin
      pred_wr.valid = 1'b1;
      pred_wr.row   = 4'(cyc_r - FME_CYCLE);
      for (int j = 0; j < 16; j++) begin
        pred_wr.pix[j] = 8'(word(next, FME_BASE + 16 * (cyc_r - FME_CYCLE) + j));
      end
    end
  end

  // Source port, fixed latency
  pv_src_req_t [SRC_LATENCY-1:0] src_pipe_r;

  always_ff @(posedge clk) begin
    src_pipe_r <= {src_pipe_r[SRC_LATENCY-2:0], src_req};
  end

  always_comb begin
    pv_src_req_t req;
    req     = src_pipe_r[SRC_LATENCY-1];
    src_rsp = '0;
    if (req.valid && cur >= 0) begin
      int row;
      row = req.chroma ? 16 + int'(req.row) : int'(req.row);
      src_rsp.valid = 1'b1;
      for (int j = 0; j < 16; j++) src_rsp.pix[j] = 8'(word(cur, SRC_BASE + 16 * row + j));
    end
  end

  // Chroma window port, clamped reference samples
  pv_win_req_t [CWIN_LATENCY-1:0] cwin_pipe_r;
  int cwin_errors;

  always_ff @(posedge clk) begin
    cwin_pipe_r <= {cwin_pipe_r[CWIN_LATENCY-2:0], cwin_req};
  end

  function automatic logic [7:0] ref_sample(int ref_index, int comp, int x, int y);
    int cx;
    int cy;
    cx = x < 0 ? 0 : (x >= CHROMA_W ? CHROMA_W - 1 : x);
    cy = y < 0 ? 0 : (y >= CHROMA_H ? CHROMA_H - 1 : y);
    return refs[((ref_index*2+comp)*CHROMA_H+cy)*CHROMA_W+cx];
  endfunction

  always_comb begin
    pv_win_req_t req;
    req      = cwin_pipe_r[CWIN_LATENCY-1];
    cwin_rsp = '0;
    if (req.valid) begin
      cwin_rsp.valid = 1'b1;
      for (int j = 0; j < 16; j++) begin
        cwin_rsp.cb[j] = ref_sample(int'(req.ref_sel), 0, int'(req.x) + j, int'(req.y));
        cwin_rsp.cr[j] = ref_sample(int'(req.ref_sel), 1, int'(req.x) + j, int'(req.y));
      end
    end
  end

  // Check chroma window requests against the port contract
  int cwin_count;
  int cwin_first;
  int cwin_last;

  always @(posedge clk) begin
    if (!rst_n) cwin_errors = 0;
    else if (cwin_req.valid && cur >= 0) begin
      int col;
      int row;
      if (cwin_count == 0) cwin_first = cyc_r;
      cwin_last = cyc_r;
      cwin_count++;
      col = word(cur, PARAM_BASE + 5);
      row = word(cur, PARAM_BASE + 6);
      if (int'(cwin_req.x) % 8 != 0 || int'(cwin_req.x) < 8 * col - 48 || int'(cwin_req.x) > 8 * col + 40
          || int'(cwin_req.y) < 8 * row - 24 || int'(cwin_req.y) > 8 * row + 31) begin
        cwin_errors++;
        $display("  chroma window request out of range: x %0d y %0d for column %0d row %0d",
                 cwin_req.x, cwin_req.y, col, row);
      end
    end
  end

  // Collect outputs of the slot
  logic [15:0] got_coef[32][16];
  logic got_coef_seen[32];
  logic [7:0] got_recon[24][16];
  logic got_recon_seen[24];
  int recon_cycle[24];
  int done_count;
  int done_cycle;
  pv_s3_rsp_t got_summary;
  int writes_in_bubble;

  function automatic void clear_slot();
    for (int e = 0; e < 32; e++) got_coef_seen[e] = 1'b0;
    for (int r = 0; r < 24; r++) begin
      got_recon_seen[r] = 1'b0;
      recon_cycle[r] = -1;
    end
    done_count  = 0;
    done_cycle  = -1;
    got_summary = '0;
    cwin_count  = 0;
    cwin_first  = -1;
    cwin_last   = -1;
  endfunction

  // Compare one macroblock with the model
  int failures;
  int checked;
  int pcm_seen;
  int clipped_seen;
  int zero_seen;

  task automatic check_case(int index);
    int errors;
    errors = 0;
    for (int e = 0; e < 32; e++) begin
      if (!got_coef_seen[e]) begin
        errors++;
        if (errors < 6) $display("  case %0d: coefficient entry %0d never written", index, e);
      end
      for (int k = 0; k < 16; k++) begin
        logic [15:0] expected;
        expected = 16'(word(index, COEF_BASE + 16 * e + k));
        if (got_coef_seen[e] && got_coef[e][k] !== expected) begin
          errors++;
          if (errors < 6)
            $display(
                "  case %0d: entry %0d position %0d level %0d, expected %0d",
                index,
                e,
                k,
                $signed(
                    got_coef[e][k]
                ),
                $signed(
                    expected
                )
            );
        end
      end
    end
    for (int r = 0; r < 24; r++) begin
      if (!got_recon_seen[r]) begin
        errors++;
        if (errors < 6) $display("  case %0d: reconstruction row %0d never written", index, r);
      end
      for (int k = 0; k < 16; k++) begin
        logic [7:0] expected;
        expected = 8'(word(index, RECON_BASE + 16 * r + k));
        if (got_recon_seen[r] && got_recon[r][k] !== expected) begin
          errors++;
          if (errors < 6)
            $display(
                "  case %0d: reconstruction row %0d sample %0d is %0d, expected %0d",
                index,
                r,
                k,
                got_recon[r][k],
                expected
            );
        end
      end
    end

    // Check the order of the rows and the 8x8 row schedule
    for (int r = 1; r < 24; r++) begin
      if (got_recon_seen[r] && got_recon_seen[r-1] && recon_cycle[r] <= recon_cycle[r-1]) begin
        errors++;
        if (errors < 6)
          $display(
              "  case %0d: reconstruction row %0d first written at cycle %0d, row %0d at %0d",
              index,
              r,
              recon_cycle[r],
              r - 1,
              recon_cycle[r-1]
          );
      end
    end
    if (word(
            index, PARAM_BASE + 10
        ) != 0 && res_mode_e'(word(
            index, PARAM_BASE
        )) inside {RES_INTER, RES_INTRA4}) begin
      for (int r = 0; r < 16; r++) begin
        int expected;
        expected = CODE_CYCLE + (r < 8 ? BLK8_ROWS_FIRST + r : BLK8_ROWS_SECOND + r - 8);
        if (recon_cycle[r] != expected) begin
          errors++;
          if (errors < 6)
            $display(
                "  case %0d: 8x8 reconstruction row %0d first written at cycle %0d, expected %0d",
                index,
                r,
                recon_cycle[r],
                expected
            );
        end
      end
    end

    if (res_mode_e'(word(
            index, PARAM_BASE
        )) inside {RES_INTRA16, RES_INTRA4} ? cwin_count != 0 : cwin_count != CWIN_READS ||
            cwin_first != CWIN_FIRST || cwin_last != CWIN_FIRST + CWIN_READS - 1) begin
      errors++;
      $display(
          "  case %0d: %0d chroma window reads from cycle %0d to %0d, expected %0d from cycle %0d",
          index, cwin_count, cwin_first, cwin_last, CWIN_READS, CWIN_FIRST);
    end
    if (done_count != 1 || done_cycle != CODE_CYCLE + XFM_CODE_CYCLES) begin
      errors++;
      $display("  case %0d: done pulsed %0d times, last at cycle %0d, expected once at %0d", index,
               done_count, done_cycle, CODE_CYCLE + XFM_CODE_CYCLES);
    end
    if (int'(got_summary.pcm) != word(
            index, SUMMARY_BASE
        ) || int'(got_summary.all_zero) != word(
            index, SUMMARY_BASE + 1
        ) || int'(got_summary.cbp) != word(
            index, SUMMARY_BASE + 2
        )) begin
      errors++;
      $display("  case %0d: summary pcm %0d all_zero %0d cbp %0d, expected %0d %0d %0d", index,
               got_summary.pcm, got_summary.all_zero, got_summary.cbp, word(index, SUMMARY_BASE),
               word(index, SUMMARY_BASE + 1), word(index, SUMMARY_BASE + 2));
    end
    for (int b = 0; b < 16; b++) begin
      if (int'(got_summary.luma_nz[b]) != word(index, SUMMARY_BASE + 3 + b)) begin
        errors++;
        if (errors < 6)
          $display(
              "  case %0d: luma_nz[%0d] %0d, expected %0d",
              index,
              b,
              got_summary.luma_nz[b],
              word(
                  index, SUMMARY_BASE + 3 + b
              )
          );
      end
    end
    if (int'(got_summary.transform_8x8) != word(index, SUMMARY_BASE + 27)) begin
      errors++;
      $display("  case %0d: summary transform_8x8 %0d, expected %0d", index,
               got_summary.transform_8x8, word(index, SUMMARY_BASE + 27));
    end
    for (int b = 0; b < 8; b++) begin
      if (int'(got_summary.chroma_nz[b]) != word(index, SUMMARY_BASE + 19 + b)) begin
        errors++;
        if (errors < 6)
          $display(
              "  case %0d: chroma_nz[%0d] %0d, expected %0d",
              index,
              b,
              got_summary.chroma_nz[b],
              word(
                  index, SUMMARY_BASE + 19 + b
              )
          );
      end
    end
    checked++;
    if (word(index, SUMMARY_BASE) != 0) pcm_seen++;
    if (word(index, PARAM_BASE + 8) != 0) clipped_seen++;
    if (word(index, SUMMARY_BASE + 1) != 0) zero_seen++;
    if (errors != 0) begin
      failures++;
      $display("  case %0d FAILED (mode %0d qp %0d offset %0d) with %0d mismatches", index, word(
               index, PARAM_BASE), word(index, PARAM_BASE + 1),
               $signed(5'(word(index, PARAM_BASE + 2))), errors);
    end
  endtask

  // Advance slots and check at each slot end
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_r  <= 0;
      cyc_r   <= 0;
      bank_r  <= 1'b0;
      running <= 1'b0;
    end else if (!running) begin
      running <= 1'b1;
      bank_r  <= ~bank_r;
    end else if (cyc_r == SLOT - 1) begin
      cyc_r  <= 0;
      slot_r <= slot_r + 1;
      bank_r <= ~bank_r;
    end else begin
      cyc_r <= cyc_r + 1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      failures         = 0;
      checked          = 0;
      pcm_seen         = 0;
      clipped_seen     = 0;
      zero_seen        = 0;
      writes_in_bubble = 0;
      clear_slot();
    end else if (running) begin
      if (coef_wr.valid) begin
        got_coef_seen[coef_wr.blk] = 1'b1;
        for (int k = 0; k < 16; k++) got_coef[coef_wr.blk][k] = coef_wr.level[k];
      end
      if (recon_wr.valid) begin
        int row;
        row = recon_wr.row < 5'd24 ? int'(recon_wr.row) : 0;
        if (recon_wr.row < 5'd24) begin
          if (!got_recon_seen[row]) recon_cycle[row] = cyc_r;
          got_recon_seen[row] = 1'b1;
          for (int k = 0; k < 16; k++) got_recon[row][k] = recon_wr.pix[k];
        end else begin
          $display("  reconstruction write to row %0d, past the 24 rows", recon_wr.row);
          writes_in_bubble++;
        end
        if (s3_rsp.recon_valid != 1'b1 || s3_rsp.recon != recon_wr.pix) begin
          $display("  reconstruction copy to pv_intra differs at row %0d", recon_wr.row);
          writes_in_bubble++;
        end
      end
      if (done) begin
        done_count++;
        done_cycle = cyc_r;
      end
      if (s3_rsp.sum_valid) got_summary = s3_rsp;
      if (cur < 0 && (coef_wr.valid || recon_wr.valid || done)) writes_in_bubble++;
      if (cyc_r == SLOT - 1) begin
        if (cur >= 0) begin
          check_case(cur);
          if ((checked % 40) == 0)
            $display("tb_xfm: %0d macroblocks checked, %0d failing", checked, failures);
        end
        clear_slot();
      end
    end
  end

  // Test sequence
  initial begin
    string builddir;
    int placed;
    if (!$value$plusargs("builddir=%s", builddir)) builddir = ".";
    $display("tb_xfm: loading vectors from %s", builddir);
    $readmemh({builddir, "/cases.hex"}, cases);
    $readmemh({builddir, "/refs.hex"}, refs);
    if ($isunknown(cases[NUM_CASES*CASE_WORDS-1]) || $isunknown(refs[$size(refs)-1])) begin
      $display("TEST FAILED: vectors missing from %s", builddir);
      $finish;
    end
    placed = 0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (s == 0 || s % BUBBLE_EVERY == BUBBLE_EVERY - 1 || placed >= NUM_CASES) slot_case[s] = -1;
      else slot_case[s] = placed++;
    end
    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    $display("tb_xfm: reset released, running %0d macroblocks in %0d slots", NUM_CASES, NUM_SLOTS);
    wait (slot_r == NUM_SLOTS);
    @(posedge clk);
    $display("tb_xfm: %0d checked, %0d I_PCM, %0d with clipped levels, %0d without levels",
             checked, pcm_seen, clipped_seen, zero_seen);
    if (checked != NUM_CASES)
      $display("TEST FAILED: only %0d of %0d macroblocks checked", checked, NUM_CASES);
    else if (failures != 0) $display("TEST FAILED: %0d macroblocks mismatched", failures);
    else if (cwin_errors != 0)
      $display("TEST FAILED: %0d chroma window requests out of range", cwin_errors);
    else if (writes_in_bubble != 0)
      $display("TEST FAILED: %0d unexpected writes", writes_in_bubble);
    else if (pcm_seen == 0 || clipped_seen == 0 || zero_seen == 0)
      $display("TEST FAILED: vectors miss I_PCM, clipping or empty macroblocks");
    else $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED: watchdog expired at slot %0d", slot_r);
    $finish;
  end

  // Stop at the first error on +stop_on_error
  tb_stop_on_error u_stop_on_error (
      .i_failed(failures != 0 || cwin_errors != 0 || writes_in_bubble != 0)
  );

endmodule
