// pv_ime unit testbench
module tb_ime;
  import pv_pkg::*;

  localparam int SLOT = 800;
  localparam int MAX_PIX = 1920 * 144;
  localparam int MAX_CASES = 64;
  localparam int MAX_RECS = 3;
  localparam int CASE_FIELDS = 14 + 8 * MAX_RECS;
  localparam int EXPECT_FIELDS = 11 + NUM_REFS * (2 + 3 * NUM_PARTS);
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int RECORD_CYCLE = 790;
  localparam int RESET_CYCLE = 300;
  localparam int RESET_CYCLES = 4;

  logic clk;
  logic rst_n;
  pv_cfg_t cfg;
  pv_frame_t frame;
  pv_strobe_t s1;
  slot_cycle_t slot_cycle;
  pv_win_req_t dwin_req;
  pv_dwin_rsp_t dwin_rsp;
  pv_win_req_t lwin_req;
  pv_lwin_rsp_t lwin_rsp;
  pv_src_req_t src_req;
  pv_src_rsp_t src_rsp;
  pv_mb_rec_t rec;
  pv_ime_result_t result;
  logic done;

  pv_ime u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_frame      (frame),
      .i_frame_start(1'b0),
      .i_s1         (s1),
      .i_slot_cycle (slot_cycle),
      .o_dwin_req   (dwin_req),
      .i_dwin_rsp   (dwin_rsp),
      .o_lwin_req   (lwin_req),
      .i_lwin_rsp   (lwin_rsp),
      .o_src_req    (src_req),
      .i_src_rsp    (src_rsp),
      .i_rec        (rec),
      .o_result     (result),
      .o_done       (done)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Hold the pictures of the current set
  logic [7:0] src_pic[MAX_PIX];
  logic [7:0] ref_pic[NUM_REFS][MAX_PIX];
  logic [7:0] ref0_pic[MAX_PIX];
  logic [7:0] ref1_pic[MAX_PIX];
  logic [7:0] dec_pic[NUM_REFS][MAX_PIX/4];
  int pic_w;
  int pic_h;
  int cur_col;
  int cur_row;
  string builddir;

  function automatic int clip(int value, int low, int high);
    return value < low ? low : value > high ? high : value;
  endfunction

  // Clamp every address before the read, because the settle pass before reset runs on random
  // state and Verilator may read the array before it applies a guard around the read
  function automatic logic [7:0] ref_at(int sel, int x, int y);
    logic in_range;
    int   offset;
    int   picture;
    int   address;
    offset   = clip(y, 0, pic_h - 1) * pic_w + clip(x, 0, pic_w - 1);
    in_range = sel >= 0 && sel < NUM_REFS && offset >= 0 && offset < MAX_PIX;
    picture  = in_range ? sel : 0;
    address  = in_range ? offset : 0;
    return in_range ? ref_pic[picture][address] : '0;
  endfunction

  function automatic logic [7:0] dec_at(int sel, int x, int y);
    logic in_range;
    int   offset;
    int   picture;
    int   address;
    offset   = clip(y, 0, pic_h / 2 - 1) * (pic_w / 2) + clip(x, 0, pic_w / 2 - 1);
    in_range = sel >= 0 && sel < NUM_REFS && offset >= 0 && offset < MAX_PIX / 4;
    picture  = in_range ? sel : 0;
    address  = in_range ? offset : 0;
    return in_range ? dec_pic[picture][address] : '0;
  endfunction

  function automatic logic [7:0] src_at(int x, int y);
    logic in_range;
    int   offset;
    int   address;
    offset   = clip(y, 0, pic_h - 1) * pic_w + clip(x, 0, pic_w - 1);
    in_range = offset >= 0 && offset < MAX_PIX;
    address  = in_range ? offset : 0;
    return in_range ? src_pic[address] : '0;
  endfunction

  task automatic load_set(int set_id, int width);
    string base;
    pic_w = width;
    pic_h = (width == 1920) ? 32 : 144;
    base  = $sformatf("%s/set%0d_", builddir, set_id);
    if (pic_w <= 0 || pic_w * pic_h > MAX_PIX) begin
      $display("TEST FAILED: picture set %0d is %0d samples wide", set_id, pic_w);
      $finish;
      return;
    end
    $readmemh({base, "src.hex"}, src_pic, 0, pic_w * pic_h - 1);
    $readmemh({base, "ref0.hex"}, ref0_pic, 0, pic_w * pic_h - 1);
    $readmemh({base, "ref1.hex"}, ref1_pic, 0, pic_w * pic_h - 1);
    ref_pic[0] = ref0_pic;
    ref_pic[1] = ref1_pic;
    for (int r = 0; r < NUM_REFS; r++) begin
      for (int y = 0; y < pic_h / 2; y++) begin
        for (int x = 0; x < pic_w / 2; x++) begin
          automatic int sum = 2;
          sum += int'(ref_pic[r][2*y*pic_w+2*x]) + int'(ref_pic[r][2*y*pic_w+2*x+1]);
          sum += int'(ref_pic[r][(2*y+1)*pic_w+2*x]) + int'(ref_pic[r][(2*y+1)*pic_w+2*x+1]);
          dec_pic[r][y*(pic_w/2)+x] = 8'(sum >> 2);
        end
      end
    end
    $display("tb_ime: loaded picture set %0d, %0dx%0d", set_id, pic_w, pic_h);
  endtask

  // Answer window and source reads with the contract latencies
  pv_win_req_t dwin_q[DWIN_LATENCY];
  pv_win_req_t lwin_q[LWIN_LATENCY];
  pv_src_req_t src_q [ SRC_LATENCY];

  always @(posedge clk) begin
    dwin_q[0] <= dwin_req;
    for (int i = 1; i < DWIN_LATENCY; i++) dwin_q[i] <= dwin_q[i-1];
    lwin_q[0] <= lwin_req;
    for (int i = 1; i < LWIN_LATENCY; i++) lwin_q[i] <= lwin_q[i-1];
    src_q[0] <= src_req;
    for (int i = 1; i < SRC_LATENCY; i++) src_q[i] <= src_q[i-1];
  end

  always_comb begin
    automatic pv_win_req_t dq = dwin_q[DWIN_LATENCY-1];
    automatic pv_win_req_t lq = lwin_q[LWIN_LATENCY-1];
    automatic pv_src_req_t sq = src_q[SRC_LATENCY-1];
    dwin_rsp = '0;
    dwin_rsp.valid = dq.valid === 1'b1;
    if (dwin_rsp.valid) begin
      for (int j = 0; j < 32; j++)
      dwin_rsp.pix[j] = dec_at(int'(dq.ref_sel), int'(dq.x) + j, int'(dq.y));
    end
    lwin_rsp = '0;
    lwin_rsp.valid = lq.valid === 1'b1;
    if (lwin_rsp.valid) begin
      for (int i = 0; i < 16; i++) begin
        for (int j = 0; j < 32; j++) begin
          lwin_rsp.pix[i][j] = ref_at(int'(lq.ref_sel), int'(lq.x) + j, int'(lq.y) + i);
        end
      end
    end
    src_rsp = '0;
    src_rsp.valid = sq.valid === 1'b1;
    if (src_rsp.valid) begin
      for (int j = 0; j < 16; j++) begin
        src_rsp.pix[j] = src_at(16 * cur_col + j, 16 * cur_row + int'(sq.row));
      end
    end
  end

  // Count what each slot shows at the ports
  int dwin_count;
  int dwin_first;
  int dwin_last;
  int lwin_count;
  int lwin_first;
  int lwin_last;
  int src_count;
  int valid_count;
  int valid_cycle;
  int done_count;
  int done_cycle;
  int cycles;
  int contract_errors;
  pv_ime_result_t captured;

  task automatic clear_observations();
    dwin_count  = 0;
    dwin_first  = -1;
    dwin_last   = -1;
    lwin_count  = 0;
    lwin_first  = -1;
    lwin_last   = -1;
    src_count   = 0;
    valid_count = 0;
    valid_cycle = -1;
    done_count  = 0;
    done_cycle  = -1;
  endtask

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $finish;
    end
  end

  // Sample the outputs in the middle of the cycle
  task automatic sample_cycle();
    automatic int dx = int'(dwin_req.x) - 8 * cur_col;
    automatic int dy = int'(dwin_req.y) - 8 * cur_row;
    automatic int lx = int'(lwin_req.x) - 16 * cur_col;
    automatic int ly = int'(lwin_req.y) - 16 * cur_row;
    if (dwin_req.valid && (dx % 8 != 0 || dx < -48 || dx > 40 || dy < -24 || dy > 31)) begin
      if (contract_errors == 0)
        $display("tb_ime: decimated read at %0d,%0d", dwin_req.x, dwin_req.y);
      contract_errors++;
    end
    if (lwin_req.valid && (lx % 16 != 0 || lx < -96 || lx > 80 || ly < -48 || ly > 48
                           || int'(slot_cycle) < PHASE_B_CYCLE)) begin
      if (contract_errors == 0) begin
        $display("tb_ime: window read at %0d,%0d in cycle %0d", lwin_req.x, lwin_req.y, slot_cycle);
      end
      contract_errors++;
    end
    if (dwin_req.valid) begin
      dwin_count++;
      if (dwin_first < 0) dwin_first = int'(slot_cycle);
      dwin_last = int'(slot_cycle);
    end
    if (lwin_req.valid) begin
      lwin_count++;
      if (lwin_first < 0) lwin_first = int'(slot_cycle);
      lwin_last = int'(slot_cycle);
    end
    if (src_req.valid) src_count++;
    if (result.valid) begin
      valid_count++;
      valid_cycle = int'(slot_cycle);
      captured = result;
    end
    if (done) begin
      done_count++;
      done_cycle = int'(slot_cycle);
    end
  endtask

  // Read cases and expected results from the model
  int num_cases;
  int case_f[MAX_CASES][CASE_FIELDS];
  int refresh_f[MAX_CASES][4];
  int expect_f[MAX_CASES][EXPECT_FIELDS];
  int errors;
  int case_errors;

  task automatic read_inputs();
    int fd;
    int code;
    fd = $fopen({builddir, "/cases.txt"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s/cases.txt", builddir);
      $finish;
    end
    code = $fscanf(fd, "%d", num_cases);
    if (code != 1 || num_cases < 0 || num_cases > MAX_CASES) begin
      $display("TEST FAILED: bad case count %0d", num_cases);
      $finish;
      return;
    end
    for (int n = 0; n < num_cases; n++) begin
      for (int k = 0; k < 14; k++) code = $fscanf(fd, "%d", case_f[n][k]);
      if (case_f[n][13] < 0 || case_f[n][13] > MAX_RECS) begin
        $display("TEST FAILED: case %0d has %0d records", n, case_f[n][13]);
        $finish;
        return;
      end
      for (int k = 0; k < 8 * case_f[n][13]; k++) code = $fscanf(fd, "%d", case_f[n][14+k]);
      for (int k = 0; k < 4; k++) code = $fscanf(fd, "%d", refresh_f[n][k]);
    end
    $fclose(fd);
    fd = $fopen({builddir, "/expect.txt"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s/expect.txt", builddir);
      $finish;
    end
    for (int n = 0; n < num_cases; n++) begin
      for (int k = 0; k < EXPECT_FIELDS; k++) code = $fscanf(fd, "%d", expect_f[n][k]);
    end
    $fclose(fd);
    if (code != 1) begin
      $display("TEST FAILED: expect.txt is short");
      $finish;
    end
  endtask

  task automatic check(int n, string what, int got, int want);
    if (got != want) begin
      if (case_errors < 8) $display("tb_ime: case %0d %s got %0d expected %0d", n, what, got, want);
      case_errors++;
    end
  endtask

  // Send the neighbour records of a case, one per cycle
  task automatic send_record(int n, int k);
    automatic int base = 14 + 8 * k;
    rec <= '0;
    rec.valid <= 1'b1;
    rec.mb_col <= mb_col_t'(case_f[n][base]);
    rec.mb_row <= mb_row_t'(case_f[n][base+1]);
    rec.kind <= mb_kind_e'(case_f[n][base+2]);
    rec.ref_idx <= 4'(case_f[n][base+3]);
    for (int b = 0; b < 16; b++) begin
      rec.mv[b].x <= MV_W'($urandom_range(0, 4095));
      rec.mv[b].y <= MV_W'($urandom_range(0, 4095));
    end
    rec.mv[12].x <= MV_W'(case_f[n][base+4]);
    rec.mv[12].y <= MV_W'(case_f[n][base+5]);
    rec.mv[15].x <= MV_W'(case_f[n][base+6]);
    rec.mv[15].y <= MV_W'(case_f[n][base+7]);
  endtask

  // Run one slot, with the next case's records near its end
  task automatic run_slot(int next, int reset_at);
    for (int cyc = 0; cyc < SLOT; cyc++) begin
      @(posedge clk);
      slot_cycle <= slot_cycle_t'(cyc);
      s1.start <= cyc == 0;
      rec <= '0;
      if (cyc == reset_at) rst_n <= 1'b0;
      if (reset_at >= 0 && cyc == reset_at + RESET_CYCLES) rst_n <= 1'b1;
      if (next < num_cases && cyc >= RECORD_CYCLE && cyc < RECORD_CYCLE + case_f[next][13]) begin
        send_record(next, cyc - RECORD_CYCLE);
      end
      @(negedge clk);
      if (reset_at >= 0 && cyc == reset_at + RESET_CYCLES) clear_observations();
      sample_cycle();
    end
  endtask

  // Drive the strobe and settings of a case
  task automatic set_case(int n);
    cur_col = case_f[n][3];
    cur_row = case_f[n][4];
    cfg <= '0;
    cfg.mb_cols <= mb_col_t'(case_f[n][2]);
    cfg.mb_rows <= mb_row_t'(pic_h / 16);
    cfg.search_x <= 7'(case_f[n][7]);
    cfg.search_y <= 6'(case_f[n][8]);
    cfg.num_refs_minus1 <= 1'b1;
    frame <= '0;
    frame.idr <= case_f[n][10] != 0;
    frame.num_refs_active <= case_f[n][10] != 0 ? 2'd0 : 2'(case_f[n][9]);
    frame.refresh.start <= mb_col_t'(refresh_f[n][0]);
    frame.refresh.stop <= mb_col_t'(refresh_f[n][1]);
    frame.refresh.ref_end[0] <= mb_col_t'(refresh_f[n][2]);
    frame.refresh.ref_end[1] <= mb_col_t'(refresh_f[n][3]);
    s1 <= '0;
    s1.bubble <= case_f[n][11] != 0;
    s1.mb_idx <= mb_idx_t'(case_f[n][5]);
    s1.mb_col <= mb_col_t'(case_f[n][3]);
    s1.mb_row <= mb_row_t'(case_f[n][4]);
    s1.slice_top <= case_f[n][12] != 0;
    s1.qp <= qp_t'(case_f[n][6]);
  endtask

  task automatic compare_case(int n);
    automatic int bubble = case_f[n][11];
    automatic int refs = case_f[n][9];
    automatic int idr = case_f[n][10];
    case_errors = 0;
    if (bubble != 0) begin
      check(n, "valid pulses", valid_count, 0);
      check(n, "done pulses", done_count, 0);
      check(n, "decimated reads", dwin_count, 0);
      check(n, "window reads", lwin_count, 0);
      check(n, "source reads", src_count, 0);
    end else begin
      check(n, "valid pulses", valid_count, 1);
      check(n, "done pulses", done_count, 1);
      check(n, "valid cycle", valid_cycle, expect_f[n][2]);
      check(n, "done cycle", done_cycle, expect_f[n][3]);
      check(n, "decimated reads", dwin_count, expect_f[n][4]);
      check(n, "first decimated read", dwin_first, expect_f[n][5]);
      check(n, "last decimated read", dwin_last, expect_f[n][6]);
      check(n, "window reads", lwin_count, expect_f[n][7]);
      check(n, "first window read", lwin_first, expect_f[n][8]);
      check(n, "last window read", lwin_last, expect_f[n][9]);
      check(n, "source reads", src_count, expect_f[n][10]);
      check(n, "window contract violations", contract_errors, 0);
      check(n, "mb_idx", int'(captured.mb_idx), case_f[n][5]);
      for (int r = 0; r < NUM_REFS; r++) begin
        automatic int base = 11 + r * (2 + 3 * NUM_PARTS);
        if (idr != 0 || r >= refs) continue;
        check(n, $sformatf("ref %0d mvp x", r), int'(captured.mvp[r].x), expect_f[n][base]);
        check(n, $sformatf("ref %0d mvp y", r), int'(captured.mvp[r].y), expect_f[n][base+1]);
        for (int p = 0; p < NUM_PARTS; p++) begin
          automatic int at = base + 2 + 3 * p;
          check(n, $sformatf("ref %0d part %0d mv x", r, p), int'(captured.part[r][p].mv.x),
                expect_f[n][at]);
          check(n, $sformatf("ref %0d part %0d mv y", r, p), int'(captured.part[r][p].mv.y),
                expect_f[n][at+1]);
          check(n, $sformatf("ref %0d part %0d cost", r, p), int'(captured.part[r][p].cost),
                expect_f[n][at+2]);
        end
      end
      if (idr != 0) begin
        check(n, "idr result is zero", int'(captured.part != '0 || captured.mvp != '0), 0);
      end
    end
    if (case_errors == 0) begin
      $display(
          "tb_ime: case %0d passed (set %0d, mb %0d,%0d, qp %0d, search %0dx%0d, refs %0d%s%s)", n,
          case_f[n][1], case_f[n][3], case_f[n][4], case_f[n][6], case_f[n][7], case_f[n][8], refs,
          idr != 0 ? ", idr" : "", bubble != 0 ? ", bubble" : "");
    end else begin
      $display("tb_ime: case %0d FAILED with %0d mismatches", n, case_errors);
    end
    errors += case_errors;
  endtask

  // Run every case
  initial begin
    automatic int loaded = -1;
    automatic int after_reset = -1;
    errors = 0;
    cycles = 0;
    if (!$value$plusargs("builddir=%s", builddir)) builddir = ".";
    read_inputs();
    $display("tb_ime: %0d cases", num_cases);

    cfg = '0;
    frame = '0;
    s1 = '0;
    rec = '0;
    slot_cycle = '0;
    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;

    // Send the first case's records in a bubble slot
    s1.bubble <= 1'b1;
    clear_observations();
    run_slot(0, -1);

    for (int n = 0; n < num_cases; n++) begin
      if (case_f[n][1] != loaded) begin
        load_set(case_f[n][1], 16 * case_f[n][2]);
        loaded = case_f[n][1];
      end
      set_case(n);
      clear_observations();
      run_slot(n + 1, -1);
      compare_case(n);
    end

    // Reset in the middle of a search, then rerun a case with neighbours
    for (int n = 0; n < num_cases; n++) begin
      if (after_reset < 0 && case_f[n][13] == 3 && case_f[n][9] == 2 && case_f[n][1] == loaded) begin
        after_reset = n;
      end
    end
    if (after_reset < 0) begin
      $display("TEST FAILED: no case to run after the reset");
      $finish;
    end
    $display("tb_ime: reset at cycle %0d of a search", RESET_CYCLE);
    set_case(after_reset);
    s1.mb_idx <= '0;
    clear_observations();
    run_slot(after_reset, RESET_CYCLE);
    if (valid_count != 0 || done_count != 0 || dwin_count != 0 || lwin_count != 0 || src_count != 0) begin
      $display("tb_ime: activity after the reset");
      errors++;
    end
    set_case(after_reset);
    clear_observations();
    run_slot(num_cases, -1);
    $display("tb_ime: first case after the reset");
    compare_case(after_reset);

    // Catch late pulses in a trailing bubble slot
    s1 <= '0;
    s1.bubble <= 1'b1;
    clear_observations();
    run_slot(num_cases, -1);
    if (valid_count != 0 || done_count != 0) begin
      $display("tb_ime: output after the last case");
      errors++;
    end

    if (errors == 0) $display("TEST PASSED: %0d cases", num_cases);
    else $display("TEST FAILED: %0d mismatches", errors);
    $finish;
  end

  // Stop at the first error on +stop_on_error
  tb_stop_on_error u_stop_on_error (.i_failed(errors != 0));

endmodule
