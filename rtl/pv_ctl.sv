// Registers, descriptor queue and row credit
module pv_ctl
  import pv_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // APB4 subordinate
    input  logic                        i_apb_psel,
    input  logic                        i_apb_penable,
    input  logic                        i_apb_pwrite,
    input  logic       [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic       [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic       [           3:0] i_apb_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // Protection attributes do not restrict any register of this block
    input  logic       [           2:0] i_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       [APB_DATA_W-1:0] o_apb_prdata,
    output logic                        o_apb_pready,
    output logic                        o_apb_pslverr,
    // ISP rows and interrupt
    input  logic                        i_isp_row_toggle,
    output logic                        o_irq,
    // Frame issue to pv_slot
    input  logic                        i_frame_req,
    output logic                        o_frame_go,
    output pv_cfg_t                     o_cfg,
    output pv_frame_t                   o_frame,
    output logic       [    MB_ROW_W:0] o_rows_ready,
    input  logic                        i_frame_end,
    input  logic                        i_force_idr,
    // Events and ring pointers
    input  pv_events_t                  i_events,
    input  logic       [          31:0] i_ring_wrptr,
    input  logic       [          31:0] i_last_frame_bits,
    output logic       [          31:0] o_ring_rdptr,
    output logic                        o_enable,
    output logic                        o_ring_restart
);

  // Writable registers, shadowed words first
  localparam int unsigned W_PIC_SIZE = 0;
  localparam int unsigned W_CROP = 1;
  localparam int unsigned W_CODING = 2;
  localparam int unsigned W_SEARCH = 3;
  localparam int unsigned W_GOP = 4;
  localparam int unsigned W_SLICE = 5;
  localparam int unsigned W_QP = 6;
  localparam int unsigned W_QP_LIMITS = 7;
  localparam int unsigned W_RC_TARGET = 8;
  localparam int unsigned W_RC_CPB = 9;
  localparam int unsigned W_SLOT = 10;
  localparam int unsigned W_ESCAPE = 11;
  localparam int unsigned W_DEBLOCK = 12;
  localparam int unsigned W_DEADZONE = 13;
  localparam int unsigned W_SRC_STRIDE = 14;
  localparam int unsigned W_REC_BASE0 = 15;
  localparam int unsigned W_REC_BASE1 = 16;
  localparam int unsigned W_REC_BASE2 = 17;
  localparam int unsigned W_RING_BASE = 18;
  localparam int unsigned W_RING_SIZE = 19;
  localparam int unsigned W_RC_INIT = 20;
  localparam int unsigned W_RC_MB = 21;
  localparam int unsigned W_CTRL = 22;
  localparam int unsigned W_IRQ_ENABLE = 23;
  localparam int unsigned W_RING_RDPTR = 24;
  localparam int unsigned W_RING_NEAR_FULL = 25;
  localparam int unsigned W_DESC_LUMA = 26;
  localparam int unsigned W_DESC_CHROMA = 27;
  localparam int unsigned W_DESC_MAP = 28;
  localparam int unsigned NUM_RW = 29;
  localparam int unsigned NUM_CFG_WORDS = 22;

  localparam logic [APB_ADDR_W-1:0] RW_ADDR[NUM_RW] = '{
      REG_PIC_SIZE,
      REG_CROP,
      REG_CODING,
      REG_SEARCH,
      REG_GOP,
      REG_SLICE,
      REG_QP,
      REG_QP_LIMITS,
      REG_RC_TARGET,
      REG_RC_CPB,
      REG_SLOT,
      REG_ESCAPE,
      REG_DEBLOCK,
      REG_DEADZONE,
      REG_SRC_STRIDE,
      REG_REC_BASE0,
      REG_REC_BASE1,
      REG_REC_BASE2,
      REG_RING_BASE,
      REG_RING_SIZE,
      REG_RC_INIT,
      REG_RC_MB,
      REG_CTRL,
      REG_IRQ_ENABLE,
      REG_RING_RDPTR,
      REG_RING_NEAR_FULL,
      REG_DESC_LUMA,
      REG_DESC_CHROMA,
      REG_DESC_MAP
  };

  localparam logic [31:0] RW_MASK[NUM_RW] = '{
      32'h007F_007F,
      32'h0000_0707,
      32'h1F01_FF03,
      32'h003F_7F01,
      32'h00F1_FFFF,
      32'h0000_007F,
      32'h0001_3F3F,
      32'h0000_3F3F,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h000F_0F03,
      32'h03FF_03FF,
      32'h0000_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h1F0F_FFFF,
      32'h0000_0001,
      32'h0000_00FF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF
  };

  localparam logic [31:0] RW_RESET[NUM_RW] = '{
      32'h0009_000B,
      32'h0000_0000,
      32'h0000_2800,
      32'h002D_5D00,
      32'h0000_001E,
      32'h0000_0000,
      32'h0000_1C1C,
      32'h0000_3300,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0320,
      32'(ESCAPE_WATERMARK_MAX),
      32'h0000_0000,
      32'h00AB_0155,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0C00_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000
  };

  localparam int unsigned DESC_DEPTH = 4;
  localparam int unsigned DESC_W = 98;
  localparam int unsigned DESC_COUNT_W = $clog2(DESC_DEPTH + 1);
  localparam int unsigned CREDIT_W = 8;
  localparam logic [CREDIT_W-1:0] CREDIT_MAX = '1;
  localparam int unsigned SYNC_SETTLE = 3;

  typedef logic [NUM_CFG_WORDS-1:0][31:0] cfg_words_t;

  typedef struct packed {
    logic [31:0] luma;
    logic [31:0] chroma;
    logic [31:0] map;
    logic        map_en;
    logic        force_idr;
  } desc_t;

  typedef enum logic [1:0] {
    ISSUE_IDLE,
    ISSUE_CHECK,
    ISSUE_DECIDE
  } issue_state_e;

  // Unpack the shadowed words into the frame configuration
  function automatic pv_cfg_t cfg_from_words(input cfg_words_t words);
    pv_cfg_t cfg;
    cfg = '0;
    cfg.mb_cols = words[W_PIC_SIZE][6:0];
    cfg.mb_rows = words[W_PIC_SIZE][22:16];
    cfg.crop_right = words[W_CROP][2:0];
    cfg.crop_bottom = words[W_CROP][10:8];
    cfg.profile = profile_e'(words[W_CODING][1:0]);
    cfg.level_idc = words[W_CODING][15:8];
    cfg.transform_8x8 = words[W_CODING][16];
    cfg.chroma_qp_offset = words[W_CODING][28:24];
    cfg.num_refs_minus1 = words[W_SEARCH][0];
    cfg.search_x = words[W_SEARCH][14:8];
    cfg.search_y = words[W_SEARCH][21:16];
    cfg.idr_period = words[W_GOP][15:0];
    cfg.refresh_en = words[W_GOP][16];
    cfg.refresh_cols = words[W_GOP][23:20];
    cfg.slice_rows = words[W_SLICE][6:0];
    cfg.qp_i = words[W_QP][5:0];
    cfg.qp_p = words[W_QP][13:8];
    cfg.rc_cbr = words[W_QP][16];
    cfg.qp_min = words[W_QP_LIMITS][5:0];
    cfg.qp_max = words[W_QP_LIMITS][13:8];
    cfg.rc_target_bits = words[W_RC_TARGET];
    cfg.rc_cpb_bits = words[W_RC_CPB];
    cfg.slot_cycles = words[W_SLOT][15:0];
    cfg.escape_watermark = words[W_ESCAPE][15:0];
    cfg.deblock_idc = words[W_DEBLOCK][1:0];
    cfg.alpha_offset_div2 = words[W_DEBLOCK][11:8];
    cfg.beta_offset_div2 = words[W_DEBLOCK][19:16];
    cfg.deadzone_intra = words[W_DEADZONE][9:0];
    cfg.deadzone_inter = words[W_DEADZONE][25:16];
    cfg.src_stride = words[W_SRC_STRIDE][15:0];
    cfg.rec_base0 = words[W_REC_BASE0];
    cfg.rec_base1 = words[W_REC_BASE1];
    cfg.rec_base2 = words[W_REC_BASE2];
    cfg.ring_base = words[W_RING_BASE];
    cfg.ring_size = words[W_RING_SIZE];
    cfg.rc_init_bits = words[W_RC_INIT];
    cfg.rc_mb_target = words[W_RC_MB][RC_MB_TARGET_W-1:0];
    cfg.rc_gain_shift = words[W_RC_MB][28:24];
    return cfg;
  endfunction

  // Reset values of the shadowed words
  function automatic cfg_words_t reset_words();
    cfg_words_t words;
    for (int i = 0; i < NUM_CFG_WORDS; i++) words[i] = RW_RESET[i];
    return words;
  endfunction

  logic         [      NUM_RW-1:0][31:0] regs_r;
  logic         [            31:0]       ring_base_r;
  logic         [            31:0]       ring_size_r;
  logic                                  enable_q_r;
  logic                                  enable_rise;
  logic         [            31:0]       ring_base_now;
  logic         [            31:0]       ring_size_now;
  cfg_words_t                            cand_words_r;
  cfg_words_t                            shadow_words_r;
  // Only the checked fields of the candidate are read, the rest go out through the shadow
  /* verilator lint_off UNUSEDSIGNAL */
  pv_cfg_t                               cand_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  desc_t                                 cand_desc_r;

  logic                                  pready_r;
  logic         [  APB_DATA_W-1:0]       prdata_r;
  logic                                  pslverr_r;
  logic                                  apb_setup;
  logic                                  apb_access;
  logic                                  reg_write;
  logic         [  APB_DATA_W-1:0]       byte_mask;
  logic                                  addr_mapped;
  logic         [  APB_DATA_W-1:0]       read_data;

  desc_t                                 desc_in;
  desc_t                                 desc_head;
  logic                                  desc_push;
  logic                                  desc_pop;
  logic                                  desc_full;
  logic                                  desc_full_access;
  logic                                  desc_empty;
  logic         [DESC_COUNT_W-1:0]       desc_count;

  issue_state_e                          issue_state_r;
  logic                                  issue_start;
  logic                                  cfg_bad_r;
  logic                                  idr_r;
  logic                                  frame_go;
  logic                                  frame_idr;
  logic                                  cfg_error;
  logic                                  idr_pending_r;
  logic                                  restart_pending_r;
  logic         [            15:0]       pics_since_idr_r;
  logic         [            15:0]       idr_count_r;
  logic         [             1:0]       next_rec_buf_r;
  pv_frame_t                             frame_r;
  logic                                  busy_r;

  logic                                  toggle_sync;
  logic                                  toggle_ref_r;
  logic         [             1:0]       settle_r;
  logic                                  toggle_edge;
  logic         [    CREDIT_W-1:0]       credit_r;
  logic         [    CREDIT_W-1:0]       credit_base;
  logic         [      CREDIT_W:0]       credit_sub;
  logic signed  [    CREDIT_W+2:0]       credit_sum;
  logic         [      MB_ROW_W:0]       rows_ready_r;

  logic         [            31:0]       ring_diff_r;
  logic                                  ring_wrapped_r;
  logic         [            31:0]       ring_used;
  logic                                  near_full_r;
  logic                                  near_full_q_r;
  logic         [     NUM_IRQ-1:0]       irq_set;
  logic         [     NUM_IRQ-1:0]       irq_status_r;
  logic                                  irq_r;
  logic         [            31:0]       error_info_r;
  logic         [            31:0]       frame_count_r;
  logic         [            31:0]       row_done_count_r;

  // Decode APB phases
  assign apb_setup  = i_apb_psel && !i_apb_penable;
  assign apb_access = i_apb_psel && i_apb_penable && pready_r;
  assign reg_write  = apb_access && i_apb_pwrite && !pslverr_r;

  always_comb begin
    for (int i = 0; i < 4; i++) byte_mask[8*i+:8] = {8{i_apb_pstrb[i]}};
  end

  // Decode the register map
  always_comb begin
    addr_mapped = 1'b0;
    for (int i = 0; i < NUM_RW; i++) begin
      if (i_apb_paddr == RW_ADDR[i]) addr_mapped = 1'b1;
    end
    case (i_apb_paddr)
      REG_ID, REG_STATUS, REG_IRQ_STATUS, REG_ROW_CREDIT, REG_ERROR_INFO, REG_FRAME_COUNT,
      REG_RING_WRPTR, REG_DESC_PUSH, REG_DESC_LEVEL, REG_LAST_FRAME_BITS, REG_ROW_DONE_COUNT:
      addr_mapped = 1'b1;
      default: ;
    endcase
  end

  // Select read data
  always_comb begin
    read_data = '0;
    for (int i = 0; i < NUM_RW; i++) begin
      if (i_apb_paddr == RW_ADDR[i]) read_data = regs_r[i];
    end
    case (i_apb_paddr)
      REG_ID: read_data = BLOCK_ID;
      REG_STATUS: read_data = {25'd0, desc_count, 3'd0, busy_r};
      REG_IRQ_STATUS: read_data = 32'(irq_status_r);
      REG_ROW_CREDIT: read_data = 32'(credit_r);
      REG_ERROR_INFO: read_data = error_info_r;
      REG_FRAME_COUNT: read_data = frame_count_r;
      REG_RING_WRPTR: read_data = i_ring_wrptr;
      REG_DESC_LEVEL: read_data = 32'(desc_count);
      REG_ROW_DONE_COUNT: read_data = row_done_count_r;
      REG_LAST_FRAME_BITS: read_data = i_last_frame_bits;
      default: ;
    endcase
  end

  // Find the queue full at the end of the access phase
  // No push falls in a setup phase, and a take in the access phase frees an entry for the push.
  assign desc_full_access = desc_full && !desc_pop && issue_state_r != ISSUE_CHECK;

  // Register read data and errors in the setup phase
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r  <= 1'b0;
      prdata_r  <= '0;
      pslverr_r <= 1'b0;
    end else begin
      pready_r <= 1'b1;
      if (apb_setup) begin
        prdata_r <= i_apb_pwrite ? '0 : read_data;
        pslverr_r <= !addr_mapped ||
                     (i_apb_pwrite && i_apb_paddr == REG_DESC_PUSH && desc_full_access);
      end
    end
  end

  assign o_apb_pready  = pready_r;
  assign o_apb_prdata  = prdata_r;
  assign o_apb_pslverr = pslverr_r;

  // Write the RW registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_RW; i++) regs_r[i] <= RW_RESET[i];
    end else if (reg_write) begin
      for (int i = 0; i < NUM_RW; i++) begin
        if (i_apb_paddr == RW_ADDR[i]) begin
          regs_r[i] <= (regs_r[i] & ~byte_mask) | (i_apb_pwdata & byte_mask & RW_MASK[i]);
        end
      end
    end
  end

  // Sample the ring when ENABLE rises
  // A frame can be issued in the cycle of the rise, so it takes the ring from the registers.
  assign enable_rise   = regs_r[W_CTRL][0] && !enable_q_r;
  assign ring_base_now = enable_rise ? regs_r[W_RING_BASE] : ring_base_r;
  assign ring_size_now = enable_rise ? regs_r[W_RING_SIZE] : ring_size_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_q_r  <= 1'b0;
      ring_base_r <= '0;
      ring_size_r <= '0;
    end else begin
      enable_q_r <= regs_r[W_CTRL][0];
      if (enable_rise) begin
        ring_base_r <= regs_r[W_RING_BASE];
        ring_size_r <= regs_r[W_RING_SIZE];
      end
    end
  end

  assign o_enable = regs_r[W_CTRL][0];
  assign o_ring_restart = enable_rise;
  assign o_ring_rdptr = regs_r[W_RING_RDPTR];

  // Descriptor queue
  assign desc_push = reg_write && i_apb_paddr == REG_DESC_PUSH;

  always_comb begin
    desc_in           = '0;
    desc_in.luma      = regs_r[W_DESC_LUMA];
    desc_in.chroma    = regs_r[W_DESC_CHROMA];
    desc_in.map       = regs_r[W_DESC_MAP];
    desc_in.map_en    = i_apb_pwdata[DESC_PUSH_MAP_EN];
    desc_in.force_idr = i_apb_pwdata[DESC_PUSH_FORCE_IDR];
  end

  pv_fifo #(
      .WIDTH    (DESC_W),
      .DEPTH    (DESC_DEPTH),
      .POP_FREES(1'b1)
  ) u_desc_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (desc_push),
      .i_data (desc_in),
      .o_full (desc_full),
      .i_pop  (desc_pop),
      .o_data (desc_head),
      .o_empty(desc_empty),
      .o_count(desc_count)
  );

  // Issue a frame in three steps: capture, check, start or reject
  assign issue_start = issue_state_r == ISSUE_IDLE && i_frame_req && regs_r[W_CTRL][0] &&
                       !desc_empty && credit_r != '0;
  assign cand_cfg = cfg_from_words(cand_words_r);

  // High profile validity
  // PROFILE 2 codes with CABAC, so it takes the watermark limit of PROFILE 1
  logic profile_bad;

  assign profile_bad = (cand_cfg.profile > PROFILE_HIGH) ||
      (cand_cfg.profile != PROFILE_BASELINE &&
       cand_cfg.escape_watermark > 16'(ESCAPE_WATERMARK_MAX)) ||
      (cand_cfg.transform_8x8 && cand_cfg.profile != PROFILE_HIGH);
  assign desc_pop = issue_state_r == ISSUE_DECIDE;
  assign cfg_error = issue_state_r == ISSUE_DECIDE && cfg_bad_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_state_r <= ISSUE_IDLE;
      cand_words_r  <= reset_words();
      cand_desc_r   <= '0;
      cfg_bad_r     <= 1'b0;
      idr_r         <= 1'b0;
    end else begin
      case (issue_state_r)
        ISSUE_IDLE: begin
          if (issue_start) begin
            cand_words_r <= {
              regs_r[W_RC_MB],
              regs_r[W_RC_INIT],
              ring_size_now,
              ring_base_now,
              regs_r[W_REC_BASE2:0]
            };
            cand_desc_r <= desc_head;
            issue_state_r <= ISSUE_CHECK;
          end
        end
        ISSUE_CHECK: begin
          cfg_bad_r <= cand_cfg.mb_cols < 7'(MIN_MB_COLS) || cand_cfg.mb_cols > 7'(MAX_MB_COLS) ||
                       cand_cfg.mb_rows < 7'd1 || cand_cfg.mb_rows > 7'(MAX_MB_ROWS) ||
                       profile_bad ||
                       cand_cfg.search_x < 7'd4 || cand_cfg.search_x > 7'(MAX_SEARCH_X) ||
                       cand_cfg.search_y < 6'd4 || cand_cfg.search_y > 6'(MAX_SEARCH_Y) ||
                       cand_cfg.slot_cycles < SLOT_CYCLE_W'(MIN_SLOT_CYCLES) ||
                       cand_cfg.src_stride[6:0] != '0 ||
                       cand_cfg.src_stride < 16'({cand_cfg.mb_cols, 4'd0} - {cand_cfg.crop_right, 1'b0}) ||
                       cand_desc_r.luma[6:0] != '0 || cand_desc_r.chroma[6:0] != '0 ||
                       (cand_desc_r.map_en && cand_desc_r.map[6:0] != '0) ||
                       cand_cfg.rec_base0[11:0] != '0 || cand_cfg.rec_base1[11:0] != '0 ||
                       cand_cfg.rec_base2[11:0] != '0 ||
                       cand_cfg.qp_i > 6'd51 || cand_cfg.qp_p > 6'd51 ||
                       cand_cfg.qp_min > 6'd51 || cand_cfg.qp_max > 6'd51 ||
                       cand_cfg.qp_min > cand_cfg.qp_max ||
                       cand_cfg.alpha_offset_div2 < -4'sd6 || cand_cfg.alpha_offset_div2 > 4'sd6 ||
                       cand_cfg.beta_offset_div2 < -4'sd6 || cand_cfg.beta_offset_div2 > 4'sd6 ||
                       cand_cfg.chroma_qp_offset < -5'sd12 || cand_cfg.chroma_qp_offset > 5'sd12 ||
                       cand_cfg.ring_base[11:0] != '0 || cand_cfg.ring_size[11:0] != '0 ||
                       cand_cfg.ring_size == '0 ||
                       (cand_cfg.refresh_en && cand_cfg.refresh_cols == '0) ||
                       (cand_cfg.rc_cbr && (cand_cfg.rc_target_bits == '0 ||
                        cand_cfg.rc_cpb_bits == '0 || cand_cfg.rc_mb_target == '0 ||
                        cand_cfg.rc_init_bits > cand_cfg.rc_cpb_bits));
          idr_r <= cand_desc_r.force_idr ||
                   (cand_cfg.idr_period != '0 && !cand_cfg.refresh_en &&
                    pics_since_idr_r == cand_cfg.idr_period) ||
                   cand_cfg.mb_cols != o_cfg.mb_cols || cand_cfg.mb_rows != o_cfg.mb_rows ||
                   cand_cfg.crop_right != o_cfg.crop_right ||
                   cand_cfg.crop_bottom != o_cfg.crop_bottom ||
                   cand_cfg.profile != o_cfg.profile || cand_cfg.level_idc != o_cfg.level_idc ||
                   cand_cfg.transform_8x8 != o_cfg.transform_8x8 ||
                   cand_cfg.chroma_qp_offset != o_cfg.chroma_qp_offset ||
                   cand_cfg.refresh_en != o_cfg.refresh_en;
          issue_state_r <= ISSUE_DECIDE;
        end
        default: issue_state_r <= ISSUE_IDLE;
      endcase
    end
  end

  // Start a valid frame
  assign frame_go  = issue_state_r == ISSUE_DECIDE && !cfg_bad_r;
  assign frame_idr = idr_r || idr_pending_r;

  // An IDR request that arrives while a frame is being issued is kept for the next frame,
  // because the start clears only the requests it has taken.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idr_pending_r <= 1'b0;
      restart_pending_r <= 1'b0;
    end else begin
      idr_pending_r <= (idr_pending_r && !frame_go) || i_force_idr || enable_rise;
      restart_pending_r <= (restart_pending_r && !frame_go) || enable_rise;
    end
  end

  // Move the refresh column on from where the previous picture's column ended
  pv_refresh_t refresh_next;

  always_comb begin
    logic [MB_COL_W:0] stop;
    refresh_next = '0;
    if (frame_r.refresh.stop < cand_cfg.mb_cols) refresh_next.start = frame_r.refresh.stop;
    stop = {1'b0, refresh_next.start} + (MB_COL_W + 1)'(cand_cfg.refresh_cols);
    if (frame_idr || !cand_cfg.refresh_en) begin
      refresh_next = '0;
    end else begin
      refresh_next.stop = stop > {1'b0, cand_cfg.mb_cols} ? cand_cfg.mb_cols : mb_col_t'(stop);
      refresh_next.ref_end[0] = refresh_next.start;
      refresh_next.ref_end[1] = frame_r.refresh.start;
      refresh_next.restart = frame_r.refresh.stop == cand_cfg.mb_cols;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_words_r   <= reset_words();
      frame_r          <= '0;
      pics_since_idr_r <= '0;
      idr_count_r      <= '0;
      next_rec_buf_r   <= '0;
      busy_r           <= 1'b0;
    end else begin
      if (i_frame_end) busy_r <= 1'b0;

      if (frame_go) begin
        shadow_words_r <= cand_words_r;
        busy_r <= 1'b1;
        frame_r.idr <= frame_idr;
        frame_r.rc_restart <= restart_pending_r;
        frame_r.refresh <= refresh_next;
        frame_r.src_luma <= cand_desc_r.luma;
        frame_r.src_chroma <= cand_desc_r.chroma;
        frame_r.map_en <= cand_desc_r.map_en;
        frame_r.map_addr <= cand_desc_r.map;
        frame_r.rec_buf <= next_rec_buf_r;
        frame_r.ref0_buf <= frame_r.rec_buf;
        frame_r.ref1_buf <= frame_r.ref0_buf;
        next_rec_buf_r <= (next_rec_buf_r == 2'd2) ? 2'd0 : next_rec_buf_r + 2'd1;
        if (frame_idr) begin
          frame_r.idr_pic_id <= idr_count_r;
          frame_r.frame_num <= '0;
          frame_r.num_refs_active <= '0;
          idr_count_r <= idr_count_r + 16'd1;
          pics_since_idr_r <= 16'd1;
        end else begin
          frame_r.frame_num <= frame_r.frame_num + 4'd1;
          frame_r.num_refs_active <= (cand_cfg.num_refs_minus1 && pics_since_idr_r >= 16'd2) ? 2'd2 : 2'd1;
          if (pics_since_idr_r != '1) pics_since_idr_r <= pics_since_idr_r + 16'd1;
        end
      end
    end
  end

  assign o_frame_go = frame_go;
  assign o_cfg = cfg_from_words(shadow_words_r);
  assign o_frame = frame_r;

  // Detect row toggles
  pv_sync #(
      .RESET_VALUE(1'b0)
  ) u_toggle_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_isp_row_toggle),
      .o_sync (toggle_sync)
  );

  // The synchronizer still holds its reset value for the first cycles after reset, so
  // the reference follows it until it carries the line level to avoid a false credit.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r     <= '0;
      toggle_ref_r <= 1'b0;
    end else begin
      toggle_ref_r <= toggle_sync;
      if (settle_r != 2'(SYNC_SETTLE)) settle_r <= settle_r + 2'd1;
    end
  end

  assign toggle_edge = settle_r == 2'(SYNC_SETTLE) && toggle_sync != toggle_ref_r;

  // Update the row credit
  always_comb begin
    credit_base = (reg_write && i_apb_paddr == REG_ROW_CREDIT && i_apb_pstrb[0]) ?
                  i_apb_pwdata[CREDIT_W-1:0] : credit_r;
    credit_sub = '0;
    if (!(reg_write && i_apb_paddr == REG_ROW_CREDIT && i_apb_pstrb[0])) begin
      credit_sub = (i_frame_end ? (CREDIT_W + 1)'(o_cfg.mb_rows) : '0) +
                   (cfg_error ? (CREDIT_W + 1)'(cand_cfg.mb_rows) : '0);
    end
    credit_sum = $signed({3'd0, credit_base}) + $signed((CREDIT_W + 3)'(toggle_edge)) -
        $signed({2'd0, credit_sub});
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r     <= '0;
      rows_ready_r <= '0;
    end else begin
      if (credit_sum < 0) credit_r <= '0;
      else if (credit_sum > $signed((CREDIT_W + 3)'(CREDIT_MAX))) credit_r <= CREDIT_MAX;
      else credit_r <= credit_sum[CREDIT_W-1:0];
      rows_ready_r <= (credit_r < {1'b0, o_cfg.mb_rows}) ? credit_r : {1'b0, o_cfg.mb_rows};
    end
  end

  assign o_rows_ready = rows_ready_r;

  // Compare ring use with the threshold
  assign ring_used = ring_wrapped_r ? ring_diff_r + ring_size_r : ring_diff_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_diff_r    <= '0;
      ring_wrapped_r <= 1'b0;
      near_full_r    <= 1'b0;
      near_full_q_r  <= 1'b0;
    end else begin
      ring_diff_r <= i_ring_wrptr - regs_r[W_RING_RDPTR];
      ring_wrapped_r <= i_ring_wrptr < regs_r[W_RING_RDPTR];
      near_full_r <= regs_r[W_RING_NEAR_FULL] != '0 && ring_used >= regs_r[W_RING_NEAR_FULL];
      near_full_q_r <= near_full_r;
    end
  end

  // Collect interrupt causes
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_ROW_DONE] = i_events.row_done;
    irq_set[IRQ_FRAME_DONE] = i_events.frame_done || cfg_error;
    irq_set[IRQ_RING_NEAR_FULL] = near_full_r && !near_full_q_r;
    irq_set[IRQ_BUS_ERROR] = i_events.bus_error;
    irq_set[IRQ_DEADLINE_MISS] = i_events.deadline_miss;
    irq_set[IRQ_CONFIG_ERROR] = i_events.config_error || cfg_error;
    irq_set[IRQ_FRAME_ABANDONED] = i_events.frame_abandoned;
    irq_set[IRQ_SLOT_OVERRUN] = i_events.slot_overrun;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      if (reg_write && i_apb_paddr == REG_IRQ_STATUS) begin
        irq_status_r <= (irq_status_r & ~(i_apb_pwdata[NUM_IRQ-1:0] & byte_mask[NUM_IRQ-1:0])) |
                        irq_set;
      end else begin
        irq_status_r <= irq_status_r | irq_set;
      end
      irq_r <= |(irq_status_r & regs_r[W_IRQ_ENABLE][NUM_IRQ-1:0]);
    end
  end

  assign o_irq = irq_r;

  // Keep status counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_info_r     <= '0;
      frame_count_r    <= '0;
      row_done_count_r <= '0;
    end else begin
      if (i_events.rd_err.valid) begin
        error_info_r <= {
          14'd0, i_events.rd_err.kind, 1'b0, i_events.rd_err.client, i_events.rd_err.mb_idx
        };
      end
      frame_count_r <= frame_count_r + 32'(i_frame_end) + 32'(cfg_error);
      if (i_events.row_done) row_done_count_r <= row_done_count_r + 32'd1;
    end
  end

`ifndef SYNTHESIS
  // Handshake and invariant checks
  property p_pready_low_in_reset;
    @(posedge i_clk) !i_rst_n |=> !o_apb_pready;
  endproperty
  assert property (p_pready_low_in_reset);

  property p_go_one_cycle;
    @(posedge i_clk) disable iff (!i_rst_n) o_frame_go |=> !o_frame_go;
  endproperty
  assert property (p_go_one_cycle);

  property p_go_needs_request;
    @(posedge i_clk) disable iff (!i_rst_n) o_frame_go |-> i_frame_req;
  endproperty
  assert property (p_go_needs_request);

  property p_cfg_stable;
    @(posedge i_clk) disable iff (!i_rst_n) !o_frame_go |=> $stable(
        o_cfg
    ) && $stable(
        o_frame
    );
  endproperty
  assert property (p_cfg_stable);

  property p_no_push_when_full;
    @(posedge i_clk) disable iff (!i_rst_n) desc_push |-> !desc_full || desc_pop;
  endproperty
  assert property (p_no_push_when_full);

  // Refuse a push only when it finds the queue full
  property p_push_error_full;
    @(posedge i_clk) disable iff (!i_rst_n)
      apb_access && i_apb_pwrite && i_apb_paddr == REG_DESC_PUSH |->
      o_apb_pslverr == (desc_full && !desc_pop);
  endproperty
  assert property (p_push_error_full);

  property p_pop_not_empty;
    @(posedge i_clk) disable iff (!i_rst_n) desc_pop |-> !desc_empty;
  endproperty
  assert property (p_pop_not_empty);

  // Keep the refresh column inside the picture and behind the refreshed areas
  property p_refresh_column;
    @(posedge i_clk) disable iff (!i_rst_n) o_frame_go |=>
      (o_frame.refresh == '0) || (o_cfg.refresh_en && !o_frame.idr &&
      o_frame.refresh.start < o_frame.refresh.stop && o_frame.refresh.stop <= o_cfg.mb_cols &&
      o_frame.refresh.ref_end[0] == o_frame.refresh.start &&
      (o_frame.refresh.start == 0 || o_frame.refresh.ref_end[1] < o_frame.refresh.start));
  endproperty
  assert property (p_refresh_column);

  // Start a picture with a map only from an aligned map row
  property p_map_aligned;
    @(posedge i_clk) disable iff (!i_rst_n) o_frame_go |=>
      !o_frame.map_en || o_frame.map_addr[6:0] == '0;
  endproperty
  assert property (p_map_aligned);
`endif

endmodule
