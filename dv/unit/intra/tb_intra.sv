// S3 testbench, pv_intra with pv_xfm

module tb_intra;
  import pv_pkg::*;
  import pv_s3_pkg::*;

  localparam int SLOT = 800;
  localparam int MAX_PICS = 64;
  localparam int MAX_MBS = 4096;
  localparam int MAX_SLOTS = 4096;
  localparam int MB_WORDS = 1666;
  localparam int PARAM_BASE = 0;
  localparam int PARAM_MV_BASE = 16;
  localparam int SRC_BASE = 64;
  localparam int FME_BASE = SRC_BASE + 384;
  localparam int COEF_BASE = FME_BASE + 256;
  localparam int RECON_BASE = COEF_BASE + 512;
  localparam int RECORD_BASE = RECON_BASE + 384;
  localparam int RECORD_MV_BASE = RECORD_BASE + 32;
  localparam int FRAME_WORDS = 17;
  localparam int CHROMA_W = 88;
  localparam int CHROMA_H = 72;
  localparam int PLANE = CHROMA_W * CHROMA_H;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  logic [31:0] mbs[MAX_MBS*MB_WORDS];
  logic [31:0] frames[MAX_PICS*FRAME_WORDS];
  logic [7:0] refs[MAX_PICS*4*PLANE];
  logic [31:0] slots[MAX_SLOTS];
  int num_pics;
  int num_mbs;
  int num_slots;

  // Clamp every address before the read, because the settle pass before reset runs on random
  // state and Verilator may read the array before it applies a guard around the read
  function automatic int mb_word(int index, int offset);
    logic in_range;
    int   address;
    in_range = index >= 0 && index < MAX_MBS && offset >= 0 && offset < MB_WORDS;
    address  = in_range ? index * MB_WORDS + offset : 0;
    return in_range ? int'(mbs[address]) : 0;
  endfunction

  function automatic int frame_word(int pic, int offset);
    logic in_range;
    int   address;
    in_range = pic >= 0 && pic < MAX_PICS && offset >= 0 && offset < FRAME_WORDS;
    address  = in_range ? pic * FRAME_WORDS + offset : 0;
    return in_range ? int'(frames[address]) : 0;
  endfunction

  function automatic int signed_mv(int value);
    return int'($signed(12'(value)));
  endfunction

  function automatic int slot_address(int slot);
    return slot >= 0 && slot < MAX_SLOTS ? slot : 0;
  endfunction

  // Slot entries: macroblock entering S1 or -1, picture, frame start
  function automatic int slot_mb(int slot);
    logic [19:0] entry;
    if (slot < 0 || slot >= num_slots || slot >= MAX_SLOTS) return -1;
    entry = slots[slot_address(slot)][19:0];
    return entry == 20'hFFFFF ? -1 : int'(entry);
  endfunction

  function automatic int slot_pic(int slot);
    if (slot < 0 || slot >= num_slots || slot >= MAX_SLOTS) return 0;
    return int'(slots[slot_address(slot)][31:24]);
  endfunction

  function automatic logic slot_frame_start(int slot);
    if (slot < 0 || slot >= num_slots || slot >= MAX_SLOTS) return 1'b0;
    return slots[slot_address(slot)][20];
  endfunction

  // Slot sequencer with the bank toggling at every start
  int   slot_r;
  int   cyc_r;
  logic bank_r;
  logic running;
  int   s2_mb;
  int   s3_mb;
  int   pic;

  assign s2_mb = slot_mb(slot_r - 1);
  assign s3_mb = slot_mb(slot_r - 2);
  assign pic   = slot_pic(slot_r);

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

  // Configuration, frame and strobe
  pv_cfg_t cfg;
  pv_frame_t frame;
  pv_strobe_t s3;
  logic frame_start;

  always_comb begin
    cfg                   = '0;
    frame                 = '0;
    s3                    = '0;
    cfg.mb_cols           = mb_col_t'(frame_word(pic, 0));
    cfg.mb_rows           = mb_row_t'(frame_word(pic, 1));
    cfg.slice_rows        = mb_row_t'(frame_word(pic, 2));
    cfg.chroma_qp_offset  = 5'(frame_word(pic, 4));
    cfg.deadzone_intra    = 10'(frame_word(pic, 5));
    cfg.deadzone_inter    = 10'(frame_word(pic, 6));
    cfg.num_refs_minus1   = frame_word(pic, 9) == 2;
    cfg.profile           = frame_word(pic, 10) != 0 ? PROFILE_HIGH : PROFILE_BASELINE;
    cfg.transform_8x8     = frame_word(pic, 10) != 0;
    cfg.slot_cycles       = slot_cycle_t'(SLOT);
    cfg.search_x          = 7'(frame_word(pic, 16));
    frame.idr             = frame_word(pic, 3) != 0;
    frame.num_refs_active = 2'(frame_word(pic, 9));
    frame.refresh.start   = mb_col_t'(frame_word(pic, 11));
    frame.refresh.stop    = mb_col_t'(frame_word(pic, 12));
    frame.refresh.ref_end = {mb_col_t'(frame_word(pic, 14)), mb_col_t'(frame_word(pic, 13))};
    cfg.refresh_en        = frame_word(pic, 15) != 0;
    frame_start           = running && cyc_r == 0 && slot_frame_start(slot_r);
    s3.start              = running && cyc_r == 0;
    s3.bubble             = s3_mb < 0;
    if (s3_mb >= 0) begin
      s3.mb_idx      = mb_idx_t'(mb_word(s3_mb, PARAM_BASE + 1));
      s3.mb_col      = mb_col_t'(mb_word(s3_mb, PARAM_BASE + 2));
      s3.mb_row      = mb_row_t'(mb_word(s3_mb, PARAM_BASE + 3));
      s3.slice_top   = mb_word(s3_mb, PARAM_BASE + 4) != 0;
      s3.slice_first = mb_word(s3_mb, PARAM_BASE + 5) != 0;
      s3.qp          = qp_t'(mb_word(s3_mb, PARAM_BASE + 6));
      s3.frame_last  = mb_word(s3_mb, PARAM_BASE + 15) != 0;
    end
  end

  // S2 side: luma prediction rows and the inter decision of the next macroblock
  pv_pred_wr_t pred_wr;
  pv_inter_t inter;

  // Spread the S2 outputs over the slot, the decision anywhere before cycle 780
  int fme_cycle;
  int inter_cycle;

  assign fme_cycle   = (s2_mb * 97) % (int'(STAGE_DONE_CYCLE) - 16);
  assign inter_cycle = (s2_mb * 61) % int'(STAGE_DONE_CYCLE);

  always_comb begin
    pred_wr = '0;
    inter   = '0;

    // Send a placeholder decision in IDR pictures, which S3 must ignore
    if (running && s2_mb >= 0 && mb_word(s2_mb, PARAM_BASE + 7) == 0 && cyc_r == inter_cycle) begin
      inter.valid  = 1'b1;
      inter.mb_idx = mb_idx_t'(mb_word(s2_mb, PARAM_BASE + 1));
      inter.kind   = MB_P_16X16;
      inter.cost   = '1;
    end

    if (running && s2_mb >= 0 && mb_word(s2_mb, PARAM_BASE + 7) != 0) begin
      if (cyc_r >= fme_cycle && cyc_r < fme_cycle + 16) begin
        pred_wr.valid = 1'b1;
        pred_wr.row   = 4'(cyc_r - fme_cycle);
        for (int j = 0; j < 16; j++) begin
          pred_wr.pix[j] = 8'(mb_word(s2_mb, FME_BASE + 16 * (cyc_r - fme_cycle) + j));
        end
      end
      if (cyc_r == inter_cycle) begin
        inter.valid     = 1'b1;
        inter.mb_idx    = mb_idx_t'(mb_word(s2_mb, PARAM_BASE + 1));
        inter.kind      = mb_kind_e'(mb_word(s2_mb, PARAM_BASE + 8));
        inter.ref_idx   = 4'(mb_word(s2_mb, PARAM_BASE + 9));
        inter.skip_mv.x = MV_W'(mb_word(s2_mb, PARAM_BASE + 10));
        inter.skip_mv.y = MV_W'(mb_word(s2_mb, PARAM_BASE + 11));
        inter.cost      = cost_t'(mb_word(s2_mb, PARAM_BASE + 12));
        inter.sub_kind  = 8'(mb_word(s2_mb, PARAM_BASE + 13));
        for (int b = 0; b < 16; b++) begin
          inter.mv[b].x = MV_W'(mb_word(s2_mb, PARAM_MV_BASE + 2 * b));
          inter.mv[b].y = MV_W'(mb_word(s2_mb, PARAM_MV_BASE + 2 * b + 1));
        end
      end
    end
  end

  // Units under test, connected as in the top level
  pv_src_req_t src_intra_req;
  pv_src_rsp_t src_intra_rsp;
  pv_src_req_t src_xfm_req;
  pv_src_rsp_t src_xfm_rsp;
  pv_s3_req_t s3_req;
  pv_s3_rsp_t s3_rsp;
  pv_mb_rec_t rec;
  logic intra_done;
  pv_win_req_t cwin_req;
  pv_cwin_rsp_t cwin_rsp;
  pv_coef_wr_t coef_wr;
  pv_recon_wr_t recon_wr;
  logic xfm_done;
  pv_coder_cost_t coder_cost;
  pv_escape_t coder_escape;
  pv_mb_bins_t coder_final;
  pv_coef_wr_t pcm_coef_wr;
  pv_recon_wr_t pcm_recon_wr;

  pv_intra u_intra (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cfg         (cfg),
      .i_frame       (frame),
      .i_frame_start (frame_start),
      .i_s3          (s3),
      .i_slot_cycle  (slot_cycle_t'(cyc_r)),
      .i_bank        (bank_r),
      .i_inter       (inter),
      .o_src_req     (src_intra_req),
      .i_src_rsp     (src_intra_rsp),
      .o_s3_req      (s3_req),
      .i_s3_rsp      (s3_rsp),
      .o_rec         (rec),
      .o_done        (intra_done),
      .i_coef_wr     (coef_wr),
      .o_coder_cost  (coder_cost),
      .i_escape      (coder_escape),
      .o_coder_final (coder_final),
      .o_pcm_coef_wr (pcm_coef_wr),
      .o_pcm_recon_wr(pcm_recon_wr)
  );

  pv_xfm u_xfm (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_frame      (frame),
      .i_frame_start(frame_start),
      .i_s3         (s3),
      .i_slot_cycle (slot_cycle_t'(cyc_r)),
      .i_bank       (bank_r),
      .i_pred_wr    (pred_wr),
      .i_s3_req     (s3_req),
      .o_s3_rsp     (s3_rsp),
      .o_cwin_req   (cwin_req),
      .i_cwin_rsp   (cwin_rsp),
      .o_src_req    (src_xfm_req),
      .i_src_rsp    (src_xfm_rsp),
      .o_coef_wr    (coef_wr),
      .o_recon_wr   (recon_wr),
      .o_done       (xfm_done)
  );

  // Escape decision of the S3 macroblock at its fixed cycle
  localparam int PARAM_ESCAPE = PARAM_MV_BASE + 32;
  localparam int PARAM_FALLBACK = PARAM_ESCAPE + 1;
  localparam int PARAM_EDGE = PARAM_FALLBACK + 1;
  localparam int PARAM_HIDDEN_LEFT = PARAM_EDGE + 1;

  // Least count of matching Intra 8x8 macroblocks whose block 1 mode (1, 6 or 8) the
  // column-edge rule decides, with the left neighbour available or hidden inter
  localparam int EDGE_RULE_MIN = 10;
  localparam int HIDDEN_RULE_MIN = 10;

  always_comb begin
    coder_escape = '0;
    if (running && s3_mb >= 0 && cyc_r == ESCAPE_DECIDE_CYCLE) begin
      coder_escape.valid  = 1'b1;
      coder_escape.mb_idx = mb_idx_t'(mb_word(s3_mb, PARAM_BASE + 1));
      coder_escape.escape = mb_word(s3_mb, PARAM_ESCAPE) != 0;
    end
  end

  // Source ports, fixed latency, rows of the S3 macroblock at request time
  pv_src_req_t [SRC_LATENCY-1:0] src_intra_pipe_r;
  pv_src_req_t [SRC_LATENCY-1:0] src_xfm_pipe_r;
  int src_intra_mb_r[SRC_LATENCY];
  int src_xfm_mb_r[SRC_LATENCY];

  always_ff @(posedge clk) begin
    src_intra_pipe_r <= {src_intra_pipe_r[SRC_LATENCY-2:0], src_intra_req};
    src_xfm_pipe_r   <= {src_xfm_pipe_r[SRC_LATENCY-2:0], src_xfm_req};
    for (int k = SRC_LATENCY - 1; k > 0; k--) begin
      src_intra_mb_r[k] <= src_intra_mb_r[k-1];
      src_xfm_mb_r[k]   <= src_xfm_mb_r[k-1];
    end
    src_intra_mb_r[0] <= s3_mb;
    src_xfm_mb_r[0]   <= s3_mb;
  end

  function automatic pv_src_rsp_t source_row(pv_src_req_t req, int index);
    pv_src_rsp_t rsp;
    int row;
    rsp = '0;
    if (req.valid && index >= 0) begin
      row       = req.chroma ? 16 + int'(req.row[2:0]) : int'(req.row);
      rsp.valid = 1'b1;
      for (int j = 0; j < 16; j++) rsp.pix[j] = 8'(mb_word(index, SRC_BASE + 16 * row + j));
    end
    return rsp;
  endfunction

  assign src_intra_rsp = source_row(src_intra_pipe_r[SRC_LATENCY-1], src_intra_mb_r[SRC_LATENCY-1]);
  assign src_xfm_rsp = source_row(src_xfm_pipe_r[SRC_LATENCY-1], src_xfm_mb_r[SRC_LATENCY-1]);

  // Check source requests against the port rules, a chroma request naming one of the 8 rows
  int src_errors;

  always @(posedge clk) begin
    if (!rst_n) src_errors = 0;
    else begin
      if (src_intra_req.valid && src_intra_req.chroma && src_intra_req.row >= 4'd8) begin
        src_errors++;
        if (src_errors < 6)
          $display(
              "  pv_intra source request for chroma row %0d at cycle %0d", src_intra_req.row, cyc_r
          );
      end
      if (src_xfm_req.valid && src_xfm_req.chroma && src_xfm_req.row >= 4'd8) begin
        src_errors++;
        if (src_errors < 6)
          $display(
              "  pv_xfm source request for chroma row %0d at cycle %0d", src_xfm_req.row, cyc_r
          );
      end
    end
  end

  // Chroma window port, reference samples clamped into the picture
  pv_win_req_t [CWIN_LATENCY-1:0] cwin_pipe_r;
  int cwin_errors;

  always_ff @(posedge clk) begin
    cwin_pipe_r <= {cwin_pipe_r[CWIN_LATENCY-2:0], cwin_req};
  end

  function automatic logic [7:0] ref_sample(int ref_index, int comp, int x, int y);
    int   width;
    int   height;
    int   cx;
    int   cy;
    logic in_range;
    int   address;
    width = 8 * frame_word(pic, 0);
    height = 8 * frame_word(pic, 1);
    cx = x < 0 ? 0 : (x >= width ? width - 1 : x);
    cy = y < 0 ? 0 : (y >= height ? height - 1 : y);
    in_range = pic >= 0 && pic < MAX_PICS && ref_index >= 0 && ref_index <= 1 && comp >= 0
        && comp <= 1 && cx >= 0 && cx < CHROMA_W && cy >= 0 && cy < CHROMA_H;
    address = in_range ? ((pic * 2 + ref_index) * 2 + comp) * PLANE + cy * CHROMA_W + cx : 0;
    return in_range ? refs[address] : '0;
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

  // Check window requests against the port rules
  always @(posedge clk) begin
    if (!rst_n) cwin_errors = 0;
    else if (cwin_req.valid) begin
      int col;
      int row;
      col = s3_mb >= 0 ? mb_word(s3_mb, PARAM_BASE + 2) : -100;
      row = s3_mb >= 0 ? mb_word(s3_mb, PARAM_BASE + 3) : -100;
      if (int'(cwin_req.x) % 8 != 0 || int'(cwin_req.x) < 8 * col - 48
          || int'(cwin_req.x) > 8 * col + 40 || int'(cwin_req.y) < 8 * row - 24
          || int'(cwin_req.y) > 8 * row + 31) begin
        cwin_errors++;
        if (cwin_errors < 6)
          $display(
              "  chroma window request x %0d y %0d out of range for column %0d row %0d",
              cwin_req.x,
              cwin_req.y,
              col,
              row
          );
      end
    end
  end

  // Outputs collected over one S3 slot
  logic [15:0] got_coef[32][16];
  logic got_coef_seen[32];
  logic [7:0] got_recon[24][16];
  logic got_recon_seen[24];
  pv_mb_rec_t got_rec;
  int rec_count;
  int rec_cycle;
  int intra_done_count;
  int xfm_done_count;
  int stray_writes;
  int chroma_pred_rows;
  int chroma_pred_stray;
  int luma_pred_rows;
  int luma_pred_stray;

  function automatic void clear_slot();
    for (int e = 0; e < 32; e++) got_coef_seen[e] = 1'b0;
    for (int r = 0; r < 24; r++) got_recon_seen[r] = 1'b0;
    got_rec           = '0;
    got_cost          = '0;
    got_final         = '0;
    cost_count        = 0;
    final_count       = 0;
    rec_count         = 0;
    rec_cycle         = -1;
    intra_done_count  = 0;
    xfm_done_count    = 0;
    chroma_pred_rows  = 0;
    chroma_pred_stray = 0;
    luma_pred_rows    = 0;
    luma_pred_stray   = 0;
  endfunction

  // Coder cost and final bins of the slot
  pv_coder_cost_t got_cost;
  pv_mb_bins_t got_final;
  int cost_count;
  int final_count;
  int escaped;

  // Compare one macroblock with the model
  int failures;
  int checked;
  int kind_seen[9];
  int repaired;
  int promoted;
  int edge_rule[9];
  int hidden_rule[9];
  string kind_name[9] = '{
      "P_Skip",
      "P_L0_16x16",
      "P_L0_L0_16x8",
      "P_L0_L0_8x16",
      "P_8x8",
      "",
      "",
      "I16",
      "I_PCM"
  };

  function automatic string kind_text(int kind);
    int address;
    address = kind >= 0 && kind < 9 ? kind : 0;
    return kind >= 0 && kind < 9 ? kind_name[address] : "";
  endfunction

  task automatic report(int index, inout int errors, input string text);
    errors++;
    if (errors < 8) $display("  macroblock %0d: %s", index, text);
  endtask

  task automatic check_mb(int index);
    int errors;
    int kind;
    int base;
    int edge_mode;
    errors = 0;
    base   = RECORD_BASE;
    kind   = mb_word(index, base);

    // Record
    if (rec_count != 1 || rec_cycle >= int'(STAGE_DONE_CYCLE))
      report(index, errors, $sformatf(
             "record valid %0d times, last at cycle %0d", rec_count, rec_cycle));
    if (intra_done_count != 1 || xfm_done_count != 1)
      report(index, errors, $sformatf(
             "done pulses intra %0d xfm %0d", intra_done_count, xfm_done_count));
    if (int'(got_rec.mb_idx) != mb_word(
            index, PARAM_BASE + 1
        ) || int'(got_rec.mb_col) != mb_word(
            index, PARAM_BASE + 2
        ) || int'(got_rec.mb_row) != mb_word(
            index, PARAM_BASE + 3
        ))
      report(index, errors, $sformatf(
             "record address %0d (%0d, %0d)", got_rec.mb_idx, got_rec.mb_col, got_rec.mb_row));
    if (int'(got_rec.kind) != kind)
      report(index, errors, $sformatf("kind %0d, expected %0d", got_rec.kind, kind));
    if (int'(got_rec.qp) != mb_word(index, base + 4))
      report(index, errors, $sformatf("qp %0d, expected %0d", got_rec.qp, mb_word(index, base + 4)
             ));
    if (int'(got_rec.transform_8x8) != mb_word(index, base + 7))
      report(index, errors, $sformatf(
             "transform_8x8 %0d, expected %0d", got_rec.transform_8x8, mb_word(index, base + 7)));
    if (kind != int'(MB_PCM) && int'(got_rec.cbp) != mb_word(index, base + 5))
      report(index, errors, $sformatf("cbp %0d, expected %0d", got_rec.cbp, mb_word(index, base + 5)
             ));
    if (int'(got_rec.sub_kind) != mb_word(index, base + 6))
      report(index, errors, $sformatf(
             "sub_kind %b, expected %b", got_rec.sub_kind, 8'(mb_word(index, base + 6))));
    if (kind == int'(MB_I16) && (int'(got_rec.i16_mode) != mb_word(
            index, base + 1
        ) || int'(got_rec.chroma_mode) != mb_word(
            index, base + 2
        )))
      report(index, errors, $sformatf(
             "modes %0d/%0d, expected %0d/%0d",
             got_rec.i16_mode,
             got_rec.chroma_mode,
             mb_word(
                 index, base + 1
             ),
             mb_word(
                 index, base + 2
             )
             ));
    if (kind == int'(MB_I4) || kind == int'(MB_I8)) begin
      if (int'(got_rec.chroma_mode) != mb_word(index, base + 2))
        report(index, errors, $sformatf(
               "chroma mode %0d, expected %0d", got_rec.chroma_mode, mb_word(index, base + 2)));
      for (int b = 0; b < 16; b++) begin
        int expected_mode;
        expected_mode = (mb_word(index, base + 64 + b / 8) >> (4 * (b % 8))) & 15;
        if (int'(got_rec.i4_modes[b]) != expected_mode)
          report(index, errors, $sformatf(
                 "i4 mode[%0d] %0d, expected %0d", b, got_rec.i4_modes[b], expected_mode));
      end
    end
    if (int'(got_rec.ref_idx) != mb_word(index, base + 3))
      report(index, errors, $sformatf(
             "ref_idx %b, expected %b", got_rec.ref_idx, 4'(mb_word(index, base + 3))));
    for (int b = 0; b < 16; b++) begin
      int expected_x;
      int expected_y;
      expected_x = signed_mv(mb_word(index, RECORD_MV_BASE + 2 * b));
      expected_y = signed_mv(mb_word(index, RECORD_MV_BASE + 2 * b + 1));
      if (int'(got_rec.mv[b].x) != expected_x || int'(got_rec.mv[b].y) != expected_y)
        report(index, errors, $sformatf(
               "mv[%0d] (%0d, %0d), expected (%0d, %0d)",
               b,
               got_rec.mv[b].x,
               got_rec.mv[b].y,
               expected_x,
               expected_y
               ));
    end
    for (int b = 0; b < 16; b++) begin
      if (int'(got_rec.luma_nz[b]) != mb_word(index, base + 8 + b))
        report(index, errors, $sformatf(
               "luma_nz[%0d] %0d, expected %0d", b, got_rec.luma_nz[b], mb_word(index, base + 8 + b)
               ));
    end
    for (int b = 0; b < 8; b++) begin
      if (int'(got_rec.chroma_nz[b]) != mb_word(index, base + 24 + b))
        report(index, errors, $sformatf(
               "chroma_nz[%0d] %0d, expected %0d",
               b,
               got_rec.chroma_nz[b],
               mb_word(
                   index, base + 24 + b
               )
               ));
    end

    // Intra chroma prediction rows, row 24 + k written at cycle 210 + k
    if (chroma_pred_rows != 8 || chroma_pred_stray != 0)
      report(index, errors, $sformatf(
             "%0d intra chroma prediction rows in their cycles and %0d outside",
             chroma_pred_rows,
             chroma_pred_stray
             ));

    // Luma prediction rows of the pass, row k at cycle 550 + k, none for an inter
    // macroblock and none to rows 16 to 23
    if (luma_pred_stray != 0 || kind < int'(MB_I4) && luma_pred_rows != 0
        || kind >= int'(MB_I4) && kind <= int'(MB_I16) && luma_pred_rows != 16
        || kind == int'(MB_PCM) && luma_pred_rows != 0 && luma_pred_rows != 16)
      report(index, errors, $sformatf(
             "%0d luma prediction rows in their cycles and %0d other rows below 24",
             luma_pred_rows,
             luma_pred_stray
             ));

    // Coefficient entries
    for (int e = 0; e < 32; e++) begin
      if (!got_coef_seen[e])
        report(index, errors, $sformatf("coefficient entry %0d not written", e));
      else begin
        for (int k = 0; k < 16; k++) begin
          logic [15:0] expected;
          expected = 16'(mb_word(index, COEF_BASE + 16 * e + k));
          if (got_coef[e][k] !== expected)
            report(index, errors, $sformatf(
                   "entry %0d position %0d is %0d, expected %0d",
                   e,
                   k,
                   $signed(
                       got_coef[e][k]
                   ),
                   $signed(
                       expected
                   )
                   ));
        end
      end
    end

    // Reconstruction rows
    for (int r = 0; r < 24; r++) begin
      if (!got_recon_seen[r])
        report(index, errors, $sformatf("reconstruction row %0d not written", r));
      else begin
        for (int k = 0; k < 16; k++) begin
          logic [7:0] expected;
          expected = 8'(mb_word(index, RECON_BASE + 16 * r + k));
          if (got_recon[r][k] !== expected)
            report(index, errors, $sformatf(
                   "reconstruction row %0d sample %0d is %0d, expected %0d",
                   r,
                   k,
                   got_recon[r][k],
                   expected
                   ));
        end
      end
    end

    // Cost exchange, and the I_PCM cost of an escaped or fallback macroblock
    if (cost_count != 1 || final_count != 1 || got_final.mb_idx != got_rec.mb_idx
        || got_cost.mb_idx != got_rec.mb_idx)
      report(index, errors, $sformatf(
             "cost sent %0d times and final cost %0d times", cost_count, final_count));
    if (mb_word(index, PARAM_ESCAPE) != 0 && mb_word(index, PARAM_FALLBACK) == 0) escaped++;
    if (kind == int'(MB_PCM)) begin
      int pcm_bins;
      int pcm_cycles;
      pcm_bins = frame.idr ? 3 : 5;
      pcm_cycles = pcm_bins + int'(PCM_SAMPLE_CYCLES) +
          (mb_word(index, PARAM_BASE + 5) != 0 ? int'(SLICE_START_CYCLES) : 0) +
          (frame.idr && mb_word(index, PARAM_BASE + 1) == 0 ? int'(IDR_START_CYCLES) : 0);
      if (int'(got_final.bin_count) != pcm_bins || int'(got_final.cycles) != pcm_cycles)
        report(index, errors, $sformatf(
               "I_PCM final cost %0d bins and %0d cycles, expected %0d and %0d",
               got_final.bin_count,
               got_final.cycles,
               pcm_bins,
               pcm_cycles
               ));
    end
    if (mb_word(index, PARAM_ESCAPE) == 0 && got_final.cycles != got_cost.cycles)
      report(index, errors, $sformatf(
             "final cost %0d differs from the cost sent, %0d", got_final.cycles, got_cost.cycles));

    // Count skip repairs and promotions
    if (mb_word(index, PARAM_BASE + 7) != 0) begin
      if (mb_word(index, PARAM_BASE + 8) == int'(MB_P_SKIP) && kind == int'(MB_P_16X16)) repaired++;
      if (mb_word(index, PARAM_BASE + 8) == int'(MB_P_16X16) && kind == int'(MB_P_SKIP)) promoted++;
    end

    // Count the column-edge rule where the macroblock matched
    edge_mode = mb_word(index, PARAM_EDGE);
    if (edge_mode >= 1 && edge_mode <= 9 && errors == 0) begin
      if (mb_word(index, PARAM_HIDDEN_LEFT) != 0) hidden_rule[edge_mode-1]++;
      else edge_rule[edge_mode-1]++;
    end

    checked++;
    if (kind >= 0 && kind < 9) kind_seen[kind]++;
    if (errors != 0) begin
      failures++;
      $display(
          "  macroblock %0d FAILED (picture %0d, address %0d, column %0d, row %0d, %s): %0d mismatches",
          index, mb_word(index, PARAM_BASE), mb_word(index, PARAM_BASE + 1), mb_word(
          index, PARAM_BASE + 2), mb_word(index, PARAM_BASE + 3), kind_text(kind), errors);
    end
  endtask

  // The escape writes take the place of those of pv_xfm, as in pv_top
  pv_coef_wr_t  coef_all;
  pv_recon_wr_t recon_all;

  assign coef_all  = pcm_coef_wr.valid ? pcm_coef_wr : coef_wr;
  assign recon_all = pcm_recon_wr.valid ? pcm_recon_wr : recon_wr;

  // Collect and check at every slot end
  always @(posedge clk) begin
    if (!rst_n) begin
      failures     = 0;
      checked      = 0;
      stray_writes = 0;
      escaped      = 0;
      repaired     = 0;
      promoted     = 0;
      for (int k = 0; k < 9; k++) kind_seen[k] = 0;
      for (int k = 0; k < 9; k++) edge_rule[k] = 0;
      for (int k = 0; k < 9; k++) hidden_rule[k] = 0;
      clear_slot();
    end else if (running) begin
      if (coef_all.valid) begin
        got_coef_seen[coef_all.blk] = 1'b1;
        for (int k = 0; k < 16; k++) got_coef[coef_all.blk][k] = coef_all.level[k];
      end
      if (recon_all.valid && recon_all.row < 5'd24) begin
        int row;
        row = recon_all.row < 5'd24 ? int'(recon_all.row) : 0;
        got_recon_seen[row] = 1'b1;
        for (int k = 0; k < 16; k++) got_recon[row][k] = recon_all.pix[k];
      end
      if (coder_cost.valid) begin
        cost_count++;
        got_cost = coder_cost;
      end
      if (coder_final.valid) begin
        final_count++;
        got_final = coder_final;
      end
      if (rec.valid) begin
        rec_count++;
        rec_cycle = cyc_r;
        got_rec   = rec;
      end
      if (intra_done) intra_done_count++;
      if (xfm_done) xfm_done_count++;

      // Count the intra chroma prediction rows written in their own cycles, 210 to 217
      if (s3_req.pred_valid && s3_req.pred_row >= 5'(CHROMA_INTRA_ROW)) begin
        if (cyc_r == int'(CHROMA_GEN_CYCLE) + 2 + int'(s3_req.pred_row) - int'(CHROMA_INTRA_ROW))
          chroma_pred_rows++;
        else chroma_pred_stray++;
      end

      // Count the luma prediction rows written in their own cycles, 550 to 565
      if (s3_req.pred_valid && s3_req.pred_row < 5'(CHROMA_INTRA_ROW)) begin
        if (s3_req.pred_row < 5'd16 && cyc_r == int'(INTRA_PRED_CYCLE) + int'(s3_req.pred_row))
          luma_pred_rows++;
        else luma_pred_stray++;
      end
      if (s3_mb < 0 && (coef_all.valid || recon_all.valid || rec.valid || intra_done || xfm_done
          || coder_cost.valid || coder_final.valid)) begin
        stray_writes++;
        if (stray_writes < 6) $display("  output in a bubble slot %0d at cycle %0d", slot_r, cyc_r);
      end
      if (cyc_r == SLOT - 1) begin
        if (s3_mb >= 0) begin
          check_mb(s3_mb);
          if (mb_word(s3_mb, PARAM_BASE + 15) != 0)
            $display(
                "tb_intra: picture %0d done, %0d macroblocks checked, %0d failing",
                mb_word(
                    s3_mb, PARAM_BASE
                ),
                checked,
                failures
            );
        end
        clear_slot();
      end
    end
  end

  // Test sequence
  initial begin
    string builddir;
    int fd;
    int count;
    if (!$value$plusargs("builddir=%s", builddir)) builddir = ".";
    $display("tb_intra: loading vectors from %s", builddir);
    fd = $fopen({builddir, "/sizes.txt"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: no vectors in %s", builddir);
      $finish;
    end
    count = $fscanf(fd, "%d %d %d", num_pics, num_mbs, num_slots);
    $fclose(fd);
    // Load nothing after bad sizes, because $finish takes effect only after this time step
    if (count != 3 || num_pics < 1 || num_pics > MAX_PICS || num_mbs < 1 || num_mbs > MAX_MBS
        || num_slots < 1 || num_slots > MAX_SLOTS) begin
      $display("TEST FAILED: bad vector sizes %0d %0d %0d", num_pics, num_mbs, num_slots);
      $finish;
    end else begin
      $readmemh({builddir, "/mbs.hex"}, mbs, 0, num_mbs * MB_WORDS - 1);
      $readmemh({builddir, "/frames.hex"}, frames, 0, num_pics * FRAME_WORDS - 1);
      $readmemh({builddir, "/refs.hex"}, refs, 0, num_pics * 4 * PLANE - 1);
      $readmemh({builddir, "/slots.hex"}, slots, 0, num_slots - 1);
      if ($isunknown(
              mbs[num_mbs*MB_WORDS-1]
          ) || $isunknown(
              slots[num_slots-1]
          ) || $isunknown(
              refs[num_pics*4*PLANE-1]
          )) begin
        $display("TEST FAILED: vectors incomplete in %s", builddir);
        $finish;
      end
    end
    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    $display("tb_intra: reset released, %0d pictures, %0d macroblocks in %0d slots", num_pics,
             num_mbs, num_slots);
    wait (slot_r == num_slots + 2);
    @(posedge clk);
    $display(
        "tb_intra: %0d checked: P_Skip %0d, P_L0_16x16 %0d, I16 %0d, I4 %0d, I8 %0d, I_PCM %0d",
        checked, kind_seen[MB_P_SKIP], kind_seen[MB_P_16X16], kind_seen[MB_I16], kind_seen[MB_I4],
        kind_seen[MB_I8], kind_seen[MB_PCM]);
    $display("tb_intra: P_L0_L0_16x8 %0d, P_L0_L0_8x16 %0d, P_8x8 %0d", kind_seen[MB_P_16X8],
             kind_seen[MB_P_8X16], kind_seen[MB_P_8X8]);
    $display("tb_intra: %0d skip repairs, %0d skip promotions, %0d escapes", repaired, promoted,
             escaped);
    $display("tb_intra: column-edge rule of Intra 8x8 block 1 in modes 1, 6 and 8: %0d, %0d, %0d",
             edge_rule[1], edge_rule[6], edge_rule[8]);
    $display("tb_intra: the same beside a hidden inter left neighbour: %0d, %0d, %0d",
             hidden_rule[1], hidden_rule[6], hidden_rule[8]);
    if (checked != num_mbs)
      $display("TEST FAILED: only %0d of %0d macroblocks checked", checked, num_mbs);
    else if (failures != 0)
      $display("TEST FAILED: %0d of %0d macroblocks mismatched", failures, checked);
    else if (cwin_errors != 0)
      $display("TEST FAILED: %0d chroma window requests out of range", cwin_errors);
    else if (src_errors != 0) $display("TEST FAILED: %0d source requests out of range", src_errors);
    else if (stray_writes != 0) $display("TEST FAILED: %0d outputs in bubble slots", stray_writes);
    else if (kind_seen[MB_P_SKIP] == 0 || kind_seen[MB_P_16X16] == 0 || kind_seen[MB_P_16X8] == 0
             || kind_seen[MB_P_8X16] == 0 || kind_seen[MB_P_8X8] == 0 || kind_seen[MB_I16] == 0
             || kind_seen[MB_I4] == 0 || kind_seen[MB_I8] == 0 || kind_seen[MB_PCM] == 0
             || repaired == 0 || promoted == 0
             || escaped == 0)
      $display(
          "TEST FAILED: vectors miss a macroblock kind, a skip repair, a promotion or an escape"
      );
    else if (edge_rule[1] < EDGE_RULE_MIN || edge_rule[6] < EDGE_RULE_MIN
             || edge_rule[8] < EDGE_RULE_MIN)
      $display(
          "TEST FAILED: column-edge rule reached fewer than %0d times in a mode", EDGE_RULE_MIN
      );
    else if (hidden_rule[1] < HIDDEN_RULE_MIN || hidden_rule[6] < HIDDEN_RULE_MIN
             || hidden_rule[8] < HIDDEN_RULE_MIN)
      $display(
          "TEST FAILED: column-edge rule beside a hidden left neighbour below %0d in a mode",
          HIDDEN_RULE_MIN
      );
    else $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    wait (rst_n === 1'b1);
    repeat ((num_slots + 8) * SLOT) @(posedge clk);
    $display("TEST FAILED: watchdog expired at slot %0d", slot_r);
    $finish;
  end

  // Stop at the first error on +stop_on_error
  tb_stop_on_error u_stop_on_error (
      .i_failed(failures != 0 || cwin_errors != 0 || src_errors != 0 || stray_writes != 0)
  );

endmodule
