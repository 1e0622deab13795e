// Paisley-VENC top level
module pv_top
  import pv_pkg::*;
  import pv_s3_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  // APB4 subordinate
  input  logic                  i_apb_psel,
  input  logic                  i_apb_penable,
  input  logic                  i_apb_pwrite,
  input  logic [APB_ADDR_W-1:0] i_apb_paddr,
  input  logic [APB_DATA_W-1:0] i_apb_pwdata,
  input  logic [3:0]            i_apb_pstrb,
  input  logic [2:0]            i_apb_pprot,
  output logic [APB_DATA_W-1:0] o_apb_prdata,
  output logic                  o_apb_pready,
  output logic                  o_apb_pslverr,
  // AXI4 manager, write address
  output logic [AXI_ID_W-1:0]   o_axi_awid,
  output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
  output logic [AXI_LEN_W-1:0]  o_axi_awlen,
  output logic [2:0]            o_axi_awsize,
  output logic [1:0]            o_axi_awburst,
  output logic                  o_axi_awlock,
  output logic [3:0]            o_axi_awcache,
  output logic [2:0]            o_axi_awprot,
  output logic                  o_axi_awvalid,
  input  logic                  i_axi_awready,
  // AXI4 manager, write data
  output logic [AXI_DATA_W-1:0] o_axi_wdata,
  output logic [AXI_STRB_W-1:0] o_axi_wstrb,
  output logic                  o_axi_wlast,
  output logic                  o_axi_wvalid,
  input  logic                  i_axi_wready,
  // AXI4 manager, write response
  input  logic [AXI_ID_W-1:0]   i_axi_bid,
  input  logic [1:0]            i_axi_bresp,
  input  logic                  i_axi_bvalid,
  output logic                  o_axi_bready,
  // AXI4 manager, read address
  output logic [AXI_ID_W-1:0]   o_axi_arid,
  output logic [AXI_ADDR_W-1:0] o_axi_araddr,
  output logic [AXI_LEN_W-1:0]  o_axi_arlen,
  output logic [2:0]            o_axi_arsize,
  output logic [1:0]            o_axi_arburst,
  output logic                  o_axi_arlock,
  output logic [3:0]            o_axi_arcache,
  output logic [2:0]            o_axi_arprot,
  output logic                  o_axi_arvalid,
  input  logic                  i_axi_arready,
  // AXI4 manager, read data
  input  logic [AXI_ID_W-1:0]   i_axi_rid,
  input  logic [AXI_DATA_W-1:0] i_axi_rdata,
  input  logic [1:0]            i_axi_rresp,
  input  logic                  i_axi_rlast,
  input  logic                  i_axi_rvalid,
  output logic                  o_axi_rready,
  // ISP row toggle and interrupt
  input  logic                  i_isp_row_toggle,
  output logic                  o_irq
);

  // Frame control
  pv_cfg_t               cfg;
  pv_frame_t             frame;
  logic                  frame_req;
  logic                  frame_go;
  logic [MB_ROW_W:0]     rows_ready;
  logic                  frame_end;
  logic                  force_idr;
  logic                  enable;
  pv_events_t            events;
  logic [31:0]           ring_wrptr;
  logic                  ring_restart;
  logic [31:0]           ring_rdptr;

  // Slot timing
  logic                  frame_start;
  pv_strobe_t            pre_strobe;
  pv_strobe_t            s1_strobe;
  pv_strobe_t            s2_strobe;
  pv_strobe_t            s3_strobe;
  pv_strobe_t            s4_strobe;
  slot_cycle_t           slot_cycle;
  slot_num_t             slot_num;
  logic                  bank;
  logic                  s1_done;
  logic                  s2_done;
  logic                  s3_done;
  logic                  s3_xfm_done;
  logic                  s4_syn_done;
  logic                  s4_dbf_done;

  // Memory clients
  pv_rd_req_t  [NUM_RD_CLIENTS-1:0] rd_req;
  logic        [NUM_RD_CLIENTS-1:0] rd_ready;
  pv_rd_beat_t [NUM_RD_CLIENTS-1:0] rd_beat;
  pv_rd_err_t                       rd_err;
  pv_wr_req_t  [NUM_WR_CLIENTS-1:0] wr_req;
  logic        [NUM_WR_CLIENTS-1:0] wr_ready;
  pv_wr_beat_t [NUM_WR_CLIENTS-1:0] wr_beat;
  logic        [NUM_WR_CLIENTS-1:0] wr_beat_ready;
  pv_wr_rsp_t  [NUM_WR_CLIENTS-1:0] wr_rsp;

  // Window and source reads
  pv_win_req_t           lwin_fme_req;
  pv_win_req_t           lwin_ime_req;
  pv_lwin_rsp_t          lwin_rsp;
  pv_win_req_t           dwin_req;
  pv_dwin_rsp_t          dwin_rsp;
  pv_win_req_t           cwin_req;
  pv_cwin_rsp_t          cwin_rsp;
  pv_src_req_t           src_s1_req;
  pv_src_rsp_t           src_s1_rsp;
  pv_src_req_t           src_s2_req;
  pv_src_rsp_t           src_s2_rsp;
  pv_src_req_t           src_s3a_req;
  pv_src_rsp_t           src_s3a_rsp;
  pv_src_req_t           src_s3b_req;
  pv_src_rsp_t           src_s3b_rsp;

  // Inter-stage buffers
  pv_ime_result_t        ime_result;
  pv_inter_t             inter;
  pv_pred_wr_t           pred_wr;
  pv_s3_req_t            s3_req;
  pv_s3_rsp_t            s3_rsp;
  pv_mb_rec_t            mb_rec;
  pv_mb_rec_t            intra_rec;
  logic                  s2_force_skip;
  logic [FILLER_W-1:0]   filler_bytes;
  logic [31:0]           last_frame_bits;
  pv_coef_wr_t           coef_wr;
  pv_recon_wr_t          recon_wr;
  pv_coef_wr_t           xfm_coef_wr;
  pv_recon_wr_t          xfm_recon_wr;
  pv_coef_wr_t           pcm_coef_wr;
  pv_recon_wr_t          pcm_recon_wr;
  pv_coder_cost_t        coder_cost;
  pv_escape_t            coder_escape;
  pv_mb_bins_t           coder_final;

  // Entropy path
  pv_token_t             token;
  logic                  mb_bits_valid;
  logic [15:0]           mb_bits;
  logic                  bs_row_done;
  logic                  bs_frame_done;
  logic                  bs_abort;
  logic                  rec_overflow;
  logic                  rec_idle;

  // Stage completion joins the two units of a shared stage
  logic                  s3_xfm_done_r;
  logic                  s3_intra_done_r;
  logic                  s4_syn_done_r;
  logic                  s4_dbf_done_r;
  logic                  s3_all_done;
  logic                  s4_all_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || s3_strobe.start) begin
      s3_xfm_done_r   <= 1'b0;
      s3_intra_done_r <= 1'b0;
    end else begin
      if (s3_xfm_done) s3_xfm_done_r <= 1'b1;
      if (s3_done) s3_intra_done_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || s4_strobe.start) begin
      s4_syn_done_r <= 1'b0;
      s4_dbf_done_r <= 1'b0;
    end else begin
      if (s4_syn_done) s4_syn_done_r <= 1'b1;
      if (s4_dbf_done) s4_dbf_done_r <= 1'b1;
    end
  end

  assign s3_all_done = (s3_xfm_done_r || s3_xfm_done) && (s3_intra_done_r || s3_done)
                       && !(s3_xfm_done_r && s3_intra_done_r);
  assign s4_all_done = (s4_syn_done_r || s4_syn_done) && (s4_dbf_done_r || s4_dbf_done)
                       && !(s4_syn_done_r && s4_dbf_done_r);

  pv_ctl u_ctl (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_apb_psel      (i_apb_psel),
    .i_apb_penable   (i_apb_penable),
    .i_apb_pwrite    (i_apb_pwrite),
    .i_apb_paddr     (i_apb_paddr),
    .i_apb_pwdata    (i_apb_pwdata),
    .i_apb_pstrb     (i_apb_pstrb),
    .i_apb_pprot     (i_apb_pprot),
    .o_apb_prdata    (o_apb_prdata),
    .o_apb_pready    (o_apb_pready),
    .o_apb_pslverr   (o_apb_pslverr),
    .i_isp_row_toggle(i_isp_row_toggle),
    .o_irq           (o_irq),
    .i_frame_req     (frame_req),
    .o_frame_go      (frame_go),
    .o_cfg           (cfg),
    .o_frame         (frame),
    .o_rows_ready    (rows_ready),
    .i_frame_end     (frame_end),
    .i_force_idr     (force_idr),
    .i_events        (events),
    .i_ring_wrptr    (ring_wrptr),
    .i_last_frame_bits(last_frame_bits),
    .o_ring_rdptr    (ring_rdptr),
    .o_enable        (enable),
    .o_ring_restart  (ring_restart)
  );

  pv_slot u_slot (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_cfg          (cfg),
    .i_frame        (frame),
    .o_frame_req    (frame_req),
    .i_frame_go     (frame_go),
    .i_rows_ready   (rows_ready),
    .o_frame_end    (frame_end),
    .o_force_idr    (force_idr),
    .o_frame_start  (frame_start),
    .o_pre          (pre_strobe),
    .o_s1           (s1_strobe),
    .o_s2           (s2_strobe),
    .o_s3           (s3_strobe),
    .o_s4           (s4_strobe),
    .o_slot_cycle   (slot_cycle),
    .o_slot_num     (slot_num),
    .o_bank         (bank),
    .i_s1_done      (s1_done),
    .i_s2_done      (s2_done),
    .i_s3_done      (s3_all_done),
    .i_s4_done      (s4_all_done),
    .i_rd_err       (rd_err),
    .o_map_req      (rd_req[RD_MAP]),
    .i_map_ready    (rd_ready[RD_MAP]),
    .i_map_beat     (rd_beat[RD_MAP]),
    .i_rec_wr_err   (wr_rsp[WR_REC].valid && wr_rsp[WR_REC].err),
    .i_rec_overflow (rec_overflow),
    .i_rec_idle     (rec_idle),
    .i_bs_abort     (bs_abort),
    .i_bs_wr_err    (wr_rsp[WR_BS].valid && wr_rsp[WR_BS].err),
    .i_bs_row_done  (bs_row_done),
    .i_bs_frame_done(bs_frame_done),
    .i_mb_bits_valid(mb_bits_valid),
    .i_mb_bits      (mb_bits),
    .i_ring_wrptr   (ring_wrptr),
    .i_ring_restart (ring_restart),
    .o_s2_force_skip(s2_force_skip),
    .o_filler_bytes (filler_bytes),
    .o_last_frame_bits(last_frame_bits),
    .i_rec          (intra_rec),
    .o_rec          (mb_rec),
    .i_coder_cost   (coder_cost),
    .o_escape       (coder_escape),
    .i_coder_final  (coder_final),
    .o_events       (events)
  );

  // Stale responses took up to 719 cycles to drain at 300 cycles of latency with 40% of the bus taken
  pv_mem #(
    .QUIET_CYCLES(1024)
  ) u_mem (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_slot_num     (slot_num),
    .i_slot_start   (s1_strobe.start),
    .i_rd_req       (rd_req),
    .o_rd_ready     (rd_ready),
    .o_rd_beat      (rd_beat),
    .o_rd_err       (rd_err),
    .i_wr_req       (wr_req),
    .o_wr_ready     (wr_ready),
    .i_wr_beat      (wr_beat),
    .o_wr_beat_ready(wr_beat_ready),
    .o_wr_rsp       (wr_rsp),
    .o_axi_awid     (o_axi_awid),
    .o_axi_awaddr   (o_axi_awaddr),
    .o_axi_awlen    (o_axi_awlen),
    .o_axi_awsize   (o_axi_awsize),
    .o_axi_awburst  (o_axi_awburst),
    .o_axi_awlock   (o_axi_awlock),
    .o_axi_awcache  (o_axi_awcache),
    .o_axi_awprot   (o_axi_awprot),
    .o_axi_awvalid  (o_axi_awvalid),
    .i_axi_awready  (i_axi_awready),
    .o_axi_wdata    (o_axi_wdata),
    .o_axi_wstrb    (o_axi_wstrb),
    .o_axi_wlast    (o_axi_wlast),
    .o_axi_wvalid   (o_axi_wvalid),
    .i_axi_wready   (i_axi_wready),
    .i_axi_bid      (i_axi_bid),
    .i_axi_bresp    (i_axi_bresp),
    .i_axi_bvalid   (i_axi_bvalid),
    .o_axi_bready   (o_axi_bready),
    .o_axi_arid     (o_axi_arid),
    .o_axi_araddr   (o_axi_araddr),
    .o_axi_arlen    (o_axi_arlen),
    .o_axi_arsize   (o_axi_arsize),
    .o_axi_arburst  (o_axi_arburst),
    .o_axi_arlock   (o_axi_arlock),
    .o_axi_arcache  (o_axi_arcache),
    .o_axi_arprot   (o_axi_arprot),
    .o_axi_arvalid  (o_axi_arvalid),
    .i_axi_arready  (i_axi_arready),
    .i_axi_rid      (i_axi_rid),
    .i_axi_rdata    (i_axi_rdata),
    .i_axi_rresp    (i_axi_rresp),
    .i_axi_rlast    (i_axi_rlast),
    .i_axi_rvalid   (i_axi_rvalid),
    .o_axi_rready   (o_axi_rready)
  );

  pv_win u_win (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_cfg         (cfg),
    .i_frame       (frame),
    .i_frame_start (frame_start),
    .i_pre         (pre_strobe),
    .i_s1          (s1_strobe),
    .i_s2          (s2_strobe),
    .i_s3          (s3_strobe),
    .i_slot_cycle  (slot_cycle),
    .i_slot_num    (slot_num),
    .o_luma_req    (rd_req[RD_LUMA]),
    .i_luma_ready  (rd_ready[RD_LUMA]),
    .i_luma_beat   (rd_beat[RD_LUMA]),
    .o_chroma_req  (rd_req[RD_CHROMA]),
    .i_chroma_ready(rd_ready[RD_CHROMA]),
    .i_chroma_beat (rd_beat[RD_CHROMA]),
    .o_src_req     (rd_req[RD_SRC]),
    .i_src_ready   (rd_ready[RD_SRC]),
    .i_src_beat    (rd_beat[RD_SRC]),
    .i_lwin_fme_req(lwin_fme_req),
    .i_lwin_ime_req(lwin_ime_req),
    .o_lwin_rsp    (lwin_rsp),
    .i_dwin_req    (dwin_req),
    .o_dwin_rsp    (dwin_rsp),
    .i_cwin_req    (cwin_req),
    .o_cwin_rsp    (cwin_rsp),
    .i_src_s1_req  (src_s1_req),
    .o_src_s1_rsp  (src_s1_rsp),
    .i_src_s2_req  (src_s2_req),
    .o_src_s2_rsp  (src_s2_rsp),
    .i_src_s3a_req (src_s3a_req),
    .o_src_s3a_rsp (src_s3a_rsp),
    .i_src_s3b_req (src_s3b_req),
    .o_src_s3b_rsp (src_s3b_rsp)
  );

  pv_ime u_ime (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_cfg        (cfg),
    .i_frame      (frame),
    .i_frame_start(frame_start),
    .i_s1         (s1_strobe),
    .i_slot_cycle (slot_cycle),
    .o_dwin_req   (dwin_req),
    .i_dwin_rsp   (dwin_rsp),
    .o_lwin_req   (lwin_ime_req),
    .i_lwin_rsp   (lwin_rsp),
    .o_src_req    (src_s1_req),
    .i_src_rsp    (src_s1_rsp),
    .i_rec        (mb_rec),
    .o_result     (ime_result),
    .o_done       (s1_done)
  );

  pv_fme u_fme (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_cfg        (cfg),
    .i_frame      (frame),
    .i_frame_start(frame_start),
    .i_s2         (s2_strobe),
    .i_force_skip (s2_force_skip),
    .i_slot_cycle (slot_cycle),
    .i_ime_result (ime_result),
    .o_lwin_req   (lwin_fme_req),
    .i_lwin_rsp   (lwin_rsp),
    .o_src_req    (src_s2_req),
    .i_src_rsp    (src_s2_rsp),
    .i_rec        (mb_rec),
    .o_inter      (inter),
    .o_pred_wr    (pred_wr),
    .o_done       (s2_done)
  );

  pv_intra u_intra (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_cfg        (cfg),
    .i_frame      (frame),
    .i_frame_start(frame_start),
    .i_s3         (s3_strobe),
    .i_slot_cycle (slot_cycle),
    .i_bank       (bank),
    .i_inter      (inter),
    .o_src_req    (src_s3a_req),
    .i_src_rsp    (src_s3a_rsp),
    .o_s3_req     (s3_req),
    .i_s3_rsp     (s3_rsp),
    .o_rec        (intra_rec),
    .o_done       (s3_done),
    .i_coef_wr    (xfm_coef_wr),
    .o_coder_cost (coder_cost),
    .i_escape     (coder_escape),
    .o_coder_final(coder_final),
    .o_pcm_coef_wr(pcm_coef_wr),
    .o_pcm_recon_wr(pcm_recon_wr)
  );

  // The source rows of an escaped macroblock replace its levels and reconstruction
  assign coef_wr  = pcm_coef_wr.valid ? pcm_coef_wr : xfm_coef_wr;
  assign recon_wr = pcm_recon_wr.valid ? pcm_recon_wr : xfm_recon_wr;

  pv_xfm u_xfm (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_cfg        (cfg),
    .i_frame      (frame),
    .i_frame_start(frame_start),
    .i_s3         (s3_strobe),
    .i_slot_cycle (slot_cycle),
    .i_bank       (bank),
    .i_pred_wr    (pred_wr),
    .i_s3_req     (s3_req),
    .o_s3_rsp     (s3_rsp),
    .o_cwin_req   (cwin_req),
    .i_cwin_rsp   (cwin_rsp),
    .o_src_req    (src_s3b_req),
    .i_src_rsp    (src_s3b_rsp),
    .o_coef_wr    (xfm_coef_wr),
    .o_recon_wr   (xfm_recon_wr),
    .o_done       (s3_xfm_done)
  );

  pv_syn u_syn (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_cfg          (cfg),
    .i_frame        (frame),
    .i_frame_start  (frame_start),
    .i_frame_end    (frame_end),
    .i_s4           (s4_strobe),
    .i_slot_cycle   (slot_cycle),
    .i_bank         (bank),
    .i_rec          (mb_rec),
    .i_coef_wr      (coef_wr),
    .i_filler_bytes (filler_bytes),
    .o_tok          (token),
    .o_mb_bits_valid(mb_bits_valid),
    .o_mb_bits      (mb_bits),
    .o_done         (s4_syn_done)
  );

  pv_cabac u_cabac (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_cfg          (cfg),
    .i_enable       (enable),
    .i_tok          (token),
    .o_bs_req       (wr_req[WR_BS]),
    .i_bs_ready     (wr_ready[WR_BS]),
    .o_bs_beat      (wr_beat[WR_BS]),
    .i_bs_beat_ready(wr_beat_ready[WR_BS]),
    .i_bs_rsp       (wr_rsp[WR_BS]),
    .i_ring_rdptr   (ring_rdptr),
    .o_ring_wrptr   (ring_wrptr),
    .o_row_done     (bs_row_done),
    .o_frame_done   (bs_frame_done),
    .o_abort        (bs_abort)
  );

  pv_dbf u_dbf (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_cfg           (cfg),
    .i_frame         (frame),
    .i_frame_start   (frame_start),
    .i_frame_end     (frame_end),
    .i_s4            (s4_strobe),
    .i_slot_cycle    (slot_cycle),
    .i_bank          (bank),
    .i_rec           (mb_rec),
    .i_recon_wr      (recon_wr),
    .o_rec_req       (wr_req[WR_REC]),
    .i_rec_ready     (wr_ready[WR_REC]),
    .o_rec_beat      (wr_beat[WR_REC]),
    .i_rec_beat_ready(wr_beat_ready[WR_REC]),
    .i_rec_rsp       (wr_rsp[WR_REC]),
    .o_rec_overflow  (rec_overflow),
    .o_rec_idle      (rec_idle),
    .o_done          (s4_dbf_done)
  );

endmodule
