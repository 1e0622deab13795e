// Transform, quantization, reconstruction and chroma compensation
module pv_xfm
  import pv_pkg::*;
  import pv_s3_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    // Only a few fields of the configuration and strobe are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  pv_cfg_t      i_cfg,
    input  pv_frame_t    i_frame,
    input  logic         i_frame_start,
    input  pv_strobe_t   i_s3,
    /* verilator lint_on UNUSEDSIGNAL */
    input  slot_cycle_t  i_slot_cycle,
    input  logic         i_bank,
    input  pv_pred_wr_t  i_pred_wr,
    input  pv_s3_req_t   i_s3_req,
    output pv_s3_rsp_t   o_s3_rsp,
    output pv_win_req_t  o_cwin_req,
    input  pv_cwin_rsp_t i_cwin_rsp,
    output pv_src_req_t  o_src_req,
    input  pv_src_rsp_t  i_src_rsp,
    output pv_coef_wr_t  o_coef_wr,
    output pv_recon_wr_t o_recon_wr,
    output logic         o_done
);

  // Sequence steps after code_valid
  localparam int unsigned FWD_FIRST = 1;
  localparam int unsigned LUMA_DC_STEP = 20;
  localparam int unsigned REPLAY_LEVEL_READ = 23;
  localparam int unsigned REPLAY_DC_STEP = 32;
  localparam int unsigned CR_DC_STEP = 33;
  localparam int unsigned ZERO_STEP = 34;
  localparam int unsigned INV_READ = 25;
  localparam int unsigned REPLAY_RECON_READ = 45;
  // The I_PCM fill follows the last chroma row, and its first coefficient
  // write lands after the bin counter has closed its level window
  localparam int unsigned PCM_READ = 57;
  localparam int unsigned SUM_STEP = XFM_CODE_CYCLES - 1;
  localparam int unsigned BLK8_SHIFT = 19;
  localparam int unsigned FEED_FIRST = 3;
  localparam int unsigned FEED_GAP = 2;
  localparam int unsigned FEED_SECOND = FEED_FIRST + 2 * BLK8_BEATS + FEED_GAP;
  // Steps of a chroma request in the loop
  localparam int unsigned CHROMA_FWD_FIRST = 1;
  localparam int unsigned CHROMA_DC_LOOP_STEP = 12;
  localparam int unsigned CHROMA_INV_READ = 17;
  localparam int unsigned CHROMA_BLOCKS = 8;
  // The bin counter takes levels up to INTRA_CODE_CYCLE + 41, two cycles
  // after the write is decided on a step
  localparam int unsigned XFM_LEVEL_END_STEP = 40;
  localparam int unsigned STEP_W = 8;

  typedef logic [15:0][PIX_W-1:0] row_t;

  // Slot state
  logic          active_r;
  mb_col_t       mb_col_r;
  mb_row_t       mb_row_r;
  logic    [2:0] luma_rem_r;
  logic    [3:0] luma_div_r;
  logic    [2:0] chroma_rem_r;
  logic    [3:0] chroma_div_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) active_r <= 1'b0;
    else if (i_s3.start) active_r <= !i_s3.bubble;
  end

  always_ff @(posedge i_clk) begin
    if (i_s3.start) begin
      qp_t qpc;
      qpc = chroma_qp(i_s3.qp, i_cfg.chroma_qp_offset);
      mb_col_r     <= i_s3.mb_col;
      mb_row_r     <= i_s3.mb_row;
      luma_rem_r   <= qp_mod6(i_s3.qp);
      luma_div_r   <= qp_div6(i_s3.qp);
      chroma_rem_r <= qp_mod6(qpc);
      chroma_div_r <= qp_div6(qpc);
    end
  end

  // Sequencer
  logic                   running_r;
  logic                   running_nxt;
  logic      [STEP_W-1:0] step_r;
  logic      [STEP_W-1:0] step_nxt;
  res_mode_e              mode_r;
  logic                   blk8_r;

  always_comb begin
    running_nxt = running_r;
    step_nxt    = step_r;
    if (i_s3_req.code_valid && active_r) begin
      running_nxt = 1'b1;
      step_nxt    = '0;
    end else if (running_r) begin
      if (step_r == STEP_W'(SUM_STEP)) running_nxt = 1'b0;
      step_nxt = step_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      step_r    <= '0;
    end else begin
      running_r <= running_nxt;
      step_r    <= step_nxt;
    end
  end

  // Chroma sequencer, one alternative per request
  logic              chroma_running_r;
  logic              chroma_running_nxt;
  logic [STEP_W-1:0] chroma_step_r;
  logic [STEP_W-1:0] chroma_step_nxt;
  logic              chroma_intra_r;

  always_comb begin
    chroma_running_nxt = chroma_running_r;
    chroma_step_nxt    = chroma_step_r;
    if (i_s3_req.chroma_valid && active_r) begin
      chroma_running_nxt = 1'b1;
      chroma_step_nxt    = '0;
    end else if (chroma_running_r) begin
      if (chroma_step_r == STEP_W'(XFM_CHROMA_CYCLES - 1)) chroma_running_nxt = 1'b0;
      chroma_step_nxt = chroma_step_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chroma_running_r <= 1'b0;
      chroma_step_r    <= '0;
    end else begin
      chroma_running_r <= chroma_running_nxt;
      chroma_step_r    <= chroma_step_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_s3_req.chroma_valid) chroma_intra_r <= i_s3_req.chroma_intra;
  end

  always_ff @(posedge i_clk) begin
    if (i_s3_req.code_valid) begin
      mode_r <= i_s3_req.mode;
      blk8_r <= i_s3_req.transform_8x8 && (i_s3_req.mode == RES_INTER || i_s3_req.mode == RES_INTRA4);
    end
  end

  // With the 8x8 transform, the stored chroma and the DC entries take the
  // steps of the 4x4 path moved 19 earlier, ahead of the 8x8 levels
  logic [STEP_W-1:0] blk8_shift;
  logic [STEP_W-1:0] xstep;

  assign blk8_shift = blk8_r ? STEP_W'(BLK8_SHIFT) : '0;
  assign xstep = step_r + blk8_shift;

  // Step decode
  logic              fwd_read;
  logic              fwd_enter;
  logic [       4:0] fwd_index;
  logic              inv_read;
  logic [       4:0] inv_index;
  logic              inv_group_read;
  logic              pcm_read;
  logic [       4:0] pcm_entry;
  logic [STEP_W-1:0] fwd_offset;
  logic [STEP_W-1:0] inv_offset;
  logic [STEP_W-1:0] pcm_offset;

  logic              chroma_fwd_read;
  logic              chroma_fwd_enter;
  logic              chroma_inv_read;
  logic              luma_inv_read;
  logic [STEP_W-1:0] chroma_fwd_offset;
  logic [STEP_W-1:0] chroma_inv_offset;
  logic [       2:0] chroma_pred_group;

  // Only luma goes through the engine in the pass
  assign fwd_offset = xstep - STEP_W'(FWD_FIRST);
  assign inv_offset = step_r - STEP_W'(INV_READ);
  assign pcm_offset = step_r - STEP_W'(PCM_READ);
  assign chroma_fwd_offset = chroma_step_r - STEP_W'(CHROMA_FWD_FIRST);
  assign chroma_inv_offset = chroma_step_r - STEP_W'(CHROMA_INV_READ);
  assign chroma_fwd_read = chroma_running_r && chroma_step_r < STEP_W'(CHROMA_BLOCKS)
      && chroma_step_r[1:0] == 2'd0;
  assign chroma_fwd_enter = chroma_running_r && chroma_step_r >= STEP_W'(CHROMA_FWD_FIRST)
      && chroma_fwd_offset < STEP_W'(CHROMA_BLOCKS);
  assign chroma_inv_read = chroma_running_r && chroma_step_r >= STEP_W'(CHROMA_INV_READ)
      && chroma_inv_offset < STEP_W'(CHROMA_BLOCKS);
  assign fwd_read = running_r && xstep < STEP_W'(16) && xstep[1:0] == 2'd0 || chroma_fwd_read;
  assign fwd_enter = running_r && step_r >= STEP_W'(FWD_FIRST) && fwd_offset < STEP_W'(16)
      || chroma_fwd_enter;
  assign fwd_index = chroma_running_r ? {2'b10, chroma_fwd_offset[2:0]} : fwd_offset[4:0];
  assign luma_inv_read = running_r && step_r >= STEP_W'(INV_READ) && inv_offset < STEP_W'(16)
      && !blk8_r;
  assign inv_read = luma_inv_read || chroma_inv_read;
  assign inv_index = chroma_running_r ? {2'b10, chroma_inv_offset[2:0]} : inv_offset[4:0];
  assign inv_group_read = inv_read && inv_index[1:0] == 2'd0;

  // Inter chroma predicts from rows 16 to 23, intra chroma from rows 24 to 31
  assign chroma_pred_group = {
    1'b1, chroma_intra_r, chroma_inv_read ? inv_index[2] : chroma_step_r[2]
  };

  // Stored chroma of the chosen alternative, read in the pass
  logic       pass_intra;
  logic       pass_none;
  logic       replay_level_read;
  logic [4:0] replay_level_index;
  logic       replay_recon_read;
  logic [2:0] replay_recon_block;
  logic       replay_dc_valid;

  assign pass_intra = mode_r == RES_INTRA16 || mode_r == RES_INTRA4;
  assign pass_none = mode_r == RES_NONE;
  assign replay_level_read = running_r && xstep >= STEP_W'(REPLAY_LEVEL_READ)
      && xstep < STEP_W'(REPLAY_LEVEL_READ + CHROMA_BLOCKS);
  assign replay_level_index = {2'b10, 3'(xstep - STEP_W'(REPLAY_LEVEL_READ))};
  assign replay_recon_read = running_r && step_r >= STEP_W'(REPLAY_RECON_READ)
      && step_r < STEP_W'(REPLAY_RECON_READ + CHROMA_BLOCKS);
  assign replay_recon_block = 3'(step_r - STEP_W'(REPLAY_RECON_READ));
  assign replay_dc_valid = running_r && xstep == STEP_W'(REPLAY_DC_STEP);
  assign pcm_read = running_r && step_r >= STEP_W'(PCM_READ) && pcm_offset < STEP_W'(32);
  assign pcm_entry = pcm_offset[4:0];

  // Luma beats of the 8x8 engine, one block row at a time
  logic       feed_valid;
  logic [3:0] feed_beat;
  logic       feed_read;
  logic [2:0] feed_read_group;

  function automatic logic [4:0] feed_slot(input logic [STEP_W-1:0] step);
    if (step >= STEP_W'(FEED_FIRST) && step < STEP_W'(FEED_FIRST + 2 * BLK8_BEATS))
      return {1'b1, 4'(step - STEP_W'(FEED_FIRST))};
    if (step >= STEP_W'(FEED_SECOND) && step < STEP_W'(FEED_SECOND + 2 * BLK8_BEATS))
      return {1'b1, 4'(step - STEP_W'(FEED_SECOND) + STEP_W'(2 * BLK8_BEATS))};
    return '0;
  endfunction

  // Read the group of each beat a step ahead: block b8, beat k takes rows
  // 2k and 2k+1 of the block, which lie in group 2 * b8[1] + k[1]
  logic [4:0] feed_now;
  // The next step's read needs only its block row and beat pair
  /* verilator lint_off UNUSEDSIGNAL */
  logic [4:0] feed_next;
  /* verilator lint_on UNUSEDSIGNAL */

  assign feed_now        = feed_slot(step_r);
  assign feed_next       = feed_slot(step_r + 1'b1);
  assign feed_valid      = running_r && blk8_r && feed_now[4];
  assign feed_beat       = feed_now[3:0];
  assign feed_read       = running_r && blk8_r && feed_next[4];
  assign feed_read_group = {1'b0, feed_next[3], feed_next[1]};

  // Source and prediction rows
  logic       pcm_use;
  logic [4:2] pcm_row;
  logic [2:0] src_rd_group;
  row_t [3:0] src_rows;
  row_t [3:0] pred_rows;
  logic [2:0] pred_rd_group;
  logic       pred_rd_en;
  logic       fetch_busy;
  logic       mc_row_valid;
  logic [2:0] mc_row;
  row_t       mc_pix;
  logic       mc_busy;
  logic       local_wr_en;
  logic [4:0] local_wr_row;
  row_t       local_wr_pix;

  // Cr entries 24 to 31 read the chroma rows again
  assign pcm_row = pcm_entry[4:3] == 2'b11 ? pcm_entry[4:2] - 3'd2 : pcm_entry[4:2];

  assign pcm_use = pcm_read;
  assign pred_rd_en = fwd_read || inv_group_read || feed_read
      || replay_recon_read && replay_recon_block[1:0] == 2'd0;

  always_comb begin
    src_rd_group = xstep[4:2];
    if (pcm_use) src_rd_group = pcm_row[4:2];
    else if (feed_read) src_rd_group = feed_read_group;
    else if (chroma_fwd_read) src_rd_group = {2'b10, chroma_step_r[2]};

    pred_rd_group = xstep[4:2];
    if (chroma_fwd_read || chroma_inv_read) pred_rd_group = chroma_pred_group;
    else if (inv_group_read) pred_rd_group = inv_offset[4:2];
    else if (feed_read) pred_rd_group = feed_read_group;
    else if (replay_recon_read) pred_rd_group = {2'b10, replay_recon_block[2]};
  end
  assign local_wr_en  = i_s3_req.pred_valid || mc_row_valid;
  assign local_wr_row = i_s3_req.pred_valid ? i_s3_req.pred_row : {2'b10, mc_row};
  assign local_wr_pix = i_s3_req.pred_valid ? i_s3_req.pred : mc_pix;

  pv_xfm_rows u_rows (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_fetch        (i_s3.start && !i_s3.bubble),
      .o_src_req      (o_src_req),
      .i_src_rsp      (i_src_rsp),
      .o_fetch_busy   (fetch_busy),
      .i_bank         (i_bank),
      .i_pred_wr      (i_pred_wr),
      .i_local_wr_en  (local_wr_en),
      .i_local_wr_row (local_wr_row),
      .i_local_wr_pix (local_wr_pix),
      .i_src_rd_en    (fwd_read || pcm_use || feed_read),
      .i_src_rd_group (src_rd_group),
      .i_pred_rd_en   (pred_rd_en),
      .i_pred_rd_group(pred_rd_group),
      .i_inter        (mode_r == RES_INTER || mode_r == RES_NONE),
      .o_src_rows     (src_rows),
      .o_pred_rows    (pred_rows)
  );

  pv_xfm_mc u_mc (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (i_s3_req.mc_valid && active_r),
      .i_ref      (i_s3_req.mc_ref),
      .i_mv       (i_s3_req.mc_mv),
      .i_mb_col   (mb_col_r),
      .i_mb_row   (mb_row_r),
      .o_cwin_req (o_cwin_req),
      .i_cwin_rsp (i_cwin_rsp),
      .o_row_valid(mc_row_valid),
      .o_row      (mc_row),
      .o_pix      (mc_pix),
      .o_busy     (mc_busy)
  );

  // 4x4 engine, shared with the Intra 4x4 loop
  logic                      loop4_enter;
  logic                      luma_dc_step;
  logic                      chroma_dc_step;
  logic                      level_valid;
  logic    [ 4:0]            level_tag;
  levels_t                   level_data;
  levels_t                   replay_dc;
  logic                      block_valid;
  logic    [ 4:0]            block_index;
  logic    [15:0][PIX_W-1:0] block_data;
  logic                      recon_loop;
  logic    [15:0][PIX_W-1:0] recon_block;
  logic                      engine4_loop_busy;
  logic                      engine4_busy;

  assign loop4_enter = i_s3_req.loop4_valid;

  // Decode the DC steps a cycle early
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      luma_dc_step   <= 1'b0;
      chroma_dc_step <= 1'b0;
    end else begin
      luma_dc_step   <= running_nxt && step_nxt + blk8_shift == STEP_W'(LUMA_DC_STEP);
      chroma_dc_step <= chroma_running_nxt && chroma_step_nxt == STEP_W'(CHROMA_DC_LOOP_STEP);
    end
  end

  pv_xfm_engine4 u_engine4 (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_mode              (mode_r),
      .i_deadzone_intra    (i_cfg.deadzone_intra),
      .i_deadzone_inter    (i_cfg.deadzone_inter),
      .i_luma_rem          (luma_rem_r),
      .i_luma_div          (luma_div_r),
      .i_chroma_rem        (chroma_rem_r),
      .i_chroma_div        (chroma_div_r),
      .i_loop_valid        (loop4_enter),
      .i_loop_src          (i_s3_req.loop_src),
      .i_loop_pred         (i_s3_req.loop_pred),
      .i_src_rows          (src_rows),
      .i_pred_rows         (pred_rows),
      .i_fwd_enter         (fwd_enter),
      .i_fwd_index         (fwd_index),
      .i_luma_dc_step      (luma_dc_step),
      .i_chroma_dc_step    (chroma_dc_step),
      .i_chroma_running    (chroma_running_r),
      .i_chroma_intra      (chroma_intra_r),
      .i_luma_inv_read     (luma_inv_read),
      .i_chroma_inv_read   (chroma_inv_read),
      .i_inv_index         (inv_index),
      .i_pass_intra        (pass_intra),
      .i_pass_none         (pass_none),
      .i_replay_level_read (replay_level_read),
      .i_replay_level_index(replay_level_index),
      .i_replay_recon_read (replay_recon_read),
      .i_replay_recon_block(replay_recon_block),
      .i_replay_dc_valid   (replay_dc_valid),
      .o_level_valid       (level_valid),
      .o_level_tag         (level_tag),
      .o_level             (level_data),
      .o_replay_dc         (replay_dc),
      .o_block_valid       (block_valid),
      .o_block_index       (block_index),
      .o_block             (block_data),
      .o_loop_valid        (recon_loop),
      .o_loop_recon        (recon_block),
      .o_loop_busy         (engine4_loop_busy),
      .o_busy              (engine4_busy)
  );

  // 8x8 engine, shared with the Intra 8x8 loop
  logic [9:0] blk8_deadzone;

  assign blk8_deadzone = mode_r == RES_INTER && !i_s3_req.loop8_valid ? i_cfg.deadzone_inter
                                                                      : i_cfg.deadzone_intra;

  logic                            loop8_enter;
  logic                            blk8_level_valid;
  logic                            blk8_level_loop;
  logic        [ 3:0]              blk8_level_blk;
  logic signed [15:0][LEVEL_W-1:0] blk8_level;
  logic                            blk8_recon_loop;
  logic        [ 1:0]              blk8_recon_beat;
  logic        [15:0][  PIX_W-1:0] blk8_recon;
  logic                            blk8_recon_valid;
  logic                            blk8_row_valid;
  logic        [ 3:0]              blk8_row;
  row_t                            blk8_row_pix;

  assign loop8_enter = i_s3_req.loop8_valid;

  pv_xfm_engine8 u_engine8 (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_feed_valid (feed_valid),
      .i_feed_beat  (feed_beat),
      .i_src_rows   (src_rows),
      .i_pred_rows  (pred_rows),
      .i_loop_valid (loop8_enter),
      .i_loop_beat  (i_s3_req.loop_beat),
      .i_loop_src   (i_s3_req.loop_src),
      .i_loop_pred  (i_s3_req.loop_pred),
      .i_rem        (luma_rem_r),
      .i_div        (luma_div_r),
      .i_deadzone   (blk8_deadzone),
      .o_level_valid(blk8_level_valid),
      .o_level_loop (blk8_level_loop),
      .o_level_blk  (blk8_level_blk),
      .o_level      (blk8_level),
      .o_loop_valid (blk8_recon_loop),
      .o_loop_beat  (blk8_recon_beat),
      .o_loop_recon (blk8_recon),
      .o_recon_valid(blk8_recon_valid),
      .o_row_valid  (blk8_row_valid),
      .o_row        (blk8_row),
      .o_row_pix    (blk8_row_pix)
  );

  // Residual summary
  logic [PCM_BOUND_W-1:0]      bound;
  logic                        pcm_r;
  logic                        all_zero;
  logic [            5:0]      cbp;
  logic [           15:0][4:0] luma_nz;
  logic [            7:0][4:0] chroma_nz;

  pv_xfm_sum u_sum (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_s3_req.code_valid),
      .i_quant_valid(level_valid || blk8_level_valid),
      .i_quant_tag  (blk8_level_valid ? {1'b0, blk8_level_blk} : level_tag),
      .i_quant_level(blk8_level_valid ? blk8_level : level_data),
      .i_intra16    (mode_r == RES_INTRA16),
      .i_blk8       (blk8_r),
      .o_bound      (bound),
      .o_all_zero   (all_zero),
      .o_cbp        (cbp),
      .o_luma_nz    (luma_nz),
      .o_chroma_nz  (chroma_nz)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pcm_r <= 1'b0;
    else if (running_r && step_r == STEP_W'(PCM_READ - 1))
      pcm_r <= bound > PCM_BOUND_W'(PCM_BOUND_LIMIT);
  end

  // Coefficient buffer writes
  logic       pcm_fill;
  logic [4:0] pcm_fill_entry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pcm_fill <= 1'b0;
    else pcm_fill <= pcm_read;
    pcm_fill_entry <= pcm_entry;
  end

  function automatic logic [15:0][15:0] zigzag_levels(input levels_t levels);
    logic [15:0][15:0] result;
    for (int k = 0; k < 16; k++) result[k] = 16'($signed(levels[zigzag(k)]));
    return result;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_coef_wr <= '0;
    end else begin
      o_coef_wr <= '0;
      if (level_valid) begin
        o_coef_wr.valid <= 1'b1;
        o_coef_wr.blk   <= level_tag;
        if (level_tag == 5'd17) begin
          for (int k = 0; k < 4; k++) o_coef_wr.level[k] <= 16'($signed(level_data[k]));
        end else begin
          o_coef_wr.level <= zigzag_levels(level_data);
        end
      end else if (blk8_level_valid) begin
        o_coef_wr.valid <= 1'b1;
        o_coef_wr.blk   <= {1'b0, blk8_level_blk};
        for (int k = 0; k < 16; k++) o_coef_wr.level[k] <= 16'($signed(blk8_level[k]));
      end else if (running_r && xstep == STEP_W'(CR_DC_STEP)) begin
        o_coef_wr.valid <= 1'b1;
        o_coef_wr.blk   <= 5'd18;
        for (int k = 0; k < 4; k++) o_coef_wr.level[k] <= 16'($signed(replay_dc[4+k]));
      end else if (running_r && xstep >= STEP_W'(ZERO_STEP) && xstep < STEP_W'(ZERO_STEP + 5)) begin
        o_coef_wr.valid <= 1'b1;
        o_coef_wr.blk   <= 5'(27 + 32'(xstep - STEP_W'(ZERO_STEP)));
      end else if (pcm_fill && pcm_r) begin
        o_coef_wr.valid <= 1'b1;
        o_coef_wr.blk   <= pcm_fill_entry;
        for (int k = 0; k < 16; k++) begin
          logic [PIX_W-1:0] sample;
          if (pcm_fill_entry < 5'd16) sample = src_rows[pcm_fill_entry[1:0]][k];
          else if (pcm_fill_entry < 5'd24) sample = (k < 8) ? src_rows[pcm_fill_entry[1:0]][k] : '0;
          else sample = (k < 8) ? src_rows[pcm_fill_entry[1:0]][8+k] : '0;
          o_coef_wr.level[k] <= 16'(sample);
        end
      end
    end
  end

  // Reconstruction rows
  pv_xfm_recon u_recon (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_block_valid(block_valid),
      .i_block_index(block_index),
      .i_block      (block_data),
      .i_blk8_valid (blk8_row_valid),
      .i_blk8_row   (blk8_row),
      .i_blk8_pix   (blk8_row_pix),
      .i_pcm_valid  (pcm_fill && pcm_r && pcm_fill_entry < 5'd24),
      .i_pcm_row    (pcm_fill_entry),
      .i_pcm_pix    (src_rows[pcm_fill_entry[1:0]]),
      .o_recon_wr   (o_recon_wr)
  );

  // Summary and reconstruction rows for pv_intra
  always_comb begin
    o_s3_rsp             = '0;
    o_s3_rsp.loop4_valid = recon_loop;
    o_s3_rsp.loop8_valid = blk8_recon_loop;
    o_s3_rsp.loop_beat   = blk8_recon_beat;
    o_s3_rsp.recon_valid = o_recon_wr.valid;
    o_s3_rsp.recon_row   = o_recon_wr.row;
    o_s3_rsp.recon       = o_recon_wr.pix;
    if (recon_loop) o_s3_rsp.recon = recon_block;
    if (blk8_recon_loop) o_s3_rsp.recon = blk8_recon;
    o_s3_rsp.sum_valid     = o_done;
    o_s3_rsp.pcm           = pcm_r;
    o_s3_rsp.all_zero      = all_zero;
    o_s3_rsp.cbp           = cbp;
    o_s3_rsp.luma_nz       = luma_nz;
    o_s3_rsp.chroma_nz     = chroma_nz;
    o_s3_rsp.transform_8x8 = blk8_r && (mode_r != RES_INTER || cbp[3:0] != '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_done <= 1'b0;
    else o_done <= running_r && step_r == STEP_W'(SUM_STEP - 1);
  end

`ifndef SYNTHESIS
  // Work ends inside the stage budget
  a_done_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done |-> i_slot_cycle < slot_cycle_t'(STAGE_DONE_CYCLE));

  // One macroblock at a time, after its source has landed
  a_code_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_s3_req.code_valid |-> !running_r && !fetch_busy && !mc_busy);

  // Every level reaches the coefficient buffer while the bin counter takes levels
  a_code_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_s3_req.code_valid |-> i_slot_cycle <= slot_cycle_t'(XFM_CODE_LATEST));

  // A level is written one cycle after it leaves its engine, and the Cr DC
  // levels one cycle after their step
  a_levels_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    level_valid || blk8_level_valid || (running_r && xstep == STEP_W'(CR_DC_STEP))
        |-> i_slot_cycle < slot_cycle_t'(LEVEL_LAST_CYCLE));

  // Prediction rows and chroma compensation never meet on the local store
  a_local_single_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_s3_req.pred_valid && mc_row_valid));

  a_mc_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_s3_req.mc_valid |-> !mc_busy && !running_r);

  // A new slot never finds the sequencer running
  a_slot_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_s3.start |-> !running_r && !fetch_busy);

  // The 8x8 path shares the coefficient and reconstruction writes with no other source
  a_blk8_level_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    blk8_level_valid |-> !level_valid && !(running_r && xstep >= STEP_W'(CR_DC_STEP)
        && xstep < STEP_W'(ZERO_STEP + 5)));

  a_blk8_rows_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) blk8_row_valid |-> !(pcm_fill && pcm_r));

  a_blk8_feed_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    feed_read |-> !fwd_read && !inv_group_read && !pcm_use);

  a_blk8_levels_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    blk8_level_valid |-> running_r && step_r < STEP_W'(XFM_LEVEL_END_STEP));

  // Each engine has one client at a time: loop blocks enter and leave only
  // outside the coding pass, and the pass starts with both engines empty
  a_loop_outside_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    loop4_enter || loop8_enter |-> !running_r && !i_s3_req.code_valid);

  a_loop_results_outside_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    engine4_loop_busy || blk8_recon_loop || blk8_level_loop |-> !running_r);

  a_engines_empty_at_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_s3_req.code_valid |-> !engine4_busy && !blk8_level_valid && !blk8_level_loop && !blk8_recon_loop && !blk8_recon_valid);

  // The two loops share the source and prediction fields of the request
  a_loop_fields_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(loop4_enter && loop8_enter));

  // The two loops share the recon field of the response
  a_loop_recon_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_s3_rsp.loop4_valid && o_s3_rsp.loop8_valid));

  a_loop_recon_not_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_recon_wr.valid && (recon_loop || blk8_recon_loop)));

  a_loop_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    loop4_enter || loop8_enter |-> i_slot_cycle >= slot_cycle_t'(I4_START_CYCLE)
        && i_slot_cycle < slot_cycle_t'(INTRA_PRED_CYCLE));

  // Chroma requests come between passes, one at a time, and inter chroma
  // finds its compensated rows in place
  a_chroma_outside_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_s3_req.chroma_valid |-> !chroma_running_r && !running_r && !i_s3_req.code_valid);

  a_pass_outside_chroma :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    chroma_running_r |-> !running_r && !i_s3_req.code_valid);

  a_chroma_after_mc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_s3_req.chroma_valid && !i_s3_req.chroma_intra |-> !mc_busy);

  // The alternative being coded keeps its rows, and the source has landed
  a_chroma_rows_steady :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    chroma_running_r && local_wr_en |-> local_wr_row[4:3] != {1'b1, chroma_intra_r});

  a_chroma_after_fetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_s3_req.chroma_valid |-> !fetch_busy);

  // Inter and skip passes follow the compensation of the same slot
  logic mc_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_s3.start) mc_seen_r <= 1'b0;
    else if (i_s3_req.mc_valid && active_r) mc_seen_r <= 1'b1;
  end

  a_inter_after_mc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_s3_req.code_valid && (i_s3_req.mode == RES_INTER || i_s3_req.mode == RES_NONE) |-> mc_seen_r);

  // Coefficient and reconstruction writes stay inside the layouts
  a_recon_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_recon_wr.valid |-> o_recon_wr.row < 5'(S3_ROWS));
`endif

endmodule
