// S3 types and tables
package pv_s3_pkg;

  import pv_pkg::*;

  // Residual coding of the macroblock in S3
  typedef enum logic [1:0] {
    RES_NONE    = 2'd0,
    RES_INTER   = 2'd1,
    RES_INTRA16 = 2'd2,
    RES_INTRA4  = 2'd3
  } res_mode_e;

  localparam int unsigned LEVEL_W = 13;
  localparam int signed LEVEL_MAX = 2063;
  localparam int unsigned PCM_BOUND_W = 16;
  localparam int unsigned PCM_BOUND_BASE = 1127;
  localparam int unsigned PCM_BOUND_LIMIT = 3200;

  // Levels of one 4x4 block in raster order
  typedef logic signed [15:0][LEVEL_W-1:0] levels_t;

  // Rows of one macroblock held by S3: luma 0 to 15, then chroma 16 to 23
  localparam int unsigned S3_ROWS = 24;

  // Requests from pv_intra to pv_xfm. Compensation takes the vector of every
  // luma 4x4 block and the reference of every 8x8 quadrant, both in raster
  // order. Chroma prediction rows carry Cb in pix[7:0] and Cr in pix[15:8].
  // The loop fields carry a 4x4 block in raster order, or rows 2b and 2b+1
  // of an 8x8 block in beat b. A chroma request codes the chroma of one
  // alternative (intra or inter) in the loop. Intra chroma prediction rows
  // go to rows 24 to 31 through the prediction row fields.
  typedef struct packed {
    logic mc_valid;
    logic [3:0] mc_ref;
    mv_t [15:0] mc_mv;
    logic pred_valid;
    logic [4:0] pred_row;
    logic [15:0][PIX_W-1:0] pred;
    logic code_valid;
    res_mode_e mode;
    logic transform_8x8;
    logic loop4_valid;
    logic loop8_valid;
    logic [1:0] loop_beat;
    logic [15:0][PIX_W-1:0] loop_src;
    logic [15:0][PIX_W-1:0] loop_pred;
    logic chroma_valid;
    logic chroma_intra;
  } pv_s3_req_t;

  // Reconstruction rows and the residual summary from pv_xfm to pv_intra.
  // Chroma rows are interleaved Cb and Cr pairs, as on the recon buffer.
  // recon also carries the reconstruction of a loop block or beat.
  typedef struct packed {
    logic loop4_valid;
    logic loop8_valid;
    logic [1:0] loop_beat;
    logic recon_valid;
    logic [4:0] recon_row;
    logic [15:0][PIX_W-1:0] recon;
    logic sum_valid;
    logic pcm;
    logic all_zero;
    logic [5:0] cbp;
    logic [15:0][4:0] luma_nz;
    logic [7:0][4:0] chroma_nz;
    logic transform_8x8;
  } pv_s3_rsp_t;

  // Neighbour state kept per column: inter flag, reference bits of the
  // lower 8x8 blocks, vectors of blocks 12 and 15, and the 4x4 modes of
  // blocks 12 to 15
  typedef struct packed {
    logic i4;
    logic [3:0][3:0] modes_low;
    logic inter;
    logic ref_low_left;
    logic ref_low_right;
    mv_t mv_low_left;
    mv_t mv_low_right;
  } intra_neighbour_t;

  // Edge samples of one 4x4 block: p[-1, 3] to p[-1, 0], p[-1, -1], then
  // p[0, -1] to p[7, -1]. Unavailable upper-right samples already repeat p[3, -1].
  typedef struct packed {
    logic top_avail;
    logic left_avail;
    logic [12:0][PIX_W-1:0] pix;
  } i4_edge_t;

  // Intra 4x4 loop, one block every I4_PERIOD cycles in decoding order
  localparam int unsigned I4_MODES = 9;
  localparam int unsigned I4_PERIOD = 27;
  localparam int unsigned I4_BLOCKS = 16;
  localparam int unsigned I4_START_CYCLE = 110;
  localparam int unsigned I4_END_CYCLE = I4_START_CYCLE + I4_BLOCKS * I4_PERIOD;

  // Filtered reference of one 8x8 block: p'[-1, 7] to p'[-1, 0], p'[-1, -1],
  // then p'[0, -1] to p'[15, -1], with the DC of the block alongside
  typedef struct packed {
    logic top_avail;
    logic left_avail;
    logic corner_avail;
    logic [PIX_W-1:0] dc;
    logic [24:0][PIX_W-1:0] pix;
  } i8_edge_t;

  // Intra 8x8 loop, one block every four Intra 4x4 periods. Each mode takes
  // the generator for I8_QUARTERS cycles, two 8-sample rows at a time.
  localparam int unsigned I8_MODES = 9;
  localparam int unsigned I8_QUARTERS = 4;
  localparam int unsigned I8_BLOCKS = 4;
  localparam int unsigned I8_PERIOD = 4 * I4_PERIOD;

  // Generator windows in each Intra 4x4 period that the 4x4 loop leaves free
  localparam int unsigned I8_WINDOWS = 3;
  localparam int unsigned I8_WINDOW_STEP_0 = 10;
  localparam int unsigned I8_WINDOW_STEP_1 = 17;
  localparam int unsigned I8_WINDOW_STEP_2 = 21;

  // Block 3 returns its reconstruction in the four cycles after the loop period
  localparam int unsigned I8_END_CYCLE = I4_END_CYCLE + I8_QUARTERS;

  // Cycles from an input beat of the 8x8 engine to its reconstruction beat
  localparam int unsigned BLK8_RECON_LATENCY = 21;

  // Slot cycles of the S3 schedule
  localparam int unsigned INTRA_MC_CYCLE = 2;
  localparam int unsigned INTRA_PRED_CYCLE = I4_END_CYCLE + 8;
  localparam int unsigned INTRA_CODE_CYCLE = INTRA_PRED_CYCLE + 30;
  localparam int unsigned INTRA_RECORD_CYCLE = INTRA_CODE_CYCLE + 104;

  // Last cycle in which the bin counter takes a level
  localparam int unsigned LEVEL_LAST_CYCLE = INTRA_CODE_CYCLE + 41;

  // Cycles from code_valid to the summary, and the last cycle code_valid may
  // come. The 8x8 pass writes its last level 39 cycles after the request.
  localparam int unsigned XFM_CODE_CYCLES = 93;
  localparam int unsigned XFM_CODE_LATEST = LEVEL_LAST_CYCLE - 39;

  // Chroma of both alternatives in the Intra 4x4 loop. Each request sits at
  // the same step of a loop period, where its blocks miss the loop block on
  // every stage of the 4x4 engine. Intra chroma rows are generated in
  // period 3, whose Intra 8x8 windows are free.
  localparam int unsigned CHROMA_LOOP_STEP = 17;
  localparam int unsigned CHROMA_INTER_CYCLE = I4_START_CYCLE + I4_PERIOD + CHROMA_LOOP_STEP;
  localparam int unsigned CHROMA_GEN_CYCLE = I4_START_CYCLE + 3 * I4_PERIOD + CHROMA_LOOP_STEP;
  localparam int unsigned CHROMA_INTRA_CYCLE = I4_START_CYCLE + 4 * I4_PERIOD + CHROMA_LOOP_STEP;
  localparam int unsigned CHROMA_INTRA_ROW = 24;

  // Cycles from a chroma request to its last reconstructed block
  localparam int unsigned XFM_CHROMA_CYCLES = 30;

  // Tag of a loop block on the 4x4 engine
  localparam logic [4:0] XFM_LOOP_TAG = 5'd31;

  // QP divided by 6 and QP modulo 6, without a divider
  function automatic logic [3:0] qp_div6(input qp_t qp);
    logic [3:0] result;
    result = '0;
    for (int i = 0; i < 52; i++) begin
      if (32'(qp) == i) result = 4'(i / 6);
    end
    return result;
  endfunction

  function automatic logic [2:0] qp_mod6(input qp_t qp);
    logic [2:0] result;
    result = '0;
    for (int i = 0; i < 52; i++) begin
      if (32'(qp) == i) result = 3'(i % 6);
    end
    return result;
  endfunction

  // Chroma QP from Clip3(0, 51, QP + offset)
  function automatic qp_t chroma_qp(input qp_t qp, input logic signed [4:0] offset);
    logic signed [7:0] index;
    qp_t result;
    index = $signed({2'b00, qp}) + 8'(offset);
    if (index < 0) index = 0;
    if (index > 51) index = 51;
    case (index)
      30: result = 29;
      31: result = 30;
      32: result = 31;
      33: result = 32;
      34: result = 32;
      35: result = 33;
      36: result = 34;
      37: result = 34;
      38: result = 35;
      39: result = 35;
      40: result = 36;
      41: result = 36;
      42: result = 37;
      43: result = 37;
      44: result = 37;
      45: result = 38;
      46: result = 38;
      47: result = 38;
      48: result = 39;
      49: result = 39;
      50: result = 39;
      51: result = 39;
      default: result = qp_t'(index);
    endcase
    return result;
  endfunction

  // Position class of a raster index: 0 both even, 1 both odd, 2 other
  function automatic logic [1:0] pos_class(input int pos);
    if ((pos % 2) == 0 && ((pos / 4) % 2) == 0) return 2'd0;
    if ((pos % 2) == 1 && ((pos / 4) % 2) == 1) return 2'd1;
    return 2'd2;
  endfunction

  // Quantization multiplier
  function automatic logic [13:0] quant_mf(input logic [2:0] rem, input logic [1:0] cls);
    logic [13:0] result;
    case ({
      rem, cls
    })
      {3'd0, 2'd0} : result = 14'd13107;
      {3'd0, 2'd1} : result = 14'd5243;
      {3'd0, 2'd2} : result = 14'd8066;
      {3'd1, 2'd0} : result = 14'd11916;
      {3'd1, 2'd1} : result = 14'd4660;
      {3'd1, 2'd2} : result = 14'd7490;
      {3'd2, 2'd0} : result = 14'd10082;
      {3'd2, 2'd1} : result = 14'd4194;
      {3'd2, 2'd2} : result = 14'd6554;
      {3'd3, 2'd0} : result = 14'd9362;
      {3'd3, 2'd1} : result = 14'd3647;
      {3'd3, 2'd2} : result = 14'd5825;
      {3'd4, 2'd0} : result = 14'd8192;
      {3'd4, 2'd1} : result = 14'd3355;
      {3'd4, 2'd2} : result = 14'd5243;
      {3'd5, 2'd0} : result = 14'd7282;
      {3'd5, 2'd1} : result = 14'd2893;
      {3'd5, 2'd2} : result = 14'd4559;
      default: result = '0;
    endcase
    return result;
  endfunction

  // Dequantization scale, normAdjust4x4 with flat weights
  function automatic logic [4:0] dequant_scale(input logic [2:0] rem, input logic [1:0] cls);
    logic [4:0] result;
    case ({
      rem, cls
    })
      {3'd0, 2'd0} : result = 5'd10;
      {3'd0, 2'd1} : result = 5'd16;
      {3'd0, 2'd2} : result = 5'd13;
      {3'd1, 2'd0} : result = 5'd11;
      {3'd1, 2'd1} : result = 5'd18;
      {3'd1, 2'd2} : result = 5'd14;
      {3'd2, 2'd0} : result = 5'd13;
      {3'd2, 2'd1} : result = 5'd20;
      {3'd2, 2'd2} : result = 5'd16;
      {3'd3, 2'd0} : result = 5'd14;
      {3'd3, 2'd1} : result = 5'd23;
      {3'd3, 2'd2} : result = 5'd18;
      {3'd4, 2'd0} : result = 5'd16;
      {3'd4, 2'd1} : result = 5'd25;
      {3'd4, 2'd2} : result = 5'd20;
      {3'd5, 2'd0} : result = 5'd18;
      {3'd5, 2'd1} : result = 5'd29;
      {3'd5, 2'd2} : result = 5'd23;
      default: result = '0;
    endcase
    return result;
  endfunction

  // Raster index of each zig-zag position
  function automatic int zigzag(input int pos);
    case (pos)
      0: return 0;
      1: return 1;
      2: return 4;
      3: return 8;
      4: return 5;
      5: return 2;
      6: return 3;
      7: return 6;
      8: return 9;
      9: return 12;
      10: return 13;
      11: return 10;
      12: return 7;
      13: return 11;
      14: return 14;
      default: return 15;
    endcase
  endfunction

  // 8x8 transform

  localparam int unsigned BLK8_BEATS = 4;

  // An inter macroblock other than P_Skip takes the 8x8 transform whenever
  // it has no partition below 8x8
  function automatic logic inter_transform_8x8(input logic enabled, input mb_kind_e kind,
                                               input sub_kind_e [3:0] sub_kind);
    logic all_8x8;
    all_8x8 = 1'b1;
    for (int q = 0; q < 4; q++) if (sub_kind[q] != SUB_8X8) all_8x8 = 1'b0;
    case (kind)
      MB_P_16X16, MB_P_16X8, MB_P_8X16: return enabled;
      MB_P_8X8: return enabled && all_8x8;
      default: return 1'b0;
    endcase
  endfunction

  // Position class of row i and column j of an 8x8 block, 0 to 5
  function automatic logic [2:0] pos_class8(input int i, input int j);
    if ((i % 4) == 0 && (j % 4) == 0) return 3'd0;
    if ((i % 2) == 1 && (j % 2) == 1) return 3'd1;
    if ((i % 4) == 2 && (j % 4) == 2) return 3'd2;
    if (((i % 4) == 0 && (j % 2) == 1) || ((i % 2) == 1 && (j % 4) == 0)) return 3'd3;
    if (((i % 4) == 0 && (j % 4) == 2) || ((i % 4) == 2 && (j % 4) == 0)) return 3'd4;
    return 3'd5;
  endfunction

  // Quantization multiplier of the 8x8 transform
  function automatic logic [14:0] quant_mf8(input logic [2:0] rem, input logic [2:0] cls);
    logic [14:0] result;
    case ({
      rem, cls
    })
      {3'd0, 3'd0} : result = 15'd13107;
      {3'd0, 3'd1} : result = 15'd11428;
      {3'd0, 3'd2} : result = 15'd20972;
      {3'd0, 3'd3} : result = 15'd12222;
      {3'd0, 3'd4} : result = 15'd16777;
      {3'd0, 3'd5} : result = 15'd15481;
      {3'd1, 3'd0} : result = 15'd11916;
      {3'd1, 3'd1} : result = 15'd10826;
      {3'd1, 3'd2} : result = 15'd19174;
      {3'd1, 3'd3} : result = 15'd11058;
      {3'd1, 3'd4} : result = 15'd14980;
      {3'd1, 3'd5} : result = 15'd14290;
      {3'd2, 3'd0} : result = 15'd10082;
      {3'd2, 3'd1} : result = 15'd8943;
      {3'd2, 3'd2} : result = 15'd15978;
      {3'd2, 3'd3} : result = 15'd9675;
      {3'd2, 3'd4} : result = 15'd12710;
      {3'd2, 3'd5} : result = 15'd11985;
      {3'd3, 3'd0} : result = 15'd9362;
      {3'd3, 3'd1} : result = 15'd8228;
      {3'd3, 3'd2} : result = 15'd14913;
      {3'd3, 3'd3} : result = 15'd8931;
      {3'd3, 3'd4} : result = 15'd11984;
      {3'd3, 3'd5} : result = 15'd11259;
      {3'd4, 3'd0} : result = 15'd8192;
      {3'd4, 3'd1} : result = 15'd7346;
      {3'd4, 3'd2} : result = 15'd13159;
      {3'd4, 3'd3} : result = 15'd7740;
      {3'd4, 3'd4} : result = 15'd10486;
      {3'd4, 3'd5} : result = 15'd9777;
      {3'd5, 3'd0} : result = 15'd7282;
      {3'd5, 3'd1} : result = 15'd6428;
      {3'd5, 3'd2} : result = 15'd11570;
      {3'd5, 3'd3} : result = 15'd6830;
      {3'd5, 3'd4} : result = 15'd9118;
      {3'd5, 3'd5} : result = 15'd8640;
      default: result = '0;
    endcase
    return result;
  endfunction

  // normAdjust8x8, the dequantization scale with flat weights divided by 16
  function automatic logic [5:0] norm_adjust8(input logic [2:0] rem, input logic [2:0] cls);
    logic [5:0] result;
    case ({
      rem, cls
    })
      {3'd0, 3'd0} : result = 6'd20;
      {3'd0, 3'd1} : result = 6'd18;
      {3'd0, 3'd2} : result = 6'd32;
      {3'd0, 3'd3} : result = 6'd19;
      {3'd0, 3'd4} : result = 6'd25;
      {3'd0, 3'd5} : result = 6'd24;
      {3'd1, 3'd0} : result = 6'd22;
      {3'd1, 3'd1} : result = 6'd19;
      {3'd1, 3'd2} : result = 6'd35;
      {3'd1, 3'd3} : result = 6'd21;
      {3'd1, 3'd4} : result = 6'd28;
      {3'd1, 3'd5} : result = 6'd26;
      {3'd2, 3'd0} : result = 6'd26;
      {3'd2, 3'd1} : result = 6'd23;
      {3'd2, 3'd2} : result = 6'd42;
      {3'd2, 3'd3} : result = 6'd24;
      {3'd2, 3'd4} : result = 6'd33;
      {3'd2, 3'd5} : result = 6'd31;
      {3'd3, 3'd0} : result = 6'd28;
      {3'd3, 3'd1} : result = 6'd25;
      {3'd3, 3'd2} : result = 6'd45;
      {3'd3, 3'd3} : result = 6'd26;
      {3'd3, 3'd4} : result = 6'd35;
      {3'd3, 3'd5} : result = 6'd33;
      {3'd4, 3'd0} : result = 6'd32;
      {3'd4, 3'd1} : result = 6'd28;
      {3'd4, 3'd2} : result = 6'd51;
      {3'd4, 3'd3} : result = 6'd30;
      {3'd4, 3'd4} : result = 6'd40;
      {3'd4, 3'd5} : result = 6'd38;
      {3'd5, 3'd0} : result = 6'd36;
      {3'd5, 3'd1} : result = 6'd32;
      {3'd5, 3'd2} : result = 6'd58;
      {3'd5, 3'd3} : result = 6'd34;
      {3'd5, 3'd4} : result = 6'd46;
      {3'd5, 3'd5} : result = 6'd43;
      default: result = '0;
    endcase
    return result;
  endfunction

  // Raster index of each 8x8 zig-zag position
  function automatic int zigzag8(input int pos);
    case (pos)
      0: return 0;
      1: return 1;
      2: return 8;
      3: return 16;
      4: return 9;
      5: return 2;
      6: return 3;
      7: return 10;
      8: return 17;
      9: return 24;
      10: return 32;
      11: return 25;
      12: return 18;
      13: return 11;
      14: return 4;
      15: return 5;
      16: return 12;
      17: return 19;
      18: return 26;
      19: return 33;
      20: return 40;
      21: return 48;
      22: return 41;
      23: return 34;
      24: return 27;
      25: return 20;
      26: return 13;
      27: return 6;
      28: return 7;
      29: return 14;
      30: return 21;
      31: return 28;
      32: return 35;
      33: return 42;
      34: return 49;
      35: return 56;
      36: return 57;
      37: return 50;
      38: return 43;
      39: return 36;
      40: return 29;
      41: return 22;
      42: return 15;
      43: return 23;
      44: return 30;
      45: return 37;
      46: return 44;
      47: return 51;
      48: return 58;
      49: return 59;
      50: return 52;
      51: return 45;
      52: return 38;
      53: return 31;
      54: return 39;
      55: return 46;
      56: return 53;
      57: return 60;
      58: return 61;
      59: return 54;
      60: return 47;
      61: return 55;
      62: return 62;
      default: return 63;
    endcase
  endfunction

endpackage
