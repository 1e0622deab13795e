// 4x4 engine with its loop port and the chroma of both alternatives
module pv_xfm_engine4
  import pv_pkg::*;
  import pv_s3_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  res_mode_e                              i_mode,
    input  logic      [ 9:0]                       i_deadzone_intra,
    input  logic      [ 9:0]                       i_deadzone_inter,
    input  logic      [ 2:0]                       i_luma_rem,
    input  logic      [ 3:0]                       i_luma_div,
    input  logic      [ 2:0]                       i_chroma_rem,
    input  logic      [ 3:0]                       i_chroma_div,
    input  logic                                   i_loop_valid,
    input  logic      [15:0][PIX_W-1:0]            i_loop_src,
    input  logic      [15:0][PIX_W-1:0]            i_loop_pred,
    input  logic      [ 3:0][     15:0][PIX_W-1:0] i_src_rows,
    input  logic      [ 3:0][     15:0][PIX_W-1:0] i_pred_rows,
    input  logic                                   i_fwd_enter,
    input  logic      [ 4:0]                       i_fwd_index,
    input  logic                                   i_luma_dc_step,
    input  logic                                   i_chroma_dc_step,
    input  logic                                   i_chroma_running,
    input  logic                                   i_chroma_intra,
    input  logic                                   i_luma_inv_read,
    input  logic                                   i_chroma_inv_read,
    input  logic      [ 4:0]                       i_inv_index,
    input  logic                                   i_pass_intra,
    input  logic                                   i_pass_none,
    input  logic                                   i_replay_level_read,
    input  logic      [ 4:0]                       i_replay_level_index,
    input  logic                                   i_replay_recon_read,
    input  logic      [ 2:0]                       i_replay_recon_block,
    input  logic                                   i_replay_dc_valid,
    output logic                                   o_level_valid,
    output logic      [ 4:0]                       o_level_tag,
    output levels_t                                o_level,
    output levels_t                                o_replay_dc,
    output logic                                   o_block_valid,
    output logic      [ 4:0]                       o_block_index,
    output logic      [15:0][PIX_W-1:0]            o_block,
    output logic                                   o_loop_valid,
    output logic      [15:0][PIX_W-1:0]            o_loop_recon,
    output logic                                   o_loop_busy,
    output logic                                   o_busy
);

  localparam int unsigned DC_W = 28;
  localparam int unsigned LEVEL_ROW_BITS = 16 * LEVEL_W;

  typedef logic [15:0][PIX_W-1:0] row_t;

  // Block tags: 0 to 15 luma, 19 to 26 chroma AC in coefficient buffer order
  function automatic logic [4:0] block_tag(input logic [4:0] index);
    logic [2:0] group;
    logic [1:0] column;
    group  = index[4:2];
    column = index[1:0];
    if (group < 3'd4) return {1'b0, group[1:0], column};
    return 5'd19 + {2'b00, column[1], 2'b00} + {3'b000, group[0], column[0]};
  endfunction

  function automatic logic [PIX_W*16-1:0] block_of(input row_t [3:0] rows,
                                                   input logic [1:0] column);
    logic [15:0][PIX_W-1:0] block;
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 4; j++) block[4*i+j] = rows[i][4*column+j];
    end
    return block;
  endfunction

  // A loop block of pv_intra takes the 4x4 engine outside the coding pass
  logic [15:0][PIX_W-1:0] loop4_pred_r;

  // Hold the loop prediction for the inverse path, one block in flight
  always_ff @(posedge i_clk) begin
    if (i_loop_valid) loop4_pred_r <= i_loop_pred;
  end

  // Residual of the entering block
  logic        [15:0][PIX_W-1:0] src_block;
  logic        [15:0][PIX_W-1:0] fwd_pred_block;
  logic signed [15:0][      9:0] resid;

  assign src_block      = i_loop_valid ? i_loop_src : block_of(i_src_rows, i_fwd_index[1:0]);
  assign fwd_pred_block = i_loop_valid ? i_loop_pred : block_of(i_pred_rows, i_fwd_index[1:0]);

  always_comb begin
    for (int p = 0; p < 16; p++) begin
      resid[p] = $signed({2'b00, src_block[p]}) - $signed({2'b00, fwd_pred_block[p]});
    end
  end

  // Forward transform
  logic                     fdct_out_valid;
  logic                     fdct_loop;
  logic                     fdct_valid;
  logic        [ 4:0]       fdct_tag;
  logic signed [15:0][15:0] fdct_coef;

  pv_xfm_fdct #(
      .IN_W (10),
      .OUT_W(16)
  ) u_fdct (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_fwd_enter || i_loop_valid),
      .i_tag  (i_loop_valid ? XFM_LOOP_TAG : block_tag(i_fwd_index)),
      .i_resid(resid),
      .o_valid(fdct_out_valid),
      .o_tag  (fdct_tag),
      .o_coef (fdct_coef)
  );

  assign fdct_loop  = fdct_out_valid && fdct_tag == XFM_LOOP_TAG;
  assign fdct_valid = fdct_out_valid && !fdct_loop;

  // DC transforms, fed by the forward transform and the quantizer
  logic signed [15:0][    17:0] luma_dc_coef;
  logic signed [15:0][    17:0] chroma_dc_coef;
  // The chroma DC levels leave through the store of each alternative
  /* verilator lint_off UNUSEDSIGNAL */
  levels_t                      chroma_dc_level;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [15:0][DC_W-1:0] luma_dc_scaled;
  logic signed [ 7:0][DC_W-1:0] chroma_dc_scaled;

  // Quantizer input, blocks then the two DC arrays
  logic                         quant_in_valid;
  logic        [ 4:0]           quant_in_tag;
  logic signed [15:0][    17:0] quant_in_coef;
  logic                         quant_in_chroma;
  logic                         quant_in_dc;
  logic                         quant_in_skip_pos0;
  logic                         quant_in_zero;
  logic        [ 9:0]           quant_in_deadzone;

  always_comb begin
    quant_in_valid     = fdct_out_valid || i_luma_dc_step || i_chroma_dc_step;
    quant_in_tag       = fdct_tag;
    quant_in_chroma    = fdct_tag >= 5'd16;
    quant_in_dc        = 1'b0;
    quant_in_skip_pos0 = fdct_tag >= 5'd19 || i_mode == RES_INTRA16;
    quant_in_zero      = i_mode == RES_NONE;
    quant_in_deadzone  = i_mode == RES_INTER ? i_deadzone_inter : i_deadzone_intra;
    for (int p = 0; p < 16; p++) quant_in_coef[p] = 18'($signed(fdct_coef[p]));
    if (i_chroma_running) begin
      quant_in_zero     = 1'b0;
      quant_in_deadzone = i_chroma_intra ? i_deadzone_intra : i_deadzone_inter;
    end
    if (fdct_loop) begin
      quant_in_chroma    = 1'b0;
      quant_in_skip_pos0 = 1'b0;
      quant_in_zero      = 1'b0;
      quant_in_deadzone  = i_deadzone_intra;
    end else if (i_luma_dc_step) begin
      quant_in_tag       = 5'd16;
      quant_in_chroma    = 1'b0;
      quant_in_dc        = 1'b1;
      quant_in_skip_pos0 = 1'b0;
      quant_in_zero      = i_mode != RES_INTRA16;
      quant_in_coef      = luma_dc_coef;
    end else if (i_chroma_dc_step) begin
      quant_in_tag       = 5'd17;
      quant_in_chroma    = 1'b1;
      quant_in_dc        = 1'b1;
      quant_in_skip_pos0 = 1'b0;
      quant_in_coef      = chroma_dc_coef;
    end
  end

  logic          quant_out_valid;
  logic          quant_loop;
  logic          quant_valid;
  logic    [4:0] quant_tag;
  levels_t       quant_level;

  pv_xfm_quant #(
      .IN_W(18)
  ) u_quant (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (quant_in_valid),
      .i_tag      (quant_in_tag),
      .i_coef     (quant_in_coef),
      .i_rem      (quant_in_chroma ? i_chroma_rem : i_luma_rem),
      .i_div      (quant_in_chroma ? i_chroma_div : i_luma_div),
      .i_deadzone (quant_in_deadzone),
      .i_dc       (quant_in_dc),
      .i_skip_pos0(quant_in_skip_pos0),
      .i_zero     (quant_in_zero),
      .o_valid    (quant_out_valid),
      .o_tag      (quant_tag),
      .o_level    (quant_level)
  );

  // Loop levels go straight to the inverse path and nowhere else. Chroma
  // levels of the loop are kept for the pass.
  logic quant_chroma;

  assign quant_loop   = quant_out_valid && quant_tag == XFM_LOOP_TAG;
  assign quant_chroma = quant_out_valid && !quant_loop && i_chroma_running;
  assign quant_valid  = quant_out_valid && !quant_loop && !i_chroma_running;

  // Keep luma levels for the inverse pass
  levels_t luma_level;
  levels_t chroma_level;
  levels_t inv_level;

  pv_ram_1r1w #(
      .WIDTH(LEVEL_ROW_BITS),
      .DEPTH(32)
  ) u_levels (
      .i_clk    (i_clk),
      .i_wr_en  (quant_valid && quant_tag < 5'd16),
      .i_wr_addr(quant_tag),
      .i_wr_data(quant_level),
      .i_rd_en  (i_luma_inv_read),
      .i_rd_addr(block_tag(i_inv_index)),
      .o_rd_data(luma_level)
  );

  assign inv_level = i_chroma_running ? chroma_level : luma_level;

  pv_xfm_dc #(
      .DC_W(DC_W)
  ) u_dc (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_fdct_valid      (fdct_valid),
      .i_fdct_tag        (fdct_tag),
      .i_fdct_dc         (fdct_coef[0]),
      .i_quant_valid     (quant_valid || quant_chroma),
      .i_quant_tag       (quant_tag),
      .i_quant_level     (quant_level),
      .i_luma_rem        (i_luma_rem),
      .i_luma_div        (i_luma_div),
      .i_chroma_rem      (i_chroma_rem),
      .i_chroma_div      (i_chroma_div),
      .o_luma_dc_coef    (luma_dc_coef),
      .o_chroma_dc_coef  (chroma_dc_coef),
      .o_chroma_dc_level (chroma_dc_level),
      .o_luma_dc_scaled  (luma_dc_scaled),
      .o_chroma_dc_scaled(chroma_dc_scaled)
  );

  // Start the inverse path a cycle after the level read
  logic inv_enter;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) inv_enter <= 1'b0;
    else inv_enter <= i_luma_inv_read || i_chroma_inv_read;
  end

  // Inverse path
  logic        [     4:0] inv_index_r;
  logic        [     4:0] inv_tag;
  logic                   inv_chroma;
  logic                   inv_use_dc;
  logic signed [DC_W-1:0] inv_dc;

  always_ff @(posedge i_clk) begin
    inv_index_r <= i_inv_index;
  end

  assign inv_tag = block_tag(inv_index_r);
  assign inv_chroma = inv_tag >= 5'd19 && !quant_loop;
  assign inv_use_dc = (inv_chroma || i_mode == RES_INTRA16) && !quant_loop;
  assign inv_dc = inv_chroma ? chroma_dc_scaled[3'(inv_tag-5'd19)] : luma_dc_scaled[inv_tag[3:0]];

  logic                   recon_out_valid;
  logic                   recon_loop;
  logic                   recon_valid;
  logic [ 4:0]            recon_index;
  logic [15:0][PIX_W-1:0] recon_block;

  pv_xfm_inv #(
      .DC_W(DC_W)
  ) u_inv (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (inv_enter || quant_loop),
      .i_tag   (quant_loop ? XFM_LOOP_TAG : inv_index_r),
      .i_level (quant_loop ? quant_level : inv_level),
      .i_use_dc(inv_use_dc),
      .i_dc    (inv_dc),
      .i_rem   (inv_chroma ? i_chroma_rem : i_luma_rem),
      .i_div   (inv_chroma ? i_chroma_div : i_luma_div),
      .i_pred  (quant_loop ? loop4_pred_r : block_of(i_pred_rows, inv_index_r[1:0])),
      .o_valid (recon_out_valid),
      .o_tag   (recon_index),
      .o_recon (recon_block)
  );

  assign recon_loop  = recon_out_valid && recon_index == XFM_LOOP_TAG;
  assign recon_valid = recon_out_valid && !recon_loop && !i_chroma_running;

  // Keep the chroma of both alternatives for the pass
  logic                      recon_chroma;
  logic                      replay_level_valid;
  logic    [ 4:0]            replay_level_tag;
  levels_t                   replay_level;
  logic                      replay_recon_valid;
  logic    [ 4:0]            replay_recon_index;
  logic    [15:0][PIX_W-1:0] replay_recon;

  assign recon_chroma = recon_out_valid && !recon_loop && i_chroma_running;

  pv_xfm_chroma u_chroma (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_intra             (i_chroma_intra),
      .i_level_valid       (quant_chroma),
      .i_level_tag         (quant_tag),
      .i_level             (quant_level),
      .i_inv_read          (i_chroma_inv_read),
      .i_inv_tag           (block_tag(i_inv_index)),
      .o_inv_level         (chroma_level),
      .i_recon_valid       (recon_chroma),
      .i_recon_block       (recon_index[2:0]),
      .i_recon             (recon_block),
      .i_pass_intra        (i_pass_intra),
      .i_pass_none         (i_pass_none),
      .i_replay_level_read (i_replay_level_read),
      .i_replay_level_tag  (block_tag(i_replay_level_index)),
      .i_replay_recon_read (i_replay_recon_read),
      .i_replay_recon_block(i_replay_recon_block),
      .o_replay_level_valid(replay_level_valid),
      .o_replay_level_tag  (replay_level_tag),
      .o_replay_level      (replay_level),
      .o_replay_dc         (o_replay_dc),
      .o_replay_recon_valid(replay_recon_valid),
      .o_replay_recon_index(replay_recon_index),
      .o_replay_recon      (replay_recon)
  );

  // Replayed chroma shares the level and block paths of the pass. A
  // macroblock without residual takes the compensated rows as they are.
  always_comb begin
    o_level_valid = quant_valid || replay_level_valid || i_replay_dc_valid;
    o_level_tag = quant_tag;
    o_level = quant_level;
    if (!quant_valid && replay_level_valid) begin
      o_level_tag = replay_level_tag;
      o_level = replay_level;
    end else if (!quant_valid && i_replay_dc_valid) begin
      o_level_tag = 5'd17;
      o_level = o_replay_dc;
    end
  end

  assign o_block_valid = recon_valid || replay_recon_valid;
  assign o_block_index = recon_valid ? recon_index : replay_recon_index;

  always_comb begin
    o_block = recon_block;
    if (!recon_valid) begin
      o_block = i_pass_none ? block_of(i_pred_rows, replay_recon_index[1:0]) : replay_recon;
    end
  end

  assign o_loop_valid = recon_loop;
  assign o_loop_recon = recon_block;
  assign o_loop_busy  = fdct_loop || quant_loop || recon_loop;
  assign o_busy       = fdct_out_valid || quant_out_valid || recon_out_valid;

`ifndef SYNTHESIS
  // Chroma blocks and loop blocks never meet on a stage of the engine
  a_fdct_one_client :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_fwd_enter && i_loop_valid));

  a_quant_one_client :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !((i_luma_dc_step || i_chroma_dc_step) && fdct_out_valid)
        && !(i_luma_dc_step && i_chroma_dc_step));

  a_inv_one_client :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(inv_enter && quant_loop));

  // Replayed chroma takes only steps that the engine leaves free
  a_replay_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(quant_valid && (replay_level_valid || i_replay_dc_valid))
        && !(recon_valid && replay_recon_valid));
`endif

endmodule
