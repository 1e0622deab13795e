// CABAC bin count of the S3 macroblock
module pv_intra_bins
  import pv_pkg::*;
  import pv_s3_pkg::*;
  import pv_syn_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // Only the picture width and a few frame and strobe fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  pv_cfg_t               i_cfg,
    input  pv_frame_t             i_frame,
    input  pv_strobe_t            i_s3,
    /* verilator lint_on UNUSEDSIGNAL */
    input  slot_cycle_t           i_slot_cycle,
    // Macroblock as S3 chose it, before promotion and the I_PCM fallback
    input  mb_kind_e              i_kind,
    input  sub_kind_e      [ 3:0] i_sub_kind,
    input  logic           [ 3:0] i_ref_idx,
    input  mv_t            [15:0] i_mv,
    input  logic           [ 1:0] i_chroma_mode,
    input  logic                  i_promotable,
    input  logic           [15:0] i_i4_hits,
    // Levels on their way to the coefficient buffer, and the final record
    input  pv_coef_wr_t           i_coef_wr,
    // Only the motion fields of the record are kept for the neighbours
    /* verilator lint_off UNUSEDSIGNAL */
    input  pv_mb_rec_t            i_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    output pv_coder_cost_t        o_cost,
    output logic                  o_fallback,
    output coder_cycles_t         o_bins,
    output coder_cycles_t         o_cycles,
    output coder_cycles_t         o_pcm_bins,
    output coder_cycles_t         o_pcm_cycles
);

  // Schedule inside the slot
  localparam int unsigned MVP_START_CYCLE = INTRA_CODE_CYCLE + 10;
  localparam int unsigned MVD_SUM_CYCLE = MVP_START_CYCLE + MAX_PARTS + 8;
  localparam int unsigned LEVEL_END_CYCLE = LEVEL_LAST_CYCLE + 1;
  localparam int unsigned GROUP_CYCLE = LEVEL_END_CYCLE + 4;
  localparam int unsigned RESIDUAL_CYCLE = GROUP_CYCLE + 1;
  localparam int unsigned TERMS_CYCLE = RESIDUAL_CYCLE + 1;
  localparam int unsigned HEADER_CYCLE = TERMS_CYCLE + 1;
  localparam int unsigned TOTAL_CYCLE = HEADER_CYCLE + 1;
  localparam int unsigned BLOCK_BITS_W = 10;
  localparam int unsigned GROUP_W = 15;

  if (MVD_SUM_CYCLE + 3 > TERMS_CYCLE || TOTAL_CYCLE + 2 > ESCAPE_COST_CYCLE) begin : g_cycle_check
    $error("bin count does not fit before the escape cost cycle");
  end

  // Slot state
  logic    active_r;
  mb_idx_t mb_idx_r;
  mb_col_t mb_col_r;
  logic    p_slice_r;
  logic    two_refs_r;
  logic    slice_first_r;
  logic    idr_first_r;
  logic    avail_left_r;
  logic    avail_up_r;
  logic    avail_up_right_r;
  logic    avail_up_left_r;
  qp_t     qp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) active_r <= 1'b0;
    else if (i_s3.start) active_r <= !i_s3.bubble;
  end

  always_ff @(posedge i_clk) begin
    if (i_s3.start) begin
      mb_idx_r         <= i_s3.mb_idx;
      qp_r             <= i_s3.qp;
      mb_col_r         <= i_s3.mb_col;
      p_slice_r        <= !i_frame.idr;
      two_refs_r       <= i_frame.num_refs_active == 2'd2;
      slice_first_r    <= i_s3.slice_first;
      idr_first_r      <= i_frame.idr && i_s3.mb_idx == '0;
      avail_left_r     <= i_s3.mb_col != '0;
      avail_up_r       <= !i_s3.slice_top;
      avail_up_right_r <= !i_s3.slice_top && (i_s3.mb_col + 1'b1) < i_cfg.mb_cols;
      avail_up_left_r  <= !i_s3.slice_top && i_s3.mb_col != '0;
    end
  end

  // Motion of one edge, the part of syn_edge_t that the predictors read
  typedef struct packed {
    logic       intra;
    logic [3:0] ref_idx;
    mv_t [3:0]  mv;
  } motion_edge_t;

  function automatic syn_edge_t widen(input motion_edge_t motion);
    syn_edge_t edge_out;
    edge_out         = '0;
    edge_out.intra   = motion.intra;
    edge_out.ref_idx = motion.ref_idx;
    edge_out.mv      = motion.mv;
    return edge_out;
  endfunction

  // Motion edges of the final records, bottom rows by column and the last right column
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic motion_edge_t bottom_edge(input pv_mb_rec_t rec);
    motion_edge_t edge_out;
    logic intra;
    intra = rec.kind > MB_P_8X8;
    edge_out = '0;
    edge_out.intra = intra;
    for (int i = 0; i < 4; i++) begin
      edge_out.ref_idx[i] = !intra && rec.ref_idx[2+i/2];
      edge_out.mv[i] = intra ? '0 : rec.mv[12+i];
    end
    return edge_out;
  endfunction

  function automatic syn_edge_t right_edge(input pv_mb_rec_t rec);
    syn_edge_t edge_out;
    logic intra;
    intra = rec.kind > MB_P_8X8;
    edge_out = '0;
    edge_out.intra = intra;
    for (int i = 0; i < 4; i++) begin
      edge_out.ref_idx[i] = !intra && rec.ref_idx[2*(i/2)+1];
      edge_out.mv[i] = intra ? '0 : rec.mv[4*i+3];
    end
    return edge_out;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  motion_edge_t neighbour_rd;
  syn_edge_t    up_r;
  syn_edge_t    up_right_r;
  syn_edge_t    up_left_r;
  syn_edge_t    up_left_next_r;
  syn_edge_t    left_r;
  logic         neighbour_rd_en;
  mb_col_t      neighbour_rd_col;

  assign neighbour_rd_en  = (i_s3.start && !i_s3.bubble)
                            || (active_r && i_slot_cycle == 1 && avail_up_right_r);
  assign neighbour_rd_col = i_s3.start ? i_s3.mb_col : mb_col_r + 1'b1;

  pv_ram_1r1w #(
      .WIDTH($bits(motion_edge_t)),
      .DEPTH(MAX_MB_COLS)
  ) u_motion (
      .i_clk    (i_clk),
      .i_wr_en  (i_rec.valid),
      .i_wr_addr(i_rec.mb_col),
      .i_wr_data(bottom_edge(i_rec)),
      .i_rd_en  (neighbour_rd_en),
      .i_rd_addr(neighbour_rd_col),
      .o_rd_data(neighbour_rd)
  );

  // Keep the upper-left edge before the left macroblock overwrites its column
  always_ff @(posedge i_clk) begin
    if (active_r && i_slot_cycle == 1) begin
      up_r           <= widen(neighbour_rd);
      up_left_r      <= up_left_next_r;
      up_left_next_r <= widen(neighbour_rd);
    end
    if (active_r && i_slot_cycle == 2) up_right_r <= widen(neighbour_rd);
    if (i_rec.valid) left_r <= right_edge(i_rec);
  end

  // Track QP_Y of the previous macroblock as the decoder derives it
  qp_t  qp_decoded_r;
  qp_t  qp_predicted;
  logic rec_codes_delta;

  assign qp_predicted = slice_first_r ? qp_r : qp_decoded_r;
  assign rec_codes_delta = i_rec.kind != MB_P_SKIP && i_rec.kind != MB_PCM
      && (i_rec.kind == MB_I16 || i_rec.cbp != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) qp_decoded_r <= '0;
    else if (i_rec.valid) qp_decoded_r <= rec_codes_delta ? i_rec.qp : qp_predicted;
  end

  // Bins of mb_qp_delta, its unary code plus the terminating bin
  logic signed [6:0] qp_delta_r;
  logic        [5:0] qp_bins_r;

  always_ff @(posedge i_clk) begin
    if (active_r && i_slot_cycle == 1) begin
      logic signed [6:0] diff;
      diff = 7'(qp_r) - 7'(qp_predicted);
      if (diff > 7'sd25) diff = diff - 7'sd52;
      else if (diff < -7'sd26) diff = diff + 7'sd52;
      qp_delta_r <= diff;
    end
    if (active_r && i_slot_cycle == 2) begin
      if (qp_delta_r > 0) qp_bins_r <= 6'({qp_delta_r, 1'b0});
      else qp_bins_r <= 6'({-qp_delta_r, 1'b0}) + 6'd1;
    end
  end

  // Take the macroblock as chosen, before its levels arrive
  mb_kind_e         kind_r;
  sub_kind_e [ 3:0] sub_kind_r;
  logic      [ 3:0] ref_idx_r;
  mv_t       [15:0] mv_r;
  logic      [ 1:0] chroma_mode_r;
  logic             promotable_r;
  logic      [15:0] i4_hits_r;
  logic             mvp_start;

  assign mvp_start = active_r && i_slot_cycle == slot_cycle_t'(MVP_START_CYCLE);

  always_ff @(posedge i_clk) begin
    if (active_r && i_slot_cycle == slot_cycle_t'(INTRA_CODE_CYCLE - 1)) begin
      kind_r        <= i_kind;
      sub_kind_r    <= i_sub_kind;
      ref_idx_r     <= i_ref_idx;
      mv_r          <= i_mv;
      chroma_mode_r <= i_chroma_mode;
      promotable_r  <= i_promotable;
      i4_hits_r     <= i_i4_hits;
    end
  end

  // Transform size of the macroblock as chosen
  // An inter macroblock takes the 8x8 transform wherever its partitions allow the flag
  logic xfm_inter;
  logic xfm_inter_r;
  logic xfm_8x8_r;

  always_comb begin
    case (i_kind)
      MB_P_16X16, MB_P_16X8, MB_P_8X16: xfm_inter = i_cfg.transform_8x8;
      MB_P_8X8: xfm_inter = i_cfg.transform_8x8 && (i_sub_kind == {4{SUB_8X8}});
      default: xfm_inter = 1'b0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (active_r && i_slot_cycle == slot_cycle_t'(INTRA_CODE_CYCLE - 1)) begin
      xfm_inter_r <= xfm_inter;
      xfm_8x8_r   <= xfm_inter || (i_kind == MB_I8);
    end
  end

  // Vector differences against the exact predictors
  logic                                       mvp_done;
  logic [PART_COUNT_W-1:0]                    part_count;
  logic [   MAX_PARTS-1:0][1:0][EG_ARG_W-1:0] mvd_code;

  pv_syn_mvp u_mvp (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (mvp_start),
      .i_kind          (kind_r),
      .i_sub_kind      (sub_kind_r),
      .i_ref_idx       (ref_idx_r),
      .i_mv            (mv_r),
      .i_avail_left    (avail_left_r),
      .i_avail_up      (avail_up_r),
      .i_avail_up_right(avail_up_right_r),
      .i_avail_up_left (avail_up_left_r),
      .i_left          (left_r),
      .i_up            (up_r),
      .i_up_right      (up_right_r),
      .i_up_left       (up_left_r),
      .o_done          (mvp_done),
      .o_part_count    (part_count),
      .o_mvd_code      (mvd_code)
  );

  // Bins of one mvd_l0 component from its signed Exp-Golomb code number
  function automatic logic [5:0] mvd_bins(input logic [EG_ARG_W-1:0] code);
    logic [EG_ARG_W-1:0] magnitude;
    logic [4:0] exponent;
    magnitude = (code + 1'b1) >> 1;
    if (magnitude == '0) return 6'd1;
    if (magnitude < EG_ARG_W'(9)) return 6'(magnitude) + 6'd2;
    exponent = '0;
    for (int b = 0; b < EG_ARG_W; b++) begin
      if (((magnitude - 1'b1) >> b) != '0) exponent = 5'(b);
    end
    return 6'd8 + {exponent, 1'b0};
  endfunction

  // Sum the vector difference bins of every partition in three steps
  logic [MAX_PARTS-1:0][1:0][5:0] mvd_part_r;
  logic [          3:0][8:0]      mvd_quarter_r;
  logic [          9:0]           mvd_total_r;

  always_ff @(posedge i_clk) begin
    if (active_r && i_slot_cycle == slot_cycle_t'(MVD_SUM_CYCLE)) begin
      for (int p = 0; p < MAX_PARTS; p++) begin
        for (int c = 0; c < 2; c++) begin
          mvd_part_r[p][c] <= (PART_COUNT_W'(p) < part_count) ? mvd_bins(mvd_code[p][c]) : '0;
        end
      end
    end
    if (active_r && i_slot_cycle == slot_cycle_t'(MVD_SUM_CYCLE + 1)) begin
      for (int q = 0; q < 4; q++) begin
        logic [8:0] sum;
        sum = '0;
        for (int p = 4 * q; p < 4 * q + 4; p++) begin
          sum = sum + 9'(mvd_part_r[p][0]) + 9'(mvd_part_r[p][1]);
        end
        mvd_quarter_r[q] <= sum;
      end
    end
    if (active_r && i_slot_cycle == slot_cycle_t'(MVD_SUM_CYCLE + 2)) begin
      mvd_total_r <= 10'(mvd_quarter_r[0]) + 10'(mvd_quarter_r[1])
          + 10'(mvd_quarter_r[2]) + 10'(mvd_quarter_r[3]);
    end
  end

  // Bins of one coefficient magnitude, sign included
  function automatic logic [5:0] level_bins(input logic [11:0] magnitude);
    logic [3:0] exponent;
    if (magnitude < 12'd15) return 6'(magnitude) + 6'd1;
    exponent = '0;
    for (int b = 0; b < 12; b++) begin
      if (((magnitude - 12'd14) >> b) != '0) exponent = 4'(b);
    end
    return 6'd16 + {1'b0, exponent, 1'b0};
  endfunction

  // Split each level into its flags, bins and fallback bound
  logic             level_valid_r;
  logic [ 4:0]      level_tag_r;
  logic [15:0]      level_nz_r;
  logic [15:0][5:0] level_bins_r;
  logic [15:0][5:0] level_bound_r;

  always_ff @(posedge i_clk) begin
    logic first_ac;
    if (!i_rst_n) level_valid_r <= 1'b0;
    else
      level_valid_r <= active_r && i_coef_wr.valid && i_coef_wr.blk < 5'd27
        && i_slot_cycle < slot_cycle_t'(LEVEL_END_CYCLE);
    level_tag_r <= i_coef_wr.blk;
    first_ac = i_coef_wr.blk >= 5'd19 || (i_coef_wr.blk < 5'd16 && kind_r == MB_I16);
    for (int k = 0; k < 16; k++) begin
      logic signed [15:0] level;
      logic [11:0] magnitude;
      level = $signed(i_coef_wr.level[k]);
      magnitude = level < 0 ? 12'(-level) : 12'(level);
      level_nz_r[k] <= level != 0 && !(k == 0 && first_ac);
      level_bins_r[k] <= level_bins(magnitude);
      level_bound_r[k] <= (magnitude > 12'd10) ? 6'd31 : 6'({magnitude[3:0], 1'b0}) + 6'd10;
    end
  end

  // Count the flags and levels of the block in two steps
  logic                         block_valid_r;
  logic [4:0]                   block_tag_r;
  logic                         block_any_r;
  logic [4:0]                   block_count_r;
  logic [3:0]                   block_last_r;
  logic [3:0][BLOCK_BITS_W-1:0] block_level_part_r;
  logic [3:0][BLOCK_BITS_W-1:0] block_bound_part_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) block_valid_r <= 1'b0;
    else block_valid_r <= level_valid_r;
    block_tag_r   <= level_tag_r;
    block_any_r   <= level_nz_r != '0;
    block_count_r <= 5'($countones(level_nz_r));
    block_last_r  <= '0;
    for (int k = 0; k < 16; k++) begin
      if (level_nz_r[k]) block_last_r <= 4'(k);
    end
    for (int q = 0; q < 4; q++) begin
      logic [BLOCK_BITS_W-1:0] count;
      logic [BLOCK_BITS_W-1:0] bound;
      count = '0;
      bound = '0;
      for (int k = 4 * q; k < 4 * q + 4; k++) begin
        if (level_nz_r[k]) begin
          count = count + BLOCK_BITS_W'(level_bins_r[k]);
          bound = bound + BLOCK_BITS_W'(level_bound_r[k]);
        end
      end
      block_level_part_r[q] <= count;
      block_bound_part_r[q] <= bound;
    end
  end

  // Bins of the block when it is coded, coded_block_flag included
  logic                    bins_valid_r;
  logic [             4:0] bins_tag_r;
  logic                    bins_any_r;
  logic [BLOCK_BITS_W-1:0] bins_block_r;
  logic [BLOCK_BITS_W-1:0] bins_bound_r;
  logic [             4:0] bins_count_r;
  logic [             3:0] bins_last_r;

  always_ff @(posedge i_clk) begin
    logic [3:0] first;
    logic [3:0] final_position;
    logic [BLOCK_BITS_W-1:0] flags;
    first = (block_tag_r >= 5'd19 || (block_tag_r < 5'd16 && kind_r == MB_I16)) ? 4'd1 : 4'd0;
    final_position = (block_tag_r == 5'd17 || block_tag_r == 5'd18) ? 4'd3 : 4'd15;
    if (block_last_r == final_position) begin
      flags = BLOCK_BITS_W'(final_position - first) + BLOCK_BITS_W'(block_count_r) - 1'b1;
    end else begin
      flags = BLOCK_BITS_W'(block_last_r - first) + 1'b1 + BLOCK_BITS_W'(block_count_r);
    end
    if (!i_rst_n) bins_valid_r <= 1'b0;
    else bins_valid_r <= block_valid_r;
    bins_tag_r   <= block_tag_r;
    bins_any_r   <= block_any_r;
    bins_block_r <= BLOCK_BITS_W'(1);
    if (block_any_r) begin
      bins_block_r <= 1'b1 + flags + block_level_part_r[0] + block_level_part_r[1]
          + block_level_part_r[2] + block_level_part_r[3];
    end
    bins_bound_r <= block_bound_part_r[0] + block_bound_part_r[1] + block_bound_part_r[2]
        + block_bound_part_r[3];

    // Keep the flags of an 8x8 part for its whole block, which has no coded_block_flag
    bins_count_r <= block_count_r;
    bins_last_r <= block_last_r;
    if (xfm_8x8_r && block_tag_r < 5'd16) begin
      bins_block_r <= block_level_part_r[0] + block_level_part_r[1] + block_level_part_r[2]
          + block_level_part_r[3];
    end
  end

  // Add the blocks into their coded_block_pattern groups
  logic [        3:0][GROUP_W-1:0] quadrant_bins_r;
  logic [        3:0]              quadrant_nz_r;
  logic [GROUP_W-1:0]              luma_dc_bins_r;
  logic [GROUP_W-1:0]              chroma_dc_bins_r;
  logic [GROUP_W-1:0]              chroma_ac_bins_r;
  logic                            chroma_dc_nz_r;
  logic                            chroma_ac_nz_r;
  logic [GROUP_W-1:0]              bound_r;
  logic [        3:0][        6:0] quadrant_count_r;
  logic [        3:0][        5:0] quadrant_last_r;

  always_ff @(posedge i_clk) begin
    if (i_s3.start) begin
      quadrant_bins_r  <= '0;
      quadrant_nz_r    <= '0;
      quadrant_count_r <= '0;
      quadrant_last_r  <= '0;
      luma_dc_bins_r   <= '0;
      chroma_dc_bins_r <= '0;
      chroma_ac_bins_r <= '0;
      chroma_dc_nz_r   <= 1'b0;
      chroma_ac_nz_r   <= 1'b0;
      bound_r          <= GROUP_W'(PCM_BOUND_BASE);
    end else if (bins_valid_r) begin
      bound_r <= bound_r + GROUP_W'(bins_bound_r);
      if (bins_tag_r < 5'd16) begin
        logic [1:0] quadrant;
        logic [5:0] last;
        quadrant = {bins_tag_r[3], bins_tag_r[1]};
        last = {bins_tag_r[1:0], bins_last_r};

        // Take the 8x8 block and part of an 8x8 entry, which luma8x8_entry places
        if (xfm_8x8_r) quadrant = bins_tag_r[3:2];
        quadrant_bins_r[quadrant] <= quadrant_bins_r[quadrant] + GROUP_W'(bins_block_r);
        if (bins_any_r) quadrant_nz_r[quadrant] <= 1'b1;

        // Place the last level of an 8x8 part at its position in the 64-level scan
        quadrant_count_r[quadrant] <= quadrant_count_r[quadrant] + 7'(bins_count_r);
        if (bins_any_r && last > quadrant_last_r[quadrant]) quadrant_last_r[quadrant] <= last;
      end else if (bins_tag_r == 5'd16) begin
        luma_dc_bins_r <= GROUP_W'(bins_block_r);
      end else if (bins_tag_r < 5'd19) begin
        chroma_dc_bins_r <= chroma_dc_bins_r + GROUP_W'(bins_block_r);
        if (bins_any_r) chroma_dc_nz_r <= 1'b1;
      end else begin
        chroma_ac_bins_r <= chroma_ac_bins_r + GROUP_W'(bins_block_r);
        if (bins_any_r) chroma_ac_nz_r <= 1'b1;
      end
    end else if (active_r && i_slot_cycle == slot_cycle_t'(GROUP_CYCLE) && xfm_8x8_r) begin
      // Add the significance map of each 8x8 block, with no flags after position 63
      for (int q = 0; q < 4; q++) begin
        if (quadrant_last_r[q] == 6'd63) begin
          quadrant_bins_r[q] <= quadrant_bins_r[q] + GROUP_W'(quadrant_count_r[q]) + GROUP_W'(62);
        end else begin
          quadrant_bins_r[q] <= quadrant_bins_r[q] + GROUP_W'(quadrant_count_r[q])
              + GROUP_W'(quadrant_last_r[q]) + GROUP_W'(1);
        end
      end
    end
  end

  // Derive coded_block_pattern, promotion and the fallback
  logic [3:0] cbp_luma_r;
  logic [1:0] cbp_chroma_r;
  logic       skip_r;
  logic       pcm_r;
  logic [4:0] i4_misses_r;

  always_ff @(posedge i_clk) begin
    if (active_r && i_slot_cycle == slot_cycle_t'(GROUP_CYCLE)) begin
      logic all_zero;
      all_zero = quadrant_nz_r == '0 && !chroma_dc_nz_r && !chroma_ac_nz_r;
      cbp_luma_r <= (kind_r == MB_I16) ? {4{quadrant_nz_r != '0}} : quadrant_nz_r;
      cbp_chroma_r <= chroma_ac_nz_r ? 2'd2 : (chroma_dc_nz_r ? 2'd1 : 2'd0);
      skip_r <= kind_r == MB_P_SKIP || (promotable_r && all_zero);
      pcm_r <= bound_r > GROUP_W'(PCM_BOUND_LIMIT);
      i4_misses_r <= 5'd16 - 5'($countones(i4_hits_r));

      // Read the hit of each 8x8 block at its upper-left 4x4 block
      if (kind_r == MB_I8) begin
        i4_misses_r <= 5'd4 - 5'(i4_hits_r[0]) - 5'(i4_hits_r[2]) - 5'(i4_hits_r[8])
            - 5'(i4_hits_r[10]);
      end
    end
  end

  // Residual bins of the coded groups
  logic [GROUP_W-1:0] luma_bins_r;
  logic [GROUP_W-1:0] chroma_bins_r;

  always_ff @(posedge i_clk) begin
    if (active_r && i_slot_cycle == slot_cycle_t'(RESIDUAL_CYCLE)) begin
      logic [GROUP_W-1:0] luma;
      luma = '0;
      for (int q = 0; q < 4; q++) begin
        if (cbp_luma_r[q]) luma = luma + quadrant_bins_r[q];
      end
      if (kind_r == MB_I16) luma = luma + luma_dc_bins_r;
      luma_bins_r   <= luma;
      chroma_bins_r <= '0;
      if (cbp_chroma_r != '0) chroma_bins_r <= chroma_dc_bins_r;
      if (cbp_chroma_r == 2'd2) chroma_bins_r <= chroma_dc_bins_r + chroma_ac_bins_r;
    end
  end

  // Bins of the macroblock layer outside the residual, as separate terms first.
  // The prediction term holds the mvd_l0 bins, or the Intra 4x4 mode bins.
  logic [        3:0] type_bins_r;
  logic [        3:0] sub_bins_r;
  logic [        3:0] ref_bins_r;
  logic [        9:0] prediction_bins_r;
  logic [        6:0] tail_bins_r;
  logic [GROUP_W-1:0] header_bins_r;
  logic [GROUP_W-1:0] residual_bins_r;

  always_ff @(posedge i_clk) begin
    if (active_r && i_slot_cycle == slot_cycle_t'(TERMS_CYCLE)) begin
      logic [3:0] sub_bins;
      logic [3:0] ref_bins;
      type_bins_r <= '0;
      sub_bins_r <= '0;
      ref_bins_r <= '0;
      prediction_bins_r <= '0;
      tail_bins_r <= '0;
      residual_bins_r <= '0;
      if (!skip_r && kind_r == MB_I16) begin
        type_bins_r <= 4'd6 + 4'(p_slice_r) + 4'(cbp_chroma_r != '0);
        tail_bins_r <= 7'(qp_bins_r)
            + ((chroma_mode_r == 2'd0) ? 7'd1 : ((chroma_mode_r == 2'd1) ? 7'd2 : 7'd3));
        residual_bins_r <= luma_bins_r + chroma_bins_r;
      end else if (!skip_r && (kind_r == MB_I4 || kind_r == MB_I8)) begin
        type_bins_r <= 4'd1 + 4'(p_slice_r) + 4'(i_cfg.transform_8x8);
        prediction_bins_r <= 10'd16 + 10'({i4_misses_r, 1'b0}) + 10'(i4_misses_r);
        if (kind_r == MB_I8)
          prediction_bins_r <= 10'd4 + 10'({i4_misses_r, 1'b0}) + 10'(i4_misses_r);
        tail_bins_r <= ((chroma_mode_r == 2'd0) ? 7'd6 : ((chroma_mode_r == 2'd1) ? 7'd7 : 7'd8))
            + 7'(cbp_chroma_r != '0)
            + ((cbp_luma_r != '0 || cbp_chroma_r != '0) ? 7'(qp_bins_r) : '0);
        residual_bins_r <= luma_bins_r + chroma_bins_r;
      end else if (!skip_r) begin
        sub_bins = '0;
        if (kind_r == MB_P_8X8) begin
          for (int q = 0; q < 4; q++) begin
            case (sub_kind_r[q])
              SUB_8X8: sub_bins = sub_bins + 4'd1;
              SUB_8X4: sub_bins = sub_bins + 4'd2;
              default: sub_bins = sub_bins + 4'd3;
            endcase
          end
        end
        case (kind_r)
          MB_P_16X8: ref_bins = 4'd2 + 4'(ref_idx_r[0]) + 4'(ref_idx_r[2]);
          MB_P_8X16: ref_bins = 4'd2 + 4'(ref_idx_r[0]) + 4'(ref_idx_r[1]);
          MB_P_8X8:  ref_bins = 4'd4 + 4'($countones(ref_idx_r));
          default:   ref_bins = 4'd1 + 4'(ref_idx_r[0]);
        endcase
        type_bins_r <= 4'd3;
        sub_bins_r <= sub_bins;
        ref_bins_r <= two_refs_r ? ref_bins : '0;
        prediction_bins_r <= mvd_total_r;
        tail_bins_r <= 7'd5 + 7'(cbp_chroma_r != '0)
            + ((cbp_luma_r != '0 || cbp_chroma_r != '0) ? 7'(qp_bins_r) : '0)
            + 7'(xfm_inter_r && cbp_luma_r != '0);
        residual_bins_r <= luma_bins_r + chroma_bins_r;
      end
    end
    if (active_r && i_slot_cycle == slot_cycle_t'(HEADER_CYCLE)) begin
      header_bins_r <= GROUP_W'(p_slice_r) + GROUP_W'(1) + GROUP_W'(type_bins_r)
          + GROUP_W'(sub_bins_r) + GROUP_W'(ref_bins_r) + GROUP_W'(prediction_bins_r)
          + GROUP_W'(tail_bins_r);
    end
  end

  // Total bins and coder cycles, as coded and as I_PCM
  coder_cycles_t bins_r;
  coder_cycles_t cycles_r;
  coder_cycles_t pcm_bins_r;
  coder_cycles_t pcm_cycles_r;

  always_ff @(posedge i_clk) begin
    if (active_r && i_slot_cycle == slot_cycle_t'(TOTAL_CYCLE)) begin
      coder_cycles_t fixed;
      coder_cycles_t pcm_bins;
      fixed = (slice_first_r ? coder_cycles_t'(SLICE_START_CYCLES) : '0)
          + (idr_first_r ? coder_cycles_t'(IDR_START_CYCLES) : '0);
      pcm_bins = p_slice_r ? coder_cycles_t'(5) : coder_cycles_t'(3);
      pcm_bins_r   <= pcm_bins;
      pcm_cycles_r <= pcm_bins + fixed + coder_cycles_t'(PCM_SAMPLE_CYCLES);
      if (pcm_r) begin
        bins_r   <= pcm_bins;
        cycles_r <= pcm_bins + fixed + coder_cycles_t'(PCM_SAMPLE_CYCLES);
      end else begin
        bins_r   <= coder_cycles_t'(header_bins_r) + coder_cycles_t'(residual_bins_r);
        cycles_r <= coder_cycles_t'(header_bins_r) + coder_cycles_t'(residual_bins_r) + fixed;
      end
    end
  end

  // Send the cost at its fixed cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cost <= '0;
    end else begin
      o_cost.valid  <= active_r && i_slot_cycle == slot_cycle_t'(ESCAPE_COST_CYCLE - 1);
      o_cost.mb_idx <= mb_idx_r;
      o_cost.cycles <= cycles_r;
    end
  end

  assign o_fallback   = pcm_r;
  assign o_bins       = bins_r;
  assign o_cycles     = cycles_r;
  assign o_pcm_bins   = pcm_bins_r;
  assign o_pcm_cycles = pcm_cycles_r;

`ifndef SYNTHESIS
  // The predictors are ready before the vector bins are added
  a_mvp_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active_r && i_slot_cycle == slot_cycle_t'(MVD_SUM_CYCLE) |-> mvp_done);

  // Every level of the macroblock is counted before the groups are closed
  a_levels_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active_r && i_coef_wr.valid && i_coef_wr.blk < 5'd27 && i_slot_cycle < slot_cycle_t'(ESCAPE_COST_CYCLE)
        |-> i_slot_cycle < slot_cycle_t'(LEVEL_END_CYCLE));

  // The wrapped mb_qp_delta stays inside the range of the standard
  a_qp_delta_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active_r && i_slot_cycle == 2 |-> qp_delta_r >= -7'sd26 && qp_delta_r <= 7'sd25);

  // The previous record lands before mb_qp_delta is predicted from it
  a_record_after_delta :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rec.valid |-> i_slot_cycle > 2);

  // The cost leaves once per macroblock at its fixed cycle
  a_cost_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cost.valid |-> i_slot_cycle == slot_cycle_t'(ESCAPE_COST_CYCLE) && active_r);
`endif

endmodule
