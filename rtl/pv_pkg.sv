// Paisley-VENC shared types
package pv_pkg;

  // Picture limits
  localparam int unsigned MB_COL_W = 7;
  localparam int unsigned MB_ROW_W = 7;
  localparam int unsigned MB_IDX_W = 13;
  localparam int unsigned MIN_MB_COLS = 4;
  localparam int unsigned MAX_MB_COLS = 120;
  localparam int unsigned MAX_MB_ROWS = 68;
  localparam int unsigned PIX_W = 8;
  localparam int unsigned COORD_W = 12;
  localparam int unsigned QP_W = 6;
  localparam int unsigned NUM_REFS = 2;

  // Slot schedule
  localparam int unsigned SLOT_CYCLE_W = 16;
  localparam int unsigned SLOT_NUM_W = 16;
  localparam int unsigned MIN_SLOT_CYCLES = 800;
  localparam int unsigned PHASE_B_CYCLE = 610;
  localparam int unsigned STAGE_DONE_CYCLE = 780;
  localparam int unsigned PRIME_SLOTS = 5;
  localparam int unsigned DRAIN_SLOTS = 2;

  // Motion search limits
  localparam int unsigned MAX_SEARCH_X = 93;
  localparam int unsigned MAX_SEARCH_Y = 45;
  localparam int unsigned WIN_COLS = 16;
  localparam int unsigned WIN_ROWS = 112;
  localparam int unsigned MV_W = 12;
  localparam int unsigned IMV_W = 8;
  localparam int unsigned COST_W = 18;
  localparam int unsigned NUM_PARTS = 41;

  // Window and source read latencies, request cycle to response cycle
  localparam int unsigned LWIN_LATENCY = 3;
  localparam int unsigned DWIN_LATENCY = 2;
  localparam int unsigned CWIN_LATENCY = 2;
  localparam int unsigned SRC_LATENCY = 2;

  // AXI manager
  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned BURST_LEN_W = 4;
  localparam int unsigned MAX_READS_IN_FLIGHT = 16;
  localparam int unsigned NUM_RD_CLIENTS = 4;
  localparam int unsigned NUM_WR_CLIENTS = 2;
  localparam int unsigned RD_LUMA = 0;
  localparam int unsigned RD_CHROMA = 1;
  localparam int unsigned RD_SRC = 2;
  localparam int unsigned RD_MAP = 3;
  localparam int unsigned WR_REC = 0;
  localparam int unsigned WR_BS = 1;

  // APB register map
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_ROW_CREDIT = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_ERROR_INFO = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_FRAME_COUNT = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_PIC_SIZE = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_CROP = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_CODING = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_SEARCH = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_GOP = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_SLICE = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_QP = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_QP_LIMITS = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] REG_RC_TARGET = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_RC_CPB = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_SLOT = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_ESCAPE = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_DEBLOCK = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_DEADZONE = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_SRC_STRIDE = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_REC_BASE0 = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_REC_BASE1 = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_REC_BASE2 = 12'h068;
  localparam logic [APB_ADDR_W-1:0] REG_RING_BASE = 12'h070;
  localparam logic [APB_ADDR_W-1:0] REG_RING_SIZE = 12'h074;
  localparam logic [APB_ADDR_W-1:0] REG_RING_RDPTR = 12'h078;
  localparam logic [APB_ADDR_W-1:0] REG_RING_WRPTR = 12'h07C;
  localparam logic [APB_ADDR_W-1:0] REG_RING_NEAR_FULL = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_DESC_MAP = 12'h08C;
  localparam logic [APB_ADDR_W-1:0] REG_DESC_LUMA = 12'h090;
  localparam logic [APB_ADDR_W-1:0] REG_DESC_CHROMA = 12'h094;
  localparam logic [APB_ADDR_W-1:0] REG_DESC_PUSH = 12'h098;
  localparam logic [APB_ADDR_W-1:0] REG_DESC_LEVEL = 12'h09C;
  localparam logic [APB_ADDR_W-1:0] REG_LAST_FRAME_BITS = 12'h0A0;
  localparam logic [APB_ADDR_W-1:0] REG_ROW_DONE_COUNT = 12'h0A4;
  localparam logic [APB_DATA_W-1:0] BLOCK_ID = 32'h5056_4E43;

  // Rate control registers and limits
  localparam logic [APB_ADDR_W-1:0] REG_RC_INIT = 12'h0A8;
  localparam logic [APB_ADDR_W-1:0] REG_RC_MB = 12'h0AC;
  localparam int unsigned RC_MB_TARGET_W = 20;
  localparam int unsigned RC_SHIFT_W = 5;
  localparam int unsigned RC_OFFSET_MAX = 12;
  localparam int unsigned FILLER_MAX_BYTES = 4096;
  localparam int unsigned FILLER_NAL_BYTES = 1024;
  localparam int unsigned FILLER_W = $clog2(FILLER_MAX_BYTES + 1);
  localparam logic [4:0] NAL_FILLER = 5'd12;

  // Region-of-interest QP map, one 128-byte row per macroblock row
  localparam int unsigned MAP_OFFSET_W = 7;
  localparam int unsigned MAP_OFFSET_MAX = 51;
  localparam int unsigned MAP_ROW_BYTES = 128;
  localparam int unsigned DESC_PUSH_FORCE_IDR = 0;
  localparam int unsigned DESC_PUSH_MAP_EN = 1;

  // Interrupt causes, bit positions of IRQ_STATUS and IRQ_ENABLE
  localparam int unsigned IRQ_ROW_DONE = 0;
  localparam int unsigned IRQ_FRAME_DONE = 1;
  localparam int unsigned IRQ_RING_NEAR_FULL = 2;
  localparam int unsigned IRQ_BUS_ERROR = 3;
  localparam int unsigned IRQ_DEADLINE_MISS = 4;
  localparam int unsigned IRQ_CONFIG_ERROR = 5;
  localparam int unsigned IRQ_FRAME_ABANDONED = 6;
  localparam int unsigned IRQ_SLOT_OVERRUN = 7;
  localparam int unsigned NUM_IRQ = 8;

  // Scalar types
  typedef logic [MB_IDX_W-1:0] mb_idx_t;
  typedef logic [MB_COL_W-1:0] mb_col_t;
  typedef logic [MB_ROW_W-1:0] mb_row_t;
  typedef logic [QP_W-1:0] qp_t;
  typedef logic signed [MAP_OFFSET_W-1:0] map_offset_t;
  typedef logic [PIX_W-1:0] pixel_t;
  typedef logic signed [COORD_W-1:0] coord_t;
  typedef logic [SLOT_CYCLE_W-1:0] slot_cycle_t;
  typedef logic [SLOT_NUM_W-1:0] slot_num_t;
  typedef logic [COST_W-1:0] cost_t;

  // Motion cost factor by QP, round(sqrt(0.85 * 2^((QP - 12) / 3)))
  localparam logic [6:0] LAMBDA[52] = '{
      7'd0, 7'd0, 7'd0, 7'd0, 7'd0, 7'd0, 7'd0, 7'd1, 7'd1, 7'd1, 7'd1, 7'd1, 7'd1,
      7'd1, 7'd1, 7'd1, 7'd1, 7'd2, 7'd2, 7'd2, 7'd2, 7'd3, 7'd3, 7'd3, 7'd4, 7'd4,
      7'd5, 7'd5, 7'd6, 7'd7, 7'd7, 7'd8, 7'd9, 7'd10, 7'd12, 7'd13, 7'd15, 7'd17, 7'd19,
      7'd21, 7'd23, 7'd26, 7'd30, 7'd33, 7'd37, 7'd42, 7'd47, 7'd53, 7'd59, 7'd66, 7'd74, 7'd83
  };

  function automatic logic [6:0] lambda_of(input qp_t qp);
    return (qp > qp_t'(51)) ? LAMBDA[51] : LAMBDA[qp];
  endfunction

  typedef enum logic [1:0] {
    PROFILE_BASELINE = 2'd0,
    PROFILE_MAIN     = 2'd1,
    PROFILE_HIGH     = 2'd2
  } profile_e;

  // Shadowed frame configuration, copied from the live registers at frame start
  typedef struct packed {
    mb_col_t mb_cols;
    mb_row_t mb_rows;
    logic [2:0] crop_right;
    logic [2:0] crop_bottom;
    profile_e profile;
    logic [7:0] level_idc;
    logic transform_8x8;
    logic signed [4:0] chroma_qp_offset;
    logic num_refs_minus1;
    logic [6:0] search_x;
    logic [5:0] search_y;
    logic [15:0] idr_period;
    logic refresh_en;
    logic [3:0] refresh_cols;
    mb_row_t slice_rows;
    logic rc_cbr;
    qp_t qp_i;
    qp_t qp_p;
    qp_t qp_min;
    qp_t qp_max;
    logic [31:0] rc_target_bits;
    logic [31:0] rc_cpb_bits;
    slot_cycle_t slot_cycles;
    logic [15:0] escape_watermark;
    logic [1:0] deblock_idc;
    logic signed [3:0] alpha_offset_div2;
    logic signed [3:0] beta_offset_div2;
    logic [9:0] deadzone_intra;
    logic [9:0] deadzone_inter;
    logic [15:0] src_stride;
    logic [31:0] rec_base0;
    logic [31:0] rec_base1;
    logic [31:0] rec_base2;
    logic [31:0] ring_base;
    logic [31:0] ring_size;
    logic [31:0] rc_init_bits;
    logic [RC_MB_TARGET_W-1:0] rc_mb_target;
    logic [RC_SHIFT_W-1:0] rc_gain_shift;
  } pv_cfg_t;

  // Rolling intra refresh column and refreshed areas, in macroblock columns
  localparam int unsigned REFRESH_ROOM_W = MB_COL_W + 2;
  localparam int unsigned REFRESH_XMAX_W = 16;
  localparam int unsigned REFRESH_MIN_SEARCH_X = 13;

  typedef logic signed [REFRESH_ROOM_W-1:0] refresh_room_t;
  typedef logic signed [REFRESH_XMAX_W-1:0] refresh_xmax_t;

  typedef struct packed {
    mb_col_t start;
    mb_col_t stop;
    mb_col_t [NUM_REFS-1:0] ref_end;
    logic restart;
  } pv_refresh_t;

  // Each helper reads only some of the fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic refresh_column(input pv_refresh_t refresh, input mb_col_t col);
    return col >= refresh.start && col < refresh.stop;
  endfunction

  function automatic logic refresh_done(input pv_refresh_t refresh, input mb_col_t col);
    return col < refresh.start;
  endfunction

  // Columns from the macroblock to the end of the refreshed area of a reference
  function automatic refresh_room_t refresh_room(input pv_refresh_t refresh, input mb_col_t col,
                                                 input logic ref_sel);
    return refresh_room_t'({2'b00, refresh.ref_end[ref_sel]}) - refresh_room_t'({2'b00, col});
  endfunction

  function automatic logic refresh_usable(input pv_refresh_t refresh, input mb_col_t col,
                                          input logic ref_sel, input logic [6:0] search_x);
    refresh_room_t room;
    room = refresh_room(refresh, col, ref_sel);
    return room >= refresh_room_t'(2) ||
           (room == refresh_room_t'(1) && search_x >= 7'(REFRESH_MIN_SEARCH_X));
  endfunction

  // Largest horizontal vector in quarter samples, 64 room - 88
  function automatic refresh_xmax_t refresh_xmax(input pv_refresh_t refresh, input mb_col_t col,
                                                 input logic ref_sel);
    return (refresh_xmax_t'(refresh_room(refresh, col, ref_sel)) <<< 6) - refresh_xmax_t'(88);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Per-frame information fixed at frame start
  typedef struct packed {
    logic idr;
    logic [15:0] idr_pic_id;
    logic [3:0] frame_num;
    logic [1:0] rec_buf;
    logic [1:0] ref0_buf;
    logic [1:0] ref1_buf;
    logic [1:0] num_refs_active;
    logic [31:0] src_luma;
    logic [31:0] src_chroma;
    logic map_en;
    logic [31:0] map_addr;
    logic rc_restart;
    pv_refresh_t refresh;
  } pv_frame_t;

  // Stage start strobe; fields are valid in the cycle start is high
  typedef struct packed {
    logic start;
    logic bubble;
    mb_idx_t mb_idx;
    mb_col_t mb_col;
    mb_row_t mb_row;
    logic slice_first;
    logic slice_top;
    logic slice_last;
    logic frame_last;
    logic close_slice;
    qp_t qp;
  } pv_strobe_t;

  // Motion vector in quarter samples
  typedef struct packed {
    logic signed [MV_W-1:0] x;
    logic signed [MV_W-1:0] y;
  } mv_t;

  // Integer motion vector in whole samples
  typedef struct packed {
    logic signed [IMV_W-1:0] x;
    logic signed [IMV_W-1:0] y;
  } imv_t;

  typedef enum logic [3:0] {
    MB_P_SKIP  = 4'd0,
    MB_P_16X16 = 4'd1,
    MB_P_16X8  = 4'd2,
    MB_P_8X16  = 4'd3,
    MB_P_8X8   = 4'd4,
    MB_I4      = 4'd5,
    MB_I8      = 4'd6,
    MB_I16     = 4'd7,
    MB_PCM     = 4'd8
  } mb_kind_e;

  // Sub-macroblock type of a P_8x8 quadrant, equal to sub_mb_type
  typedef enum logic [1:0] {
    SUB_8X8 = 2'd0,
    SUB_8X4 = 2'd1,
    SUB_4X8 = 2'd2,
    SUB_4X4 = 2'd3
  } sub_kind_e;

  // Final macroblock record, produced by S3 at the end of its slot
  typedef struct packed {
    logic valid;
    mb_idx_t mb_idx;
    mb_col_t mb_col;
    mb_row_t mb_row;
    mb_kind_e kind;
    sub_kind_e [3:0] sub_kind;
    logic [1:0] i16_mode;
    logic [1:0] chroma_mode;
    logic [15:0][3:0] i4_modes;
    logic transform_8x8;
    logic [3:0] ref_idx;
    mv_t [15:0] mv;
    qp_t qp;
    logic [5:0] cbp;
    logic [15:0][4:0] luma_nz;
    logic [7:0][4:0] chroma_nz;
  } pv_mb_rec_t;

  // Integer search result of one partition
  typedef struct packed {
    imv_t mv;
    cost_t cost;
  } pv_part_t;

  // S1 to S2 buffer contents
  typedef struct packed {
    logic valid;
    mb_idx_t mb_idx;
    mv_t [NUM_REFS-1:0] mvp;
    pv_part_t [NUM_REFS-1:0][NUM_PARTS-1:0] part;
  } pv_ime_result_t;

  // S2 to S3 inter decision
  typedef struct packed {
    logic valid;
    mb_idx_t mb_idx;
    mb_kind_e kind;
    sub_kind_e [3:0] sub_kind;
    logic [3:0] ref_idx;
    mv_t [15:0] mv;
    mv_t skip_mv;
    cost_t cost;
  } pv_inter_t;

  // Luma prediction row written by S2 into the S3 buffer
  typedef struct packed {
    logic valid;
    logic [3:0] row;
    logic [15:0][PIX_W-1:0] pix;
  } pv_pred_wr_t;

  // Quantized block written by S3 into the S4 coefficient buffer
  typedef struct packed {
    logic valid;
    logic [4:0] blk;
    logic [15:0][15:0] level;
  } pv_coef_wr_t;

  // Unfiltered reconstruction row written by S3 into the S4 deblocking buffer
  typedef struct packed {
    logic valid;
    logic [4:0] row;
    logic [15:0][PIX_W-1:0] pix;
  } pv_recon_wr_t;

  // Window and source reads
  typedef struct packed {
    logic valid;
    logic ref_sel;
    coord_t x;
    coord_t y;
  } pv_win_req_t;

  typedef struct packed {
    logic valid;
    logic [15:0][31:0][PIX_W-1:0] pix;
  } pv_lwin_rsp_t;

  typedef struct packed {
    logic valid;
    logic [31:0][PIX_W-1:0] pix;
  } pv_dwin_rsp_t;

  typedef struct packed {
    logic valid;
    logic [15:0][PIX_W-1:0] cb;
    logic [15:0][PIX_W-1:0] cr;
  } pv_cwin_rsp_t;

  typedef struct packed {
    logic valid;
    logic chroma;
    logic [3:0] row;
  } pv_src_req_t;

  typedef struct packed {
    logic valid;
    logic [15:0][PIX_W-1:0] pix;
  } pv_src_rsp_t;

  // Memory client requests and responses
  typedef struct packed {
    logic valid;
    logic [AXI_ADDR_W-1:0] addr;
    logic [BURST_LEN_W-1:0] len;
    slot_num_t deadline;
    mb_idx_t mb_idx;
  } pv_rd_req_t;

  typedef struct packed {
    logic valid;
    logic [AXI_DATA_W-1:0] data;
    logic last;
    logic err;
  } pv_rd_beat_t;

  typedef struct packed {
    logic valid;
    logic [AXI_ADDR_W-1:0] addr;
    logic [BURST_LEN_W-1:0] len;
  } pv_wr_req_t;

  typedef struct packed {
    logic valid;
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic last;
  } pv_wr_beat_t;

  typedef struct packed {
    logic valid;
    logic err;
  } pv_wr_rsp_t;

  typedef enum logic [1:0] {
    ERR_NONE   = 2'd0,
    ERR_SLVERR = 2'd1,
    ERR_DECERR = 2'd2,
    ERR_LATE   = 2'd3
  } err_kind_e;

  typedef struct packed {
    logic valid;
    err_kind_e kind;
    logic [1:0] client;
    mb_idx_t mb_idx;
  } pv_rd_err_t;

  // Entropy tokens from pv_syn to pv_cabac
  typedef enum logic [3:0] {
    TOK_RAW         = 4'd0,
    TOK_NAL_START   = 4'd1,
    TOK_NAL_END     = 4'd2,
    TOK_CABAC_INIT  = 4'd3,
    TOK_CABAC_SE    = 4'd4,
    TOK_CABAC_BLOCK = 4'd5,
    TOK_CABAC_COEF  = 4'd6,
    TOK_CABAC_TERM  = 4'd7,
    TOK_PCM_ALIGN   = 4'd8,
    TOK_FRAME_END   = 4'd9
  } tok_kind_e;

  localparam int unsigned TOK_VALUE_W = 32;

  // CABAC syntax element carried in aux of a TOK_CABAC_SE token
  typedef enum logic [3:0] {
    SE_MB_SKIP          = 4'd0,
    SE_MB_TYPE_I        = 4'd1,
    SE_MB_TYPE_P        = 4'd2,
    SE_SUB_MB_TYPE      = 4'd3,
    SE_REF_IDX          = 4'd4,
    SE_MVD_X            = 4'd5,
    SE_MVD_Y            = 4'd6,
    SE_INTRA_MODE       = 4'd7,
    SE_CHROMA_MODE      = 4'd8,
    SE_CBP              = 4'd9,
    SE_QP_DELTA         = 4'd10,
    SE_TRANSFORM_8X8    = 4'd11
  } cabac_se_e;

  // Residual block category of a TOK_CABAC_BLOCK token, equal to ctxBlockCat
  typedef enum logic [2:0] {
    CAT_LUMA_DC   = 3'd0,
    CAT_LUMA_AC   = 3'd1,
    CAT_LUMA_4X4  = 3'd2,
    CAT_CHROMA_DC = 3'd3,
    CAT_CHROMA_AC = 3'd4,
    CAT_LUMA_8X8  = 3'd5
  } cabac_cat_e;

  typedef struct packed {
    logic valid;
    tok_kind_e kind;
    logic [5:0] nbits;
    logic [TOK_VALUE_W-1:0] value;
    logic [7:0] aux;
  } pv_token_t;

  // Bit positions of the TOK_NAL_END value field
  localparam int unsigned NAL_END_TRAILING = 0;
  localparam int unsigned NAL_END_SLICE = 1;
  localparam int unsigned NAL_END_FRAME = 2;

  // Events reported to pv_ctl for status and interrupts
  typedef struct packed {
    logic row_done;
    logic frame_done;
    logic bus_error;
    logic deadline_miss;
    logic config_error;
    logic frame_abandoned;
    logic slot_overrun;
    pv_rd_err_t rd_err;
  } pv_events_t;

  // I_PCM escape on coder backlog
  localparam int unsigned ESCAPE_WATERMARK_MAX = 5400;
  localparam int unsigned CODER_CYCLES_W = 16;
  localparam int unsigned BACKLOG_W = 18;
  localparam int unsigned SLICE_START_CYCLES = 64;
  localparam int unsigned IDR_START_CYCLES = 32;
  localparam int unsigned PCM_SAMPLE_CYCLES = 400;
  localparam int unsigned ESCAPE_COST_CYCLE = 634;
  localparam int unsigned ESCAPE_DECIDE_CYCLE = ESCAPE_COST_CYCLE + 2;

  typedef logic [CODER_CYCLES_W-1:0] coder_cycles_t;
  typedef logic [BACKLOG_W-1:0] backlog_t;

  // Coder cycles of the macroblock in S3 as it would be coded, to pv_slot
  typedef struct packed {
    logic          valid;
    mb_idx_t       mb_idx;
    coder_cycles_t cycles;
  } pv_coder_cost_t;

  // Escape decision from pv_slot
  typedef struct packed {
    logic    valid;
    mb_idx_t mb_idx;
    logic    escape;
  } pv_escape_t;

  // Bins and coder cycles of a macroblock as finally coded
  typedef struct packed {
    logic          valid;
    mb_idx_t       mb_idx;
    coder_cycles_t bin_count;
    coder_cycles_t cycles;
  } pv_mb_bins_t;

endpackage
