// CABAC macroblock layer
module pv_syn_cabac
  import pv_pkg::*;
  import pv_syn_pkg::*;
  import pv_cabac_pkg::*;
(
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  logic                                              i_start,
    // The record is kept whole, though only the fields that reach the syntax are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  pv_mb_rec_t                                        i_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                              i_p_slice,
    input  logic                                              i_two_refs,
    input  mb_col_t                                           i_mb_col,
    input  logic                                              i_avail_left,
    input  logic                                              i_avail_up,
    input  logic                                              i_left_i4,
    input  logic                                              i_up_i4,
    input  logic       [            15:0][ 3:0]               i_i4_code,
    input  logic                                              i_transform_mode,
    input  logic       [             3:0][ 3:0]               i_i8_code,
    input  logic                                              i_pack_idle,
    input  logic                                              i_mvp_done,
    input  logic       [PART_COUNT_W-1:0]                     i_part_count,
    input  logic       [   MAX_PARTS-1:0][ 1:0][EG_ARG_W-1:0] i_mvd_code,
    input  logic                                              i_slice_open,
    input  qp_t                                               i_slice_qp,
    input  logic                                              i_slice_close,
    output logic                                              o_rd_en,
    output logic       [             4:0]                     o_rd_entry,
    input  logic       [            15:0][15:0]               i_rd_data,
    output pv_token_t                                         o_tok,
    output logic                                              o_done
);

  localparam int unsigned NB_DEPTH = 128;
  localparam int unsigned NB_W = $bits(syn_cabac_edge_t);
  localparam int unsigned ADDR_W = $clog2(NB_DEPTH);
  localparam int unsigned BLOCKS = 27;
  localparam logic [ABS_MVD_W-1:0] ABS_MVD_MAX = '1;

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_WAIT,
    ST_NB_READ,
    ST_NB_WAIT,
    ST_TERM,
    ST_SKIP,
    ST_TYPE,
    ST_SUB_TYPE,
    ST_I4_MODE,
    ST_XFM,
    ST_REF,
    ST_MVD_X,
    ST_MVD_Y,
    ST_CHROMA,
    ST_CBP,
    ST_QP,
    ST_SCAN,
    ST_SCAN_END,
    ST_BLK_READ,
    ST_BLK_WAIT,
    ST_BLK,
    ST_COEF,
    ST_PCM_ALIGN,
    ST_PCM_READ,
    ST_PCM_WAIT,
    ST_PCM_DATA,
    ST_PCM_INIT,
    ST_DONE
  } state_e;

  state_e                                     state_r;
  logic                                       term_pend_r;
  logic                                       qp_nonzero_r;
  logic                                       prev_qp_nonzero_r;
  qp_t                                        qp_prev_r;
  qp_t                                        slice_qp_r;
  logic            [ 3:0]                     index_r;
  logic            [ 3:0]                     step_r;
  logic            [ 4:0]                     block_r;
  logic            [ 2:0]                     scan_r;
  logic            [ 1:0]                     part_r;
  logic            [ 3:0]                     part_nz_r;
  logic            [ 6:0]                     block_count_r;
  logic                                       part_next_r;
  logic            [ 4:0]                     pcm_entry_r;
  logic            [ 1:0]                     pcm_part_r;
  syn_cabac_edge_t                            up_r;
  syn_cabac_edge_t                            left_r;

  // Current macroblock state
  logic            [15:0]                     cur_luma_cbf_r;
  logic                                       cur_luma_dc_cbf_r;
  logic            [ 1:0]                     cur_chroma_dc_cbf_r;
  logic            [ 1:0][3:0]                cur_chroma_ac_cbf_r;
  logic            [15:0][1:0][ABS_MVD_W-1:0] cur_abs_mvd_r;

  // Macroblock kind
  logic                                       intra_mb;
  logic                                       pcm_mb;
  logic                                       skip_mb;
  logic                                       i16_mb;
  logic                                       i4_mb;
  logic                                       i8_mb;
  logic                                       nxn_mb;
  logic                                       sub_mb;
  logic            [ 1:0]                     cbp_chroma;

  assign i16_mb = (i_rec.kind == MB_I16);
  assign pcm_mb = (i_rec.kind == MB_PCM);
  assign i4_mb = (i_rec.kind == MB_I4);
  assign i8_mb = (i_rec.kind == MB_I8);
  assign nxn_mb = i4_mb || i8_mb;
  assign intra_mb = i16_mb || nxn_mb || pcm_mb;
  assign skip_mb = (i_rec.kind == MB_P_SKIP);
  assign sub_mb = (i_rec.kind == MB_P_8X8);
  assign cbp_chroma = i_rec.cbp[5:4];

  // Neighbour entries, unavailable ones read as zero
  syn_cabac_edge_t left;
  syn_cabac_edge_t up;

  assign left = i_avail_left ? left_r : '0;
  assign up   = i_avail_up ? up_r : '0;

  // Transform size of the macroblock
  // The inter flag is coded only with luma residual and no partition below 8x8
  logic xfm_inter_coded;
  logic xfm_8x8;
  logic xfm_bit;
  logic [1:0] xfm_inc;

  assign xfm_inter_coded = i_transform_mode && !intra_mb && !skip_mb && (i_rec.cbp[3:0] != '0)
      && (!sub_mb || (i_rec.sub_kind == {4{SUB_8X8}}));
  assign xfm_bit = intra_mb ? i8_mb : i_rec.transform_8x8;
  assign xfm_8x8 = i8_mb || (xfm_inter_coded && i_rec.transform_8x8);
  assign xfm_inc = 2'(left.transform_8x8) + 2'(up.transform_8x8);

  // Derive mb_type and mb_qp_delta
  logic        [ 4:0] mb_type;
  logic signed [15:0] qp_delta;

  always_comb begin
    logic signed [7:0] diff;
    diff = 8'(i_rec.qp) - 8'(qp_prev_r);
    if (diff > 8'sd25) diff = diff - 8'sd52;
    else if (diff < -8'sd26) diff = diff + 8'sd52;
    qp_delta = 16'(diff);
    if (pcm_mb) mb_type = 5'd25;
    else if (nxn_mb) mb_type = 5'd0;
    else if (i16_mb) begin
      mb_type = 5'd1 + 5'(i_rec.i16_mode) + 5'(4 * cbp_chroma)
          + ((i_rec.cbp[3:0] != '0) ? 5'd12 : 5'd0);
    end else mb_type = 5'(i_rec.kind) - 5'd1;
  end

  // Partition of the current reference or vector step
  // The prediction direction of the partition is only read by the predictor unit
  /* verilator lint_off UNUSEDSIGNAL */
  syn_part_t       part;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [1:0] part_x;
  logic      [1:0] part_y;
  logic      [2:0] part_height;
  logic      [3:0] step_next;
  logic      [1:0] ref_count;

  always_comb begin
    part   = part_of(i_rec.kind, i_rec.sub_kind, step_r);
    part_x = part.x;
    part_y = part.y;
    case (i_rec.kind)
      MB_P_16X8: part_height = 3'd2;
      MB_P_8X8: begin
        case (i_rec.sub_kind[step_r[3:2]])
          SUB_8X4, SUB_4X4: part_height = 3'd1;
          default: part_height = 3'd2;
        endcase
      end
      default:   part_height = 3'd4;
    endcase

    // Place a reference step on its partition, one per quadrant for P_8x8
    if (state_r == ST_REF) begin
      case (i_rec.kind)
        MB_P_16X8: begin
          part_x = 2'd0;
          part_y = {index_r[0], 1'b0};
        end
        MB_P_8X16: begin
          part_x = {index_r[0], 1'b0};
          part_y = 2'd0;
        end
        MB_P_8X8: begin
          part_x = {index_r[0], 1'b0};
          part_y = {index_r[1], 1'b0};
        end
        default: begin
          part_x = 2'd0;
          part_y = 2'd0;
        end
      endcase
    end

    // Jump over the unused steps of a P_8x8 quadrant
    step_next = step_r + 4'd1;
    if (sub_mb) begin
      case (i_rec.sub_kind[step_r[3:2]])
        SUB_8X8: step_next = {step_r[3:2] + 2'd1, 2'd0};
        SUB_8X4, SUB_4X8: if (step_r[0]) step_next = {step_r[3:2] + 2'd1, 2'd0};
        default: step_next = step_r + 4'd1;
      endcase
    end

    case (i_rec.kind)
      MB_P_16X8, MB_P_8X16: ref_count = 2'd1;
      MB_P_8X8: ref_count = 2'd3;
      default: ref_count = 2'd0;
    endcase
  end

  // Reference index and vector difference of the step
  logic        [EG_ARG_W-1:0] mvd_code;
  logic        [EG_ARG_W-1:0] mvd_abs;
  logic signed [        15:0] mvd_value;
  logic                       ref_bit;

  always_comb begin
    mvd_code  = i_mvd_code[index_r][state_r==ST_MVD_Y];
    mvd_abs   = (mvd_code + EG_ARG_W'(1)) >> 1;
    mvd_value = mvd_code[0] ? 16'(mvd_abs) : -16'(mvd_abs);
    ref_bit   = i_rec.ref_idx[{part_y[1], part_x[1]}];
  end

  // Context increments of the macroblock elements
  logic [ 1:0] skip_inc;
  logic [ 1:0] type_inc;
  logic [ 1:0] chroma_inc;
  logic [ 1:0] ref_inc;
  logic [ 1:0] mvd_inc;
  logic [11:0] cbp_inc;

  always_comb begin
    logic ref_a;
    logic ref_b;
    logic [ABS_MVD_W:0] mvd_sum;
    logic component;
    logic [3:0] luma_flag_a;
    logic [3:0] luma_flag_b;
    logic [1:0][1:0] chroma_flag;
    skip_inc   = 2'(i_avail_left && !left.skip) + 2'(i_avail_up && !up.skip);
    type_inc   = 2'(i_avail_left && !i_left_i4) + 2'(i_avail_up && !i_up_i4);
    chroma_inc = 2'(left.chroma_pred) + 2'(up.chroma_pred);

    // Compare ref_idx_l0 of the left and upper 8x8 blocks with 0
    if (part_x != '0) ref_a = i_rec.ref_idx[{part_y[1], 1'b0}];
    else ref_a = left.ref_above_zero[part_y[1]];
    if (part_y != '0) ref_b = i_rec.ref_idx[{1'b0, part_x[1]}];
    else ref_b = up.ref_above_zero[part_x[1]];
    ref_inc   = {ref_b, ref_a};

    // Sum the absolute differences of the left and upper 4x4 blocks
    component = (state_r == ST_MVD_Y);
    mvd_sum   = '0;
    if (part_x != '0) mvd_sum += (ABS_MVD_W + 1)'(cur_abs_mvd_r[{part_y, part_x-2'd1}][component]);
    else mvd_sum += (ABS_MVD_W + 1)'(left.abs_mvd[part_y][component]);
    if (part_y != '0) mvd_sum += (ABS_MVD_W + 1)'(cur_abs_mvd_r[{part_y-2'd1, part_x}][component]);
    else mvd_sum += (ABS_MVD_W + 1)'(up.abs_mvd[part_x][component]);
    if (mvd_sum < (ABS_MVD_W + 1)'(3)) mvd_inc = 2'd0;
    else if (mvd_sum <= (ABS_MVD_W + 1)'(32)) mvd_inc = 2'd1;
    else mvd_inc = 2'd2;

    // Luma bins of coded_block_pattern
    luma_flag_a[0] = i_avail_left && !left.pcm && !left.cbp[1];
    luma_flag_b[0] = i_avail_up && !up.pcm && !up.cbp[2];
    luma_flag_a[1] = !i_rec.cbp[0];
    luma_flag_b[1] = i_avail_up && !up.pcm && !up.cbp[3];
    luma_flag_a[2] = i_avail_left && !left.pcm && !left.cbp[3];
    luma_flag_b[2] = !i_rec.cbp[0];
    luma_flag_a[3] = !i_rec.cbp[2];
    luma_flag_b[3] = !i_rec.cbp[1];

    // Chroma bins of coded_block_pattern
    chroma_flag[0][0] = left.pcm || (left.cbp[5:4] != '0);
    chroma_flag[0][1] = up.pcm || (up.cbp[5:4] != '0);
    chroma_flag[1][0] = left.pcm || (left.cbp[5:4] == 2'd2);
    chroma_flag[1][1] = up.pcm || (up.cbp[5:4] == 2'd2);
    for (int b8 = 0; b8 < 4; b8++) cbp_inc[2*b8+:2] = {luma_flag_b[b8], luma_flag_a[b8]};
    cbp_inc[9:8]   = chroma_flag[0];
    cbp_inc[11:10] = chroma_flag[1];
  end

  // Residual blocks in coding order: luma DC, 16 luma, two chroma DC, eight chroma AC
  logic [BLOCKS-1:0] coded_blocks;
  logic [BLOCKS-1:0] later_blocks;
  logic [       4:0] first_block;
  logic [       4:0] next_block;
  logic              more_blocks;

  always_comb begin
    coded_blocks = '0;
    coded_blocks[0] = i16_mb;
    for (int i = 0; i < 16; i++) coded_blocks[1+i] = i_rec.cbp[i/4] && (!xfm_8x8 || i % 4 == 0);
    coded_blocks[18:17] = {2{cbp_chroma != '0}};
    coded_blocks[26:19] = {8{cbp_chroma == 2'd2}};
    later_blocks = coded_blocks & ~((BLOCKS'(2) << block_r) - BLOCKS'(1));
    first_block = '0;
    next_block = '0;
    for (int i = BLOCKS - 1; i >= 0; i--) begin
      if (coded_blocks[i]) first_block = 5'(i);
      if (later_blocks[i]) next_block = 5'(i);
    end
    more_blocks = (later_blocks != '0);
  end

  // Entry, category and neighbours of the current block
  logic       [4:0] block_entry;
  cabac_cat_e       block_cat;
  logic             block_ac;
  logic       [3:0] luma_block;
  logic             chroma_component;
  logic       [1:0] chroma_block;
  logic       [1:0] cbf_inc;

  always_comb begin
    logic [1:0] x4;
    logic [1:0] y4;
    logic cbf_a;
    logic cbf_b;
    logic [3:0] coding_index;
    coding_index = 4'(block_r - 5'd1);
    luma_block = {coding_index[3], coding_index[1], coding_index[2], coding_index[0]};
    x4 = luma_block[1:0];
    y4 = luma_block[3:2];
    chroma_component = (block_r >= 5'd23) || (block_r == 5'd18);
    chroma_block = 2'(block_r - 5'd19);
    block_ac = 1'b0;

    // An unavailable neighbour counts as coded in an intra macroblock
    if (block_r == 5'd0) begin
      block_entry = 5'd16;
      block_cat = CAT_LUMA_DC;
      cbf_a = i_avail_left ? left.luma_dc_cbf : intra_mb;
      cbf_b = i_avail_up ? up.luma_dc_cbf : intra_mb;
    end else if (block_r <= 5'd16 && xfm_8x8) begin
      // Read an 8x8 block in four parts, which carry no coded_block_flag
      block_entry = {
        1'b0, luma8x8_entry(coding_index[3:2], (state_r == ST_SCAN) ? scan_r[1:0] : part_r)
      };
      block_cat = CAT_LUMA_8X8;
      cbf_a = 1'b0;
      cbf_b = 1'b0;
    end else if (block_r <= 5'd16) begin
      block_entry = {1'b0, luma_block};
      block_cat = i16_mb ? CAT_LUMA_AC : CAT_LUMA_4X4;
      block_ac = i16_mb;
      if (x4 != '0) cbf_a = cur_luma_cbf_r[luma_block-4'd1];
      else cbf_a = i_avail_left ? left.luma_cbf[y4] : intra_mb;
      if (y4 != '0) cbf_b = cur_luma_cbf_r[luma_block-4'd4];
      else cbf_b = i_avail_up ? up.luma_cbf[x4] : intra_mb;
    end else if (block_r <= 5'd18) begin
      block_entry = block_r;
      block_cat = CAT_CHROMA_DC;
      cbf_a = i_avail_left ? left.chroma_dc_cbf[chroma_component] : intra_mb;
      cbf_b = i_avail_up ? up.chroma_dc_cbf[chroma_component] : intra_mb;
    end else begin
      block_entry = block_r;
      block_cat = CAT_CHROMA_AC;
      block_ac = 1'b1;
      if (chroma_block[0]) cbf_a = cur_chroma_ac_cbf_r[chroma_component][chroma_block-2'd1];
      else cbf_a = i_avail_left ? left.chroma_ac_cbf[chroma_component][chroma_block[1]] : intra_mb;
      if (chroma_block[1]) cbf_b = cur_chroma_ac_cbf_r[chroma_component][chroma_block-2'd2];
      else cbf_b = i_avail_up ? up.chroma_ac_cbf[chroma_component][chroma_block[0]] : intra_mb;
    end
    cbf_inc = {cbf_b, cbf_a};
  end

  // Levels of the current block
  logic [15:0][15:0] levels_r;
  logic [15:0]       level_mask_r;
  logic [15:0]       level_mask;
  logic [ 4:0]       level_count;
  logic [ 3:0]       level_pos;
  logic [15:0]       level_rest;

  always_comb begin
    level_mask = '0;
    for (int k = 0; k < 16; k++) begin
      level_mask[k] = (i_rd_data[k] != '0) && !(block_ac && k == 0)
          && !(block_cat == CAT_CHROMA_DC && k >= 4);
    end
    level_count = '0;
    for (int k = 0; k < 16; k++) level_count += 5'(level_mask_r[k]);
    level_pos = '0;
    for (int k = 15; k >= 0; k--) begin
      if (level_mask_r[k]) level_pos = 4'(k);
    end
    level_rest = level_mask_r & ~(16'd1 << level_pos);
  end

  // Parts of an 8x8 block after the current one that hold levels
  logic [3:0] part_later;
  logic [1:0] part_first;
  logic [1:0] part_after;
  logic       block_last;

  always_comb begin
    part_later = part_nz_r & ~((4'd2 << part_r) - 4'd1);
    part_first = '0;
    part_after = '0;
    for (int k = 3; k >= 0; k--) begin
      if (part_nz_r[k]) part_first = 2'(k);
      if (part_later[k]) part_after = 2'(k);
    end
    block_last = (level_rest == '0) && !(block_cat == CAT_LUMA_8X8 && part_later != '0);
  end

  // Token of the current state
  pv_token_t tok_nxt;
  logic      emit;

  always_comb begin
    tok_nxt = '0;
    tok_nxt.valid = 1'b1;
    tok_nxt.kind = TOK_CABAC_SE;
    case (state_r)
      ST_TERM: begin
        tok_nxt.kind = TOK_CABAC_TERM;
      end
      ST_SKIP: begin
        tok_nxt.aux   = 8'(SE_MB_SKIP);
        tok_nxt.value = {14'd0, skip_inc, 15'd0, skip_mb};
      end
      ST_TYPE: begin
        if (!i_p_slice) begin
          tok_nxt.aux   = 8'(SE_MB_TYPE_I);
          tok_nxt.value = {14'd0, type_inc, 11'd0, mb_type};
        end else begin
          tok_nxt.aux   = 8'(SE_MB_TYPE_P);
          tok_nxt.value = intra_mb ? 32'(mb_type) + 32'd5 : 32'(mb_type);
        end
      end
      ST_SUB_TYPE: begin
        tok_nxt.aux   = 8'(SE_SUB_MB_TYPE);
        tok_nxt.value = 32'(i_rec.sub_kind[index_r[1:0]]);
      end
      ST_REF: begin
        tok_nxt.aux   = 8'(SE_REF_IDX);
        tok_nxt.value = {14'd0, ref_inc, 15'd0, ref_bit};
      end
      ST_MVD_X, ST_MVD_Y: begin
        tok_nxt.valid = i_mvp_done;
        tok_nxt.aux   = (state_r == ST_MVD_Y) ? 8'(SE_MVD_Y) : 8'(SE_MVD_X);
        tok_nxt.value = {14'd0, mvd_inc, mvd_value};
      end
      ST_I4_MODE: begin
        tok_nxt.aux   = 8'(SE_INTRA_MODE);
        tok_nxt.value = i_i4_code[index_r][3] ? 32'd1 : {28'd0, i_i4_code[index_r][2:0], 1'b0};
        if (i8_mb && i_i8_code[index_r[1:0]][3]) tok_nxt.value = 32'd1;
        else if (i8_mb) tok_nxt.value = {28'd0, i_i8_code[index_r[1:0]][2:0], 1'b0};
      end
      ST_XFM: begin
        tok_nxt.aux   = 8'(SE_TRANSFORM_8X8);
        tok_nxt.value = {14'd0, xfm_inc, 15'd0, xfm_bit};
      end
      ST_CHROMA: begin
        tok_nxt.aux   = 8'(SE_CHROMA_MODE);
        tok_nxt.value = {14'd0, chroma_inc, 14'd0, i_rec.chroma_mode};
      end
      ST_CBP: begin
        tok_nxt.aux   = 8'(SE_CBP);
        tok_nxt.value = {4'd0, cbp_inc, 10'd0, i_rec.cbp};
      end
      ST_QP: begin
        tok_nxt.aux   = 8'(SE_QP_DELTA);
        tok_nxt.value = {15'd0, prev_qp_nonzero_r, qp_delta};
      end
      ST_BLK: begin
        tok_nxt.kind = TOK_CABAC_BLOCK;
        tok_nxt.value[2:0] = block_cat;
        tok_nxt.value[BLOCK_CBF] = (level_count != '0);
        tok_nxt.value[BLOCK_INC_LSB+:2] = cbf_inc;
        tok_nxt.value[BLOCK_CBF_CODED] = 1'b1;
        tok_nxt.value[14:8] = 7'(level_count);
        if (block_cat == CAT_LUMA_8X8) begin
          tok_nxt.value[BLOCK_CBF_CODED] = 1'b0;
          tok_nxt.value[14:8] = block_count_r;
        end
      end
      ST_COEF: begin
        tok_nxt.kind = TOK_CABAC_COEF;
        tok_nxt.value[15:0] = levels_r[level_pos];
        tok_nxt.value[COEF_POS_LSB+:6] = 6'(level_pos) - 6'(block_ac);
        if (block_cat == CAT_LUMA_8X8) tok_nxt.value[COEF_POS_LSB+:6] = {part_r, level_pos};
        tok_nxt.aux[COEF_LAST] = block_last;
      end
      ST_PCM_ALIGN: begin
        tok_nxt.kind = TOK_PCM_ALIGN;
      end
      ST_PCM_DATA: begin
        tok_nxt.kind = TOK_RAW;
        tok_nxt.nbits = 6'd32;
        tok_nxt.value = {
          levels_r[4*pcm_part_r][7:0],
          levels_r[4*pcm_part_r+1][7:0],
          levels_r[4*pcm_part_r+2][7:0],
          levels_r[4*pcm_part_r+3][7:0]
        };
      end
      ST_PCM_INIT: begin
        tok_nxt.kind = TOK_CABAC_INIT;
        tok_nxt.value[INIT_QP_LSB+:6] = 6'(slice_qp_r);
        tok_nxt.value[INIT_I_SLICE] = !i_p_slice;
        tok_nxt.value[INIT_ENGINE_ONLY] = 1'b1;
      end
      default: tok_nxt.valid = 1'b0;
    endcase
  end

  assign emit = tok_nxt.valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_tok <= '0;
    else o_tok <= tok_nxt;
  end

  // Sequencer
  logic   pcm_entry_last;
  state_e first_read;
  state_e next_read;

  // Scan the four parts of an 8x8 block for levels before its block token
  assign first_read = (xfm_8x8 && first_block != '0 && first_block <= 5'd16) ? ST_SCAN : ST_BLK_READ;
  assign next_read = (xfm_8x8 && next_block != '0 && next_block <= 5'd16) ? ST_SCAN : ST_BLK_READ;

  assign pcm_entry_last = (pcm_entry_r < 5'd16) ? (pcm_part_r == 2'd3) : (pcm_part_r == 2'd1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      index_r <= '0;
      step_r  <= '0;
      block_r <= '0;
    end else begin
      case (state_r)
        ST_IDLE: if (i_start) state_r <= ST_WAIT;
        ST_WAIT: if (i_pack_idle) state_r <= ST_NB_READ;
        ST_NB_READ: state_r <= ST_NB_WAIT;
        ST_NB_WAIT: begin
          index_r <= '0;
          step_r  <= '0;
          if (term_pend_r) state_r <= ST_TERM;
          else state_r <= i_p_slice ? ST_SKIP : ST_TYPE;
        end
        ST_TERM: state_r <= i_p_slice ? ST_SKIP : ST_TYPE;
        ST_SKIP: state_r <= skip_mb ? ST_DONE : ST_TYPE;
        ST_TYPE: begin
          if (pcm_mb) state_r <= ST_PCM_ALIGN;
          else if (nxn_mb) state_r <= i_transform_mode ? ST_XFM : ST_I4_MODE;
          else if (intra_mb) state_r <= ST_CHROMA;
          else if (sub_mb) state_r <= ST_SUB_TYPE;
          else state_r <= i_two_refs ? ST_REF : ST_MVD_X;
        end
        ST_SUB_TYPE: begin
          index_r <= index_r + 4'd1;
          if (index_r == 4'd3) begin
            index_r <= '0;
            state_r <= i_two_refs ? ST_REF : ST_MVD_X;
          end
        end
        ST_REF: begin
          index_r <= index_r + 4'd1;
          if (index_r[1:0] == ref_count) begin
            index_r <= '0;
            state_r <= ST_MVD_X;
          end
        end
        ST_MVD_X: if (emit) state_r <= ST_MVD_Y;
        ST_MVD_Y: begin
          index_r <= index_r + 4'd1;
          step_r  <= step_next;
          state_r <= ST_MVD_X;
          if (5'(index_r) == i_part_count - 5'd1) state_r <= ST_CBP;
        end
        ST_I4_MODE: begin
          index_r <= index_r + 4'd1;
          if (index_r == (i8_mb ? 4'd3 : 4'd15)) state_r <= ST_CHROMA;
        end
        ST_XFM: state_r <= intra_mb ? ST_I4_MODE : ST_QP;
        ST_CHROMA: state_r <= nxn_mb ? ST_CBP : ST_QP;
        ST_CBP: begin
          if (i_rec.cbp == '0) state_r <= ST_DONE;
          else state_r <= xfm_inter_coded ? ST_XFM : ST_QP;
        end
        ST_QP: begin
          block_r <= first_block;
          state_r <= first_read;
        end
        ST_SCAN: if (scan_r == 3'd4) state_r <= ST_SCAN_END;
        ST_SCAN_END: state_r <= ST_BLK_READ;
        ST_BLK_READ: state_r <= ST_BLK_WAIT;
        ST_BLK_WAIT: state_r <= part_next_r ? ST_COEF : ST_BLK;
        ST_BLK: begin
          state_r <= ST_COEF;
          if (level_count == '0) begin
            block_r <= next_block;
            state_r <= more_blocks ? next_read : ST_DONE;
          end
        end
        ST_COEF: begin
          if (level_rest == '0 && !block_last) state_r <= ST_BLK_READ;
          else if (level_rest == '0) begin
            block_r <= next_block;
            state_r <= more_blocks ? next_read : ST_DONE;
          end
        end
        ST_PCM_ALIGN: state_r <= ST_PCM_READ;
        ST_PCM_READ: state_r <= ST_PCM_WAIT;
        ST_PCM_WAIT: state_r <= ST_PCM_DATA;
        ST_PCM_DATA: begin
          if (pcm_entry_last) state_r <= (pcm_entry_r == 5'd31) ? ST_PCM_INIT : ST_PCM_READ;
        end
        ST_PCM_INIT: state_r <= ST_DONE;
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  assign o_done = (state_r == ST_DONE);

  // Coefficient and sample reads
  assign o_rd_en = (state_r == ST_BLK_READ) || (state_r == ST_PCM_READ)
      || (state_r == ST_SCAN && scan_r < 3'd4);
  assign o_rd_entry = (state_r == ST_PCM_READ) ? pcm_entry_r : block_entry;

  always_ff @(posedge i_clk) begin
    if (state_r == ST_BLK_WAIT || state_r == ST_PCM_WAIT) levels_r <= i_rd_data;
    if (state_r == ST_BLK_WAIT) level_mask_r <= level_mask;
    if (state_r == ST_COEF) level_mask_r <= level_rest;
    if (state_r == ST_TYPE) begin
      pcm_entry_r <= '0;
      pcm_part_r  <= '0;
    end
    if (state_r == ST_PCM_WAIT) pcm_part_r <= '0;
    if (state_r == ST_PCM_DATA) begin
      pcm_part_r <= pcm_part_r + 2'd1;
      if (pcm_entry_last) pcm_entry_r <= pcm_entry_r + 5'd1;
    end
  end

  // Track the parts of an 8x8 block
  logic [4:0] part_count;
  logic       block_end;

  assign part_count = 5'($countones(level_mask));
  assign block_end = (state_r == ST_QP) || (state_r == ST_BLK && level_count == '0)
      || (state_r == ST_COEF && block_last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || block_end) begin
      scan_r        <= '0;
      part_r        <= '0;
      part_nz_r     <= '0;
      block_count_r <= '0;
      part_next_r   <= 1'b0;
    end else begin
      if (state_r == ST_SCAN) begin
        scan_r <= scan_r + 3'd1;
        if (scan_r != '0) begin
          part_nz_r[scan_r[1:0]-2'd1] <= (part_count != '0);
          block_count_r <= block_count_r + 7'(part_count);
        end
      end
      if (state_r == ST_SCAN_END) part_r <= part_first;
      if (state_r == ST_COEF && level_rest == '0) begin
        part_r <= part_after;
        part_next_r <= 1'b1;
      end
    end
  end

  // Track the coded block flags and vector differences of the macroblock
  always_ff @(posedge i_clk) begin
    if (state_r == ST_NB_WAIT) begin
      cur_luma_cbf_r <= '0;
      cur_luma_dc_cbf_r <= 1'b0;
      cur_chroma_dc_cbf_r <= '0;
      cur_chroma_ac_cbf_r <= '0;
      cur_abs_mvd_r <= '0;
    end
    if (state_r == ST_BLK && level_count != '0) begin
      if (block_r == 5'd0) cur_luma_dc_cbf_r <= 1'b1;
      else if (block_r <= 5'd16) cur_luma_cbf_r[luma_block] <= 1'b1;
      else if (block_r <= 5'd18) cur_chroma_dc_cbf_r[chroma_component] <= 1'b1;
      else cur_chroma_ac_cbf_r[chroma_component][chroma_block] <= 1'b1;
    end
    if (state_r == ST_MVD_X && emit || state_r == ST_MVD_Y) begin
      for (int b = 0; b < 16; b++) begin
        if (b % 4 >= int'(part_x) && b % 4 < int'(part_x) + int'(part.width)
            && b / 4 >= int'(part_y) && b / 4 < int'(part_y) + int'(part_height)) begin
          cur_abs_mvd_r[b][state_r == ST_MVD_Y] <=
              (mvd_abs > EG_ARG_W'(ABS_MVD_MAX)) ? ABS_MVD_MAX : ABS_MVD_W'(mvd_abs);
        end
      end
    end
  end

  // Track the slice state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      term_pend_r <= 1'b0;
      prev_qp_nonzero_r <= 1'b0;
      qp_nonzero_r <= 1'b0;
    end else begin
      if (state_r == ST_NB_WAIT) qp_nonzero_r <= 1'b0;
      if (state_r == ST_QP) qp_nonzero_r <= (qp_delta != '0);
      if (state_r == ST_DONE) begin
        term_pend_r <= 1'b1;
        prev_qp_nonzero_r <= qp_nonzero_r;
      end
      if (i_slice_open || i_slice_close) begin
        term_pend_r <= 1'b0;
        prev_qp_nonzero_r <= 1'b0;
      end
    end
  end

  // Keep SliceQPY, because the strobe QP follows the macroblock
  always_ff @(posedge i_clk) begin
    if (i_slice_open) begin
      qp_prev_r  <= i_slice_qp;
      slice_qp_r <= i_slice_qp;
    end
    if (state_r == ST_QP) qp_prev_r <= i_rec.qp;
  end

  // Neighbour state of the coded macroblock
  syn_cabac_edge_t bottom;
  syn_cabac_edge_t right;

  always_comb begin
    bottom = '0;
    bottom.skip = skip_mb;
    bottom.pcm = pcm_mb;
    bottom.chroma_pred = (i16_mb || nxn_mb) && (i_rec.chroma_mode != '0);
    bottom.cbp = (skip_mb || pcm_mb) ? '0 : i_rec.cbp;
    bottom.luma_dc_cbf = pcm_mb || cur_luma_dc_cbf_r;
    bottom.chroma_dc_cbf = {2{pcm_mb}} | cur_chroma_dc_cbf_r;
    right = bottom;
    for (int i = 0; i < 4; i++) begin
      bottom.luma_cbf[i] = pcm_mb || cur_luma_cbf_r[12+i];
      right.luma_cbf[i]  = pcm_mb || cur_luma_cbf_r[4*i+3];
      if (!intra_mb && !skip_mb) begin
        bottom.abs_mvd[i] = cur_abs_mvd_r[12+i];
        right.abs_mvd[i]  = cur_abs_mvd_r[4*i+3];
      end
    end

    // Give each 4x4 block of an 8x8-transformed macroblock the coded_block_pattern bit of its 8x8 block
    bottom.transform_8x8 = xfm_8x8;
    if (xfm_8x8) begin
      for (int i = 0; i < 4; i++) begin
        bottom.luma_cbf[i] = i_rec.cbp[2+i/2];
        right.luma_cbf[i]  = i_rec.cbp[2*(i/2)+1];
      end
    end
    right.transform_8x8 = xfm_8x8;

    for (int c = 0; c < 2; c++) begin
      for (int i = 0; i < 2; i++) begin
        bottom.chroma_ac_cbf[c][i] = pcm_mb || cur_chroma_ac_cbf_r[c][2+i];
        right.chroma_ac_cbf[c][i]  = pcm_mb || cur_chroma_ac_cbf_r[c][2*i+1];
      end
    end
    if (!intra_mb && !skip_mb) begin
      bottom.ref_above_zero = i_rec.ref_idx[3:2];
      right.ref_above_zero  = {i_rec.ref_idx[3], i_rec.ref_idx[1]};
    end
  end

  // Upper neighbour row, read before the macroblock and written at its end
  logic [NB_W-1:0] nb_rd_data;

  pv_ram_1r1w #(
      .WIDTH(NB_W),
      .DEPTH(NB_DEPTH)
  ) u_nb_ram (
      .i_clk    (i_clk),
      .i_wr_en  (state_r == ST_DONE),
      .i_wr_addr(ADDR_W'(i_mb_col)),
      .i_wr_data(bottom),
      .i_rd_en  (state_r == ST_NB_READ),
      .i_rd_addr(ADDR_W'(i_mb_col)),
      .o_rd_data(nb_rd_data)
  );

  always_ff @(posedge i_clk) begin
    if (state_r == ST_NB_WAIT) up_r <= nb_rd_data;
    if (state_r == ST_DONE) left_r <= right;
  end

`ifndef SYNTHESIS
  // Sequence checks
  property p_start_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> (state_r == ST_IDLE);
  endproperty
  assert property (p_start_when_idle);

  property p_mvd_after_predictor;
    @(posedge i_clk) disable iff (!i_rst_n) (state_r == ST_MVD_Y) |-> i_mvp_done;
  endproperty
  assert property (p_mvd_after_predictor);

  property p_partitions_coded;
    @(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_MVD_X && i_mvp_done) |-> (5'(index_r) < i_part_count) && part.valid;
  endproperty
  assert property (p_partitions_coded);

  property p_inter_in_p_slice;
    @(posedge i_clk) disable iff (!i_rst_n) (state_r == ST_TYPE && !intra_mb) |-> i_p_slice;
  endproperty
  assert property (p_inter_in_p_slice);

  // High profile checks
  property p_8x8_block_has_levels;
    @(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_BLK && block_cat == CAT_LUMA_8X8) |-> (block_count_r != '0);
  endproperty
  assert property (p_8x8_block_has_levels);

  property p_8x8_only_where_coded;
    @(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_TYPE) |-> (!i8_mb || i_transform_mode)
                            && (!i_rec.transform_8x8 || i8_mb || xfm_inter_coded);
  endproperty
  assert property (p_8x8_only_where_coded);

  property p_no_tokens_while_packing;
    @(posedge i_clk) disable iff (!i_rst_n) emit |-> i_pack_idle;
  endproperty
  assert property (p_no_tokens_while_packing);
`endif

endmodule
