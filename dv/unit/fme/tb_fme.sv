// Inter choice unit testbench
module tb_fme;
  import pv_pkg::*;

  localparam int SLOT = 800;
  localparam int REC_CYCLE = 790;
  localparam int IME_CYCLE = 796;
  localparam longint WATCHDOG = 2_000_000;
  localparam int MAX_ERRORS = 20;
  localparam int MAX_COLS = 16;
  localparam int MAX_ROWS = 9;

  localparam int LAMBDA_TABLE[52] = '{
    0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 2, 2, 2,
    2, 3, 3, 3, 4, 4, 5, 5, 6, 7, 7, 8, 9, 10, 12, 13, 15, 17, 19, 21,
    23, 26, 30, 33, 37, 42, 47, 53, 59, 66, 74, 83
  };

  typedef struct {
    string name;
    int cols;
    int rows;
    int refs;
    int slice_rows;
  } case_t;

  // Final record as the testbench keeps it
  typedef struct {
    bit inter;
    int kind;
    int ref_idx[4];
    int mvx[16];
    int mvy[16];
  } rec_t;

  // Expected decision
  typedef struct {
    int kind;
    int ref_sel;
    int mvx;
    int mvy;
    int skip_x;
    int skip_y;
    int cost;
    int sad;
    int best;
    byte unsigned pred[16][16];
  } choice_t;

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

  // Pictures
  byte unsigned ref_pic[2][16*MAX_ROWS][16*MAX_COLS];
  byte unsigned src_pic[16*MAX_ROWS][16*MAX_COLS];
  case_t cur;
  int width;
  int height;
  int shift_x;
  int shift_y;
  int errors = 0;
  int checked = 0;
  int skips = 0;
  int ref1_picks = 0;
  int ties = 0;
  longint cyc = 0;

  function automatic int clip(int v, int lo, int hi);
    return v < lo ? lo : (v > hi ? hi : v);
  endfunction

  function automatic int ref_at(int r, int x, int y);
    return ref_pic[r][clip(y, 0, height - 1)][clip(x, 0, width - 1)];
  endfunction

  task automatic fail(string msg);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR: %s (cycle %0d)", msg, cyc);
  endtask

  // Per-macroblock stimulus and results
  int     ime_x[int][2];
  int     ime_y[int][2];
  int     ime_cost[int][2];
  int     qp_of[int];
  rec_t   final_rec[int];
  rec_t   own_rec[int];
  choice_t expect_of[int];
  int     s2_slot_of[int];

  function automatic int median(int a, int b, int c);
    int lo;
    int hi;
    lo = a < b ? a : b;
    hi = a < b ? b : a;
    return c < lo ? lo : (c > hi ? hi : c);
  endfunction

  // Neighbour block: reference index, -1 for intra or unavailable, and vector
  function automatic void block_of(rec_t r, bit avail, int blk, output int ref_idx, output int x,
                                   output int y);
    ref_idx = -1;
    x = 0;
    y = 0;
    if (avail && r.inter) begin
      ref_idx = r.ref_idx[(blk / 8) * 2 + (blk % 4) / 2];
      x = r.mvx[blk];
      y = r.mvy[blk];
    end
  endfunction

  // P_Skip vector, H.264 clauses 8.4.1.1 and 8.4.1.3
  function automatic void skip_vector(int m, int col, int row, bit top, int slot, output int sx,
                                      output int sy);
    bit avail_a;
    bit avail_b;
    bit avail_c;
    bit avail_d;
    rec_t left;
    rec_t none;
    int ra, xa, ya, rb, xb, yb, rc, xc, yc;
    none.inter = 0;
    avail_a = col > 0;
    avail_b = !top;
    avail_c = !top && col < cur.cols - 1;
    avail_d = !top && col > 0;
    left = none;
    if (avail_a) left = (s2_slot_of.exists(m - 1) && s2_slot_of[m-1] == slot - 1) ? own_rec[m-1] : final_rec[m-1];
    block_of(left, avail_a, 3, ra, xa, ya);
    block_of(avail_b ? final_rec[m-cur.cols] : none, avail_b, 12, rb, xb, yb);
    if (avail_c) block_of(final_rec[m-cur.cols+1], 1'b1, 12, rc, xc, yc);
    else block_of(avail_d ? final_rec[m-cur.cols-1] : none, avail_d, 15, rc, xc, yc);
    sx = 0;
    sy = 0;
    if (!avail_a || !avail_b) return;
    if (ra == 0 && xa == 0 && ya == 0) return;
    if (rb == 0 && xb == 0 && yb == 0) return;
    if ((ra == 0) + (rb == 0) + (rc == 0) == 1) begin
      if (ra == 0) begin
        sx = xa;
        sy = ya;
      end else if (rb == 0) begin
        sx = xb;
        sy = yb;
      end else begin
        sx = xc;
        sy = yc;
      end
    end else begin
      sx = median(xa, xb, xc);
      sy = median(ya, yb, yc);
    end
  endfunction

  // Reference decision for one macroblock
  function automatic choice_t decide(int m, int col, int row, bit top, int slot);
    choice_t c;
    int lambda;
    int j[2];
    int best;
    int sad;
    lambda = LAMBDA_TABLE[qp_of[m]];
    for (int r = 0; r < 2; r++) j[r] = ime_cost[m][r] + ((cur.refs == 2) ? lambda : 0);
    best = (cur.refs == 2 && j[1] < j[0]) ? 1 : 0;
    skip_vector(m, col, row, top, slot, c.skip_x, c.skip_y);
    sad = 0;
    for (int y = 0; y < 16; y++)
      for (int x = 0; x < 16; x++) begin
        int d;
        d = int'(src_pic[16*row+y][16*col+x]) - ref_at(0, 16 * col + x + c.skip_x / 4, 16 * row + y + c.skip_y / 4);
        sad += (d < 0) ? -d : d;
      end
    c.sad = sad;
    c.best = best;
    if (sad <= j[best] && sad <= 256 + 64 * lambda) begin
      c.kind = MB_P_SKIP;
      c.ref_sel = 0;
      c.mvx = c.skip_x;
      c.mvy = c.skip_y;
      c.cost = sad;
    end else begin
      c.kind = MB_P_16X16;
      c.ref_sel = best;
      c.mvx = 4 * ime_x[m][best];
      c.mvy = 4 * ime_y[m][best];
      c.cost = j[best];
    end
    for (int y = 0; y < 16; y++)
      for (int x = 0; x < 16; x++)
        c.pred[y][x] = 8'(ref_at(c.ref_sel, 16 * col + x + c.mvx / 4, 16 * row + y + c.mvy / 4));
    return c;
  endfunction

  // Test cases
  case_t cases[$];

  initial begin
    cases.push_back('{"176x144 IDR", 11, 9, 0, 0});
    cases.push_back('{"176x144 two references, slices of 3 rows", 11, 9, 2, 3});
    cases.push_back('{"176x144 one reference, one slice", 11, 9, 1, 0});
    cases.push_back('{"64x48 two references, one-row slices", 4, 3, 2, 1});
    cases.push_back('{"256x64 two references, slices of 2 rows", 16, 4, 2, 2});
    cases.push_back('{"64x144 two references, one slice", 4, 9, 2, 0});
  end

  // Stimulus for one picture
  task automatic setup_case(int k);
    cur = cases[k];
    width = 16 * cur.cols;
    height = 16 * cur.rows;
    shift_x = int'($urandom_range(16)) - 8;
    shift_y = int'($urandom_range(8)) - 4;
    for (int y = 0; y < height; y++)
      for (int x = 0; x < width; x++) begin
        src_pic[y][x] = 8'($urandom);
        ref_pic[1][y][x] = 8'($urandom);
      end

    // Reference 0 is the source moved by one global vector plus light noise, so that skips happen
    for (int y = 0; y < height; y++)
      for (int x = 0; x < width; x++) begin
        int v;
        v = int'(src_pic[clip(y - shift_y, 0, height - 1)][clip(x - shift_x, 0, width - 1)]);
        if ($urandom_range(3) == 0) v = clip(v + int'($urandom_range(2)) - 1, 0, 255);
        ref_pic[0][y][x] = 8'(v);
      end
    ime_x.delete();
    ime_y.delete();
    ime_cost.delete();
    qp_of.delete();
    final_rec.delete();
    own_rec.delete();
    expect_of.delete();
    s2_slot_of.delete();
    for (int m = 0; m < cur.cols * cur.rows; m++) begin
      qp_of[m] = int'($urandom_range(51));
      for (int r = 0; r < 2; r++) begin
        case ($urandom_range(4))
          0: begin
            ime_x[m][r] = 0;
            ime_y[m][r] = 0;
          end
          4: begin
            ime_x[m][r] = shift_x;
            ime_y[m][r] = shift_y;
          end
          1: begin
            ime_x[m][r] = int'($urandom_range(186)) - 93;
            ime_y[m][r] = int'($urandom_range(90)) - 45;
          end
          default: begin
            ime_x[m][r] = int'($urandom_range(6)) - 3;
            ime_y[m][r] = int'($urandom_range(6)) - 3;
          end
        endcase
        ime_cost[m][r] = ($urandom_range(3) == 0) ? int'($urandom_range(300)) : int'($urandom_range(20000));
      end
    end
    $display("case %0d: %s, global motion (%0d,%0d)", k, cur.name, shift_x, shift_y);
  endtask

  // Final record of a macroblock: mostly what S2 chose, sometimes intra or another partitioning
  function automatic rec_t final_of(int m, choice_t c);
    rec_t r;
    int pick;
    r.inter = 1;
    r.kind = c.kind;
    for (int b = 0; b < 4; b++) r.ref_idx[b] = c.ref_sel;
    for (int b = 0; b < 16; b++) begin
      r.mvx[b] = c.mvx;
      r.mvy[b] = c.mvy;
    end
    pick = $urandom_range(9);
    if (cur.refs == 0 || pick == 0) begin
      r.inter = 0;
      r.kind = MB_I16;
    end else if (pick <= 3) begin
      r.kind = MB_P_8X8;
      for (int b = 0; b < 4; b++) r.ref_idx[b] = $urandom_range(cur.refs - 1);
      for (int b = 0; b < 16; b++) begin
        r.mvx[b] = 4 * (int'($urandom_range(40)) - 20);
        r.mvy[b] = 4 * (int'($urandom_range(20)) - 10);
      end
    end else if (pick == 4) begin
      r.kind = MB_P_16X16;
      for (int b = 0; b < 16; b++) r.mvx[b] = c.mvx + 4;
    end
    return r;
  endfunction

  function automatic pv_mb_rec_t pack_rec(int m, rec_t r);
    pv_mb_rec_t p;
    p = '0;
    p.valid = 1'b1;
    p.mb_idx = mb_idx_t'(m);
    p.mb_col = mb_col_t'(m % cur.cols);
    p.mb_row = mb_row_t'(m / cur.cols);
    p.kind = mb_kind_e'(r.kind);
    for (int b = 0; b < 4; b++) p.ref_idx[b] = 1'(r.ref_idx[b]);
    for (int b = 0; b < 16; b++) begin
      p.mv[b].x = MV_W'(r.mvx[b]);
      p.mv[b].y = MV_W'(r.mvy[b]);
    end
    return p;
  endfunction

  // Behavioural window and source
  typedef struct {
    longint due;
    pv_lwin_rsp_t rsp;
  } lwin_pending_t;

  typedef struct {
    longint due;
    pv_src_rsp_t rsp;
  } src_pending_t;

  lwin_pending_t lwin_q[$];
  src_pending_t  src_q[$];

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
  bit cur_top;
  bit cur_valid;
  int pred_rows_seen;
  bit inter_seen;
  int window_reads;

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
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  // Check the slot that just ended
  task automatic close_slot();
    if (cur_valid) begin
      if (!inter_seen) fail($sformatf("no decision for mb %0d", cur_mb));
      if (cur.refs != 0 && pred_rows_seen != 16'hFFFF) fail($sformatf("mb %0d: prediction rows %h", cur_mb, pred_rows_seen));
      if (cur.refs == 0 && (pred_rows_seen != 0 || window_reads != 0)) fail($sformatf("IDR mb %0d used the window", cur_mb));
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
        window_reads++;
        if (sc >= PHASE_B_CYCLE) fail("window read in phase B");
        if (!cur_valid || cur.refs == 0) fail("window read without a macroblock");
        if (int'(lwin_req.x) % 16 != 0 || int'(lwin_req.x) < 16 * cur_col - 96 || int'(lwin_req.x) > 16 * cur_col + 80 ||
            int'(lwin_req.y) < 16 * cur_row - 48 || int'(lwin_req.y) > 16 * cur_row + 48)
          fail($sformatf("window read outside the held window at (%0d,%0d)", int'(lwin_req.x), int'(lwin_req.y)));
        p.due = cyc + LWIN_LATENCY - 1;
        p.rsp = '0;
        p.rsp.valid = 1'b1;
        for (int i = 0; i < 16; i++)
          for (int j = 0; j < 32; j++)
            p.rsp.pix[i][j] = 8'(ref_at(int'(lwin_req.ref_sel), int'(lwin_req.x) + j, int'(lwin_req.y) + i));
        lwin_q.push_back(p);
      end
      if (src_req.valid) begin
        src_pending_t p;
        if (!cur_valid) fail("source read without a macroblock");
        p.due = cyc + SRC_LATENCY - 1;
        p.rsp = '0;
        p.rsp.valid = 1'b1;
        for (int j = 0; j < 16; j++) p.rsp.pix[j] = src_pic[16*cur_row+int'(src_req.row)][16*cur_col+j];
        src_q.push_back(p);
      end

      // Outputs of the previous cycle
      if (pred_wr.valid) begin
        if (!cur_valid || !expect_of.exists(cur_mb)) begin
          fail("prediction row without a macroblock");
        end else begin
          int row;
          row = int'(pred_wr.row);
          pred_rows_seen |= (1 << row);
          for (int x = 0; x < 16; x++)
            if (pred_wr.pix[x] != expect_of[cur_mb].pred[row][x])
              fail($sformatf("mb %0d prediction row %0d sample %0d is %0d, expected %0d", cur_mb, row, x,
                             pred_wr.pix[x], expect_of[cur_mb].pred[row][x]));
        end
      end
      if (done && (!cur_valid || sc >= STAGE_DONE_CYCLE)) fail("done outside the slot budget");
      if (inter.valid) begin
        choice_t e;
        inter_seen = 1'b1;
        checked++;
        if (int'(inter.mb_idx) != cur_mb) fail($sformatf("decision for mb %0d in the slot of mb %0d", inter.mb_idx, cur_mb));
        if (cur.refs == 0) begin
          if (inter.cost != '1) fail("IDR decision without an all-ones cost");
        end else begin
          e = expect_of[cur_mb];
          if (int'(inter.kind) != e.kind || int'(inter.cost) != e.cost)
            fail($sformatf("mb %0d kind %0d cost %0d, expected kind %0d cost %0d", cur_mb, inter.kind,
                           inter.cost, e.kind, e.cost));
          if (int'(inter.skip_mv.x) != e.skip_x || int'(inter.skip_mv.y) != e.skip_y)
            fail($sformatf("mb %0d skip vector (%0d,%0d), expected (%0d,%0d)", cur_mb, int'(inter.skip_mv.x),
                           int'(inter.skip_mv.y), e.skip_x, e.skip_y));
          for (int b = 0; b < 16; b++)
            if (int'(inter.mv[b].x) != e.mvx || int'(inter.mv[b].y) != e.mvy)
              fail($sformatf("mb %0d block %0d vector (%0d,%0d), expected (%0d,%0d)", cur_mb, b,
                             int'(inter.mv[b].x), int'(inter.mv[b].y), e.mvx, e.mvy));
          if (inter.ref_idx != (e.ref_sel ? 4'hF : 4'h0)) fail($sformatf("mb %0d ref_idx %b", cur_mb, inter.ref_idx));
          if (e.kind == MB_P_SKIP) skips++;
          if (e.ref_sel == 1) ref1_picks++;
        end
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
            cur_col = cur_mb % cur.cols;
            cur_row = cur_mb / cur.cols;
            cur_top = (cur.slice_rows == 0) ? (cur_row == 0) : (cur_row % cur.slice_rows == 0);
            s2_slot_of[cur_mb] = slot;
          end
        end else if (drain > 0) begin
          drain--;
        end
        if (!frame_on && drain == 0) begin
          if (case_idx >= 0) $display("case %0d done: %0d decisions checked so far, %0d skips, %0d on reference 1, %0d ties",
                                      case_idx, checked, skips, ref1_picks, ties);
          case_idx++;
          if (case_idx >= cases.size()) begin
            if (errors == 0 && checked > 0) $display("TEST PASSED: %0d decisions checked", checked);
            else $display("TEST FAILED: %0d errors", errors);
            $finish;
          end else begin
            setup_case(case_idx);
            frame_on = 1'b1;
            frame_start <= 1'b1;
            slot_base = slot + 1;
            seq.delete();
            for (int m = 0; m < cur.cols * cur.rows; m++) begin
              if ($urandom_range(7) == 0) seq.push_back(-1);
              seq.push_back(m);
            end
            cfg.mb_cols <= mb_col_t'(cur.cols);
            cfg.mb_rows <= mb_row_t'(cur.rows);
            cfg.slice_rows <= mb_row_t'(cur.slice_rows);
            frame.idr <= (cur.refs == 0);
            frame.num_refs_active <= 2'(cur.refs);
          end
        end
        pred_rows_seen = 0;
        inter_seen = 1'b0;
        window_reads = 0;

        begin
          pv_strobe_t st;
          st = '0;
          st.start = 1'b1;
          st.bubble = !cur_valid;
          if (cur_valid) begin
            st.mb_idx = mb_idx_t'(cur_mb);
            st.mb_col = mb_col_t'(cur_col);
            st.mb_row = mb_row_t'(cur_row);
            st.slice_top = cur_top;
            st.qp = qp_t'(qp_of[cur_mb]);
          end
          s2 <= st;
        end
      end

      // Integer search result for the macroblock of the next S2 slot
      if (sc == IME_CYCLE && frame_on) begin
        int pos;
        pos = slot + 1 - slot_base;
        if (pos >= 0 && pos < seq.size() && seq[pos] >= 0) begin
          pv_ime_result_t r;
          int m;
          int col;
          int row;
          bit top;
          m = seq[pos];
          col = m % cur.cols;
          row = m / cur.cols;
          top = (cur.slice_rows == 0) ? (row == 0) : (row % cur.slice_rows == 0);

          // Model the macroblock now that the records it depends on are in
          if (cur.refs != 0) begin
            choice_t c;
            c = decide(m, col, row, top, slot + 1);
            // Make some costs tie with SAD_skip to check the tie rule
            if ($urandom_range(3) == 0 && c.sad >= ((cur.refs == 2) ? LAMBDA_TABLE[qp_of[m]] : 0)) begin
              ime_cost[m][c.best] = c.sad - ((cur.refs == 2) ? LAMBDA_TABLE[qp_of[m]] : 0);
              c = decide(m, col, row, top, slot + 1);
              if (c.sad <= 256 + 64 * LAMBDA_TABLE[qp_of[m]]) ties++;
            end
            expect_of[m] = c;
            own_rec[m].inter = 1;
            own_rec[m].kind = c.kind;
            for (int b = 0; b < 4; b++) own_rec[m].ref_idx[b] = c.ref_sel;
            for (int b = 0; b < 16; b++) begin
              own_rec[m].mvx[b] = c.mvx;
              own_rec[m].mvy[b] = c.mvy;
            end
          end

          r = '0;
          r.valid = 1'b1;
          r.mb_idx = mb_idx_t'(m);
          for (int k = 0; k < 2; k++) begin
            r.part[k][0].mv.x = IMV_W'(ime_x[m][k]);
            r.part[k][0].mv.y = IMV_W'(ime_y[m][k]);
            r.part[k][0].cost = cost_t'(ime_cost[m][k]);
          end
          ime_result <= r;
        end
      end

      // Final record of the macroblock that S2 handled in the previous slot
      if (sc == REC_CYCLE && frame_on) begin
        int pos;
        pos = slot - 1 - slot_base;
        if (pos >= 0 && pos < seq.size() && seq[pos] >= 0) begin
          int m;
          choice_t c;
          m = seq[pos];
          c = expect_of.exists(m) ? expect_of[m] : c;
          final_rec[m] = final_of(m, c);
          rec <= pack_rec(m, final_rec[m]);
        end
      end
    end
  end

endmodule
