// pv_fme unit testbench
module tb_fme;
  import pv_pkg::*;

  localparam int SLOT = 800;
  localparam int REC_CYCLE = 790;
  localparam int IME_CYCLE = 796;
  localparam longint WATCHDOG = 2_000_000;
  localparam int MAX_ERRORS = 30;
  localparam int MAX_PIX = 1920 * 64;
  localparam int MAX_MBS = 256;
  localparam int MB_FIELDS = 4 + 4 + 164 + 34 + 43 + 256;
  localparam int COST_MAX = 262143;

  // Documented S2 schedule, cycles of the slot
  localparam int FIRST_READ_CYCLE = 7;
  localparam int LAST_READ_CYCLE = 517;
  localparam int PRED_FIRST_CYCLE = 528;
  localparam int INTER_CYCLE = 544;
  localparam int SKIP_READS = 16;
  localparam int PASS_READS_PER_REF = 224;
  localparam int COMP_READS = 16;

  // Field offsets of a macroblock line
  localparam int F_BUBBLES = 1;
  localparam int F_QP = 2;
  localparam int F_TOP = 3;
  localparam int F_MVP = 4;
  localparam int F_IMV = 8;
  localparam int F_REC = 172;
  localparam int F_EXP = 206;
  localparam int F_PRED = 249;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  pv_cfg_t        cfg;
  pv_frame_t      frame;
  logic           frame_start;
  pv_strobe_t     s2;
  slot_cycle_t    slot_cycle;
  pv_ime_result_t ime_result;
  pv_win_req_t    lwin_req;
  pv_lwin_rsp_t   lwin_rsp;
  pv_src_req_t    src_req;
  pv_src_rsp_t    src_rsp;
  pv_mb_rec_t     rec;
  pv_inter_t      inter;
  pv_pred_wr_t    pred_wr;
  logic           done;

  pv_fme u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_frame      (frame),
      .i_frame_start(frame_start),
      .i_s2         (s2),
      .i_force_skip (1'b0),
      .i_slot_cycle (slot_cycle),
      .i_ime_result (ime_result),
      .o_lwin_req   (lwin_req),
      .i_lwin_rsp   (lwin_rsp),
      .o_src_req    (src_req),
      .i_src_rsp    (src_rsp),
      .i_rec        (rec),
      .o_inter      (inter),
      .o_pred_wr    (pred_wr),
      .o_done       (done)
  );

  // Case settings and macroblock lines
  int num_cases;
  int case_fd;
  int cols;
  int rows;
  int refs;
  int level;
  int slice_rows;
  int num_mbs;
  int mb_line[MAX_MBS][MB_FIELDS];
  string builddir;

  // Pictures of the current case
  logic [7:0] src_pic[MAX_PIX];
  logic [7:0] ref0_pic[MAX_PIX];
  logic [7:0] ref1_pic[MAX_PIX];
  int width;
  int height;

  int errors = 0;
  int checked = 0;
  int kinds_seen[8];
  int refresh_en;
  int search_x;
  int refresh_start;
  int refresh_stop;
  int refresh_end0;
  int refresh_end1;
  int no_candidate = 0;
  longint cyc = 0;

  function automatic int clip(int v, int lo, int hi);
    return v < lo ? lo : (v > hi ? hi : v);
  endfunction

  // Clamp every address before the read, because a request can come before the first case sets
  // the picture size and Verilator may read the array before it applies a guard around the read
  function automatic int ref_at(int r, int x, int y);
    logic in_range;
    int   idx;
    int   address;
    idx      = clip(y, 0, height - 1) * width + clip(x, 0, width - 1);
    in_range = idx >= 0 && idx < MAX_PIX;
    address  = in_range ? idx : 0;
    if (!in_range) return 0;
    return r == 0 ? int'(ref0_pic[address]) : int'(ref1_pic[address]);
  endfunction

  function automatic logic [7:0] src_at(int x, int y);
    logic in_range;
    int   idx;
    int   address;
    idx      = y * width + x;
    in_range = idx >= 0 && idx < MAX_PIX;
    address  = in_range ? idx : 0;
    return in_range ? src_pic[address] : '0;
  endfunction

  task automatic fail(string msg);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR: %s (cycle %0d)", msg, cyc);
  endtask

  task automatic load_case(int k);
    int got;
    string base;
    got = $fscanf(case_fd, "%d %d %d %d %d %d", cols, rows, refs, level, slice_rows, num_mbs);
    got += $fscanf(case_fd, "%d %d %d %d %d %d", refresh_en, search_x, refresh_start, refresh_stop,
                   refresh_end0, refresh_end1);
    if (got != 12 || num_mbs > MAX_MBS || cols <= 0 || rows <= 0 || 256 * cols * rows > MAX_PIX)
    begin
      // Drop the macroblocks as well, because $finish takes effect only after this time step and
      // the caller indexes them first
      $display("TEST FAILED: bad header of case %0d", k);
      $finish;
      num_mbs = 0;
      return;
    end
    for (int m = 0; m < num_mbs; m++) begin
      for (int f = 0; f < MB_FIELDS; f++) begin
        got = $fscanf(case_fd, "%d", mb_line[m][f]);
        if (got != 1) begin
          $display("TEST FAILED: case %0d macroblock %0d field %0d unreadable", k, m, f);
          $finish;
        end
      end
    end
    width  = 16 * cols;
    height = 16 * rows;
    base   = $sformatf("%s/case%0d_", builddir, k);
    $readmemh({base, "src.hex"}, src_pic, 0, width * height - 1);
    $readmemh({base, "ref0.hex"}, ref0_pic, 0, width * height - 1);
    $readmemh({base, "ref1.hex"}, ref1_pic, 0, width * height - 1);
    $display(
        "tb_fme: case %0d, %0dx%0d, %0d references, level %0d, slices of %0d rows, %0d macroblocks",
        k, width, height, refs, level, slice_rows, num_mbs);
  endtask

  function automatic pv_ime_result_t ime_of(int m);
    pv_ime_result_t r;
    r = '0;
    r.valid = 1'b1;
    r.mb_idx = mb_idx_t'(mb_line[m][0]);
    for (int k = 0; k < 2; k++) begin
      r.mvp[k].x = MV_W'(mb_line[m][F_MVP+2*k]);
      r.mvp[k].y = MV_W'(mb_line[m][F_MVP+2*k+1]);
      for (int p = 0; p < NUM_PARTS; p++) begin
        r.part[k][p].mv.x = IMV_W'(mb_line[m][F_IMV+82*k+2*p]);
        r.part[k][p].mv.y = IMV_W'(mb_line[m][F_IMV+82*k+2*p+1]);
        r.part[k][p].cost = '1;
      end
    end
    return r;
  endfunction

  function automatic pv_mb_rec_t rec_of(int m);
    pv_mb_rec_t p;
    p = '0;
    p.valid = 1'b1;
    p.mb_idx = mb_idx_t'(m);
    p.mb_col = mb_col_t'(m % cols);
    p.mb_row = mb_row_t'(m / cols);
    p.kind = mb_kind_e'(mb_line[m][F_REC]);
    p.ref_idx = 4'(mb_line[m][F_REC+1]);
    for (int b = 0; b < 16; b++) begin
      p.mv[b].x = MV_W'(mb_line[m][F_REC+2+2*b]);
      p.mv[b].y = MV_W'(mb_line[m][F_REC+3+2*b]);
    end
    return p;
  endfunction

  // Behavioural window and source with the contract latencies
  typedef struct {
    longint due;
    pv_lwin_rsp_t rsp;
  } lwin_pending_t;

  typedef struct {
    longint due;
    pv_src_rsp_t rsp;
  } src_pending_t;

  lwin_pending_t lwin_q[$];
  src_pending_t src_q[$];

  // Slot sequencer state
  int sc;
  int slot;
  int case_idx;
  int seq[$];
  int slot_base;
  int drain;
  bit frame_on;
  int cur_mb;
  int cur_col;
  int cur_row;
  bit cur_valid;
  int pred_rows_seen;
  int inter_count;
  int done_count;
  int inter_cycle_seen;
  int reads;
  int first_read;
  int last_read;
  int src_reads;

  initial begin
    rst_n = 1'b0;
    cfg = '0;
    frame = '0;
    frame_start = 1'b0;
    s2 = '0;
    slot_cycle = '0;
    ime_result = '0;
    lwin_rsp = '0;
    src_rsp = '0;
    rec = '0;
    sc = SLOT - 3;
    slot = 0;
    case_idx = -1;
    drain = 1;
    frame_on = 1'b0;
    cur_valid = 1'b0;
    if (!$value$plusargs("builddir=%s", builddir)) builddir = ".";
    case_fd = $fopen({builddir, "/cases.txt"}, "r");
    if (case_fd == 0 || $fscanf(case_fd, "%d", num_cases) != 1) begin
      $display("TEST FAILED: cannot read %s/cases.txt", builddir);
      $finish;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  // Check the counts and cycles of the slot that just ended
  task automatic close_slot();
    int expect_reads;
    if (!cur_valid) begin
      if (inter_count != 0 || done_count != 0 || reads != 0) fail("activity in a bubble slot");
      return;
    end
    expect_reads = (refs == 0) ? 0 : SKIP_READS + refs * PASS_READS_PER_REF + COMP_READS;
    if (inter_count != 1 || done_count != 1 || inter_cycle_seen != INTER_CYCLE)
      fail($sformatf(
           "mb %0d: %0d decisions, %0d done pulses, decision at cycle %0d",
           cur_mb,
           inter_count,
           done_count,
           inter_cycle_seen
           ));
    if (reads != expect_reads)
      fail($sformatf("mb %0d: %0d window reads, expected %0d", cur_mb, reads, expect_reads));
    if (refs != 0 && (first_read != FIRST_READ_CYCLE || last_read != LAST_READ_CYCLE))
      fail($sformatf("mb %0d: window reads from cycle %0d to %0d", cur_mb, first_read, last_read));
    if (refs != 0 && (pred_rows_seen != 16'hFFFF || src_reads != 16))
      fail($sformatf(
           "mb %0d: prediction rows %h, %0d source reads", cur_mb, pred_rows_seen, src_reads));
    if (refs == 0 && (pred_rows_seen != 0 || src_reads != 0))
      fail($sformatf("IDR mb %0d read or wrote", cur_mb));
  endtask

  // Compare a decision with the model
  task automatic check_inter();
    int m;
    int kind;
    m = cur_mb;
    checked++;
    if (int'(inter.mb_idx) != mb_line[m][0])
      fail($sformatf("decision for mb %0d in the slot of mb %0d", inter.mb_idx, m));
    if (refs == 0) begin
      if (int'(inter.cost) != COST_MAX) fail($sformatf("IDR mb %0d cost %0d", m, inter.cost));
      return;
    end
    if (int'(inter.cost) != mb_line[m][F_EXP+41]) begin
      fail($sformatf("mb %0d cost %0d, expected %0d", m, inter.cost, mb_line[m][F_EXP+41]));
    end
    if (int'(inter.skip_mv.x) != mb_line[m][F_EXP+39] || int'(inter.skip_mv.y) != mb_line[m][F_EXP+40]) begin
      fail($sformatf(
           "mb %0d skip vector (%0d,%0d), expected (%0d,%0d)",
           m,
           int'(inter.skip_mv.x),
           int'(inter.skip_mv.y),
           mb_line[m][F_EXP+39],
           mb_line[m][F_EXP+40]
           ));
    end
    if (mb_line[m][F_EXP] == 0) begin
      no_candidate++;
      return;
    end
    kind = mb_line[m][F_EXP+1];
    if (kind >= 0 && kind < 8) kinds_seen[kind]++;
    if (int'(inter.kind) != mb_line[m][F_EXP+1])
      fail($sformatf("mb %0d kind %0d, expected %0d", m, inter.kind, mb_line[m][F_EXP+1]));
    for (int q = 0; q < 4; q++) begin
      if (int'(inter.sub_kind[q]) != mb_line[m][F_EXP+2+q])
        fail($sformatf(
             "mb %0d quadrant %0d sub-type %0d, expected %0d",
             m,
             q,
             inter.sub_kind[q],
             mb_line[m][F_EXP+2+q]
             ));
    end
    if (int'(inter.ref_idx) != mb_line[m][F_EXP+6])
      fail($sformatf("mb %0d ref_idx %b, expected %b", m, inter.ref_idx, 4'(mb_line[m][F_EXP+6])));
    for (int b = 0; b < 16; b++) begin
      if (int'(inter.mv[b].x) != mb_line[m][F_EXP+7+2*b] || int'(inter.mv[b].y) != mb_line[m][F_EXP+8+2*b])
        fail($sformatf(
             "mb %0d block %0d vector (%0d,%0d), expected (%0d,%0d)",
             m,
             b,
             int'(inter.mv[b].x),
             int'(inter.mv[b].y),
             mb_line[m][F_EXP+7+2*b],
             mb_line[m][F_EXP+8+2*b]
             ));
    end
  endtask

  always @(posedge clk) begin
    cyc++;
    if (cyc > WATCHDOG) begin
      $display("TEST FAILED: watchdog after %0d cycles", cyc);
      $finish;
    end

    if (rst_n) begin
      // Window and source requests of the previous cycle
      if (lwin_req.valid) begin
        lwin_pending_t p;
        reads++;
        if (first_read < 0) first_read = sc;
        last_read = sc;
        if (sc >= PHASE_B_CYCLE) fail("window read in phase B");
        if (!cur_valid || refs == 0) fail("window read without a macroblock");
        if (int'(lwin_req.x) % 16 != 0 || int'(lwin_req.x) < 16 * cur_col - 96 || int'(lwin_req.x) > 16 * cur_col + 80 ||
            int'(lwin_req.y) < 16 * cur_row - 48 || int'(lwin_req.y) > 16 * cur_row + 48)
          fail(
              $sformatf(
              "window read outside the held window at (%0d,%0d)", int'(lwin_req.x), int'(lwin_req.y)
              ));
        if (lwin_req.ref_sel && refs != 2) fail("read of reference 1 with one reference");
        p.due = cyc + LWIN_LATENCY - 1;
        p.rsp = '0;
        p.rsp.valid = 1'b1;
        for (int i = 0; i < 16; i++)
        for (int j = 0; j < 32; j++)
        p.rsp.pix[i][j] =
            8'(ref_at(int'(lwin_req.ref_sel), int'(lwin_req.x) + j, int'(lwin_req.y) + i));
        lwin_q.push_back(p);
      end
      if (src_req.valid) begin
        src_pending_t p;
        src_reads++;
        if (!cur_valid) fail("source read without a macroblock");
        p.due = cyc + SRC_LATENCY - 1;
        p.rsp = '0;
        p.rsp.valid = 1'b1;
        for (int j = 0; j < 16; j++)
        p.rsp.pix[j] = src_at(16 * cur_col + j, 16 * cur_row + int'(src_req.row));
        src_q.push_back(p);
      end

      // Outputs of the previous cycle
      if (pred_wr.valid) begin
        int row;
        row = int'(pred_wr.row);
        if (!cur_valid) fail("prediction row without a macroblock");
        else begin
          if (sc != PRED_FIRST_CYCLE + row)
            fail($sformatf("prediction row %0d at cycle %0d", row, sc));
          pred_rows_seen |= (1 << row);
          if (mb_line[cur_mb][F_EXP] != 0) begin
            for (int x = 0; x < 16; x++) begin
              if (int'(pred_wr.pix[x]) != mb_line[cur_mb][F_PRED+16*row+x])
                fail($sformatf(
                     "mb %0d prediction row %0d sample %0d is %0d, expected %0d",
                     cur_mb,
                     row,
                     x,
                     pred_wr.pix[x],
                     mb_line[cur_mb][F_PRED+16*row+x]
                     ));
            end
          end
        end
      end
      if (done) done_count++;
      if (done && sc >= STAGE_DONE_CYCLE) fail("done after STAGE_DONE_CYCLE");
      if (inter.valid) begin
        inter_count++;
        inter_cycle_seen = sc;
        if (!cur_valid) fail("decision in a bubble slot");
        else check_inter();
      end

      // Drive window and source responses
      lwin_rsp <= '0;
      if (lwin_q.size() != 0 && lwin_q[0].due == cyc) begin
        lwin_pending_t p;
        p = lwin_q.pop_front();
        lwin_rsp <= p.rsp;
      end
      src_rsp <= '0;
      if (src_q.size() != 0 && src_q[0].due == cyc) begin
        src_pending_t p;
        p = src_q.pop_front();
        src_rsp <= p.rsp;
      end

      // Advance the slot
      sc = (sc + 1) % SLOT;
      slot_cycle <= slot_cycle_t'(sc);
      frame_start <= 1'b0;
      s2.start <= 1'b0;
      ime_result <= '0;
      rec <= '0;
      if (sc == 0) begin
        close_slot();
        slot++;
        cur_valid = 1'b0;
        if (frame_on) begin
          int pos;
          pos = slot - slot_base;
          if (pos >= seq.size() + 2) begin
            frame_on = 1'b0;
            drain = 2;
          end else if (pos < seq.size() && seq[pos] >= 0) begin
            cur_valid = 1'b1;
            cur_mb = seq[pos];
            cur_col = cur_mb % cols;
            cur_row = cur_mb / cols;
          end
        end else if (drain > 0) begin
          drain--;
        end
        if (!frame_on && drain == 0) begin
          if (case_idx >= 0)
            $display(
                "tb_fme: case %0d done, %0d decisions checked so far, %0d errors",
                case_idx,
                checked,
                errors
            );
          case_idx++;
          if (case_idx >= num_cases) begin
            $display(
                "tb_fme: kinds checked: %0d P_Skip, %0d P_L0_16x16, %0d P_L0_L0_16x8, %0d P_L0_L0_8x16, %0d P_8x8, %0d without candidate",
                kinds_seen[0], kinds_seen[1], kinds_seen[2], kinds_seen[3], kinds_seen[4],
                no_candidate);
            if (errors == 0 && checked > 0) $display("TEST PASSED: %0d decisions checked", checked);
            else $display("TEST FAILED: %0d errors", errors);
            $finish;
          end else begin
            load_case(case_idx);
            frame_on = 1'b1;
            frame_start <= 1'b1;
            slot_base = slot + 1;
            seq.delete();
            for (int m = 0; m < num_mbs; m++) begin
              for (int b = 0; b < mb_line[m][F_BUBBLES]; b++) seq.push_back(-1);
              seq.push_back(m);
            end
            cfg.mb_cols <= mb_col_t'(cols);
            cfg.mb_rows <= mb_row_t'(rows);
            cfg.slice_rows <= mb_row_t'(slice_rows);
            cfg.level_idc <= 8'(level);
            frame.idr <= (refs == 0);
            frame.num_refs_active <= 2'(refs);
            cfg.refresh_en <= refresh_en != 0;
            cfg.search_x <= 7'(search_x);
            frame.refresh.start <= mb_col_t'(refresh_start);
            frame.refresh.stop <= mb_col_t'(refresh_stop);
            frame.refresh.ref_end[0] <= mb_col_t'(refresh_end0);
            frame.refresh.ref_end[1] <= mb_col_t'(refresh_end1);
          end
        end
        pred_rows_seen = 0;
        inter_count = 0;
        done_count = 0;
        inter_cycle_seen = -1;
        reads = 0;
        first_read = -1;
        last_read = -1;
        src_reads = 0;

        begin
          pv_strobe_t st;
          st = '0;
          st.start = 1'b1;
          st.bubble = !cur_valid;
          if (cur_valid) begin
            st.mb_idx = mb_idx_t'(cur_mb);
            st.mb_col = mb_col_t'(cur_col);
            st.mb_row = mb_row_t'(cur_row);
            st.slice_top = mb_line[cur_mb][F_TOP] != 0;
            st.qp = qp_t'(mb_line[cur_mb][F_QP]);
          end
          s2 <= st;
        end
      end

      // Integer search result for the macroblock of the next S2 slot
      if (sc == IME_CYCLE && frame_on) begin
        int pos;
        pos = slot + 1 - slot_base;
        if (pos >= 0 && pos < seq.size() && seq[pos] >= 0) ime_result <= ime_of(seq[pos]);
      end

      // Final record of the macroblock that S2 handled in the previous slot
      if (sc == REC_CYCLE && frame_on) begin
        int pos;
        pos = slot - 1 - slot_base;
        if (pos >= 0 && pos < seq.size() && seq[pos] >= 0 && refs != 0) rec <= rec_of(seq[pos]);
      end
    end
  end

  // Stop at the first error on +stop_on_error
  tb_stop_on_error u_stop_on_error (.i_failed(errors != 0));

endmodule
