// Syntax elements, CAVLC and headers
module pv_syn
  import pv_pkg::*;
  import pv_syn_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Only the picture, slice and header fields of the shared structs are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  pv_cfg_t                    i_cfg,
    input  pv_frame_t                  i_frame,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       i_frame_start,
    input  logic                       i_frame_end,
    input  pv_strobe_t                 i_s4,
    input  slot_cycle_t                i_slot_cycle,
    input  logic                       i_bank,
    input  pv_mb_rec_t                 i_rec,
    input  pv_coef_wr_t                i_coef_wr,
    input  logic        [FILLER_W-1:0] i_filler_bytes,
    output pv_token_t                  o_tok,
    output logic                       o_mb_bits_valid,
    output logic        [        15:0] o_mb_bits,
    output logic                       o_done
);

  localparam slot_cycle_t DONE_CYCLE = slot_cycle_t'(STAGE_DONE_CYCLE - 4);
  localparam int unsigned COEF_W = 16 * 16;

  typedef enum logic [1:0] {
    DISP_IDLE,
    DISP_HEADER,
    DISP_MB,
    DISP_FILLER
  } disp_e;

  typedef enum logic [1:0] {
    FILL_NAL,
    FILL_DATA,
    FILL_END
  } fill_e;

  localparam int unsigned NAL_BYTES_W = $clog2(FILLER_NAL_BYTES + 1);

  // Slot and record capture
  // The strobe and record are kept whole, though only the fields that reach the syntax are read
  /* verilator lint_off UNUSEDSIGNAL */
  pv_strobe_t s4_r;
  pv_mb_rec_t rec_next_r;
  pv_mb_rec_t rec_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       read_bank_r;

  always_ff @(posedge i_clk) begin
    if (i_s4.start) s4_r <= i_s4;
    if (i_rec.valid) rec_next_r <= i_rec;
    if (i_s4.start && !i_s4.bubble) begin
      rec_r <= rec_next_r;
      read_bank_r <= !i_bank;
    end
  end

  // Coefficient double buffer
  logic              coef_rd_en;
  logic [       4:0] coef_rd_entry;
  logic [COEF_W-1:0] coef_rd_data;
  logic              cavlc_rd_en;
  logic [       4:0] cavlc_rd_entry;
  logic              pcm_rd_en;
  logic [       4:0] pcm_rd_entry;
  logic              cabac_rd_en;
  logic [       4:0] cabac_rd_entry;

  assign coef_rd_en = cavlc_rd_en || pcm_rd_en || cabac_rd_en;
  always_comb begin
    if (cabac_rd_en) coef_rd_entry = cabac_rd_entry;
    else if (pcm_rd_en) coef_rd_entry = pcm_rd_entry;
    else coef_rd_entry = cavlc_rd_entry;
  end

  pv_ram_1r1w #(
      .WIDTH(COEF_W),
      .DEPTH(64)
  ) u_coef_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_coef_wr.valid),
      .i_wr_addr({i_bank, i_coef_wr.blk}),
      .i_wr_data(i_coef_wr.level),
      .i_rd_en  (coef_rd_en),
      .i_rd_addr({read_bank_r, coef_rd_entry}),
      .o_rd_data(coef_rd_data)
  );

  // Macroblock and neighbour flags
  logic avail_left;
  logic avail_up;
  logic avail_up_right;
  logic avail_up_left;
  logic intra_mb;
  logic pcm_mb;
  logic skip_mb;
  logic no_residual;
  logic p_slice;
  logic two_refs;
  logic main;

  assign avail_left = (s4_r.mb_col != '0);
  assign avail_up = !s4_r.slice_top;
  assign avail_up_right = !s4_r.slice_top && (32'(s4_r.mb_col) + 1 < 32'(i_cfg.mb_cols));
  assign avail_up_left = !s4_r.slice_top && (s4_r.mb_col != '0);
  assign intra_mb = (rec_r.kind == MB_I16) || (rec_r.kind == MB_I4) || (rec_r.kind == MB_I8)
      || (rec_r.kind == MB_PCM);
  assign pcm_mb = (rec_r.kind == MB_PCM);
  assign skip_mb = (rec_r.kind == MB_P_SKIP);

  // The CAVLC counts are only cleared when a residual starts, so a macroblock without one reports zeros
  assign no_residual = skip_mb || ((rec_r.kind != MB_I16) && (rec_r.cbp == '0));
  assign p_slice = !i_frame.idr;
  assign two_refs = (i_frame.num_refs_active == 2'd2);
  // Code Main and High with CABAC
  assign main = (i_cfg.profile != PROFILE_BASELINE);

  // Intra 8x8 modes
  // Spread the mode of each 8x8 block over its four 4x4 blocks, taking it from the upper-left one,
  // so a neighbour reads the mode of the 8x8 block that holds its 4x4 block
  logic             nxn_mb;
  logic [15:0][3:0] luma_modes;

  assign nxn_mb = (rec_r.kind == MB_I4) || (rec_r.kind == MB_I8);

  always_comb begin
    for (int raster = 0; raster < 16; raster++) begin
      luma_modes[raster] = rec_r.i4_modes[raster];
      if (rec_r.kind == MB_I8) luma_modes[raster] = rec_r.i4_modes[(raster&10)];
    end
  end

  // Neighbour row
  logic                                 nb_ready;
  logic                                 nb_last_read;
  logic                                 mb_done;
  syn_edge_t                            up;
  syn_edge_t                            up_right;
  syn_edge_t                            up_left;
  syn_edge_t                            left;
  logic                                 up_i4;
  logic      [ 3:0][     3:0]           up_modes;
  logic                                 left_i4;
  logic      [ 3:0][     3:0]           left_modes;
  logic      [15:0][TC_W-1:0]           tc_luma;
  logic      [ 1:0][     3:0][TC_W-1:0] tc_chroma;

  pv_syn_nb u_nb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (i_s4.start),
      .i_bubble     (i_s4.bubble),
      .i_mb_col     (s4_r.mb_col),
      .i_write      (mb_done),
      .i_intra      (intra_mb),
      .i_pcm        (pcm_mb),
      .i_no_residual(no_residual),
      .i_ref_idx    (rec_r.ref_idx),
      .i_mv         (rec_r.mv),
      .i_tc_luma    (tc_luma),
      .i_tc_chroma  (tc_chroma),
      .i_i4         (nxn_mb),
      .i_i4_modes   (luma_modes),
      .o_ready      (nb_ready),
      .o_last_read  (nb_last_read),
      .o_up         (up),
      .o_up_right   (up_right),
      .o_up_left    (up_left),
      .o_left       (left),
      .o_up_i4      (up_i4),
      .o_up_modes   (up_modes),
      .o_left_i4    (left_i4),
      .o_left_modes (left_modes)
  );

  // Intra 4x4 mode syntax of each block in decoding order: the flag, then rem
  logic [15:0][3:0] i4_code;

  always_comb begin
    for (int blk = 0; blk < 16; blk++) begin
      logic [3:0] raster;
      logic [3:0] mode;
      logic [3:0] mode_a;
      logic [3:0] mode_b;
      logic [3:0] predicted;
      logic avail_a;
      logic avail_b;
      raster = {blk[3], blk[1], blk[2], blk[0]};
      mode = rec_r.i4_modes[raster];
      avail_a = raster[1:0] != 0 || avail_left;
      avail_b = raster[3:2] != 0 || avail_up;

      // Take an inter neighbour as unavailable under constrained intra prediction
      if (i_cfg.refresh_en && raster[1:0] == 0 && !left.intra) avail_a = 1'b0;
      if (i_cfg.refresh_en && raster[3:2] == 0 && !up.intra) avail_b = 1'b0;

      if (raster[1:0] != 0) mode_a = rec_r.i4_modes[raster-4'd1];
      else mode_a = left_i4 ? left_modes[raster[3:2]] : 4'd2;
      if (raster[3:2] != 0) mode_b = rec_r.i4_modes[raster-4'd4];
      else mode_b = up_i4 ? up_modes[raster[1:0]] : 4'd2;
      if (!avail_a || !avail_b) predicted = 4'd2;
      else predicted = mode_a < mode_b ? mode_a : mode_b;
      if (mode == predicted) i4_code[blk] = 4'b1000;
      else if (mode < predicted) i4_code[blk] = {1'b0, mode[2:0]};
      else i4_code[blk] = {1'b0, 3'(mode - 4'd1)};
    end
  end

  // Intra 8x8 mode syntax of each 8x8 block: the flag, then rem
  // A left neighbour gives its 4x4 block 8x8*4+1 and an upper one its 4x4 block 8x8*4+2,
  // which are the right column at row 2*y8 and the bottom row at column 2*x8
  logic [3:0][3:0] i8_code;

  always_comb begin
    for (int b8 = 0; b8 < 4; b8++) begin
      logic [3:0] mode;
      logic [3:0] mode_a;
      logic [3:0] mode_b;
      logic [3:0] predicted;
      logic avail_a;
      logic avail_b;
      mode = luma_modes[(b8/2)*8+(b8%2)*2];
      avail_a = (b8 % 2 != 0) || avail_left;
      avail_b = (b8 / 2 != 0) || avail_up;

      // Take an inter neighbour as unavailable under constrained intra prediction
      if (i_cfg.refresh_en && b8 % 2 == 0 && !left.intra) avail_a = 1'b0;
      if (i_cfg.refresh_en && b8 / 2 == 0 && !up.intra) avail_b = 1'b0;

      if (b8 % 2 != 0) mode_a = luma_modes[(b8/2)*8];
      else mode_a = left_i4 ? left_modes[(b8/2)*2] : 4'd2;
      if (b8 / 2 != 0) mode_b = luma_modes[(b8%2)*2];
      else mode_b = up_i4 ? up_modes[(b8%2)*2] : 4'd2;
      if (!avail_a || !avail_b) predicted = 4'd2;
      else predicted = mode_a < mode_b ? mode_a : mode_b;
      if (mode == predicted) i8_code[b8] = 4'b1000;
      else if (mode < predicted) i8_code[b8] = {1'b0, mode[2:0]};
      else i8_code[b8] = {1'b0, 3'(mode - 4'd1)};
    end
  end

  // Vector predictors
  logic                                       mvp_done;
  logic [PART_COUNT_W-1:0]                    part_count;
  logic [   MAX_PARTS-1:0][1:0][EG_ARG_W-1:0] mvd_code;

  pv_syn_mvp u_mvp (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (nb_last_read),
      .i_kind          (rec_r.kind),
      .i_sub_kind      (rec_r.sub_kind),
      .i_ref_idx       (rec_r.ref_idx),
      .i_mv            (rec_r.mv),
      .i_avail_left    (avail_left),
      .i_avail_up      (avail_up),
      .i_avail_up_right(avail_up_right),
      .i_avail_up_left (avail_up_left),
      .i_left          (left),
      .i_up            (up),
      .i_up_right      (up_right),
      .i_up_left       (up_left),
      .o_done          (mvp_done),
      .o_part_count    (part_count),
      .o_mvd_code      (mvd_code)
  );

  // Residual coder
  logic                    cavlc_start;
  logic                    cavlc_code_valid;
  logic [  CODE_LEN_W-1:0] cavlc_code_len;
  logic [CODE_VALUE_W-1:0] cavlc_code_value;
  logic                    cavlc_busy;
  logic                    code_ready;

  pv_syn_cavlc u_cavlc (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (cavlc_start),
      .i_intra16       (rec_r.kind == MB_I16),
      .i_cbp           (rec_r.cbp),
      .i_left_avail    (avail_left),
      .i_left_tc_luma  (left.tc_luma),
      .i_left_tc_chroma(left.tc_chroma),
      .i_up_avail      (avail_up),
      .i_up_tc_luma    (up.tc_luma),
      .i_up_tc_chroma  (up.tc_chroma),
      .o_rd_en         (cavlc_rd_en),
      .o_rd_entry      (cavlc_rd_entry),
      .i_rd_data       (coef_rd_data),
      .o_code_valid    (cavlc_code_valid),
      .o_code_len      (cavlc_code_len),
      .o_code_value    (cavlc_code_value),
      .i_code_ready    (code_ready),
      .o_busy          (cavlc_busy),
      .o_tc_luma       (tc_luma),
      .o_tc_chroma     (tc_chroma)
  );

  // Header jobs and macroblocks
  disp_e                       disp_r;
  syn_job_e                    job;
  syn_job_e                    job_r;
  logic                        header_start;
  logic                        header_done;
  logic                        header_idle;
  logic                        mb_start;
  logic                        cavlc_mb_done;
  logic                        cabac_mb_done;
  syn_code_t                   header_code;
  syn_code_t                   mb_code;
  syn_code_t                   code;
  logic      [           12:0] skip_run;
  logic      [            2:0] end_flags;
  logic                        slice_opened;
  logic                        slice_closed;
  logic                        pend_sps_r;
  logic                        pend_close_r;
  logic                        pend_header_r;
  logic                        pend_mb_r;
  logic                        pend_frame_end_r;
  logic                        slice_open_r;
  logic                        frame_flag_sent_r;
  logic                        last_frame_last_r;
  logic                        mb_active_r;
  logic                        mb_finished_r;
  logic                        pack_idle;
  logic      [           15:0] mb_bits;
  logic                        filler_start;
  logic      [   FILLER_W-1:0] filler_left_r;
  logic      [NAL_BYTES_W-1:0] nal_left_r;
  logic      [NAL_BYTES_W-1:0] nal_first;
  logic      [            2:0] fill_step;
  fill_e                       fill_r;
  syn_code_t                   filler_code;
  logic                        filler_done;
  logic                        filler_advance;

  // The last filler NAL unit ends the picture when there is filler
  always_comb begin
    end_flags = '0;
    end_flags[NAL_END_TRAILING] = !main;
    end_flags[NAL_END_SLICE] = 1'b1;
    end_flags[NAL_END_FRAME] = (last_frame_last_r || pend_frame_end_r) && filler_left_r == '0;
  end

  assign slice_opened = header_done && (job_r == JOB_SLICE);
  assign slice_closed = header_done && (job_r == JOB_CLOSE);

  pv_syn_hdr u_hdr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (header_start),
      .i_job       (job),
      .i_cfg       (i_cfg),
      .i_frame     (i_frame),
      .i_first_mb  (s4_r.mb_idx),
      .i_slice_qp  (s4_r.qp),
      .i_skip_run  (skip_run),
      .i_end_flags (end_flags),
      .o_code      (header_code),
      .i_code_ready(code_ready),
      .o_done      (header_done),
      .o_idle      (header_idle)
  );

  pv_syn_mb u_mb (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_start           (mb_start && !main),
      .i_rec             (rec_r),
      .i_p_slice         (p_slice),
      .i_two_refs        (two_refs),
      .i_i4_code         (i4_code),
      .i_nb_ready        (nb_ready),
      .i_mvp_done        (mvp_done),
      .i_part_count      (part_count),
      .i_mvd_code        (mvd_code),
      .i_slice_open      (slice_opened),
      .i_slice_qp        (s4_r.qp),
      .i_slice_close     (slice_closed),
      .o_cavlc_start     (cavlc_start),
      .i_cavlc_code_valid(cavlc_code_valid),
      .i_cavlc_code_len  (cavlc_code_len),
      .i_cavlc_code_value(cavlc_code_value),
      .i_cavlc_busy      (cavlc_busy),
      .o_pcm_rd_en       (pcm_rd_en),
      .o_pcm_rd_entry    (pcm_rd_entry),
      .i_rd_data         (coef_rd_data),
      .o_code            (mb_code),
      .i_code_ready      (code_ready),
      .o_done            (cavlc_mb_done),
      .o_skip_run        (skip_run)
  );

  // CABAC macroblock layer, writing its tokens past the packer
  pv_token_t cabac_tok;
  pv_token_t pack_tok;

  pv_syn_cabac u_cabac (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (mb_start && main),
      .i_rec           (rec_r),
      .i_p_slice       (p_slice),
      .i_two_refs      (two_refs),
      .i_left_i4       (left_i4),
      .i_up_i4         (up_i4),
      .i_i4_code       (i4_code),
      .i_transform_mode(i_cfg.transform_8x8),
      .i_i8_code       (i8_code),
      .i_mb_col        (s4_r.mb_col),
      .i_avail_left    (avail_left),
      .i_avail_up      (avail_up),
      .i_pack_idle     (pack_idle),
      .i_mvp_done      (mvp_done),
      .i_part_count    (part_count),
      .i_mvd_code      (mvd_code),
      .i_slice_open    (slice_opened),
      .i_slice_qp      (s4_r.qp),
      .i_slice_close   (slice_closed),
      .o_rd_en         (cabac_rd_en),
      .o_rd_entry      (cabac_rd_entry),
      .i_rd_data       (coef_rd_data),
      .o_tok           (cabac_tok),
      .o_done          (cabac_mb_done)
  );

  assign mb_done = main ? cabac_mb_done : cavlc_mb_done;

  // Pick the next piece of work
  always_comb begin
    header_start = 1'b0;
    mb_start = 1'b0;
    filler_start = 1'b0;
    job = JOB_PARAM_SETS;
    if (disp_r == DISP_IDLE) begin
      if (pend_sps_r) begin
        header_start = 1'b1;
      end else if (pend_close_r && !i_s4.start) begin
        header_start = slice_open_r;
        job = JOB_CLOSE;
      end else if (pend_header_r && !i_s4.start) begin
        header_start = 1'b1;
        job = JOB_SLICE;
      end else if (pend_mb_r && !i_s4.start) begin
        mb_start = 1'b1;
      end else if (pend_frame_end_r && !i_s4.start && !i_frame_end && !slice_open_r &&
                   filler_left_r != '0) begin
        filler_start = 1'b1;
      end else if (pend_frame_end_r && !i_s4.start && !i_frame_end) begin
        // Keep the frame end pending through a close so that the slice carries the frame flag
        header_start = slice_open_r || !frame_flag_sent_r;
        job = slice_open_r ? JOB_CLOSE : JOB_FRAME_END;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      disp_r <= DISP_IDLE;
      job_r <= JOB_PARAM_SETS;
      pend_sps_r <= 1'b0;
      pend_close_r <= 1'b0;
      pend_header_r <= 1'b0;
      pend_mb_r <= 1'b0;
      pend_frame_end_r <= 1'b0;
      slice_open_r <= 1'b0;
      frame_flag_sent_r <= 1'b0;
      last_frame_last_r <= 1'b0;
      mb_active_r <= 1'b0;
      mb_finished_r <= 1'b0;
    end else begin
      if (i_frame_start) begin
        pend_sps_r <= i_frame.idr;
        frame_flag_sent_r <= 1'b0;
        last_frame_last_r <= 1'b0;
      end
      if (i_s4.start) begin
        if (i_s4.close_slice) pend_close_r <= 1'b1;
        if (!i_s4.bubble) begin
          pend_header_r <= i_s4.slice_first;
          pend_mb_r <= 1'b1;
          mb_active_r <= 1'b1;
          mb_finished_r <= 1'b0;
        end
      end
      if (i_frame_end) pend_frame_end_r <= 1'b1;

      // Clear what was taken
      if (disp_r == DISP_IDLE) begin
        if (pend_sps_r) pend_sps_r <= 1'b0;
        else if (pend_close_r && !i_s4.start) pend_close_r <= 1'b0;
        else if (pend_header_r && !i_s4.start) pend_header_r <= 1'b0;
        else if (pend_mb_r && !i_s4.start) pend_mb_r <= 1'b0;
        else if (pend_frame_end_r && !i_s4.start && !i_frame_end && !slice_open_r) begin
          pend_frame_end_r <= 1'b0;
        end
      end

      // Follow the running piece of work
      if (header_start) begin
        disp_r <= DISP_HEADER;
        job_r  <= job;
      end
      if (mb_start) disp_r <= DISP_MB;
      if (filler_start) disp_r <= DISP_FILLER;
      if (disp_r == DISP_FILLER && filler_done) begin
        disp_r <= DISP_IDLE;
        frame_flag_sent_r <= 1'b1;
      end
      if (disp_r == DISP_HEADER && header_done) disp_r <= DISP_IDLE;
      if (disp_r == DISP_MB && mb_done) begin
        disp_r <= DISP_IDLE;
        mb_finished_r <= 1'b1;
        last_frame_last_r <= s4_r.frame_last;
      end

      // Keep the slice state
      if (slice_opened) slice_open_r <= 1'b1;
      if (slice_closed) begin
        slice_open_r <= 1'b0;
        if (end_flags[NAL_END_FRAME]) frame_flag_sent_r <= 1'b1;
      end
      if (header_done && job_r == JOB_FRAME_END) frame_flag_sent_r <= 1'b1;
      if (i_slot_cycle == DONE_CYCLE) mb_active_r <= 1'b0;
    end
  end

  // Filler data NAL units at the end of a picture

  assign nal_first = (filler_left_r > FILLER_W'(FILLER_NAL_BYTES)) ? NAL_BYTES_W'(FILLER_NAL_BYTES) :
                     NAL_BYTES_W'(filler_left_r);
  assign fill_step = (nal_left_r >= NAL_BYTES_W'(4)) ? 3'd4 : 3'(nal_left_r);
  assign filler_advance = disp_r == DISP_FILLER && code_ready;
  assign filler_done = filler_advance && fill_r == FILL_END && filler_left_r == '0;

  always_comb begin
    filler_code = '0;
    filler_code.valid = 1'b1;
    case (fill_r)
      FILL_NAL: begin
        filler_code.ctrl = 1'b1;
        filler_code.kind = TOK_NAL_START;
        filler_code.ctrl_value = CTRL_VALUE_W'(NAL_FILLER);
      end
      FILL_DATA: begin
        filler_code.len = {fill_step, 3'b000};
        filler_code.value = (fill_step == 3'd4) ? 33'hFFFF_FFFF : (33'd1 << {fill_step, 3'b000}) - 33'd1;
      end
      default: begin
        filler_code.ctrl = 1'b1;
        filler_code.kind = TOK_NAL_END;
        filler_code.ctrl_value[NAL_END_TRAILING] = 1'b1;
        filler_code.ctrl_value[NAL_END_FRAME] = filler_left_r == '0;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      filler_left_r <= '0;
      nal_left_r <= '0;
      fill_r <= FILL_NAL;
    end else begin
      if (i_frame_end) filler_left_r <= i_filler_bytes;
      if (filler_start) begin
        fill_r <= FILL_NAL;
        nal_left_r <= nal_first;
      end else if (filler_advance) begin
        case (fill_r)
          FILL_NAL: fill_r <= FILL_DATA;
          FILL_DATA: begin
            nal_left_r <= nal_left_r - NAL_BYTES_W'(fill_step);
            filler_left_r <= filler_left_r - FILLER_W'(fill_step);
            if (nal_left_r == NAL_BYTES_W'(fill_step)) fill_r <= FILL_END;
          end
          default: begin
            fill_r <= FILL_NAL;
            nal_left_r <= nal_first;
          end
        endcase
      end
    end
  end

  // Code to the packer
  always_comb begin
    code = '0;
    if (disp_r == DISP_HEADER) code = header_code;
    else if (disp_r == DISP_MB) code = mb_code;
    else if (disp_r == DISP_FILLER) code = filler_code;
  end

  pv_syn_pack u_pack (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_code    (code),
      .o_ready   (code_ready),
      .i_mb_clear(i_s4.start),
      .o_mb_bits (mb_bits),
      .o_idle    (pack_idle),
      .o_tok     (pack_tok)
  );

  assign o_tok = cabac_tok.valid ? cabac_tok : pack_tok;

  // Slot completion at a fixed cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done <= 1'b0;
      o_mb_bits_valid <= 1'b0;
      o_mb_bits <= '0;
    end else begin
      o_done <= mb_active_r && (i_slot_cycle == DONE_CYCLE);
      o_mb_bits_valid <= mb_active_r && (i_slot_cycle == DONE_CYCLE);
      if (mb_active_r && i_slot_cycle == DONE_CYCLE) o_mb_bits <= mb_bits;
    end
  end

`ifndef SYNTHESIS
  // Budget and dispatch checks
  property p_mb_inside_slot;
    @(posedge i_clk) disable iff (!i_rst_n)
      (mb_active_r && i_slot_cycle == DONE_CYCLE) |-> (mb_finished_r && disp_r == DISP_IDLE && pack_idle);
  endproperty
  assert property (p_mb_inside_slot);

  property p_one_token_source;
    @(posedge i_clk) disable iff (!i_rst_n) !(cabac_tok.valid && pack_tok.valid);
  endproperty
  assert property (p_one_token_source);

  property p_one_job_at_a_time;
    @(posedge i_clk) disable iff (!i_rst_n) !(header_start && mb_start);
  endproperty
  assert property (p_one_job_at_a_time);

  property p_header_idle_outside_job;
    @(posedge i_clk) disable iff (!i_rst_n) (disp_r != DISP_HEADER) |-> header_idle;
  endproperty
  assert property (p_header_idle_outside_job);
`endif

endmodule
