// Syntax elements, CAVLC and headers
module pv_syn
  import pv_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    // Only the picture, slice and header fields of the shared structs are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  pv_cfg_t            i_cfg,
    input  pv_frame_t          i_frame,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               i_frame_start,
    input  logic               i_frame_end,
    input  pv_strobe_t         i_s4,
    input  slot_cycle_t        i_slot_cycle,
    input  logic               i_bank,
    input  pv_mb_rec_t         i_rec,
    input  pv_coef_wr_t        i_coef_wr,
    output pv_token_t          o_tok,
    output logic               o_mb_bits_valid,
    output logic        [15:0] o_mb_bits,
    output logic               o_done
);

  localparam slot_cycle_t DONE_CYCLE = slot_cycle_t'(STAGE_DONE_CYCLE - 4);
  localparam int unsigned COEF_W = 16 * 16;
  localparam int unsigned NB_DEPTH = 128;

  typedef struct packed {
    logic                 intra;
    logic                 ref_idx;
    mv_t                  mv_left;
    mv_t                  mv_right;
    logic [3:0][4:0]      tc_luma;
    logic [1:0][1:0][4:0] tc_chroma;
  } neighbour_t;

  localparam int unsigned NB_W = $bits(neighbour_t);

  typedef enum logic [5:0] {
    ST_IDLE,
    ST_SPS_NAL,
    ST_SPS_FIXED,
    ST_SPS_IDS,
    ST_SPS_WIDTH,
    ST_SPS_HEIGHT,
    ST_SPS_FLAGS,
    ST_SPS_CROP_RIGHT,
    ST_SPS_CROP_BOTTOM,
    ST_SPS_VUI,
    ST_SPS_END,
    ST_PPS_NAL,
    ST_PPS_FIXED,
    ST_PPS_CHROMA_QP,
    ST_PPS_TAIL,
    ST_PPS_END,
    ST_CLOSE_RUN,
    ST_CLOSE_END,
    ST_FRAME_END,
    ST_SH_NAL,
    ST_SH_FIRST_MB,
    ST_SH_TYPE,
    ST_SH_FRAME_NUM,
    ST_SH_IDR_ID,
    ST_SH_REFS,
    ST_SH_MARKING,
    ST_SH_QP,
    ST_SH_DEBLOCK,
    ST_SH_ALPHA,
    ST_SH_BETA,
    ST_MB_WAIT,
    ST_MB_RUN,
    ST_MB_TYPE,
    ST_MB_CHROMA,
    ST_MB_REF,
    ST_MB_MVD_X,
    ST_MB_MVD_Y,
    ST_MB_CBP,
    ST_MB_QP,
    ST_MB_RESIDUAL,
    ST_PCM_ALIGN,
    ST_PCM_READ,
    ST_PCM_WAIT,
    ST_PCM_DATA,
    ST_MB_DONE
  } state_e;

  // Exp-Golomb codes
  function automatic logic [38:0] ue_code(input logic [16:0] value);
    logic [17:0] code_num;
    logic [ 5:0] len;
    code_num = 18'(value) + 18'd1;
    len = 6'd1;
    for (int i = 1; i < 18; i++) begin
      if (code_num[i]) len = 6'(2 * i + 1);
    end
    return {len, 15'd0, code_num};
  endfunction

  function automatic logic [16:0] se_map(input logic signed [15:0] value);
    if (value > 0) return 17'(2 * value - 1);
    else return 17'(-2 * value);
  endfunction

  function automatic logic signed [MV_W-1:0] median3(input logic signed [MV_W-1:0] a,
                                                     input logic signed [MV_W-1:0] b,
                                                     input logic signed [MV_W-1:0] c);
    logic signed [MV_W-1:0] low;
    logic signed [MV_W-1:0] high;
    low  = (a < b) ? a : b;
    high = (a < b) ? b : a;
    if (c < low) return low;
    else if (c > high) return high;
    else return c;
  endfunction

  // Slot and record capture
  // The strobe and record are kept whole, though only the fields that reach the syntax are read
  /* verilator lint_off UNUSEDSIGNAL */
  pv_strobe_t              s4_r;
  pv_mb_rec_t              rec_next_r;
  pv_mb_rec_t              rec_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    read_bank_r;
  state_e                  state_r;
  logic                    pend_sps_r;
  logic                    pend_close_r;
  logic                    pend_header_r;
  logic                    pend_mb_r;
  logic                    pend_frame_end_r;
  logic                    slice_open_r;
  logic                    frame_flag_sent_r;
  logic                    last_frame_last_r;
  logic       [12:0]       skip_run_r;
  qp_t                     qp_prev_r;
  logic       [ 2:0]       bit_pos_r;
  logic       [15:0]       mb_bits_r;
  logic       [ 4:0]       pcm_entry_r;
  logic       [ 1:0]       pcm_part_r;
  logic       [15:0][15:0] pcm_row_r;
  logic                    mb_active_r;
  logic                    mb_finished_r;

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

  assign coef_rd_en = cavlc_rd_en || (state_r == ST_PCM_READ);
  assign coef_rd_entry = (state_r == ST_PCM_READ) ? pcm_entry_r : cavlc_rd_entry;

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

  // Upper neighbour row
  logic                  nb_rd_en;
  logic       [     6:0] nb_rd_addr;
  logic       [NB_W-1:0] nb_rd_data;
  logic                  nb_wr_en;
  neighbour_t            nb_wr_data;
  logic       [     1:0] nb_step_r;
  logic                  nb_ready_r;
  neighbour_t            up_r;
  // Each neighbour position reads only the edge of the entry that touches this macroblock
  /* verilator lint_off UNUSEDSIGNAL */
  neighbour_t            up_right_r;
  neighbour_t            up_left_r;
  neighbour_t            left_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  left_intra_r;

  assign nb_rd_en   = (nb_step_r == 2'd1) || (nb_step_r == 2'd2);
  assign nb_rd_addr = (nb_step_r == 2'd1) ? 7'(s4_r.mb_col) : 7'(s4_r.mb_col) + 7'd1;

  pv_ram_1r1w #(
      .WIDTH(NB_W),
      .DEPTH(NB_DEPTH)
  ) u_nb_ram (
      .i_clk    (i_clk),
      .i_wr_en  (nb_wr_en),
      .i_wr_addr(7'(s4_r.mb_col)),
      .i_wr_data(nb_wr_data),
      .i_rd_en  (nb_rd_en),
      .i_rd_addr(nb_rd_addr),
      .o_rd_data(nb_rd_data)
  );

  // Read the upper and upper-right entries at slot start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nb_step_r  <= '0;
      nb_ready_r <= 1'b0;
    end else if (i_s4.start) begin
      nb_step_r  <= i_s4.bubble ? 2'd0 : 2'd1;
      nb_ready_r <= 1'b0;
    end else if (nb_step_r != '0) begin
      nb_step_r <= nb_step_r + 2'd1;
      if (nb_step_r == 2'd3) nb_ready_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (nb_step_r == 2'd2) up_r <= nb_rd_data;
    if (nb_step_r == 2'd3) up_right_r <= nb_rd_data;
  end

  // Availability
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

  assign avail_left = (s4_r.mb_col != '0);
  assign avail_up = !s4_r.slice_top;
  assign avail_up_right = !s4_r.slice_top && (32'(s4_r.mb_col) + 1 < 32'(i_cfg.mb_cols));
  assign avail_up_left = !s4_r.slice_top && (s4_r.mb_col != '0);
  assign intra_mb = (rec_r.kind == MB_I16) || (rec_r.kind == MB_PCM);
  assign pcm_mb = (rec_r.kind == MB_PCM);
  assign skip_mb = (rec_r.kind == MB_P_SKIP);

  // The CAVLC counts are only cleared when a residual starts, so a macroblock without one reports zeros
  assign no_residual = skip_mb || ((rec_r.kind != MB_I16) && (rec_r.cbp == '0));
  assign p_slice = !i_frame.idr;
  assign two_refs = (i_frame.num_refs_active == 2'd2);

  // Motion vector predictor for a 16x16 partition
  // The three stages below run every cycle on inputs that hold still from the cycle ST_MB_WAIT sees
  // nb_ready_r, and ST_MB_MVD_X comes three cycles after that at the earliest.
  typedef enum logic [1:0] {
    PICK_MEDIAN,
    PICK_A,
    PICK_B,
    PICK_C
  } mv_pick_e;

  mv_t             cand_a;
  mv_t             cand_b;
  mv_t             cand_c;
  mv_pick_e        pick;
  mv_t             cand_a_r;
  mv_t             cand_b_r;
  mv_t             cand_c_r;
  mv_pick_e        pick_r;
  mv_t             mvp_r;
  logic     [16:0] mvd_x_code_r;
  logic     [16:0] mvd_y_code_r;

  // Select the candidates
  always_comb begin
    logic [1:0] ref_a;
    logic [1:0] ref_b;
    logic [1:0] ref_c;
    logic       have_c;
    logic [1:0] ref_cur;
    logic [1:0] match_count;
    cand_a  = '0;
    cand_b  = '0;
    cand_c  = '0;
    ref_a   = 2'b11;
    ref_b   = 2'b11;
    ref_c   = 2'b11;
    ref_cur = {1'b0, rec_r.ref_idx[0]};
    if (avail_left && !left_intra_r) begin
      cand_a = left_r.mv_right;
      ref_a  = {1'b0, left_r.ref_idx};
    end
    if (avail_up && !up_r.intra) begin
      cand_b = up_r.mv_left;
      ref_b  = {1'b0, up_r.ref_idx};
    end
    have_c = avail_up_right || avail_up_left;
    if (avail_up_right) begin
      if (!up_right_r.intra) begin
        cand_c = up_right_r.mv_left;
        ref_c  = {1'b0, up_right_r.ref_idx};
      end
    end else if (avail_up_left && !up_left_r.intra) begin
      cand_c = up_left_r.mv_right;
      ref_c  = {1'b0, up_left_r.ref_idx};
    end
    if (!avail_up && !have_c && avail_left) begin
      cand_b = cand_a;
      cand_c = cand_a;
      ref_b  = ref_a;
      ref_c  = ref_a;
    end
    match_count = 2'(ref_a == ref_cur) + 2'(ref_b == ref_cur) + 2'(ref_c == ref_cur);
    if (match_count == 2'd1 && ref_a == ref_cur) pick = PICK_A;
    else if (match_count == 2'd1 && ref_b == ref_cur) pick = PICK_B;
    else if (match_count == 2'd1) pick = PICK_C;
    else pick = PICK_MEDIAN;
  end

  // Take the one matching candidate or the median
  always_ff @(posedge i_clk) begin
    cand_a_r <= cand_a;
    cand_b_r <= cand_b;
    cand_c_r <= cand_c;
    pick_r   <= pick;
    case (pick_r)
      PICK_A: mvp_r <= cand_a_r;
      PICK_B: mvp_r <= cand_b_r;
      PICK_C: mvp_r <= cand_c_r;
      default: begin
        mvp_r.x <= median3(cand_a_r.x, cand_b_r.x, cand_c_r.x);
        mvp_r.y <= median3(cand_a_r.y, cand_b_r.y, cand_c_r.y);
      end
    endcase
  end

  // Map the differences to code numbers
  always_ff @(posedge i_clk) begin
    mvd_x_code_r <= se_map(16'(rec_r.mv[0].x) - 16'(mvp_r.x));
    mvd_y_code_r <= se_map(16'(rec_r.mv[0].y) - 16'(mvp_r.y));
  end

  // Residual coder
  logic                  cavlc_start;
  logic                  cavlc_code_valid;
  logic [ 5:0]           cavlc_code_len;
  logic [32:0]           cavlc_code_value;
  logic                  cavlc_busy;
  logic [15:0][4:0]      tc_luma;
  logic [ 1:0][3:0][4:0] tc_chroma;
  logic [ 1:0][1:0][4:0] left_tc_chroma;
  logic [ 3:0][4:0]      left_tc_luma;
  logic                  code_ready;
  logic                  residual_started_r;

  assign cavlc_start = (state_r == ST_MB_RESIDUAL) && !residual_started_r;

  pv_syn_cavlc u_cavlc (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (cavlc_start),
      .i_intra16       (rec_r.kind == MB_I16),
      .i_cbp           (rec_r.cbp),
      .i_left_avail    (avail_left),
      .i_left_tc_luma  (left_tc_luma),
      .i_left_tc_chroma(left_tc_chroma),
      .i_up_avail      (avail_up),
      .i_up_tc_luma    (up_r.tc_luma),
      .i_up_tc_chroma  (up_r.tc_chroma),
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

  assign left_tc_luma   = left_r.tc_luma;
  assign left_tc_chroma = left_r.tc_chroma;

  // Code of the current state
  logic               code_valid;
  logic               code_ctrl;
  tok_kind_e          ctrl_kind;
  logic        [ 7:0] ctrl_value;
  logic        [ 5:0] code_len;
  logic        [32:0] code_value;
  logic        [38:0] eg;
  logic               eg_use;
  logic        [16:0] eg_arg;
  logic        [ 6:0] mb_type;
  logic signed [ 6:0] qp_delta;
  logic        [ 2:0] end_flags;

  always_comb begin
    logic signed [7:0] diff;
    diff = 8'(rec_r.qp) - 8'(qp_prev_r);
    if (diff > 8'sd25) diff = diff - 8'sd52;
    else if (diff < -8'sd26) diff = diff + 8'sd52;
    qp_delta = 7'(diff);
    if (pcm_mb) mb_type = p_slice ? 7'd30 : 7'd25;
    else if (intra_mb) begin
      mb_type = 7'd1 + 7'(rec_r.i16_mode) + 7'(4 * rec_r.cbp[5:4]) + ((rec_r.cbp[3:0] != '0) ? 7'd12 : 7'd0);
      if (p_slice) mb_type = mb_type + 7'd5;
    end else mb_type = '0;
    end_flags = '0;
    end_flags[NAL_END_TRAILING] = 1'b1;
    end_flags[NAL_END_SLICE] = 1'b1;
    end_flags[NAL_END_FRAME] = last_frame_last_r || pend_frame_end_r;
  end

  always_comb begin
    code_valid = 1'b1;
    code_ctrl = 1'b0;
    ctrl_kind = TOK_RAW;
    ctrl_value = '0;
    code_len = '0;
    code_value = '0;
    eg_use = 1'b0;
    eg_arg = '0;
    case (state_r)
      ST_SPS_NAL: begin
        code_ctrl  = 1'b1;
        ctrl_kind  = TOK_NAL_START;
        ctrl_value = 8'h67;
      end
      ST_SPS_FIXED: begin
        code_len   = 6'd24;
        code_value = {9'd0, 8'd66, 8'hC0, i_cfg.level_idc};
      end
      ST_SPS_IDS: begin
        code_len   = 6'd9;
        code_value = 33'b1_1_011_011_0;
      end
      ST_SPS_WIDTH: begin
        eg_use = 1'b1;
        eg_arg = 17'(i_cfg.mb_cols) - 17'd1;
      end
      ST_SPS_HEIGHT: begin
        eg_use = 1'b1;
        eg_arg = 17'(i_cfg.mb_rows) - 17'd1;
      end
      ST_SPS_FLAGS: begin
        code_len   = (i_cfg.crop_right != '0 || i_cfg.crop_bottom != '0) ? 6'd4 : 6'd3;
        code_value = (i_cfg.crop_right != '0 || i_cfg.crop_bottom != '0) ? 33'b1111 : 33'b110;
      end
      ST_SPS_CROP_RIGHT: begin
        eg_use = 1'b1;
        eg_arg = 17'(i_cfg.crop_right);
      end
      ST_SPS_CROP_BOTTOM: begin
        eg_use = 1'b1;
        eg_arg = 17'(i_cfg.crop_bottom);
      end
      ST_SPS_VUI: begin
        code_len   = 6'd1;
        code_value = '0;
      end
      ST_SPS_END, ST_PPS_END: begin
        code_ctrl  = 1'b1;
        ctrl_kind  = TOK_NAL_END;
        ctrl_value = 8'(1 << NAL_END_TRAILING);
      end
      ST_PPS_NAL: begin
        code_ctrl  = 1'b1;
        ctrl_kind  = TOK_NAL_START;
        ctrl_value = 8'h68;
      end
      ST_PPS_FIXED: begin
        code_len   = 6'd12;
        code_value = 33'b1_1_0_0_1_1_1_0_00_1_1;
      end
      ST_PPS_CHROMA_QP: begin
        eg_use = 1'b1;
        eg_arg = se_map(16'(i_cfg.chroma_qp_offset));
      end
      ST_PPS_TAIL: begin
        code_len   = 6'd3;
        code_value = 33'b100;
      end
      ST_CLOSE_RUN: begin
        eg_use = 1'b1;
        eg_arg = 17'(skip_run_r);
      end
      ST_CLOSE_END: begin
        code_ctrl  = 1'b1;
        ctrl_kind  = TOK_NAL_END;
        ctrl_value = 8'(end_flags);
      end
      ST_FRAME_END: begin
        code_ctrl = 1'b1;
        ctrl_kind = TOK_FRAME_END;
      end
      ST_SH_NAL: begin
        code_ctrl  = 1'b1;
        ctrl_kind  = TOK_NAL_START;
        ctrl_value = i_frame.idr ? 8'h65 : 8'h61;
      end
      ST_SH_FIRST_MB: begin
        eg_use = 1'b1;
        eg_arg = 17'(s4_r.mb_idx);
      end
      ST_SH_TYPE: begin
        code_len   = i_frame.idr ? 6'd8 : 6'd6;
        code_value = i_frame.idr ? 33'b0001000_1 : 33'b00110_1;
      end
      ST_SH_FRAME_NUM: begin
        code_len   = 6'd4;
        code_value = 33'(i_frame.frame_num);
      end
      ST_SH_IDR_ID: begin
        eg_use = 1'b1;
        eg_arg = 17'(i_frame.idr_pic_id);
      end
      ST_SH_REFS: begin
        code_len   = two_refs ? 6'd5 : 6'd2;
        code_value = two_refs ? 33'b1010_0 : 33'b0_0;
      end
      ST_SH_MARKING: begin
        code_len   = i_frame.idr ? 6'd2 : 6'd1;
        code_value = '0;
      end
      ST_SH_QP: begin
        eg_use = 1'b1;
        eg_arg = se_map(16'(s4_r.qp) - 16'sd26);
      end
      ST_SH_DEBLOCK: begin
        eg_use = 1'b1;
        eg_arg = 17'(i_cfg.deblock_idc);
      end
      ST_SH_ALPHA: begin
        eg_use = 1'b1;
        eg_arg = se_map(16'(i_cfg.alpha_offset_div2));
      end
      ST_SH_BETA: begin
        eg_use = 1'b1;
        eg_arg = se_map(16'(i_cfg.beta_offset_div2));
      end
      ST_MB_RUN: begin
        eg_use = 1'b1;
        eg_arg = 17'(skip_run_r);
      end
      ST_MB_TYPE: begin
        eg_use = 1'b1;
        eg_arg = 17'(mb_type);
      end
      ST_MB_CHROMA: begin
        eg_use = 1'b1;
        eg_arg = 17'(rec_r.chroma_mode);
      end
      ST_MB_REF: begin
        code_len   = 6'd1;
        code_value = 33'(!rec_r.ref_idx[0]);
      end
      ST_MB_MVD_X: begin
        eg_use = 1'b1;
        eg_arg = mvd_x_code_r;
      end
      ST_MB_MVD_Y: begin
        eg_use = 1'b1;
        eg_arg = mvd_y_code_r;
      end
      ST_MB_CBP: begin
        eg_use = 1'b1;
        eg_arg = 17'(pv_syn_tables_pkg::inter_cbp_code_num(rec_r.cbp));
      end
      ST_MB_QP: begin
        eg_use = 1'b1;
        eg_arg = se_map(16'(qp_delta));
      end
      ST_MB_RESIDUAL: begin
        code_valid = cavlc_code_valid;
        code_len   = cavlc_code_len;
        code_value = cavlc_code_value;
      end
      ST_PCM_ALIGN: begin
        code_ctrl = 1'b1;
        ctrl_kind = TOK_PCM_ALIGN;
      end
      ST_PCM_DATA: begin
        code_len = 6'd32;
        code_value = {
          1'b0,
          pcm_row_r[4*pcm_part_r][7:0],
          pcm_row_r[4*pcm_part_r+1][7:0],
          pcm_row_r[4*pcm_part_r+2][7:0],
          pcm_row_r[4*pcm_part_r+3][7:0]
        };
      end
      default: code_valid = 1'b0;
    endcase
    eg = ue_code(eg_arg);
    if (eg_use) begin
      code_len   = eg[38:33];
      code_value = eg[32:0];
    end

    // Put frame_crop_top_offset, always 0, ahead of the bottom offset
    if (state_r == ST_SPS_CROP_BOTTOM) begin
      code_value = code_value | (33'd1 << code_len);
      code_len   = code_len + 6'd1;
    end
  end

  // Sequencer
  logic advance;

  assign advance = code_valid && code_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      pend_sps_r <= 1'b0;
      pend_close_r <= 1'b0;
      pend_header_r <= 1'b0;
      pend_mb_r <= 1'b0;
      pend_frame_end_r <= 1'b0;
      slice_open_r <= 1'b0;
      frame_flag_sent_r <= 1'b0;
      last_frame_last_r <= 1'b0;
      skip_run_r <= '0;
      residual_started_r <= 1'b0;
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

      case (state_r)
        ST_IDLE: begin
          if (pend_sps_r) begin
            state_r <= ST_SPS_NAL;
            pend_sps_r <= 1'b0;
          end else if (pend_close_r && !i_s4.start) begin
            pend_close_r <= 1'b0;
            if (slice_open_r) state_r <= (skip_run_r != '0) ? ST_CLOSE_RUN : ST_CLOSE_END;
          end else if (pend_header_r && !i_s4.start) begin
            pend_header_r <= 1'b0;
            state_r <= ST_SH_NAL;
          end else if (pend_mb_r && !i_s4.start) begin
            pend_mb_r <= 1'b0;
            state_r   <= ST_MB_WAIT;
          end else if (pend_frame_end_r && !i_s4.start && !i_frame_end) begin
            // Keep the frame end pending through a close so that the slice carries the frame flag
            if (slice_open_r) begin
              state_r <= (skip_run_r != '0) ? ST_CLOSE_RUN : ST_CLOSE_END;
            end else begin
              pend_frame_end_r <= 1'b0;
              if (!frame_flag_sent_r) state_r <= ST_FRAME_END;
            end
          end
        end
        ST_MB_WAIT:
        if (nb_ready_r) state_r <= p_slice ? (skip_mb ? ST_MB_DONE : ST_MB_RUN) : ST_MB_TYPE;
        ST_MB_RESIDUAL: begin
          residual_started_r <= 1'b1;
          if (residual_started_r && !cavlc_busy) begin
            residual_started_r <= 1'b0;
            state_r <= ST_MB_DONE;
          end
        end
        ST_PCM_READ: state_r <= ST_PCM_WAIT;
        ST_PCM_WAIT: state_r <= ST_PCM_DATA;
        ST_MB_DONE: begin
          state_r <= ST_IDLE;
          mb_finished_r <= 1'b1;
          last_frame_last_r <= s4_r.frame_last;
          if (skip_mb) skip_run_r <= skip_run_r + 13'd1;
        end
        default: begin
          if (advance) begin
            case (state_r)
              ST_SPS_NAL: state_r <= ST_SPS_FIXED;
              ST_SPS_FIXED: state_r <= ST_SPS_IDS;
              ST_SPS_IDS: state_r <= ST_SPS_WIDTH;
              ST_SPS_WIDTH: state_r <= ST_SPS_HEIGHT;
              ST_SPS_HEIGHT: state_r <= ST_SPS_FLAGS;
              ST_SPS_FLAGS: begin
                state_r <= (i_cfg.crop_right != '0 || i_cfg.crop_bottom != '0) ? ST_SPS_CROP_RIGHT
                                                                                : ST_SPS_VUI;
              end
              ST_SPS_CROP_RIGHT: state_r <= ST_SPS_CROP_BOTTOM;
              ST_SPS_CROP_BOTTOM: state_r <= ST_SPS_VUI;
              ST_SPS_VUI: state_r <= ST_SPS_END;
              ST_SPS_END: state_r <= ST_PPS_NAL;
              ST_PPS_NAL: state_r <= ST_PPS_FIXED;
              ST_PPS_FIXED: state_r <= ST_PPS_CHROMA_QP;
              ST_PPS_CHROMA_QP: state_r <= ST_PPS_TAIL;
              ST_PPS_TAIL: state_r <= ST_PPS_END;
              ST_PPS_END: state_r <= ST_IDLE;
              ST_CLOSE_RUN: state_r <= ST_CLOSE_END;
              ST_CLOSE_END: begin
                state_r <= ST_IDLE;
                slice_open_r <= 1'b0;
                skip_run_r <= '0;
                if (end_flags[NAL_END_FRAME]) frame_flag_sent_r <= 1'b1;
              end
              ST_FRAME_END: begin
                state_r <= ST_IDLE;
                frame_flag_sent_r <= 1'b1;
              end
              ST_SH_NAL: state_r <= ST_SH_FIRST_MB;
              ST_SH_FIRST_MB: state_r <= ST_SH_TYPE;
              ST_SH_TYPE: state_r <= ST_SH_FRAME_NUM;
              ST_SH_FRAME_NUM: state_r <= i_frame.idr ? ST_SH_IDR_ID : ST_SH_REFS;
              ST_SH_IDR_ID: state_r <= ST_SH_MARKING;
              ST_SH_REFS: state_r <= ST_SH_MARKING;
              ST_SH_MARKING: state_r <= ST_SH_QP;
              ST_SH_QP: state_r <= ST_SH_DEBLOCK;
              ST_SH_DEBLOCK: begin
                state_r <= (i_cfg.deblock_idc != 2'd1) ? ST_SH_ALPHA : ST_IDLE;
                slice_open_r <= 1'b1;
                skip_run_r <= '0;
              end
              ST_SH_ALPHA: state_r <= ST_SH_BETA;
              ST_SH_BETA: state_r <= ST_IDLE;
              ST_MB_RUN: begin
                state_r <= ST_MB_TYPE;
                skip_run_r <= '0;
              end
              ST_MB_TYPE: begin
                if (pcm_mb) state_r <= ST_PCM_ALIGN;
                else if (intra_mb) state_r <= ST_MB_CHROMA;
                else state_r <= two_refs ? ST_MB_REF : ST_MB_MVD_X;
              end
              ST_MB_CHROMA: state_r <= ST_MB_QP;
              ST_MB_REF: state_r <= ST_MB_MVD_X;
              ST_MB_MVD_X: state_r <= ST_MB_MVD_Y;
              ST_MB_MVD_Y: state_r <= ST_MB_CBP;
              ST_MB_CBP: state_r <= (rec_r.cbp != '0) ? ST_MB_QP : ST_MB_DONE;
              ST_MB_QP: state_r <= ST_MB_RESIDUAL;
              ST_PCM_ALIGN: state_r <= ST_PCM_READ;
              ST_PCM_DATA: begin
                if ((pcm_entry_r < 5'd16 && pcm_part_r == 2'd3)
                    || (pcm_entry_r >= 5'd16 && pcm_part_r == 2'd1)) begin
                  state_r <= (pcm_entry_r == 5'd31) ? ST_MB_DONE : ST_PCM_READ;
                end
              end
              default: state_r <= ST_IDLE;
            endcase
          end
        end
      endcase
      if (i_slot_cycle == DONE_CYCLE) mb_active_r <= 1'b0;
    end
  end

  // Slice bookkeeping that the header and macroblock states share
  always_ff @(posedge i_clk) begin
    if (state_r == ST_SH_QP && advance) qp_prev_r <= s4_r.qp;
    if (state_r == ST_MB_QP && advance) qp_prev_r <= rec_r.qp;
  end

  // I_PCM sample rows
  always_ff @(posedge i_clk) begin
    if (state_r == ST_MB_TYPE) begin
      pcm_entry_r <= '0;
      pcm_part_r  <= '0;
    end
    if (state_r == ST_PCM_WAIT) begin
      pcm_row_r  <= coef_rd_data;
      pcm_part_r <= '0;
    end
    if (state_r == ST_PCM_DATA && advance) begin
      pcm_part_r <= pcm_part_r + 2'd1;
      if ((pcm_entry_r < 5'd16 && pcm_part_r == 2'd3) || (pcm_entry_r >= 5'd16 && pcm_part_r == 2'd1)) begin
        pcm_entry_r <= pcm_entry_r + 5'd1;
      end
    end
  end

  // Neighbour state written from what was coded
  always_comb begin
    nb_wr_data = '0;
    nb_wr_data.intra = intra_mb;
    nb_wr_data.ref_idx = rec_r.ref_idx[0];
    nb_wr_data.mv_left = intra_mb ? '0 : rec_r.mv[12];
    nb_wr_data.mv_right = intra_mb ? '0 : rec_r.mv[15];
    for (int i = 0; i < 4; i++) begin
      nb_wr_data.tc_luma[i] = pcm_mb ? 5'd16 : no_residual ? 5'd0 : tc_luma[12+i];
    end
    for (int c = 0; c < 2; c++) begin
      for (int i = 0; i < 2; i++) begin
        nb_wr_data.tc_chroma[c][i] = pcm_mb ? 5'd16 : no_residual ? 5'd0 : tc_chroma[c][2+i];
      end
    end
  end

  assign nb_wr_en = (state_r == ST_MB_DONE);

  always_ff @(posedge i_clk) begin
    if (state_r == ST_MB_DONE) begin
      left_intra_r <= intra_mb;
      left_r.intra <= intra_mb;
      left_r.ref_idx <= rec_r.ref_idx[0];
      left_r.mv_right <= intra_mb ? '0 : rec_r.mv[3];
      left_r.mv_left <= '0;
      for (int i = 0; i < 4; i++) begin
        left_r.tc_luma[i] <= pcm_mb ? 5'd16 : no_residual ? 5'd0 : tc_luma[4*i+3];
      end
      for (int c = 0; c < 2; c++) begin
        for (int i = 0; i < 2; i++) begin
          left_r.tc_chroma[c][i] <= pcm_mb ? 5'd16 : no_residual ? 5'd0 : tc_chroma[c][2*i+1];
        end
      end
      up_left_r <= up_r;
    end
  end

  // Code register ahead of the packer
  // A control code holds off the sequencer until the packer has flushed it, so the packer never
  // sees a code while ctrl_pend_r is set.
  typedef struct packed {
    logic        valid;
    logic        ctrl;
    logic        counted;
    tok_kind_e   kind;
    logic [7:0]  ctrl_value;
    logic [5:0]  len;
    logic [6:0]  lead;
    logic [32:0] value;
  } code_t;

  code_t emit_r;
  code_t emit_nxt;
  logic  ctrl_pend_r;

  assign code_ready = !ctrl_pend_r && !(emit_r.valid && emit_r.ctrl);

  always_comb begin
    emit_nxt = '0;
    if (advance) begin
      emit_nxt.valid = 1'b1;
      emit_nxt.ctrl = code_ctrl;
      emit_nxt.counted = (state_r >= ST_MB_RUN);
      emit_nxt.kind = ctrl_kind;
      emit_nxt.ctrl_value = ctrl_value;
      emit_nxt.len = code_len;
      emit_nxt.lead = 7'd64 - 7'(code_len);
      emit_nxt.value = code_value;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) emit_r <= '0;
    else emit_r <= emit_nxt;
  end

  // Bits of the macroblock and byte position for I_PCM alignment
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bit_pos_r <= '0;
      mb_bits_r <= '0;
    end else begin
      if (i_s4.start) mb_bits_r <= '0;
      if (emit_r.valid && emit_r.ctrl && emit_r.kind == TOK_NAL_START) bit_pos_r <= '0;
      if (emit_r.valid && !emit_r.ctrl) begin
        bit_pos_r <= bit_pos_r + 3'(emit_r.len);
        if (emit_r.counted) mb_bits_r <= mb_bits_r + 16'(emit_r.len);
      end
      if (emit_r.valid && emit_r.ctrl && emit_r.kind == TOK_PCM_ALIGN) begin
        bit_pos_r <= '0;
        mb_bits_r <= mb_bits_r + 16'(3'd0 - bit_pos_r);
      end
    end
  end

  // Token packer
  logic      [63:0] acc_r;
  logic      [ 6:0] fill_r;
  tok_kind_e        ctrl_kind_r;
  logic      [ 7:0] ctrl_value_r;
  pv_token_t        tok_nxt;
  logic      [63:0] acc_nxt;
  logic      [ 6:0] fill_nxt;

  always_comb begin
    logic [6:0] fill_left;
    tok_nxt  = '0;
    acc_nxt  = acc_r;
    fill_nxt = fill_r;
    if (fill_r >= 7'd32) begin
      tok_nxt.valid = 1'b1;
      tok_nxt.kind = TOK_RAW;
      tok_nxt.nbits = 6'd32;
      tok_nxt.value = acc_r[63:32];
      acc_nxt = {acc_r[31:0], 32'd0};
      fill_nxt = fill_r - 7'd32;
    end else if (ctrl_pend_r && fill_r != '0) begin
      tok_nxt.valid = 1'b1;
      tok_nxt.kind = TOK_RAW;
      tok_nxt.nbits = 6'(fill_r);
      tok_nxt.value = acc_r[63:32] >> (7'd32 - fill_r);
      acc_nxt = '0;
      fill_nxt = '0;
    end else if (ctrl_pend_r) begin
      tok_nxt.valid = 1'b1;
      tok_nxt.kind  = ctrl_kind_r;
      tok_nxt.value = 32'(ctrl_value_r);
    end
    fill_left = fill_nxt;
    if (emit_r.valid && !emit_r.ctrl) begin
      acc_nxt  = acc_nxt | ({31'd0, emit_r.value} << (emit_r.lead - fill_left));
      fill_nxt = fill_left + 7'(emit_r.len);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r <= '0;
      fill_r <= '0;
      ctrl_pend_r <= 1'b0;
      o_tok <= '0;
    end else begin
      acc_r  <= acc_nxt;
      fill_r <= fill_nxt;
      o_tok  <= tok_nxt;
      if (ctrl_pend_r && fill_r == '0) ctrl_pend_r <= 1'b0;
      if (emit_r.valid && emit_r.ctrl) ctrl_pend_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit_r.valid && emit_r.ctrl) begin
      ctrl_kind_r  <= emit_r.kind;
      ctrl_value_r <= emit_r.ctrl_value;
    end
  end

  // Slot completion at a fixed cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done <= 1'b0;
      o_mb_bits_valid <= 1'b0;
      o_mb_bits <= '0;
    end else begin
      o_done <= mb_active_r && (i_slot_cycle == DONE_CYCLE);
      o_mb_bits_valid <= mb_active_r && (i_slot_cycle == DONE_CYCLE);
      if (mb_active_r && i_slot_cycle == DONE_CYCLE) o_mb_bits <= mb_bits_r;
    end
  end

`ifndef SYNTHESIS
  // Budget and packer checks
  property p_mb_inside_slot;
    @(posedge i_clk) disable iff (!i_rst_n)
      (mb_active_r && i_slot_cycle == DONE_CYCLE) |-> (mb_finished_r && state_r == ST_IDLE && !emit_r.valid && !ctrl_pend_r);
  endproperty
  assert property (p_mb_inside_slot);

  property p_fill_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) fill_r <= 7'd64;
  endproperty
  assert property (p_fill_bounded);

  property p_code_width;
    @(posedge i_clk) disable iff (!i_rst_n) (code_valid && !code_ctrl) |-> (code_len <= 6'd33);
  endproperty
  assert property (p_code_width);

  property p_no_code_while_flushing;
    @(posedge i_clk) disable iff (!i_rst_n) emit_r.valid |-> !ctrl_pend_r;
  endproperty
  assert property (p_no_code_while_flushing);

  property p_mvd_settled;
    @(posedge i_clk) disable iff (!i_rst_n) (state_r == ST_MB_MVD_X) |-> $past(
        nb_ready_r, 3
    );
  endproperty
  assert property (p_mvd_settled);
`endif

endmodule
