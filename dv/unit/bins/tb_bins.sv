// Bin counter testbench
module tb_bins;
  import pv_pkg::*;
  import pv_s3_pkg::*;
  import pv_syn_pkg::*;
  import pv_cabac_pkg::*;

  localparam int unsigned SLOT = 800;
  localparam int unsigned MAX_MBS = 16;
  localparam int unsigned MAX_PICS = 24;
  localparam int unsigned COEF_CYCLE = INTRA_CODE_CYCLE + 10;
  localparam int unsigned RECORD_CYCLE = INTRA_RECORD_CYCLE;
  localparam int unsigned CHECK_CYCLE = ESCAPE_COST_CYCLE + 2;

  logic                  clk = 1'b0;
  logic                  rst_n;
  pv_cfg_t               cfg;
  pv_frame_t             frame;
  pv_strobe_t            s3;
  slot_cycle_t           slot_cycle;
  mb_kind_e              kind;
  sub_kind_e      [ 3:0] sub_kind;
  logic           [ 3:0] ref_idx;
  mv_t            [15:0] mv;
  logic           [ 1:0] chroma_mode;
  logic           [15:0] hits;
  pv_coef_wr_t           coef_wr;
  pv_mb_rec_t            rec;
  pv_coder_cost_t        cost;
  logic                  fallback;
  coder_cycles_t         bin_count;
  coder_cycles_t         cycles;
  coder_cycles_t         pcm_bins;
  coder_cycles_t         pcm_cycles;

  always #1 clk = !clk;

  pv_intra_bins u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_frame      (frame),
      .i_s3         (s3),
      .i_slot_cycle (slot_cycle),
      .i_kind       (kind),
      .i_sub_kind   (sub_kind),
      .i_ref_idx    (ref_idx),
      .i_mv         (mv),
      .i_chroma_mode(chroma_mode),
      .i_promotable (1'b0),
      .i_i4_hits    (hits),
      .i_coef_wr    (coef_wr),
      .i_rec        (rec),
      .o_cost       (cost),
      .o_fallback   (fallback),
      .o_bins       (bin_count),
      .o_cycles     (cycles),
      .o_pcm_bins   (pcm_bins),
      .o_pcm_cycles (pcm_cycles)
  );

  // Stimulus
  int          cols;
  int          rows;
  int          slice_rows;
  int          num_pics;
  int          pic_idr    [MAX_PICS];
  int          pic_refs   [MAX_PICS];
  int          mb_kind    [MAX_PICS] [MAX_MBS];
  int          mb_final   [MAX_PICS] [MAX_MBS];
  int          mb_cmode   [MAX_PICS] [MAX_MBS];
  int          mb_qp      [MAX_PICS] [MAX_MBS];
  int          mb_rec_qp  [MAX_PICS] [MAX_MBS];
  int          mb_sub     [MAX_PICS] [MAX_MBS] [ 4];
  int          mb_refs    [MAX_PICS] [MAX_MBS];
  int          mb_xfm     [MAX_PICS] [MAX_MBS];
  int          mb_cbp     [MAX_PICS] [MAX_MBS];
  int          mb_bins    [MAX_PICS] [MAX_MBS];
  int          mb_fallback[MAX_PICS] [MAX_MBS];
  int          mb_mvx     [MAX_PICS] [MAX_MBS] [16];
  int          mb_mvy     [MAX_PICS] [MAX_MBS] [16];
  int          mb_hits    [MAX_PICS] [MAX_MBS] [16];
  logic [15:0] mb_coef    [MAX_PICS] [MAX_MBS] [27] [16];
  int          checked;
  int          errors;

  // Stop at the end of the time step, so a caller must not go on to print a pass
  function automatic void fail(string what);
    $display("TEST FAILED: %s", what);
    $finish;
  endfunction

  task automatic load(string path);
    int fd;
    int code;
    string tag;
    int pic;
    int mb;
    int value;
    fd = $fopen(path, "r");
    if (fd == 0) fail({"cannot open ", path});
    pic = -1;
    mb  = 0;
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%s", tag);
      if (code != 1) break;
      if (tag == "G") begin
        code = $fscanf(fd, "%d %d %d %d\n", cols, rows, slice_rows, value);
        if (code != 4) fail("unparsed configuration line in stim.txt");
        if (cols <= 0 || rows <= 0 || cols * rows > MAX_MBS) fail("picture size outside MAX_MBS");
        cfg = '0;
        cfg.mb_cols = mb_col_t'(cols);
        cfg.mb_rows = mb_row_t'(rows);
        cfg.profile = PROFILE_HIGH;
        cfg.transform_8x8 = value[0];
        cfg.slot_cycles = slot_cycle_t'(SLOT);
      end else if (tag == "F") begin
        pic++;
        mb = 0;
        if (pic >= MAX_PICS) fail("too many pictures in stim.txt");
        else begin
          code = $fscanf(fd, "%d %d\n", pic_idr[pic], pic_refs[pic]);
          if (code != 2) fail("unparsed picture line in stim.txt");
        end
      end else if (tag inside {"M", "V", "H", "C"} && (pic < 0 || pic >= MAX_PICS || mb >= MAX_MBS))
      begin
        fail("macroblock line outside a picture or past MAX_MBS in stim.txt");
      end else if (tag == "M") begin
        code = $fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d %d %d %d %d %d\n",
            mb_kind[pic][mb],
            mb_final[pic][mb],
            mb_cmode[pic][mb],
            mb_qp[pic][mb],
            mb_rec_qp[pic][mb],
            mb_sub[pic][mb][0],
            mb_sub[pic][mb][1],
            mb_sub[pic][mb][2],
            mb_sub[pic][mb][3],
            mb_refs[pic][mb],
            mb_xfm[pic][mb],
            mb_cbp[pic][mb],
            mb_bins[pic][mb],
            mb_fallback[pic][mb]
        );
        if (code != 14) fail("unparsed macroblock line in stim.txt");
      end else if (tag == "V") begin
        for (int b = 0; b < 16; b++) begin
          code = $fscanf(fd, "%d %d", mb_mvx[pic][mb][b], mb_mvy[pic][mb][b]);
          if (code != 2) fail("unparsed vector line in stim.txt");
        end
      end else if (tag == "H") begin
        for (int b = 0; b < 16; b++) begin
          code = $fscanf(fd, "%d", mb_hits[pic][mb][b]);
          if (code != 1) fail("unparsed hit line in stim.txt");
        end
      end else if (tag == "C") begin
        for (int e = 0; e < 27; e++) begin
          for (int k = 0; k < 16; k++) begin
            code = $fscanf(fd, "%h", value);
            if (code != 1) fail("unparsed coefficient line in stim.txt");
            mb_coef[pic][mb][e][k] = 16'(value);
          end
        end
        mb++;
        if (mb > MAX_MBS) fail("too many macroblocks in a picture of stim.txt");
      end else begin
        fail({"unknown line tag ", tag, " in stim.txt"});
      end
    end
    num_pics = pic + 1;
    $fclose(fd);
    $display("tb_bins: %0dx%0d macroblocks, %0d pictures", cols, rows, num_pics);
  endtask

  // Run the macroblocks of one picture, one slot each, as S3 presents them
  task automatic run_picture(int pic);
    int total;
    total = cols * rows;
    frame = '0;
    frame.idr = pic_idr[pic][0];
    frame.num_refs_active = 2'(pic_refs[pic]);
    for (int n = 0; n < total; n++) begin
      for (int c = 0; c < SLOT; c++) begin
        slot_cycle <= slot_cycle_t'(c);
        s3 <= '0;
        coef_wr <= '0;
        rec <= '0;
        if (c == 0) begin
          s3.start <= 1'b1;
          s3.mb_idx <= mb_idx_t'(n);
          s3.mb_col <= mb_col_t'(n % cols);
          s3.mb_row <= mb_row_t'(n / cols);
          s3.slice_first <= (n % cols == 0) && ((n / cols) % slice_rows == 0);
          s3.slice_top <= ((n / cols) % slice_rows == 0);
          s3.qp <= qp_t'(mb_qp[pic][n]);
          kind <= mb_kind_e'(mb_kind[pic][n]);
          chroma_mode <= 2'(mb_cmode[pic][n]);
          ref_idx <= 4'(mb_refs[pic][n]);
          for (int q = 0; q < 4; q++) sub_kind[q] <= sub_kind_e'(mb_sub[pic][n][q]);
          for (int b = 0; b < 16; b++) begin
            mv[b].x <= MV_W'(mb_mvx[pic][n][b]);
            mv[b].y <= MV_W'(mb_mvy[pic][n][b]);
            hits[b] <= mb_hits[pic][n][b][0];
          end
        end
        if (c >= COEF_CYCLE && c < COEF_CYCLE + 27) begin
          coef_wr.valid <= 1'b1;
          coef_wr.blk   <= 5'(c - COEF_CYCLE);
          for (int k = 0; k < 16; k++) coef_wr.level[k] <= mb_coef[pic][n][c-COEF_CYCLE][k];
        end
        if (c == RECORD_CYCLE) begin
          rec.valid <= 1'b1;
          rec.mb_idx <= mb_idx_t'(n);
          rec.mb_col <= mb_col_t'(n % cols);
          rec.mb_row <= mb_row_t'(n / cols);
          rec.kind <= mb_kind_e'(mb_final[pic][n]);
          rec.ref_idx <= 4'(mb_refs[pic][n]);
          for (int b = 0; b < 16; b++) begin
            rec.mv[b].x <= MV_W'(mb_mvx[pic][n][b]);
            rec.mv[b].y <= MV_W'(mb_mvy[pic][n][b]);
          end
          rec.qp <= qp_t'(mb_rec_qp[pic][n]);
          rec.cbp <= 6'(mb_cbp[pic][n]);
          rec.transform_8x8 <= mb_xfm[pic][n][0];
        end

        // Compare the bins and the fallback with the model
        if (c == CHECK_CYCLE) begin
          checked++;
          if (int'(bin_count) != mb_bins[pic][n] || int'(fallback) != mb_fallback[pic][n]) begin
            errors++;
            $display(
                "tb_bins: picture %0d macroblock %0d kind %0d: bins %0d, model %0d, fallback %0d, model %0d",
                pic, n, mb_kind[pic][n], bin_count, mb_bins[pic][n], fallback, mb_fallback[pic][n]);
          end
        end
        @(posedge clk);
      end
    end
  endtask

  initial begin
    string builddir;
    if (!$value$plusargs("builddir=%s", builddir)) builddir = ".";
    load({builddir, "/stim.txt"});
    s3 = '0;
    slot_cycle = '0;
    coef_wr = '0;
    rec = '0;
    kind = MB_P_SKIP;
    sub_kind = '0;
    ref_idx = '0;
    mv = '0;
    chroma_mode = '0;
    hits = '0;
    checked = 0;
    errors = 0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    for (int pic = 0; pic < num_pics; pic++) begin
      $display("tb_bins: picture %0d (%s, %0d references)", pic, pic_idr[pic] != 0 ? "IDR" : "P",
               pic_refs[pic]);
      run_picture(pic);
    end
    $display("tb_bins: %0d macroblocks checked, %0d differ", checked, errors);
    if (checked == 0) fail("no macroblock was checked");
    else if (errors != 0) fail($sformatf("%0d macroblocks differ from the model", errors));
    else $display("TEST PASSED: bins and fallback of every macroblock match the model");
    $finish;
  end

  // Stop at the first error on +stop_on_error
  tb_stop_on_error u_stop_on_error (.i_failed(errors != 0));

endmodule
