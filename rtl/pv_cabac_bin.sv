// CABAC binarizer
module pv_cabac_bin
  import pv_pkg::*;
  import pv_cabac_tables_pkg::*;
  import pv_cabac_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_flush,
    input  pv_token_t i_tok,
    // Only the kind and position of the token behind the head are looked at
    /* verilator lint_off UNUSEDSIGNAL */
    input  pv_token_t i_next_tok,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      o_tok_ready,
    input  logic      i_room,
    output cabac_op_t o_op
);

  localparam int unsigned LEVEL_W = 16;
  localparam int unsigned COEF_DEPTH = 64;
  localparam int unsigned POS_W = 7;
  localparam int unsigned IDX_W = 6;
  localparam int unsigned EG_W = 17;
  localparam int unsigned EG_K_W = 5;
  localparam int unsigned COUNT_SAT = 4;

  // Context initialization occupies the context store for its rows plus its pipeline
  localparam int unsigned INIT_WAIT = INIT_ROWS + 4;
  localparam int unsigned WAIT_W = $clog2(INIT_WAIT + 1);

  typedef enum logic [1:0] {
    UEG_PREFIX   = 2'd0,
    UEG_EG_UNARY = 2'd1,
    UEG_EG_BITS  = 2'd2,
    UEG_SIGN     = 2'd3
  } ueg_phase_e;

  typedef enum logic [1:0] {
    INIT_ALIGN = 2'd0,
    INIT_CTX = 2'd1,
    INIT_WAIT_CTX = 2'd2,
    INIT_ENGINE = 2'd3
  } init_step_e;

  typedef struct packed {
    logic                  valid;
    cabac_op_e             kind;
    logic [CTX_ADDR_W-1:0] ctx;
    logic                  bin;
    logic                  last;
  } bin_step_t;

  cabac_op_t                   op_r;
  cabac_op_t                   op_nxt;

  // Element state
  logic       [     IDX_W-1:0] bin_idx_r;
  logic       [     IDX_W-1:0] bin_idx_nxt;
  ueg_phase_e                  ueg_phase_r;
  ueg_phase_e                  ueg_phase_nxt;
  logic       [      EG_W-1:0] eg_val_r;
  logic       [      EG_W-1:0] eg_val_nxt;
  logic       [    EG_K_W-1:0] eg_k_r;
  logic       [    EG_K_W-1:0] eg_k_nxt;
  init_step_e                  init_step_r;
  init_step_e                  init_step_nxt;
  logic       [    WAIT_W-1:0] wait_r;
  logic       [    WAIT_W-1:0] wait_nxt;

  // Residual block state
  logic       [           2:0] blk_cat_r;
  logic       [           2:0] blk_cat_nxt;
  logic       [     POS_W-1:0] blk_pos_r;
  logic       [     POS_W-1:0] blk_pos_nxt;
  logic       [     POS_W-1:0] blk_count_r;
  logic       [     POS_W-1:0] blk_count_nxt;
  logic                        coef_last_step_r;
  logic                        coef_last_step_nxt;

  // Level state, coded in reverse order
  logic                        lvl_active_r;
  logic                        lvl_active_nxt;
  logic       [     POS_W-1:0] lvl_idx_r;
  logic       [     POS_W-1:0] lvl_idx_nxt;
  logic       [   LEVEL_W-1:0] lvl_abs_m1_r;
  logic       [   LEVEL_W-1:0] lvl_abs_m1_nxt;
  logic                        lvl_neg_r;
  logic                        lvl_neg_nxt;
  logic       [           2:0] gt1_r;
  logic       [           2:0] gt1_nxt;
  logic       [           2:0] eq1_r;
  logic       [           2:0] eq1_nxt;

  // Coefficient buffer
  logic                        coef_wr_en;
  logic       [     IDX_W-1:0] coef_wr_addr;
  logic                        coef_rd_en;
  logic       [     IDX_W-1:0] coef_rd_addr;
  logic       [   LEVEL_W-1:0] coef_rd_data;

  // Head token fields
  cabac_se_e                   se;
  logic       [          15:0] se_value;
  logic       [           1:0] inc0;
  logic       [   LEVEL_W-1:0] mvd_abs;
  logic       [     POS_W-1:0] coef_pos;
  logic       [   LEVEL_W-1:0] coef_level;
  logic       [     POS_W-1:0] max_last;
  bin_step_t                   se_step;
  bin_step_t                   ueg_step;

  // Shared prefix and Exp-Golomb sequencer inputs
  logic       [   LEVEL_W-1:0] ueg_value;
  logic       [           3:0] ueg_cutoff;
  logic       [    EG_K_W-1:0] ueg_k0;
  logic                        ueg_signed;
  logic                        ueg_neg;
  logic       [CTX_ADDR_W-1:0] ueg_ctx;
  logic                        ueg_done;
  logic                        ueg_take;
  logic                        coef_done;
  logic                        level_start;
  logic                        block_fold;
  logic       [CTX_ADDR_W-1:0] fold_sig_ctx;
  logic       [      EG_W-1:0] eg_unit;

  // Significance map contexts
  logic       [CTX_ADDR_W-1:0] sig_ctx;
  logic       [CTX_ADDR_W-1:0] last_ctx;
  logic       [CTX_ADDR_W-1:0] abs_base;
  logic       [CTX_ADDR_W-1:0] cbf_ctx;

  // I and intra-in-P macroblock types from the type number
  function automatic bin_step_t intra_type_step(input logic [4:0] itype,
                                                input logic [IDX_W-1:0] idx, input logic p_slice,
                                                input logic [1:0] inc);
    bin_step_t step;
    logic [4:0] t1;
    logic [2:0] quot;
    logic [1:0] chroma;
    logic luma;
    logic [CTX_ADDR_W-1:0] base;
    logic [CTX_ADDR_W-1:0] c0;
    logic [CTX_ADDR_W-1:0] c2;
    logic [CTX_ADDR_W-1:0] c3;
    logic [CTX_ADDR_W-1:0] c4_chroma;
    logic [CTX_ADDR_W-1:0] c5_chroma;
    logic [CTX_ADDR_W-1:0] c6_chroma;
    logic [CTX_ADDR_W-1:0] c4_plain;
    logic [CTX_ADDR_W-1:0] c5_plain;
    t1 = itype - 5'd1;
    quot = t1[4:2];
    chroma = (quot == 3'd1 || quot == 3'd4) ? 2'd1 : (quot == 3'd2 || quot == 3'd5) ? 2'd2 : 2'd0;
    luma = (quot >= 3'd3);
    if (p_slice) begin
      base = CTX_ADDR_W'(ADDR_MB_TYPE_P_SUFFIX);
      c0 = base;
      c2 = base + CTX_ADDR_W'(1);
      c3 = base + CTX_ADDR_W'(2);
      c4_chroma = base + CTX_ADDR_W'(2);
      c5_chroma = base + CTX_ADDR_W'(3);
      c6_chroma = base + CTX_ADDR_W'(3);
      c4_plain = base + CTX_ADDR_W'(3);
      c5_plain = base + CTX_ADDR_W'(3);
    end else begin
      base = CTX_ADDR_W'(ADDR_MB_TYPE_I);
      c0 = base + CTX_ADDR_W'(inc);
      c2 = base + CTX_ADDR_W'(3);
      c3 = base + CTX_ADDR_W'(4);
      c4_chroma = base + CTX_ADDR_W'(5);
      c5_chroma = base + CTX_ADDR_W'(6);
      c6_chroma = base + CTX_ADDR_W'(7);
      c4_plain = base + CTX_ADDR_W'(6);
      c5_plain = base + CTX_ADDR_W'(7);
    end
    step = '0;
    step.valid = 1'b1;
    step.kind = OP_REGULAR;
    step.ctx = c0;
    if (itype == 5'd0) begin
      step.bin  = 1'b0;
      step.last = 1'b1;
    end else if (itype == 5'd25) begin
      step.bin = 1'b1;
      if (idx != '0) begin
        step.kind = OP_TERMINATE;
        step.last = 1'b1;
      end
    end else begin
      case (idx)
        IDX_W'(0): step.bin = 1'b1;
        IDX_W'(1): begin
          step.kind = OP_TERMINATE;
          step.bin  = 1'b0;
        end
        IDX_W'(2): begin
          step.ctx = c2;
          step.bin = luma;
        end
        IDX_W'(3): begin
          step.ctx = c3;
          step.bin = (chroma != 2'd0);
        end
        IDX_W'(4): begin
          step.ctx = (chroma != 2'd0) ? c4_chroma : c4_plain;
          step.bin = (chroma != 2'd0) ? (chroma == 2'd2) : t1[1];
        end
        IDX_W'(5): begin
          step.ctx  = (chroma != 2'd0) ? c5_chroma : c5_plain;
          step.bin  = (chroma != 2'd0) ? t1[1] : t1[0];
          step.last = (chroma == 2'd0);
        end
        default: begin
          step.ctx  = c6_chroma;
          step.bin  = t1[0];
          step.last = 1'b1;
        end
      endcase
    end
    return step;
  endfunction

  // Decode the head token
  assign se = cabac_se_e'(i_tok.aux[3:0]);
  assign se_value = i_tok.value[15:0];
  assign inc0 = i_tok.value[SE_INC_LSB+:2];
  assign mvd_abs = se_value[15] ? LEVEL_W'(-se_value) : se_value;
  assign coef_pos = POS_W'(i_tok.value[COEF_POS_LSB+:6]);
  assign coef_level = i_tok.value[15:0];
  assign max_last = max_num_coeff(blk_cat_r) - 1'b1;

  // Binarize single-bin and short elements
  always_comb begin
    logic [7:0] qp_delta;
    logic [7:0] qp_mapped;
    logic [1:0] chroma_cbp;
    se_step = '0;
    se_step.valid = 1'b1;
    se_step.kind = OP_REGULAR;
    qp_delta = se_value[7:0];
    qp_mapped = qp_delta[7] ? 8'(-{qp_delta, 1'b0}) : 8'({qp_delta, 1'b0} - 1'b1);
    if (qp_delta == '0) qp_mapped = '0;
    chroma_cbp = se_value[5:4];
    case (se)
      SE_MB_SKIP: begin
        se_step.ctx  = CTX_ADDR_W'(ADDR_MB_SKIP_P) + CTX_ADDR_W'(inc0);
        se_step.bin  = se_value[0];
        se_step.last = 1'b1;
      end
      SE_TRANSFORM_8X8: begin
        se_step.ctx  = CTX_ADDR_W'(ADDR_TRANSFORM_8X8) + CTX_ADDR_W'(inc0);
        se_step.bin  = se_value[0];
        se_step.last = 1'b1;
      end
      SE_MB_TYPE_I: begin
        se_step = intra_type_step(se_value[4:0], bin_idx_r, 1'b0, inc0);
      end
      SE_MB_TYPE_P: begin
        if (se_value[4:0] < 5'd5) begin
          se_step.ctx = CTX_ADDR_W'(ADDR_MB_TYPE_P_PREFIX) + CTX_ADDR_W'(bin_idx_r);
          case (bin_idx_r)
            IDX_W'(0): se_step.bin = 1'b0;
            IDX_W'(1): se_step.bin = se_value[1] ^ se_value[0];
            default: begin
              se_step.bin  = se_value[0];
              se_step.last = 1'b1;
              if (se_value[1] ^ se_value[0])
                se_step.ctx = CTX_ADDR_W'(ADDR_MB_TYPE_P_PREFIX) + CTX_ADDR_W'(3);
            end
          endcase
        end else if (bin_idx_r == '0) begin
          se_step.ctx = CTX_ADDR_W'(ADDR_MB_TYPE_P_PREFIX);
          se_step.bin = 1'b1;
        end else begin
          se_step = intra_type_step(se_value[4:0] - 5'd5, bin_idx_r - 1'b1, 1'b1, 2'd0);
        end
      end
      SE_SUB_MB_TYPE: begin
        se_step.ctx = CTX_ADDR_W'(ADDR_SUB_MB_TYPE_P) + CTX_ADDR_W'(bin_idx_r);
        case (bin_idx_r)
          IDX_W'(0): begin
            se_step.bin  = (se_value[1:0] == 2'd0);
            se_step.last = (se_value[1:0] == 2'd0);
          end
          IDX_W'(1): begin
            se_step.bin  = se_value[1];
            se_step.last = !se_value[1];
          end
          default: begin
            se_step.bin  = !se_value[0];
            se_step.last = 1'b1;
          end
        endcase
      end
      SE_REF_IDX: begin
        se_step.ctx = CTX_ADDR_W'(ADDR_REF_IDX) + ((bin_idx_r == '0) ? CTX_ADDR_W'(inc0) :
                      (bin_idx_r == IDX_W'(1)) ? CTX_ADDR_W'(4) : CTX_ADDR_W'(5));
        se_step.bin = (bin_idx_r < IDX_W'(se_value[1:0]));
        se_step.last = !se_step.bin;
      end
      SE_CHROMA_MODE: begin
        se_step.ctx = CTX_ADDR_W'(ADDR_CHROMA_MODE) +
                      ((bin_idx_r == '0) ? CTX_ADDR_W'(inc0) : CTX_ADDR_W'(3));
        se_step.bin = (bin_idx_r < IDX_W'(se_value[1:0]));
        se_step.last = !se_step.bin || (bin_idx_r == IDX_W'(2));
      end
      SE_INTRA_MODE: begin
        if (bin_idx_r == '0) begin
          se_step.ctx  = CTX_ADDR_W'(ADDR_PREV_INTRA_MODE);
          se_step.bin  = se_value[0];
          se_step.last = se_value[0];
        end else begin
          se_step.ctx  = CTX_ADDR_W'(ADDR_REM_INTRA_MODE);
          se_step.bin  = se_value[{2'b00, bin_idx_r[1:0]}];
          se_step.last = (bin_idx_r == IDX_W'(3));
        end
      end
      SE_CBP: begin
        if (bin_idx_r < IDX_W'(4)) begin
          se_step.ctx = CTX_ADDR_W'(ADDR_CBP_LUMA) +
                        CTX_ADDR_W'(i_tok.value[SE_INC_LSB+2*bin_idx_r[1:0]+:2]);
          se_step.bin = se_value[{2'b00, bin_idx_r[1:0]}];
        end else if (bin_idx_r == IDX_W'(4)) begin
          se_step.ctx  = CTX_ADDR_W'(ADDR_CBP_CHROMA) + CTX_ADDR_W'(i_tok.value[SE_INC_LSB+8+:2]);
          se_step.bin  = (chroma_cbp != 2'd0);
          se_step.last = (chroma_cbp == 2'd0);
        end else begin
          se_step.ctx = CTX_ADDR_W'(ADDR_CBP_CHROMA) + CTX_ADDR_W'(4) +
                        CTX_ADDR_W'(i_tok.value[SE_INC_LSB+10+:2]);
          se_step.bin = (chroma_cbp == 2'd2);
          se_step.last = 1'b1;
        end
      end
      SE_QP_DELTA: begin
        se_step.ctx = CTX_ADDR_W'(ADDR_QP_DELTA) +
                      ((bin_idx_r == '0) ? CTX_ADDR_W'(i_tok.value[SE_INC_LSB]) :
                       (bin_idx_r == IDX_W'(1)) ? CTX_ADDR_W'(2) : CTX_ADDR_W'(3));
        se_step.bin = (8'(bin_idx_r) < qp_mapped);
        se_step.last = !se_step.bin;
      end
      default: begin
        se_step.valid = 1'b0;
        se_step.last  = 1'b1;
      end
    endcase
  end

  // Select the significance map and level contexts of the open block
  always_comb begin
    logic [3:0] small_inc;
    small_inc = (blk_cat_r == 3'(CAT_CHROMA_DC)) ? ((blk_pos_r >= POS_W'(2)) ? 4'd2 : 4'(blk_pos_r)) :
        4'(blk_pos_r);
    if (blk_cat_r == 3'(CAT_LUMA_8X8)) begin
      sig_ctx = CTX_ADDR_W'(ADDR_SIGNIFICANT_8X8) +
          CTX_ADDR_W'(significant_8x8_inc(blk_pos_r[5:0]));
      last_ctx = CTX_ADDR_W'(ADDR_LAST_8X8) + CTX_ADDR_W'(last_8x8_inc(blk_pos_r[5:0]));
      abs_base = CTX_ADDR_W'(ADDR_ABS_LEVEL_8X8);
    end else begin
      sig_ctx = CTX_ADDR_W'(ADDR_SIGNIFICANT) + CTX_ADDR_W'(cat_offset_significant(blk_cat_r)) +
          CTX_ADDR_W'(small_inc);
      last_ctx = CTX_ADDR_W'(ADDR_LAST) + CTX_ADDR_W'(cat_offset_last(blk_cat_r)) +
          CTX_ADDR_W'(small_inc);
      abs_base = CTX_ADDR_W'(ADDR_ABS_LEVEL) + CTX_ADDR_W'(cat_offset_abs_level(blk_cat_r));
    end
    cbf_ctx = CTX_ADDR_W'(ADDR_CODED_BLOCK_FLAG) + CTX_ADDR_W'(
        cat_offset_coded_block_flag(i_tok.value[2:0])) + CTX_ADDR_W'(i_tok.value[BLOCK_INC_LSB+:2]);
  end

  // A coefficient at the last position after another has no flags, so its first level bin goes now
  assign level_start = !lvl_active_r && i_tok.valid && (wait_r == '0)
                       && (i_tok.kind == TOK_CABAC_COEF) && (blk_pos_r >= coef_pos)
                       && (blk_pos_r == max_last) && !coef_last_step_r;

  // An 8x8 block has no coded_block_flag, so it is taken with the first flag of its coefficient
  assign block_fold = !lvl_active_r && i_tok.valid && (wait_r == '0)
                      && (i_tok.kind == TOK_CABAC_BLOCK) && !i_tok.value[BLOCK_CBF_CODED]
                      && i_next_tok.valid && (i_next_tok.kind == TOK_CABAC_COEF);

  always_comb begin
    if (i_tok.value[2:0] == 3'(CAT_LUMA_8X8)) begin
      fold_sig_ctx = CTX_ADDR_W'(ADDR_SIGNIFICANT_8X8) + CTX_ADDR_W'(significant_8x8_inc(6'd0));
    end else begin
      fold_sig_ctx = CTX_ADDR_W'(ADDR_SIGNIFICANT) +
          CTX_ADDR_W'(cat_offset_significant(i_tok.value[2:0]));
    end
  end

  // Sequence the prefix and suffix of mvd (UEG3) and coeff_abs_level_minus1 (UEG0)
  always_comb begin
    logic [2:0] gt1_cap;
    logic [2:0] eq1_inc;
    if (lvl_active_r || level_start) begin
      ueg_value  = level_start ? (coef_level[15] ? LEVEL_W'(-coef_level) : coef_level) - 1'b1 :
          lvl_abs_m1_r;
      ueg_cutoff = 4'd14;
      ueg_k0 = EG_K_W'(0);
      ueg_signed = 1'b1;
      ueg_neg = level_start ? coef_level[15] : lvl_neg_r;
      gt1_cap = (blk_cat_r == 3'(CAT_CHROMA_DC)) ? 3'd3 : 3'd4;
      eq1_inc = (eq1_r >= 3'd3) ? 3'd4 : eq1_r + 3'd1;
      if (bin_idx_r == '0) begin
        ueg_ctx = abs_base + ((gt1_r != '0) ? CTX_ADDR_W'(0) : CTX_ADDR_W'(eq1_inc));
      end else begin
        ueg_ctx = abs_base + CTX_ADDR_W'(5) + CTX_ADDR_W'((gt1_r > gt1_cap) ? gt1_cap : gt1_r);
      end
    end else begin
      ueg_value = mvd_abs;
      ueg_cutoff = 4'd9;
      ueg_k0 = EG_K_W'(3);
      ueg_signed = (mvd_abs != '0);
      ueg_neg = se_value[15];
      gt1_cap = '0;
      eq1_inc = '0;
      ueg_ctx = ((se == SE_MVD_X) ? CTX_ADDR_W'(ADDR_MVD_X) : CTX_ADDR_W'(ADDR_MVD_Y)) +
          ((bin_idx_r == '0) ? CTX_ADDR_W'(inc0) :
           (bin_idx_r >= IDX_W'(4)) ? CTX_ADDR_W'(6) : CTX_ADDR_W'(bin_idx_r) + CTX_ADDR_W'(2));
    end
  end

  assign eg_unit = EG_W'(1) << eg_k_r;

  always_comb begin
    ueg_step = '0;
    ueg_step.valid = 1'b1;
    ueg_done = 1'b0;
    ueg_phase_nxt = ueg_phase_r;
    eg_val_nxt = eg_val_r;
    eg_k_nxt = eg_k_r;
    case (ueg_phase_r)
      UEG_PREFIX: begin
        ueg_step.kind = OP_REGULAR;
        ueg_step.ctx  = ueg_ctx;
        ueg_step.bin  = (LEVEL_W'(bin_idx_r) < ueg_value);
        if (ueg_step.bin && bin_idx_r == IDX_W'(ueg_cutoff - 1'b1)) begin
          ueg_phase_nxt = UEG_EG_UNARY;
          eg_val_nxt = EG_W'(ueg_value - LEVEL_W'(ueg_cutoff));
          eg_k_nxt = ueg_k0;
        end else if (!ueg_step.bin) begin
          if (ueg_signed) ueg_phase_nxt = UEG_SIGN;
          else ueg_done = 1'b1;
        end
      end
      UEG_EG_UNARY: begin
        ueg_step.kind = OP_BYPASS;
        ueg_step.bin  = (eg_val_r >= eg_unit);
        if (ueg_step.bin) begin
          eg_val_nxt = eg_val_r - eg_unit;
          eg_k_nxt   = eg_k_r + 1'b1;
        end else if (eg_k_r != '0) begin
          ueg_phase_nxt = UEG_EG_BITS;
        end else begin
          ueg_phase_nxt = UEG_SIGN;
        end
      end
      UEG_EG_BITS: begin
        ueg_step.kind = OP_BYPASS;
        ueg_step.bin = eg_val_r[eg_k_r-1'b1];
        eg_k_nxt = eg_k_r - 1'b1;
        if (eg_k_r == EG_K_W'(1)) ueg_phase_nxt = UEG_SIGN;
      end
      default: begin
        ueg_step.kind = OP_BYPASS;
        ueg_step.bin = ueg_neg;
        ueg_done = 1'b1;
      end
    endcase
    if (ueg_done) ueg_phase_nxt = UEG_PREFIX;
    ueg_step.last = ueg_done;
  end

  // Step the current element
  always_comb begin
    op_nxt = '0;
    o_tok_ready = 1'b0;
    bin_idx_nxt = bin_idx_r;
    init_step_nxt = init_step_r;
    wait_nxt = (wait_r != '0) ? wait_r - 1'b1 : wait_r;
    ueg_take = 1'b0;
    coef_done = 1'b0;
    blk_cat_nxt = blk_cat_r;
    blk_pos_nxt = blk_pos_r;
    blk_count_nxt = blk_count_r;
    coef_last_step_nxt = coef_last_step_r;
    lvl_active_nxt = lvl_active_r;
    lvl_idx_nxt = lvl_idx_r;
    lvl_abs_m1_nxt = lvl_abs_m1_r;
    lvl_neg_nxt = lvl_neg_r;
    gt1_nxt = gt1_r;
    eq1_nxt = eq1_r;
    coef_wr_en = 1'b0;
    coef_wr_addr = blk_count_r[IDX_W-1:0];
    coef_rd_en = 1'b0;
    coef_rd_addr = blk_count_r[IDX_W-1:0] - 1'b1;

    if (!i_room) begin
      op_nxt = '0;
    end else if (block_fold) begin
      o_tok_ready = 1'b1;
      blk_cat_nxt = i_tok.value[2:0];
      blk_count_nxt = '0;
      gt1_nxt = '0;
      eq1_nxt = '0;
      op_nxt.valid = 1'b1;
      op_nxt.kind = OP_REGULAR;
      op_nxt.ctx = fold_sig_ctx;
      op_nxt.bin = (i_next_tok.value[COEF_POS_LSB+:6] == '0);
      blk_pos_nxt = op_nxt.bin ? '0 : POS_W'(1);
      coef_last_step_nxt = op_nxt.bin;
    end else if (lvl_active_r) begin
      // Code levels in reverse scanning order
      ueg_take = 1'b1;
      op_nxt.valid = ueg_step.valid;
      op_nxt.kind = ueg_step.kind;
      op_nxt.ctx = ueg_step.ctx;
      op_nxt.bin = ueg_step.bin;
      bin_idx_nxt = bin_idx_r + 1'b1;
      if (ueg_phase_r != UEG_PREFIX) bin_idx_nxt = bin_idx_r;
      if (ueg_step.last) begin
        bin_idx_nxt = '0;
        if (lvl_abs_m1_r == '0) eq1_nxt = (eq1_r == 3'(COUNT_SAT)) ? eq1_r : eq1_r + 1'b1;
        else gt1_nxt = (gt1_r == 3'(COUNT_SAT)) ? gt1_r : gt1_r + 1'b1;
        if (lvl_idx_r == '0) begin
          lvl_active_nxt = 1'b0;

          // Take a following block without a coded_block_flag here, since it has no bin of its own
          if (i_tok.valid && i_tok.kind == TOK_CABAC_BLOCK && !i_tok.value[BLOCK_CBF_CODED]) begin
            o_tok_ready = 1'b1;
            blk_cat_nxt = i_tok.value[2:0];
            blk_pos_nxt = '0;
            blk_count_nxt = '0;
            coef_last_step_nxt = 1'b0;
            gt1_nxt = '0;
            eq1_nxt = '0;
          end
        end else begin
          lvl_idx_nxt = lvl_idx_r - 1'b1;
          lvl_abs_m1_nxt = (coef_rd_data[15] ? LEVEL_W'(-coef_rd_data) : coef_rd_data) - 1'b1;
          lvl_neg_nxt = coef_rd_data[15];
          coef_rd_en = (lvl_idx_r >= POS_W'(2));
          coef_rd_addr = IDX_W'(lvl_idx_r - POS_W'(2));
        end
      end
    end else if (i_tok.valid && wait_r == '0) begin
      case (i_tok.kind)
        TOK_CABAC_SE: begin
          if (se == SE_MVD_X || se == SE_MVD_Y) begin
            ueg_take = 1'b1;
            op_nxt.valid = ueg_step.valid;
            op_nxt.kind = ueg_step.kind;
            op_nxt.ctx = ueg_step.ctx;
            op_nxt.bin = ueg_step.bin;
            bin_idx_nxt = (ueg_phase_r == UEG_PREFIX) ? bin_idx_r + 1'b1 : bin_idx_r;
            if (ueg_step.last) begin
              bin_idx_nxt = '0;
              o_tok_ready = 1'b1;
            end
          end else begin
            op_nxt.valid = se_step.valid;
            op_nxt.kind  = se_step.kind;
            op_nxt.ctx   = se_step.ctx;
            op_nxt.bin   = se_step.bin;
            bin_idx_nxt  = bin_idx_r + 1'b1;
            if (se_step.last) begin
              bin_idx_nxt = '0;
              o_tok_ready = 1'b1;
            end
          end
        end
        TOK_CABAC_BLOCK: begin
          op_nxt.valid = i_tok.value[BLOCK_CBF_CODED];
          op_nxt.kind = OP_REGULAR;
          op_nxt.ctx = cbf_ctx;
          op_nxt.bin = i_tok.value[BLOCK_CBF];
          o_tok_ready = 1'b1;
          blk_cat_nxt = i_tok.value[2:0];
          blk_pos_nxt = '0;
          blk_count_nxt = '0;
          coef_last_step_nxt = 1'b0;
          gt1_nxt = '0;
          eq1_nxt = '0;
        end
        TOK_CABAC_COEF: begin
          op_nxt.kind = OP_REGULAR;
          if (blk_pos_r < coef_pos) begin
            op_nxt.valid = 1'b1;
            op_nxt.ctx   = sig_ctx;
            op_nxt.bin   = 1'b0;
            blk_pos_nxt  = blk_pos_r + 1'b1;

            // The final position has no flags, so its coefficient is stored with the zero before it
            coef_done    = (blk_pos_r + 1'b1 == coef_pos) && (coef_pos == max_last);
          end else if (!coef_last_step_r && blk_pos_r != max_last) begin
            op_nxt.valid = 1'b1;
            op_nxt.ctx = sig_ctx;
            op_nxt.bin = 1'b1;
            coef_last_step_nxt = 1'b1;
          end else if (level_start) begin
            ueg_take = 1'b1;
            op_nxt.valid = ueg_step.valid;
            op_nxt.kind = ueg_step.kind;
            op_nxt.ctx = ueg_step.ctx;
            op_nxt.bin = ueg_step.bin;
            bin_idx_nxt = bin_idx_r + 1'b1;
            coef_done = 1'b1;
          end else begin
            op_nxt.valid = coef_last_step_r;
            op_nxt.ctx = last_ctx;
            op_nxt.bin = i_tok.aux[COEF_LAST];
            coef_done = 1'b1;
          end

          // Store the level and start the levels after the last coefficient
          if (coef_done) begin
            o_tok_ready = 1'b1;
            coef_last_step_nxt = 1'b0;
            blk_pos_nxt = coef_pos + 1'b1;
            blk_count_nxt = blk_count_r + 1'b1;
            coef_wr_en = 1'b1;
            if (i_tok.aux[COEF_LAST]) begin
              lvl_active_nxt = 1'b1;
              lvl_idx_nxt = blk_count_r;
              lvl_abs_m1_nxt = (coef_level[15] ? LEVEL_W'(-coef_level) : coef_level) - 1'b1;
              lvl_neg_nxt = coef_level[15];
              coef_rd_en = (blk_count_r != '0);
            end
          end
        end
        TOK_CABAC_TERM: begin
          op_nxt.valid = 1'b1;
          op_nxt.kind  = OP_TERMINATE;
          op_nxt.bin   = i_tok.value[0];
          op_nxt.token = i_tok;
          o_tok_ready  = 1'b1;
        end
        TOK_CABAC_INIT: begin
          op_nxt.valid = 1'b1;
          op_nxt.token = i_tok;
          if (i_tok.value[INIT_ENGINE_ONLY]) begin
            op_nxt.kind = OP_ENGINE_INIT;
            o_tok_ready = 1'b1;
          end else begin
            case (init_step_r)
              INIT_ALIGN: begin
                op_nxt.kind   = OP_ALIGN;
                init_step_nxt = INIT_CTX;
              end
              INIT_CTX: begin
                op_nxt.kind = OP_CTX_INIT;
                init_step_nxt = INIT_ENGINE;
                wait_nxt = WAIT_W'(INIT_WAIT);
              end
              default: begin
                op_nxt.kind   = OP_ENGINE_INIT;
                init_step_nxt = INIT_ALIGN;
                o_tok_ready   = 1'b1;
              end
            endcase
          end
        end
        default: begin
          op_nxt.valid = 1'b1;
          op_nxt.kind  = OP_TOKEN;
          op_nxt.token = i_tok;
          o_tok_ready  = 1'b1;
        end
      endcase
    end
  end

  // Coefficient buffer
  pv_ram_1r1w #(
      .WIDTH(LEVEL_W),
      .DEPTH(COEF_DEPTH)
  ) u_coef_ram (
      .i_clk    (i_clk),
      .i_wr_en  (coef_wr_en),
      .i_wr_addr(coef_wr_addr),
      .i_wr_data(coef_level),
      .i_rd_en  (coef_rd_en),
      .i_rd_addr(coef_rd_addr),
      .o_rd_data(coef_rd_data)
  );

  // Registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      op_r             <= '0;
      bin_idx_r        <= '0;
      ueg_phase_r      <= UEG_PREFIX;
      init_step_r      <= INIT_ALIGN;
      wait_r           <= '0;
      coef_last_step_r <= 1'b0;
      lvl_active_r     <= 1'b0;
      blk_cat_r        <= '0;
      blk_pos_r        <= '0;
      blk_count_r      <= '0;
    end else begin
      op_r             <= op_nxt;
      bin_idx_r        <= bin_idx_nxt;
      ueg_phase_r      <= ueg_take ? ueg_phase_nxt : ueg_phase_r;
      init_step_r      <= init_step_nxt;
      wait_r           <= wait_nxt;
      coef_last_step_r <= coef_last_step_nxt;
      lvl_active_r     <= lvl_active_nxt;
      blk_cat_r        <= blk_cat_nxt;
      blk_pos_r        <= blk_pos_nxt;
      blk_count_r      <= blk_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ueg_take) begin
      eg_val_r <= eg_val_nxt;
      eg_k_r   <= eg_k_nxt;
    end
    lvl_idx_r    <= lvl_idx_nxt;
    lvl_abs_m1_r <= lvl_abs_m1_nxt;
    lvl_neg_r    <= lvl_neg_nxt;
    gt1_r        <= gt1_nxt;
    eq1_r        <= eq1_nxt;
  end

  assign o_op = op_r;

`ifndef SYNTHESIS
  // Token handshake and buffer bounds
  property p_pop_only_valid;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) o_tok_ready |-> i_tok.valid;
  endproperty
  assert property (p_pop_only_valid);

  property p_no_issue_without_room;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) !i_room |=> !op_r.valid;
  endproperty
  assert property (p_no_issue_without_room);

  property p_coef_buffer_bounded;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) coef_wr_en |-> 32'(blk_count_r) < COEF_DEPTH;
  endproperty
  assert property (p_coef_buffer_bounded);

  // A coefficient that starts the levels at once is the last one, and a folded block has
  // no coded_block_flag
  property p_level_start_last;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (level_start && i_room) |-> i_tok.aux[COEF_LAST];
  endproperty
  assert property (p_level_start_last);

  property p_fold_first_step;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (block_fold && i_room) |=> (i_tok.valid && i_tok.kind == TOK_CABAC_COEF);
  endproperty
  assert property (p_fold_first_step);

  property p_coef_in_block;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (i_tok.valid && i_tok.kind == TOK_CABAC_COEF && !lvl_active_r) |-> coef_pos <= max_last;
  endproperty
  assert property (p_coef_in_block);
`endif

endmodule
