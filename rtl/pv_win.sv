// Search windows, chroma window and source store
// Shared struct ports and wide intermediates are used in part, so unused bits are waived.
/* verilator lint_off UNUSEDSIGNAL */
module pv_win
  import pv_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  pv_cfg_t      i_cfg,
    input  pv_frame_t    i_frame,
    input  logic         i_frame_start,
    input  pv_strobe_t   i_pre,
    input  pv_strobe_t   i_s1,
    input  pv_strobe_t   i_s2,
    input  pv_strobe_t   i_s3,
    input  slot_cycle_t  i_slot_cycle,
    input  slot_num_t    i_slot_num,
    // Memory clients
    output pv_rd_req_t   o_luma_req,
    input  logic         i_luma_ready,
    input  pv_rd_beat_t  i_luma_beat,
    output pv_rd_req_t   o_chroma_req,
    input  logic         i_chroma_ready,
    input  pv_rd_beat_t  i_chroma_beat,
    output pv_rd_req_t   o_src_req,
    input  logic         i_src_ready,
    input  pv_rd_beat_t  i_src_beat,
    // Full-resolution luma window, phase A to pv_fme, phase B to pv_ime
    input  pv_win_req_t  i_lwin_fme_req,
    input  pv_win_req_t  i_lwin_ime_req,
    output pv_lwin_rsp_t o_lwin_rsp,
    // Decimated luma window
    input  pv_win_req_t  i_dwin_req,
    output pv_dwin_rsp_t o_dwin_rsp,
    // Chroma window
    input  pv_win_req_t  i_cwin_req,
    output pv_cwin_rsp_t o_cwin_rsp,
    // Source macroblocks by stage
    input  pv_src_req_t  i_src_s1_req,
    output pv_src_rsp_t  o_src_s1_rsp,
    input  pv_src_req_t  i_src_s2_req,
    output pv_src_rsp_t  o_src_s2_rsp,
    input  pv_src_req_t  i_src_s3a_req,
    output pv_src_rsp_t  o_src_s3a_rsp,
    input  pv_src_req_t  i_src_s3b_req,
    output pv_src_rsp_t  o_src_s3b_rsp
);

  typedef struct packed {
    logic    valid;
    mb_idx_t mb_idx;
    mb_col_t mb_col;
    mb_row_t mb_row;
  } stage_t;

  function automatic stage_t stage_of(pv_strobe_t strobe);
    stage_t stage;
    stage        = '0;
    stage.valid  = !strobe.bubble;
    stage.mb_idx = strobe.mb_idx;
    stage.mb_col = strobe.mb_col;
    stage.mb_row = strobe.mb_row;
    return stage;
  endfunction

  // Hold each stage's macroblock for the whole slot
  stage_t pre_r;
  stage_t s1_r;
  stage_t s2_r;
  stage_t s3_r;
  stage_t s1;
  stage_t s2;
  stage_t s3;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_frame_start) begin
      pre_r <= '0;
      s1_r  <= '0;
      s2_r  <= '0;
      s3_r  <= '0;
    end else begin
      if (i_pre.start) pre_r <= stage_of(i_pre);
      if (i_s1.start) s1_r <= stage_of(i_s1);
      if (i_s2.start) s2_r <= stage_of(i_s2);
      if (i_s3.start) s3_r <= stage_of(i_s3);
    end
  end

  assign s1 = i_s1.start ? stage_of(i_s1) : s1_r;
  assign s2 = i_s2.start ? stage_of(i_s2) : s2_r;
  assign s3 = i_s3.start ? stage_of(i_s3) : s3_r;

  // Fetch events one cycle after the slot start, when the slot number is settled
  logic prime_r;
  logic pre_event_r;
  logic s1_event_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prime_r     <= 1'b0;
      pre_event_r <= 1'b0;
      s1_event_r  <= 1'b0;
    end else begin
      prime_r     <= i_frame_start;
      pre_event_r <= i_pre.start && !i_pre.bubble && !i_frame_start;
      s1_event_r  <= i_s1.start && !i_s1.bubble && !i_frame_start;
    end
  end

  // Picture size in macroblocks
  mb_idx_t                  mb_total_r;
  logic    [AXI_ADDR_W-1:0] chroma_offset;

  always_ff @(posedge i_clk) begin
    mb_total_r <= mb_idx_t'(i_cfg.mb_cols) * mb_idx_t'(i_cfg.mb_rows);
  end

  assign chroma_offset = AXI_ADDR_W'(mb_total_r) << 8;

  // Luma column fetch for the prefetch macroblock
  logic                  luma_wr_valid;
  logic                  luma_wr_ref;
  logic [           3:0] luma_wr_slot;
  logic [           2:0] luma_wr_tile;
  logic [           3:0] luma_wr_row;
  logic [AXI_DATA_W-1:0] luma_wr_data;

  pv_win_fetch #(
      .CHROMA(1'b0)
  ) u_luma_fetch (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (i_cfg),
      .i_frame        (i_frame),
      .i_mb_total     (mb_total_r),
      .i_chroma_offset(chroma_offset),
      .i_slot_num     (i_slot_num),
      .i_prime        (prime_r),
      .i_trigger      (pre_event_r),
      .i_trigger_mb   (pre_r.mb_idx),
      .i_reader_valid (s2.valid || s1.valid),
      .i_reader_mb    (s2.valid ? s2.mb_idx : s1.mb_idx),
      .o_req          (o_luma_req),
      .i_ready        (i_luma_ready),
      .i_beat         (i_luma_beat),
      .o_wr_valid     (luma_wr_valid),
      .o_wr_ref       (luma_wr_ref),
      .o_wr_slot      (luma_wr_slot),
      .o_wr_tile      (luma_wr_tile),
      .o_wr_row       (luma_wr_row),
      .o_wr_data      (luma_wr_data)
  );

  // Chroma column fetch for the S3 stage of the S1 macroblock
  logic                  chroma_wr_valid;
  logic                  chroma_wr_ref;
  logic [           3:0] chroma_wr_slot;
  logic [           2:0] chroma_wr_tile;
  logic [           3:0] chroma_wr_row;
  logic [AXI_DATA_W-1:0] chroma_wr_data;

  pv_win_fetch #(
      .CHROMA(1'b1)
  ) u_chroma_fetch (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (i_cfg),
      .i_frame        (i_frame),
      .i_mb_total     (mb_total_r),
      .i_chroma_offset(chroma_offset),
      .i_slot_num     (i_slot_num),
      .i_prime        (prime_r),
      .i_trigger      (s1_event_r),
      .i_trigger_mb   (s1_r.mb_idx),
      .i_reader_valid (s3.valid),
      .i_reader_mb    (s3.mb_idx),
      .o_req          (o_chroma_req),
      .i_ready        (i_chroma_ready),
      .i_beat         (i_chroma_beat),
      .o_wr_valid     (chroma_wr_valid),
      .o_wr_ref       (chroma_wr_ref),
      .o_wr_slot      (chroma_wr_slot),
      .o_wr_tile      (chroma_wr_tile),
      .o_wr_row       (chroma_wr_row),
      .o_wr_data      (chroma_wr_data)
  );

  // Source group fetch
  logic                    src_wr_valid;
  logic   [           3:0] src_wr_slot;
  logic   [           4:0] src_wr_entry;
  logic   [AXI_DATA_W-1:0] src_wr_data;
  stage_t                  src_oldest;

  assign src_oldest = s3.valid ? s3 : s2.valid ? s2 : s1;

  pv_win_srcfetch u_src_fetch (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (i_cfg),
      .i_frame       (i_frame),
      .i_slot_num    (i_slot_num),
      .i_prime       (prime_r),
      .i_trigger     (pre_event_r),
      .i_trigger_mb  (pre_r.mb_idx),
      .i_trigger_row (pre_r.mb_row),
      .i_reader_valid(src_oldest.valid),
      .i_reader_mb   (src_oldest.mb_idx),
      .o_req         (o_src_req),
      .i_ready       (i_src_ready),
      .i_beat        (i_src_beat),
      .o_wr_valid    (src_wr_valid),
      .o_wr_slot     (src_wr_slot),
      .o_wr_entry    (src_wr_entry),
      .o_wr_data     (src_wr_data)
  );

  // Full-resolution port changes owner at the phase boundary
  logic        phase_b;
  pv_win_req_t lwin_req;
  stage_t      lwin_stage;

  assign phase_b = (i_slot_cycle >= slot_cycle_t'(PHASE_B_CYCLE));
  assign lwin_req = phase_b ? i_lwin_ime_req : i_lwin_fme_req;
  assign lwin_stage = phase_b ? s1 : s2;

  pv_win_luma u_luma (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_mb_cols (i_cfg.mb_cols),
      .i_mb_rows (i_cfg.mb_rows),
      .i_wr_valid(luma_wr_valid),
      .i_wr_ref  (luma_wr_ref),
      .i_wr_slot (luma_wr_slot),
      .i_wr_tile (luma_wr_tile),
      .i_wr_row  (luma_wr_row),
      .i_wr_data (luma_wr_data),
      .i_lwin_req(lwin_req),
      .i_lwin_mb (lwin_stage.mb_idx),
      .i_lwin_col(lwin_stage.mb_col),
      .i_lwin_row(lwin_stage.mb_row),
      .o_lwin_rsp(o_lwin_rsp),
      .i_dwin_req(i_dwin_req),
      .i_dwin_mb (s1.mb_idx),
      .i_dwin_col(s1.mb_col),
      .i_dwin_row(s1.mb_row),
      .o_dwin_rsp(o_dwin_rsp)
  );

  pv_win_chroma u_chroma (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_mb_cols (i_cfg.mb_cols),
      .i_mb_rows (i_cfg.mb_rows),
      .i_wr_valid(chroma_wr_valid),
      .i_wr_ref  (chroma_wr_ref),
      .i_wr_slot (chroma_wr_slot),
      .i_wr_tile (chroma_wr_tile),
      .i_wr_row  (chroma_wr_row[2:0]),
      .i_wr_data (chroma_wr_data),
      .i_cwin_req(i_cwin_req),
      .i_cwin_mb (s3.mb_idx),
      .i_cwin_col(s3.mb_col),
      .i_cwin_row(s3.mb_row),
      .o_cwin_rsp(o_cwin_rsp)
  );

  // Source store
  pv_src_req_t src_req    [4];
  mb_idx_t     src_req_mb [4];
  mb_col_t     src_req_col[4];
  mb_row_t     src_req_row[4];
  pv_src_rsp_t src_rsp    [4];

  assign src_req[0] = i_src_s1_req;
  assign src_req[1] = i_src_s2_req;
  assign src_req[2] = i_src_s3a_req;
  assign src_req[3] = i_src_s3b_req;

  always_comb begin
    stage_t stages[4];
    stages = '{s1, s2, s3, s3};
    for (int n = 0; n < 4; n++) begin
      src_req_mb[n]  = stages[n].mb_idx;
      src_req_col[n] = stages[n].mb_col;
      src_req_row[n] = stages[n].mb_row;
    end
  end

  pv_win_src u_src (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_cfg     (i_cfg),
      .i_wr_valid(src_wr_valid),
      .i_wr_slot (src_wr_slot),
      .i_wr_entry(src_wr_entry),
      .i_wr_data (src_wr_data),
      .i_req     (src_req),
      .i_req_mb  (src_req_mb),
      .i_req_col (src_req_col),
      .i_req_row (src_req_row),
      .o_rsp     (src_rsp)
  );

  assign o_src_s1_rsp  = src_rsp[0];
  assign o_src_s2_rsp  = src_rsp[1];
  assign o_src_s3a_rsp = src_rsp[2];
  assign o_src_s3b_rsp = src_rsp[3];

`ifndef SYNTHESIS
  // Read contract checks
  function automatic logic in_range(coord_t value, int low, int high, int step);
    return int'(value) >= low && int'(value) <= high && (int'(value) % step) == 0;
  endfunction

  property p_lwin_phase_a_owner;
    @(posedge i_clk) disable iff (!i_rst_n) !phase_b |-> !i_lwin_ime_req.valid;
  endproperty
  assert property (p_lwin_phase_a_owner);

  property p_lwin_phase_b_owner;
    @(posedge i_clk) disable iff (!i_rst_n) phase_b |-> !i_lwin_fme_req.valid;
  endproperty
  assert property (p_lwin_phase_b_owner);

  property p_lwin_held;
    @(posedge i_clk) disable iff (!i_rst_n) lwin_req.valid |-> lwin_stage.valid && in_range(
        lwin_req.x, 16 * int'(lwin_stage.mb_col) - 96, 16 * int'(lwin_stage.mb_col) + 80, 16
    ) && in_range(
        lwin_req.y, 16 * int'(lwin_stage.mb_row) - 48, 16 * int'(lwin_stage.mb_row) + 48, 1
    );
  endproperty
  assert property (p_lwin_held);

  property p_dwin_held;
    @(posedge i_clk) disable iff (!i_rst_n) i_dwin_req.valid |-> s1.valid && in_range(
        i_dwin_req.x, 8 * int'(s1.mb_col) - 48, 8 * int'(s1.mb_col) + 40, 8
    ) && in_range(
        i_dwin_req.y, 8 * int'(s1.mb_row) - 24, 8 * int'(s1.mb_row) + 31, 1
    );
  endproperty
  assert property (p_dwin_held);

  property p_cwin_held;
    @(posedge i_clk) disable iff (!i_rst_n) i_cwin_req.valid |-> s3.valid && in_range(
        i_cwin_req.x, 8 * int'(s3.mb_col) - 48, 8 * int'(s3.mb_col) + 40, 8
    ) && in_range(
        i_cwin_req.y, 8 * int'(s3.mb_row) - 24, 8 * int'(s3.mb_row) + 31, 1
    );
  endproperty
  assert property (p_cwin_held);

  property p_window_refs;
    @(posedge i_clk) disable iff (!i_rst_n)
      (lwin_req.valid || i_dwin_req.valid || i_cwin_req.valid) |->
      i_frame.num_refs_active != 2'd0;
  endproperty
  assert property (p_window_refs);

  property p_src_s1_held;
    @(posedge i_clk) disable iff (!i_rst_n) i_src_s1_req.valid |-> s1.valid;
  endproperty
  assert property (p_src_s1_held);

  property p_src_s2_held;
    @(posedge i_clk) disable iff (!i_rst_n) i_src_s2_req.valid |-> s2.valid;
  endproperty
  assert property (p_src_s2_held);

  property p_src_s3_held;
    @(posedge i_clk) disable iff (!i_rst_n) (i_src_s3a_req.valid || i_src_s3b_req.valid) |-> s3.valid;
  endproperty
  assert property (p_src_s3_held);

  property p_src_row;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_src_s1_req.valid && i_src_s1_req.chroma) |-> !i_src_s1_req.row[3];
  endproperty
  assert property (p_src_row);
`endif

endmodule
/* verilator lint_on UNUSEDSIGNAL */
