// Syntax element and CAVLC testbench
`timescale 1ns / 1ps
module tb_syn;
  import pv_pkg::*;

  localparam int unsigned SLOT = 800;
  localparam int unsigned MAX_MBS = 64;
  localparam int unsigned MAX_PICS = 64;
  localparam int unsigned MAX_NALS = 128;
  localparam int unsigned WATCHDOG = 1_000_000;

  logic               clk = 1'b0;
  logic               rst_n;
  pv_cfg_t            cfg;
  pv_frame_t          frame;
  logic               frame_start;
  logic               frame_end;
  pv_strobe_t         s4;
  slot_cycle_t        slot_cycle;
  logic               bank;
  pv_mb_rec_t         rec;
  pv_coef_wr_t        coef_wr;
  pv_token_t          tok;
  logic               mb_bits_valid;
  logic        [15:0] mb_bits;
  logic               done;

  always #1 clk = !clk;

  pv_syn u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_frame        (frame),
      .i_frame_start  (frame_start),
      .i_frame_end    (frame_end),
      .i_s4           (s4),
      .i_slot_cycle   (slot_cycle),
      .i_bank         (bank),
      .i_rec          (rec),
      .i_coef_wr      (coef_wr),
      .i_filler_bytes ('0),
      .o_tok          (tok),
      .o_mb_bits_valid(mb_bits_valid),
      .o_mb_bits      (mb_bits),
      .o_done         (done)
  );

  // Stimulus from the model
  int           cols;
  int           rows;
  int           slice_rows;
  int           num_pics;
  int           pic_idr          [MAX_PICS];
  int           pic_frame_num    [MAX_PICS];
  int           pic_idr_id       [MAX_PICS];
  int           pic_refs         [MAX_PICS];
  int           pic_coded        [MAX_PICS];
  int           pic_close        [MAX_PICS];
  int           pic_refresh      [MAX_PICS];
  int           mb_kind          [MAX_PICS] [MAX_MBS];
  int           mb_i16           [MAX_PICS] [MAX_MBS];
  int           mb_cmode         [MAX_PICS] [MAX_MBS];
  int           mb_i4            [MAX_PICS] [MAX_MBS] [16];
  int           mb_refs          [MAX_PICS] [MAX_MBS];
  int           mb_sub           [MAX_PICS] [MAX_MBS] [ 4];
  int           mb_mvx           [MAX_PICS] [MAX_MBS] [16];
  int           mb_mvy           [MAX_PICS] [MAX_MBS] [16];
  int           mb_cbp           [MAX_PICS] [MAX_MBS];
  int           mb_qp            [MAX_PICS] [MAX_MBS];
  int           mb_xfm           [MAX_PICS] [MAX_MBS];
  logic  [15:0] mb_coef          [MAX_PICS] [MAX_MBS] [32] [16];
  string        exp_kind         [MAX_NALS];
  string        exp_bits         [MAX_NALS];
  int           exp_header       [MAX_NALS];
  int           exp_flags        [MAX_NALS];
  int           num_exp;
  string        builddir;
  string        stimdir;
  bit           main_pass;
  int           tok_fd;
  string        failure;

  // Collected output
  string        got_bits;
  int           got_header;
  int           nal_count;
  int           errors;
  int           frame_end_tokens;
  int           pic_now;
  int           finish_worst;
  int           finish_worst_pic;
  int           finish_worst_mb;
  logic         finished_q;
  int           done_count;
  int           coded_total;
  int           done_late;
  int           done_cycle;
  int           done_moved;
  int           mvp_cycle;
  int           mvp_moved;
  logic         mvp_done_q;
  int           cycle;
  int           byte_fd;
  logic  [ 7:0] byte_acc;
  int           byte_fill;
  int           zero_run;

  task automatic load();
    int fd;
    int code;
    string tag;
    int a[12];
    int pic;
    int mb;
    int value;
    fd = $fopen({stimdir, "/stim.txt"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open stim.txt");
      $finish;
    end
    pic = -1;
    mb  = 0;
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%s", tag);
      if (code != 1) break;
      if (tag == "G") begin
        code = $fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d %d %d %d\n",
            a[0],
            a[1],
            a[2],
            a[3],
            a[4],
            a[5],
            a[6],
            a[7],
            a[8],
            a[9],
            a[10],
            a[11]
        );
        if (code != 12) begin
          $display("TEST FAILED: unparsed configuration line in stim.txt");
          $finish;
        end
        cols = a[0];
        rows = a[1];
        slice_rows = a[6];
        cfg = '0;
        cfg.mb_cols = mb_col_t'(a[0]);
        cfg.mb_rows = mb_row_t'(a[1]);
        cfg.level_idc = 8'(a[2]);
        cfg.crop_right = 3'(a[3]);
        cfg.crop_bottom = 3'(a[4]);
        cfg.chroma_qp_offset = 5'(a[5]);
        cfg.slice_rows = mb_row_t'(a[6]);
        cfg.deblock_idc = 2'(a[7]);
        cfg.alpha_offset_div2 = 4'(a[8]);
        cfg.beta_offset_div2 = 4'(a[9]);
        cfg.slot_cycles = slot_cycle_t'(SLOT);
        cfg.profile = profile_e'(a[10]);
        cfg.transform_8x8 = a[11][0];
      end else if (tag == "F") begin
        pic++;
        mb = 0;
        if (pic >= MAX_PICS) begin
          $display("TEST FAILED: stim.txt holds more than %0d pictures", MAX_PICS);
          $finish;
          return;
        end
        code = $fscanf(
            fd,
            "%d %d %d %d %d %d %d\n",
            pic_idr[pic],
            pic_frame_num[pic],
            pic_idr_id[pic],
            pic_refs[pic],
            pic_coded[pic],
            pic_close[pic],
            pic_refresh[pic]
        );
        if (code != 7) begin
          $display("TEST FAILED: unparsed picture line in stim.txt");
          $finish;
        end
        if (pic_coded[pic] < 0 || pic_coded[pic] > MAX_MBS) begin
          $display("TEST FAILED: picture %0d codes %0d macroblocks", pic, pic_coded[pic]);
          $finish;
          return;
        end
      end else if (tag inside {"M", "V", "I", "C"} && (pic < 0 || mb >= MAX_MBS)) begin
        $display("TEST FAILED: stim.txt holds a macroblock outside a picture or past %0d", MAX_MBS);
        $finish;
        return;
      end else if (tag == "M") begin
        code = $fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d %d %d %d %d\n",
            a[0],
            a[1],
            mb_kind[pic][mb],
            mb_i16[pic][mb],
            mb_cmode[pic][mb],
            mb_cbp[pic][mb],
            mb_qp[pic][mb],
            mb_refs[pic][mb],
            mb_sub[pic][mb][0],
            mb_sub[pic][mb][1],
            mb_sub[pic][mb][2],
            mb_sub[pic][mb][3],
            mb_xfm[pic][mb]
        );
        if (code != 13) begin
          $display("TEST FAILED: unparsed macroblock line in stim.txt");
          $finish;
        end
      end else if (tag == "V") begin
        for (int b = 0; b < 16; b++) begin
          code = $fscanf(fd, "%d %d", mb_mvx[pic][mb][b], mb_mvy[pic][mb][b]);
          if (code != 2) begin
            $display("TEST FAILED: unparsed vector line in stim.txt");
            $finish;
          end
        end
      end else if (tag == "I") begin
        for (int b = 0; b < 16; b++) begin
          code = $fscanf(fd, "%d", mb_i4[pic][mb][b]);
          if (code != 1) begin
            $display("TEST FAILED: unparsed Intra 4x4 mode line in stim.txt");
            $finish;
          end
        end
      end else if (tag == "C") begin
        for (int e = 0; e < 32; e++) begin
          for (int k = 0; k < 16; k++) begin
            code = $fscanf(fd, "%h", value);
            mb_coef[pic][mb][e][k] = 16'(value);
          end
        end
        mb++;
      end
    end
    num_pics = pic + 1;
    $fclose(fd);
    num_exp = 0;
    if (main_pass) begin
      $display(
          "tb_syn: %0dx%0d macroblocks, %0d CABAC pictures of profile %0d, tokens checked by the model",
          cols, rows, num_pics, cfg.profile);
      return;
    end
    fd = $fopen({stimdir, "/expected.txt"}, "r");
    while (fd != 0 && !$feof(
        fd
    )) begin
      code = $fscanf(
          fd,
          "%s %h %d %d %s\n",
          exp_kind[num_exp],
          exp_header[num_exp],
          exp_flags[num_exp],
          value,
          exp_bits[num_exp]
      );
      if (code != 5) break;
      num_exp++;
      if (num_exp >= MAX_NALS) begin
        $display("TEST FAILED: expected.txt holds %0d or more NAL units", MAX_NALS);
        $finish;
      end
    end
    $fclose(fd);
    $display("tb_syn: %0dx%0d macroblocks, %0d pictures, %0d expected NAL units and frame ends",
             cols, rows, num_pics, num_exp);
  endtask

  // Clamp the entry before the read, because Verilator may read the array before it applies a
  // guard around the read
  function automatic int nal_address(int index);
    return index >= 0 && index < MAX_NALS ? index : 0;
  endfunction

  // Write one byte of the Annex B file with emulation prevention
  task automatic put_byte(logic [7:0] value, bit raw);
    if (pic_close[pic_now] != 0) return;
    if (!raw && zero_run >= 2 && value <= 8'd3) begin
      $fwrite(byte_fd, "%c", 8'd3);
      zero_run = 0;
    end
    $fwrite(byte_fd, "%c", value);
    zero_run = (value == 0 && !raw) ? zero_run + 1 : 0;
  endtask

  task automatic put_bit(bit value);
    got_bits = {got_bits, value ? "1" : "0"};
    byte_acc = {byte_acc[6:0], value};
    byte_fill++;
    if (byte_fill == 8) begin
      put_byte(byte_acc, 1'b0);
      byte_fill = 0;
    end
  endtask

  // Keep the Main-profile tokens for the model to check
  always_ff @(posedge clk) begin
    if (rst_n && tok.valid && main_pass) begin
      $fwrite(tok_fd, "T %0d %0d %08x %02x\n", tok.kind, tok.nbits, tok.value, tok.aux);
      if (tok.kind == TOK_NAL_END || tok.kind == TOK_FRAME_END) nal_count++;
    end
  end

  // Check each NAL unit as it ends
  always_ff @(posedge clk) begin
    if (rst_n && tok.valid && !main_pass) begin
      int entry;
      entry = nal_address(nal_count);
      case (tok.kind)
        TOK_NAL_START: begin
          got_bits   = "";
          got_header = int'(tok.value[7:0]);
          byte_fill  = 0;
          zero_run   = 0;
          put_byte(8'h00, 1'b1);
          put_byte(8'h00, 1'b1);
          put_byte(8'h00, 1'b1);
          put_byte(8'h01, 1'b1);
          put_byte(tok.value[7:0], 1'b1);
        end
        TOK_RAW: for (int i = int'(tok.nbits) - 1; i >= 0; i--) put_bit(tok.value[i]);
        TOK_PCM_ALIGN: while (byte_fill != 0) put_bit(1'b0);
        TOK_NAL_END: begin
          if (tok.value[NAL_END_TRAILING]) put_bit(1'b1);
          while (byte_fill != 0) put_bit(1'b0);
          if (nal_count >= num_exp || exp_kind[entry] != "N") begin
            $display("tb_syn: unexpected NAL unit at entry %0d", nal_count);
            errors++;
          end else if (got_header != exp_header[entry] || got_bits != exp_bits[entry]
                       || int'(tok.value[2:0]) != exp_flags[entry]) begin
            $display("tb_syn: NAL unit %0d header %h/%h flags %0d/%0d differs", nal_count,
                     got_header, exp_header[entry], tok.value[2:0], exp_flags[entry]);
            for (int i = 0; i < got_bits.len() && i < exp_bits[entry].len(); i++) begin
              if (got_bits[i] != exp_bits[entry][i]) begin
                $display("tb_syn: first bit difference at %0d of %0d/%0d", i, got_bits.len(),
                         exp_bits[entry].len());
                break;
              end
            end
            errors++;
          end else begin
            $display("tb_syn: NAL unit %0d (type %0d, %0d bits) matches", nal_count,
                     got_header & 31, got_bits.len());
          end
          nal_count++;
        end
        TOK_FRAME_END: begin
          frame_end_tokens++;
          if (nal_count >= num_exp || exp_kind[entry] != "E") begin
            $display("tb_syn: unexpected frame end token at entry %0d", nal_count);
            errors++;
          end else begin
            $display("tb_syn: frame end token %0d matches", nal_count);
          end
          nal_count++;
        end
        default: begin
          $display("tb_syn: unexpected token kind %0d", tok.kind);
          errors++;
        end
      endcase
    end
  end

  // Slot schedule: S3 writes macroblock n while S4 codes macroblock n-1
  // An error cuts the picture after pic_coded macroblocks. The slice is then closed at frame end
  // (close mode 1), a slot before it (2) or left to the frame end alone (3).
  task automatic run_picture(int pic);
    int total;
    int coded;
    int end_slot;
    total = cols * rows;
    coded = pic_coded[pic];
    end_slot = coded + ((pic_close[pic] == 2) ? 1 : 0);
    frame = '0;
    frame.idr = pic_idr[pic][0];
    cfg.refresh_en = pic_refresh[pic] != 0;
    frame.frame_num = 4'(pic_frame_num[pic]);
    frame.idr_pic_id = 16'(pic_idr_id[pic]);
    frame.num_refs_active = 2'(pic_refs[pic]);
    frame_start <= 1'b1;
    @(posedge clk);
    frame_start <= 1'b0;
    for (int slot = 0; slot <= end_slot + 2; slot++) begin
      int s3_mb;
      int s4_mb;
      s3_mb = slot - 1;
      s4_mb = slot - 2;
      for (int c = 0; c < SLOT; c++) begin
        slot_cycle <= slot_cycle_t'(c);
        s4.start <= (c == 0);
        rec <= '0;
        coef_wr <= '0;
        if (c == 0) begin
          bank <= !bank;
          s4 <= '0;
          s4.start <= 1'b1;
          s4.bubble <= !(s4_mb >= 0 && s4_mb < coded);
          if (s4_mb >= 0 && s4_mb < coded) begin
            s4.mb_idx <= mb_idx_t'(s4_mb);
            s4.mb_col <= mb_col_t'(s4_mb % cols);
            s4.mb_row <= mb_row_t'(s4_mb / cols);
            s4.slice_first <= (s4_mb % cols == 0) && ((s4_mb / cols) % slice_rows == 0);
            s4.slice_top <= ((s4_mb / cols) % slice_rows == 0);
            s4.slice_last <= (s4_mb % cols == cols - 1)
                             && (((s4_mb / cols) % slice_rows == slice_rows - 1) || (s4_mb / cols == rows - 1));
            s4.frame_last <= (s4_mb == total - 1);
            s4.qp <= qp_t'(mb_qp[pic][s4_mb]);
          end
          s4.close_slice <= ((s4_mb >= 1 && s4_mb < coded) && ((s4_mb - 1) % cols == cols - 1)
                             && (((s4_mb - 1) / cols) % slice_rows == slice_rows - 1))
                            || (s4_mb == coded && coded > 0 && pic_close[pic] != 3);
          frame_end <= (s4_mb == end_slot);
        end else begin
          frame_end <= 1'b0;
        end
        if (s3_mb >= 0 && s3_mb < coded && c >= 20 && c < 52) begin
          coef_wr.valid <= 1'b1;
          coef_wr.blk   <= 5'(c - 20);
          for (int k = 0; k < 16; k++) coef_wr.level[k] <= mb_coef[pic][s3_mb][c-20][k];
        end
        if (s3_mb >= 0 && s3_mb < coded && c == 700) begin
          rec.valid <= 1'b1;
          rec.mb_idx <= mb_idx_t'(s3_mb);
          rec.kind <= mb_kind_e'(mb_kind[pic][s3_mb]);
          rec.i16_mode <= 2'(mb_i16[pic][s3_mb]);
          rec.chroma_mode <= 2'(mb_cmode[pic][s3_mb]);
          for (int b = 0; b < 16; b++) rec.i4_modes[b] <= 4'(mb_i4[pic][s3_mb][b]);
          rec.ref_idx <= 4'(mb_refs[pic][s3_mb]);
          for (int q = 0; q < 4; q++) rec.sub_kind[q] <= sub_kind_e'(mb_sub[pic][s3_mb][q]);
          for (int b = 0; b < 16; b++) begin
            rec.mv[b].x <= MV_W'(mb_mvx[pic][s3_mb][b]);
            rec.mv[b].y <= MV_W'(mb_mvy[pic][s3_mb][b]);
          end
          rec.qp <= qp_t'(mb_qp[pic][s3_mb]);
          rec.cbp <= 6'(mb_cbp[pic][s3_mb]);
          rec.transform_8x8 <= mb_xfm[pic][s3_mb][0];
        end
        @(posedge clk);
      end
    end
    repeat (SLOT) @(posedge clk);
  endtask

  // Record the slot cycle at which each macroblock's syntax is complete
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finished_q <= 1'b0;
    end else begin
      finished_q <= u_dut.mb_finished_r;
      if (u_dut.mb_finished_r && !finished_q) begin
        if (32'(slot_cycle) > finish_worst) begin
          finish_worst <= 32'(slot_cycle);
          finish_worst_pic <= pic_now;
          finish_worst_mb <= int'(u_dut.s4_r.mb_idx);
        end
        if (32'(slot_cycle) >= STAGE_DONE_CYCLE) begin
          $display("tb_syn: picture %0d macroblock %0d finished at slot cycle %0d", pic_now,
                   u_dut.s4_r.mb_idx, slot_cycle);
        end
      end
    end
  end

  // Count done pulses and their position in the slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (cycle >= WATCHDOG) begin
        $display("TEST FAILED: watchdog at cycle %0d", cycle);
        $finish;
      end
      if (done) begin
        done_count++;
        if (32'(slot_cycle) >= STAGE_DONE_CYCLE) done_late++;
        if (done_cycle < 0) done_cycle = 32'(slot_cycle);
        else if (32'(slot_cycle) != done_cycle) done_moved++;
      end
    end
  end

  // Check that the vector predictors are ready at one slot cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mvp_done_q <= 1'b0;
    end else begin
      mvp_done_q <= u_dut.mvp_done;
      if (u_dut.mvp_done && !mvp_done_q) begin
        if (mvp_cycle < 0) mvp_cycle = 32'(slot_cycle);
        else if (32'(slot_cycle) != mvp_cycle) mvp_moved++;
      end
    end
  end

  // Run one stimulus set and check what the testbench itself can see
  task automatic run_set(string dir, bit main);
    stimdir = dir;
    main_pass = main;
    errors = 0;
    nal_count = 0;
    frame_end_tokens = 0;
    done_count = 0;
    coded_total = 0;
    done_late = 0;
    done_cycle = -1;
    done_moved = 0;
    mvp_cycle = -1;
    mvp_moved = 0;
    finish_worst = 0;
    finish_worst_pic = 0;
    finish_worst_mb = 0;
    pic_now = 0;
    load();
    frame = '0;
    frame_start = 1'b0;
    frame_end = 1'b0;
    s4 = '0;
    slot_cycle = '0;
    bank = 1'b0;
    rec = '0;
    coef_wr = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    for (int pic = 0; pic < num_pics; pic++) begin
      pic_now = pic;
      $display("tb_syn: picture %0d (%s, %0d of %0d macroblocks, close mode %0d)", pic,
               pic_idr[pic] != 0 ? "IDR" : "P", pic_coded[pic], cols * rows, pic_close[pic]);
      if (main_pass) $fwrite(tok_fd, "P %0d %0d\n", pic, pic_close[pic]);
      run_picture(pic);
    end
    $display("tb_syn: %0d NAL units and frame ends, %0d done pulses, %0d late", nal_count,
             done_count, done_late);
    $display(
        "tb_syn: done at slot cycle %0d (%0d elsewhere), predictors ready at %0d (%0d elsewhere)",
        done_cycle, done_moved, mvp_cycle, mvp_moved);
    $display(
        "tb_syn: latest macroblock finish at slot cycle %0d (picture %0d, macroblock %0d), limit %0d",
        finish_worst, finish_worst_pic, finish_worst_mb, STAGE_DONE_CYCLE);
    for (int pic = 0; pic < num_pics; pic++) coded_total += pic_coded[pic];
    if (failure != "") return;
    if (errors != 0) failure = $sformatf("%0d mismatches", errors);
    else if (!main_pass && nal_count != num_exp)
      failure = $sformatf("%0d of %0d NAL units and frame ends", nal_count, num_exp);
    else if (done_count != coded_total || done_late != 0)
      failure = $sformatf(
          "%0d done pulses for %0d macroblocks, %0d late", done_count, coded_total, done_late
      );
    else if (done_moved != 0 || mvp_moved != 0 || mvp_cycle < 0)
      failure = "done or the predictors moved within the slot";
    else if (finish_worst >= STAGE_DONE_CYCLE)
      failure = $sformatf("a macroblock finished at slot cycle %0d", finish_worst);
  endtask

  // End the run after a failed set on +stop_on_error
  bit stop_on_error;

  initial stop_on_error = $test$plusargs("stop_on_error");

  task automatic stop_after_failure();
    if (stop_on_error && failure != "") begin
      $display("TEST FAILED: %s (+stop_on_error)", failure);
      $finish;
    end
  endtask

  initial begin
    string srcdir;
    if (!$value$plusargs("builddir=%s", builddir)) builddir = ".";
    if (!$value$plusargs("srcdir=%s", srcdir)) srcdir = ".";
    failure = "";

    // Run the Baseline set
    byte_fd = $fopen({builddir, "/rtl.264"}, "wb");
    $display("tb_syn: Baseline profile, CAVLC");
    run_set(builddir, 1'b0);
    $fclose(byte_fd);
    if (failure == "" && ($system(
            {"ffmpeg -v error -err_detect explode -i ", builddir, "/rtl.264 -f null - 2>",
                      builddir, "/ffmpeg.log"}
        ) != 0 || $system(
            {"test ! -s ", builddir, "/ffmpeg.log"}
        ) != 0))
      failure = "ffmpeg could not decode rtl.264 cleanly, see ffmpeg.log";
    stop_after_failure();

    // Run the Main set and let the model compare its tokens and code them for ffmpeg
    tok_fd = $fopen({builddir, "/main/rtl_tokens.txt"}, "w");
    $display("tb_syn: Main profile, CABAC tokens");
    run_set({builddir, "/main"}, 1'b1);
    $fclose(tok_fd);
    $fflush();
    if (failure == "" && $system(
            {"python3 ", srcdir, "/dv/unit/syn/syn_tokens.py --dir ", builddir, "/main"}
        ) != 0)
      failure = "Main-profile tokens differ from the model or ffmpeg could not decode them";
    stop_after_failure();

    // Run the High set with the 8x8 transform in the same way
    tok_fd = $fopen({builddir, "/high/rtl_tokens.txt"}, "w");
    $display("tb_syn: High profile, CABAC tokens with the 8x8 transform");
    run_set({builddir, "/high"}, 1'b1);
    $fclose(tok_fd);
    $fflush();
    if (failure == "" && $system(
            {"python3 ", srcdir, "/dv/unit/syn/syn_tokens.py --dir ", builddir, "/high"}
        ) != 0)
      failure = "High-profile tokens differ from the model or ffmpeg could not decode them";

    if (failure != "") $display("TEST FAILED: %s", failure);
    else
      $display(
          "TEST PASSED: Baseline NAL units and Main- and High-profile tokens match the model, ffmpeg decodes the complete pictures"
      );
    $finish;
  end

  // Stop at the first error on +stop_on_error
  tb_stop_on_error u_stop_on_error (.i_failed(errors != 0));

endmodule
