// Window unit testbench
module tb_win;
  import pv_pkg::*;

  localparam int SLOT = 800;
  localparam int MAX_LATENCY = 300;
  localparam int MIN_LATENCY = 4;
  localparam longint WATCHDOG = 4_000_000;
  localparam int MAX_ERRORS = 20;
  localparam logic [31:0] REC_BASE[3] = '{32'h0010_0000, 32'h0020_0000, 32'h0030_0000};
  localparam logic [31:0] SRC_LUMA = 32'h0100_0000;
  localparam logic [31:0] SRC_CHROMA = 32'h0180_0000;

  typedef struct {
    string name;
    int cols;
    int rows;
    int crop_right;
    int crop_bottom;
    int refs;
    int ref0;
    int ref1;
    int stride_extra;
  } case_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  // DUT signals
  pv_cfg_t      cfg;
  pv_frame_t    frame;
  logic         frame_start;
  pv_strobe_t   pre;
  pv_strobe_t   s1;
  pv_strobe_t   s2;
  pv_strobe_t   s3;
  slot_cycle_t  slot_cycle;
  slot_num_t    slot_num;
  pv_rd_req_t   rd_req       [3];
  logic         rd_ready     [3];
  pv_rd_beat_t  rd_beat      [3];
  pv_win_req_t  lwin_fme_req;
  pv_win_req_t  lwin_ime_req;
  pv_lwin_rsp_t lwin_rsp;
  pv_win_req_t  dwin_req;
  pv_dwin_rsp_t dwin_rsp;
  pv_win_req_t  cwin_req;
  pv_cwin_rsp_t cwin_rsp;
  pv_src_req_t  src_req      [4];
  pv_src_rsp_t  src_rsp      [4];

  pv_win u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cfg         (cfg),
      .i_frame       (frame),
      .i_frame_start (frame_start),
      .i_pre         (pre),
      .i_s1          (s1),
      .i_s2          (s2),
      .i_s3          (s3),
      .i_slot_cycle  (slot_cycle),
      .i_slot_num    (slot_num),
      .o_luma_req    (rd_req[RD_LUMA]),
      .i_luma_ready  (rd_ready[RD_LUMA]),
      .i_luma_beat   (rd_beat[RD_LUMA]),
      .o_chroma_req  (rd_req[RD_CHROMA]),
      .i_chroma_ready(rd_ready[RD_CHROMA]),
      .i_chroma_beat (rd_beat[RD_CHROMA]),
      .o_src_req     (rd_req[RD_SRC]),
      .i_src_ready   (rd_ready[RD_SRC]),
      .i_src_beat    (rd_beat[RD_SRC]),
      .i_lwin_fme_req(lwin_fme_req),
      .i_lwin_ime_req(lwin_ime_req),
      .o_lwin_rsp    (lwin_rsp),
      .i_dwin_req    (dwin_req),
      .o_dwin_rsp    (dwin_rsp),
      .i_cwin_req    (cwin_req),
      .o_cwin_rsp    (cwin_rsp),
      .i_src_s1_req  (src_req[0]),
      .o_src_s1_rsp  (src_rsp[0]),
      .i_src_s2_req  (src_req[1]),
      .o_src_s2_rsp  (src_rsp[1]),
      .i_src_s3a_req (src_req[2]),
      .o_src_s3a_rsp (src_rsp[2]),
      .i_src_s3b_req (src_req[3]),
      .o_src_s3b_rsp (src_rsp[3])
  );

  // Model memory
  byte unsigned mem[int unsigned];

  function automatic byte unsigned rd8(int unsigned addr);
    if (!mem.exists(addr)) return 8'hXX;
    return mem[addr];
  endfunction

  // Current picture
  case_t cur;
  int width;
  int height;
  int vis_width;
  int vis_height;
  int stride;
  int total;
  int errors = 0;
  longint checks = 0;
  longint cyc = 0;

  function automatic int clip(int v, int lo, int hi);
    return v < lo ? lo : (v > hi ? hi : v);
  endfunction

  function automatic int ref_buf(int r);
    return r == 0 ? cur.ref0 : cur.ref1;
  endfunction

  // Clamp the buffer number before the read, because a request can come before the first case
  // sets the buffers and Verilator may read the table before it applies a guard around the read
  function automatic logic [31:0] ref_base(int r);
    logic in_range;
    int   buffer;
    in_range = ref_buf(r) >= 0 && ref_buf(r) < 3;
    buffer   = in_range ? ref_buf(r) : 0;
    return in_range ? REC_BASE[buffer] : '0;
  endfunction

  // Reference samples with edge replication
  function automatic int ref_luma(int r, int x, int y);
    int t;
    x = clip(x, 0, width - 1);
    y = clip(y, 0, height - 1);
    t = (y / 16) * cur.cols + x / 16;
    return rd8(ref_base(r) + t * 256 + (y % 16) * 16 + x % 16);
  endfunction

  function automatic int ref_dec(int r, int x, int y);
    x = clip(x, 0, width / 2 - 1);
    y = clip(y, 0, height / 2 - 1);
    return (ref_luma(
        r, 2 * x, 2 * y
    ) + ref_luma(
        r, 2 * x + 1, 2 * y
    ) + ref_luma(
        r, 2 * x, 2 * y + 1
    ) + ref_luma(
        r, 2 * x + 1, 2 * y + 1
    ) + 2) >> 2;
  endfunction

  function automatic int ref_chroma(int r, int x, int y, int comp);
    int t;
    x = clip(x, 0, width / 2 - 1);
    y = clip(y, 0, height / 2 - 1);
    t = (y / 8) * cur.cols + x / 8;
    return rd8(ref_base(r) + total * 256 + t * 128 + (y % 8) * 16 + 2 * (x % 8) + comp);
  endfunction

  // Source samples, repeating the last visible column and line
  function automatic int src_luma(int x, int y);
    x = clip(x, 0, vis_width - 1);
    y = clip(y, 0, vis_height - 1);
    return rd8(SRC_LUMA + y * stride + x);
  endfunction

  function automatic int src_chroma(int x, int y, int comp);
    x = clip(x, 0, vis_width / 2 - 1);
    y = clip(y, 0, vis_height / 2 - 1);
    return rd8(SRC_CHROMA + y * stride + 2 * x + comp);
  endfunction

  task automatic fail(string msg);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR: %s (cycle %0d)", msg, cyc);
  endtask

  // Fill memory for one picture
  task automatic fill_picture();
    for (int b = 0; b < 3; b++) begin
      for (int a = 0; a < total * 384; a++) mem[REC_BASE[b]+a] = 8'($urandom);
    end
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < stride; x++) begin
        mem[SRC_LUMA+y*stride+x] = 8'($urandom);
        if (y < height / 2) mem[SRC_CHROMA+y*stride+x] = 8'($urandom);
      end
    end
  endtask

  // Slot schedule: virtual prefetch macroblock per slot of the frame
  int     slot_pos;
  int     frame_slot;
  int     vpre             [$];
  int     next_mb;
  int     last_s3_slot;
  bit     frame_active;
  longint slot_start_cycle;
  int     cur_slot_num;

  typedef struct {
    bit valid;
    int mb;
    int col;
    int row;
  } stage_t;

  stage_t st_pre;
  stage_t st_s1;
  stage_t st_s2;
  stage_t st_s3;

  function automatic stage_t stage_at(int j);
    stage_t s;
    s.valid = 1'b0;
    s.mb = 0;
    s.col = 0;
    s.row = 0;
    if (j >= 0 && j < vpre.size() && vpre[j] >= 0) begin
      s.valid = 1'b1;
      s.mb = vpre[j];
      s.col = vpre[j] % cur.cols;
      s.row = vpre[j] / cur.cols;
    end
    return s;
  endfunction

  function automatic pv_strobe_t strobe_of(stage_t s);
    pv_strobe_t st;
    st        = '0;
    st.start  = 1'b1;
    st.bubble = !s.valid;
    st.mb_idx = mb_idx_t'(s.mb);
    st.mb_col = mb_col_t'(s.col);
    st.mb_row = mb_row_t'(s.row);
    return st;
  endfunction

  // Deadline bookkeeping: latest deadline per client and first-use macroblock
  int need_deadline[3][int];
  int need_slot_s1[int];
  int need_slot_s3[int];

  // Memory responder
  typedef struct {
    int unsigned addr;
    int beats;
    longint start;
  } burst_t;

  burst_t resp_q         [3] [$];
  longint free_at        [3];
  int     beat_idx       [3];
  int     bursts         [3];
  int     expected_bursts[3];

  function automatic longint slot_start_of(int s);
    return slot_start_cycle + longint'(int'(slot_num_t'(s - cur_slot_num))) * SLOT;
  endfunction

  // Slot numbers wrap, so compare them by their difference
  function automatic bit later(int a, int b);
    int d;
    d = int'(slot_num_t'(a - b));
    return d > 0 && d < 1000;
  endfunction

  task automatic check_request(int client, pv_rd_req_t req);
    int unsigned a;
    int beats;
    bit ok;
    a = req.addr;
    beats = int'(req.len) + 1;
    ok = 1'b0;
    if (client == RD_LUMA || client == RD_CHROMA) begin
      int unsigned lo;
      int unsigned size;
      int unsigned tile;
      tile = (client == RD_LUMA) ? 256 : 128;
      for (int r = 0; r < cur.refs; r++) begin
        lo   = ref_base(r) + ((client == RD_CHROMA) ? total * 256 : 0);
        size = total * tile;
        if (a >= lo && a < lo + size && (a - lo) % tile == 0) ok = 1'b1;
      end
      if (beats != tile / 16) fail($sformatf("client %0d burst of %0d beats", client, beats));
      if (!ok) fail($sformatf("client %0d fetch outside the reference pictures at %h", client, a));
    end else begin
      int unsigned base;
      int lines;
      int off;
      int y;
      int x;
      int end_x;
      if (a >= SRC_CHROMA) begin
        base  = SRC_CHROMA;
        lines = vis_height / 2;
      end else begin
        base  = SRC_LUMA;
        lines = vis_height;
      end
      off = int'(a - base);
      y = off / stride;
      x = off % stride;
      end_x = x + 128;
      if (end_x > ((vis_width + 15) / 16) * 16) end_x = ((vis_width + 15) / 16) * 16;
      if (y >= lines) fail($sformatf("source line %0d fetched beyond the visible picture", y));
      if (x % 128 != 0 || x >= vis_width) fail($sformatf("source burst at column %0d", x));
      if (x + 16 * beats != end_x)
        fail($sformatf("source burst of %0d beats at column %0d", beats, x));
    end
    if (int'(slot_num_t'(req.deadline - slot_num_t'(cur_slot_num))) <= 0 ||
        int'(slot_num_t'(req.deadline - slot_num_t'(cur_slot_num))) > 16)
      fail($sformatf(
           "client %0d deadline %0d issued in slot %0d", client, req.deadline, cur_slot_num));
    if (!need_deadline[client].exists(int'(req.mb_idx))) begin
      need_deadline[client][int'(req.mb_idx)] = int'(req.deadline);
    end else if (later(int'(req.deadline), need_deadline[client][int'(req.mb_idx)])) begin
      need_deadline[client][int'(req.mb_idx)] = int'(req.deadline);
    end
  endtask

  task automatic accept(int client, pv_rd_req_t req);
    burst_t b;
    longint limit;
    int latency;
    bursts[client]++;
    check_request(client, req);
    b.addr  = req.addr;
    b.beats = int'(req.len) + 1;
    latency = MIN_LATENCY + int'($urandom_range(MAX_LATENCY - MIN_LATENCY));
    b.start = cyc + latency;
    if (b.start < free_at[client]) b.start = free_at[client];
    limit = slot_start_of(int'(req.deadline)) - 1;
    if (b.start + b.beats - 1 > limit) begin
      b.start = (free_at[client] > cyc + 2) ? free_at[client] : cyc + 2;
      if (b.start + b.beats - 1 > limit)
        fail($sformatf("client %0d burst %h cannot land by slot %0d", client, req.addr, req.deadline
             ));
    end
    free_at[client] = b.start + b.beats;
    resp_q[client].push_back(b);
  endtask

  // Expected read responses
  typedef struct {
    longint due;
    bit [4095:0] data;
    bit [4095:0] mask;
    string what;
  } expect_t;

  expect_t exp_lwin[$];
  expect_t exp_dwin[$];
  expect_t exp_cwin[$];
  expect_t exp_src [4] [$];

  function automatic bit valid_ref_read();
    return cur.refs != 0;
  endfunction

  // Compare one port against the head of its queue
  `define CHECK_PORT(q, got_valid, got, port) \
    if (q.size() != 0 && q[0].due == cyc) begin \
      expect_t e; \
      e = q.pop_front(); \
      checks++; \
      if (!(got_valid)) fail($sformatf("%s: no response for %s", port, e.what)); \
      else if ((((got) ^ e.data) & e.mask) != '0) fail($sformatf("%s: wrong samples for %s", port, e.what)); \
    end else if (got_valid) begin \
      fail($sformatf("%s: unexpected response", port)); \
    end

  // Random read on each port, for the cycle being driven
  task automatic drive_reads(int sc);
    pv_win_req_t none;
    pv_src_req_t src_none;
    none = '0;
    src_none = '0;
    lwin_fme_req <= none;
    lwin_ime_req <= none;
    dwin_req <= none;
    cwin_req <= none;
    for (int n = 0; n < 4; n++) src_req[n] <= src_none;

    // Full-resolution luma, S2 in phase A and S1 in phase B
    begin
      stage_t s;
      s = (sc < PHASE_B_CYCLE) ? st_s2 : st_s1;
      if (s.valid && valid_ref_read() && $urandom_range(3) == 0) begin
        pv_win_req_t q;
        expect_t e;
        q = '0;
        q.valid = 1'b1;
        q.ref_sel = 1'($urandom_range(cur.refs - 1));
        q.x = coord_t'(16 * s.col - 96 + 16 * int'($urandom_range(11)));
        q.y = coord_t'(16 * s.row - 48 + int'($urandom_range(96)));
        e.due = cyc + LWIN_LATENCY + 1;
        e.mask = '1;
        e.data = '0;
        for (int i = 0; i < 16; i++)
        for (int j = 0; j < 32; j++)
        e.data[(32*i+j)*8+:8] = 8'(ref_luma(q.ref_sel, int'(q.x) + j, int'(q.y) + i));
        e.what = $sformatf("mb %0d ref %0d (%0d,%0d)", s.mb, int'(q.ref_sel), int'(q.x), int'(q.y));
        exp_lwin.push_back(e);
        if (sc < PHASE_B_CYCLE) lwin_fme_req <= q;
        else lwin_ime_req <= q;
      end
    end

    // Decimated luma for S1
    if (st_s1.valid && valid_ref_read() && $urandom_range(1) == 1) begin
      pv_win_req_t q;
      expect_t e;
      q = '0;
      q.valid = 1'b1;
      q.ref_sel = 1'($urandom_range(cur.refs - 1));
      q.x = coord_t'(8 * st_s1.col - 48 + 8 * int'($urandom_range(11)));
      q.y = coord_t'(8 * st_s1.row - 24 + int'($urandom_range(55)));
      e.due = cyc + DWIN_LATENCY + 1;
      e.mask = '0;
      e.data = '0;
      for (int j = 0; j < 32; j++) begin
        int xd;
        xd = clip(int'(q.x) + j, 0, width / 2 - 1);
        e.data[j*8+:8] = 8'(ref_dec(q.ref_sel, int'(q.x) + j, int'(q.y)));
        // Columns past c+6 may still be landing, so they are not compared
        if (xd / 8 <= st_s1.col + 6) e.mask[j*8+:8] = 8'hFF;
      end
      e.what = $sformatf("mb %0d ref %0d (%0d,%0d)", st_s1.mb, int'(q.ref_sel), int'(q.x), int'(q.y));
      exp_dwin.push_back(e);
      dwin_req <= q;
    end

    // Chroma for S3
    if (st_s3.valid && valid_ref_read() && $urandom_range(1) == 1) begin
      pv_win_req_t q;
      expect_t e;
      q = '0;
      q.valid = 1'b1;
      q.ref_sel = 1'($urandom_range(cur.refs - 1));
      q.x = coord_t'(8 * st_s3.col - 48 + 8 * int'($urandom_range(11)));
      q.y = coord_t'(8 * st_s3.row - 24 + int'($urandom_range(55)));
      e.due = cyc + CWIN_LATENCY + 1;
      e.mask = '0;
      e.mask[255:0] = '1;
      e.data = '0;
      for (int j = 0; j < 16; j++) begin
        e.data[j*8+:8] = 8'(ref_chroma(q.ref_sel, int'(q.x) + j, int'(q.y), 0));
        e.data[128+j*8+:8] = 8'(ref_chroma(q.ref_sel, int'(q.x) + j, int'(q.y), 1));
      end
      e.what = $sformatf("mb %0d ref %0d (%0d,%0d)", st_s3.mb, int'(q.ref_sel), int'(q.x), int'(q.y));
      exp_cwin.push_back(e);
      cwin_req <= q;
    end

    // Source for S1, S2 and both S3 ports
    for (int n = 0; n < 4; n++) begin
      stage_t s;
      s = (n == 0) ? st_s1 : (n == 1) ? st_s2 : st_s3;
      if (s.valid && $urandom_range(1) == 1) begin
        pv_src_req_t q;
        expect_t e;
        q = '0;
        q.valid = 1'b1;
        q.chroma = 1'($urandom_range(1));
        q.row = q.chroma ? 4'($urandom_range(7)) : 4'($urandom_range(15));
        e.due = cyc + SRC_LATENCY + 1;
        e.mask = '0;
        e.mask[127:0] = '1;
        e.data = '0;
        for (int j = 0; j < 16; j++) begin
          if (q.chroma)
            e.data[j*8+:8] = 8'(src_chroma(8 * s.col + j / 2, 8 * s.row + int'(q.row), j % 2));
          else e.data[j*8+:8] = 8'(src_luma(16 * s.col + j, 16 * s.row + int'(q.row)));
        end
        e.what = $sformatf("mb %0d %s row %0d", s.mb, q.chroma ? "chroma" : "luma", q.row);
        exp_src[n].push_back(e);
        src_req[n] <= q;
      end
    end
  endtask

  // Test cases
  case_t cases[$];
  int case_idx;
  int drain_left;

  initial begin
    case_t c;
    c = '{"176x144 IDR", 11, 9, 0, 0, 0, 0, 0, 0};
    cases.push_back(c);
    c = '{"176x144 two references", 11, 9, 0, 0, 2, 0, 2, 0};
    cases.push_back(c);
    c = '{"170x134 cropped, one reference", 11, 9, 3, 5, 1, 1, 0, 128};
    cases.push_back(c);
    c = '{"1920x32 strip, two references", 120, 2, 0, 0, 2, 2, 1, 0};
    cases.push_back(c);
    c = '{"1906x18 cropped strip, two references", 120, 2, 7, 7, 2, 1, 0, 0};
    cases.push_back(c);
    c = '{"142x46 cropped, two references", 9, 3, 1, 1, 2, 0, 1, 0};
    cases.push_back(c);
    c = '{"64x16 single row, two references", 4, 1, 0, 0, 2, 1, 2, 0};
    cases.push_back(c);
  end

  task automatic setup_case(int k);
    cur = cases[k];
    width = 16 * cur.cols;
    height = 16 * cur.rows;
    vis_width = width - 2 * cur.crop_right;
    vis_height = height - 2 * cur.crop_bottom;
    stride = ((vis_width + 127) / 128) * 128 + cur.stride_extra;
    total = cur.cols * cur.rows;
    fill_picture();
    for (int cl = 0; cl < 3; cl++) begin
      int tiles;
      tiles = 0;
      if (cl != RD_SRC) begin
        for (int r = 0; r < cur.rows; r++)
        for (int t = r - 3; t <= r + 3; t++) if (t >= 0 && t < cur.rows) tiles++;
        expected_bursts[cl] = tiles * cur.cols * cur.refs;
      end else begin
        expected_bursts[cl] = ((cur.cols + 7) / 8) * (cur.rows * 24 - 3 * cur.crop_bottom);
      end
      bursts[cl] = 0;
      need_deadline[cl].delete();
    end
    need_slot_s1.delete();
    need_slot_s3.delete();
    vpre.delete();
    for (int j = 0; j < 3; j++) vpre.push_back(-1);
    vpre.push_back(0);
    if (total > 1) vpre.push_back(1);
    else vpre.push_back(-1);
    next_mb = (total > 1) ? 2 : 1;
    $display("case %0d: %s, %0d x %0d macroblocks, %0d references", k, cur.name, cur.cols,
             cur.rows, cur.refs);
  endtask

  task automatic end_case();
    for (int cl = 0; cl < 3; cl++) begin
      if (bursts[cl] != expected_bursts[cl])
        fail($sformatf(
             "client %0d issued %0d bursts, expected %0d", cl, bursts[cl], expected_bursts[cl]));
    end
    $display("case %0d done: %0d luma, %0d chroma, %0d source bursts, %0d reads checked so far",
             case_idx, bursts[RD_LUMA], bursts[RD_CHROMA], bursts[RD_SRC], checks);
  endtask

  // Main sequencer, one step per clock
  int sc;

  initial begin
    rst_n = 1'b0;
    frame_start = 1'b0;
    cfg = '0;
    frame = '0;
    pre = '0;
    s1 = '0;
    s2 = '0;
    s3 = '0;
    slot_cycle = '0;
    slot_num = 16'hFFF0;
    cur_slot_num = 16'hFFF0;
    lwin_fme_req = '0;
    lwin_ime_req = '0;
    dwin_req = '0;
    cwin_req = '0;
    for (int n = 0; n < 4; n++) src_req[n] = '0;
    for (int cl = 0; cl < 3; cl++) begin
      rd_ready[cl] = 1'b0;
      rd_beat[cl]  = '0;
      free_at[cl]  = 0;
      beat_idx[cl] = 0;
    end
    sc = SLOT - 3;
    case_idx = -1;
    drain_left = 1;
    frame_active = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  always @(posedge clk) begin
    cyc++;
    if (cyc > WATCHDOG) begin
      $display("TEST FAILED: watchdog after %0d cycles", cyc);
      $finish;
    end

    if (rst_n) begin
      // Check read responses of the previous cycle
      `CHECK_PORT(exp_lwin, lwin_rsp.valid, 4096'(lwin_rsp.pix), "lwin")
      `CHECK_PORT(exp_dwin, dwin_rsp.valid, 4096'(dwin_rsp.pix), "dwin")
      `CHECK_PORT(exp_cwin, cwin_rsp.valid, 4096'({cwin_rsp.cr, cwin_rsp.cb}), "cwin")
      for (int n = 0; n < 4; n++) begin
        `CHECK_PORT(exp_src[n], src_rsp[n].valid, 4096'(src_rsp[n].pix), $sformatf("src%0d", n))
      end

      // Take requests accepted in the previous cycle
      for (int cl = 0; cl < 3; cl++) if (rd_req[cl].valid && rd_ready[cl]) accept(cl, rd_req[cl]);

      // Advance the slot
      sc = (sc + 1) % SLOT;
      slot_cycle <= slot_cycle_t'(sc);
      frame_start <= 1'b0;
      pre.start <= 1'b0;
      s1.start <= 1'b0;
      s2.start <= 1'b0;
      s3.start <= 1'b0;
      if (sc == 0) begin
        cur_slot_num = int'(slot_num_t'(cur_slot_num + 1));
        slot_num <= slot_num_t'(cur_slot_num);
        slot_start_cycle = cyc;
        if (frame_active) begin
          slot_pos++;
          if (slot_pos >= 5 && vpre.size() <= slot_pos) begin
            if (next_mb < total && $urandom_range(9) != 0) begin
              vpre.push_back(next_mb);
              next_mb++;
            end else begin
              vpre.push_back(-1);
            end
          end
          if (next_mb >= total && slot_pos > last_s3_slot + 1) begin
            frame_active = 1'b0;
            end_case();
            drain_left = 3;
          end
        end else if (drain_left > 0) begin
          drain_left--;
        end
        if (!frame_active && drain_left == 0) begin
          case_idx++;
          if (case_idx >= cases.size()) begin
            if (errors == 0)
              $display("TEST PASSED: %0d reads checked over %0d pictures", checks, cases.size());
            else $display("TEST FAILED: %0d errors", errors);
            $finish;
          end else begin
            setup_case(case_idx);
            frame_active = 1'b1;
            slot_pos = 0;
            last_s3_slot = 1 << 30;
            frame_start <= 1'b1;
            cfg.mb_cols <= mb_col_t'(cur.cols);
            cfg.mb_rows <= mb_row_t'(cur.rows);
            cfg.crop_right <= 3'(cur.crop_right);
            cfg.crop_bottom <= 3'(cur.crop_bottom);
            cfg.num_refs_minus1 <= (cur.refs == 2);
            cfg.search_x <= 7'd93;
            cfg.search_y <= 6'd45;
            cfg.slot_cycles <= slot_cycle_t'(SLOT);
            cfg.src_stride <= 16'(stride);
            cfg.rec_base0 <= REC_BASE[0];
            cfg.rec_base1 <= REC_BASE[1];
            cfg.rec_base2 <= REC_BASE[2];
            frame.idr <= (cur.refs == 0);
            frame.ref0_buf <= 2'(cur.ref0);
            frame.ref1_buf <= 2'(cur.ref1);
            frame.num_refs_active <= 2'(cur.refs);
            frame.src_luma <= SRC_LUMA;
            frame.src_chroma <= SRC_CHROMA;
          end
        end

        // Stages of this slot
        if (frame_active) begin
          st_pre = (slot_pos >= 5) ? stage_at(slot_pos) : stage_at(-1);
          st_s1  = stage_at(slot_pos - 2);
          st_s2  = stage_at(slot_pos - 3);
          st_s3  = stage_at(slot_pos - 4);
          if (st_s1.valid) need_slot_s1[st_s1.mb] = cur_slot_num;
          if (st_s3.valid) begin
            need_slot_s3[st_s3.mb] = cur_slot_num;
            if (st_s3.mb == total - 1) last_s3_slot = slot_pos;
          end
          // Every burst a macroblock depends on must have been due no later than this slot
          if (st_s1.valid) begin
            foreach (need_deadline[cl]) begin
              if (cl != RD_CHROMA && need_deadline[cl].exists(
                      st_s1.mb
                  ) && later(
                      need_deadline[cl][st_s1.mb], cur_slot_num
                  ))
                fail($sformatf(
                     "client %0d deadline %0d after mb %0d entered S1 in slot %0d",
                     cl,
                     need_deadline[cl][st_s1.mb],
                     st_s1.mb,
                     cur_slot_num
                     ));
            end
          end
          if (st_s3.valid && need_deadline[RD_CHROMA].exists(
                  st_s3.mb
              ) && later(
                  need_deadline[RD_CHROMA][st_s3.mb], cur_slot_num
              ))
            fail($sformatf(
                 "chroma deadline %0d after mb %0d entered S3 in slot %0d",
                 need_deadline[RD_CHROMA][st_s3.mb],
                 st_s3.mb,
                 cur_slot_num
                 ));
        end else begin
          st_pre = stage_at(-1);
          st_s1  = stage_at(-1);
          st_s2  = stage_at(-1);
          st_s3  = stage_at(-1);
        end
        pre <= strobe_of(st_pre);
        s1  <= strobe_of(st_s1);
        s2  <= strobe_of(st_s2);
        s3  <= strobe_of(st_s3);
      end

      // Reads for this cycle
      drive_reads(sc);

      // Memory responder
      for (int cl = 0; cl < 3; cl++) begin
        pv_rd_beat_t beat;
        beat = '0;
        if (resp_q[cl].size() != 0 && resp_q[cl][0].start <= cyc) begin
          burst_t b;
          b = resp_q[cl][0];
          beat.valid = 1'b1;
          for (int k = 0; k < 16; k++) beat.data[8*k+:8] = rd8(b.addr + 16 * beat_idx[cl] + k);
          beat.last = (beat_idx[cl] == b.beats - 1);
          beat_idx[cl]++;
          if (beat.last) begin
            beat_idx[cl] = 0;
            void'(resp_q[cl].pop_front());
          end
        end
        rd_beat[cl]  <= beat;
        rd_ready[cl] <= ($urandom_range(3) != 0);
      end
    end
  end

  // Stop at the first error on +stop_on_error
  tb_stop_on_error u_stop_on_error (.i_failed(errors != 0));

endmodule
