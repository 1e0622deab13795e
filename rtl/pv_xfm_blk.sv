// Intra 4x4 block reconstruction
module pv_xfm_blk
  import pv_pkg::*;
  import pv_s3_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_valid,
    input  logic [15:0][PIX_W-1:0] i_src,
    input  logic [15:0][PIX_W-1:0] i_pred,
    input  logic [ 2:0]            i_rem,
    input  logic [ 3:0]            i_div,
    input  logic [ 9:0]            i_deadzone,
    output logic                   o_valid,
    output logic [15:0][PIX_W-1:0] o_recon
);

  localparam int unsigned FDCT_STAGES = 2;
  localparam int unsigned QUANT_STAGES = 3;
  localparam int unsigned PRED_DELAY = FDCT_STAGES + QUANT_STAGES;

  // The blocks carry no tags here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [4:0] fdct_tag;
  logic [4:0] quant_tag;
  logic [4:0] recon_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  // Take the residual
  logic signed [15:0][9:0] resid;

  always_comb begin
    for (int p = 0; p < 16; p++) begin
      resid[p] = $signed({2'b00, i_src[p]}) - $signed({2'b00, i_pred[p]});
    end
  end

  // Transform and quantize
  logic                     fdct_valid;
  logic signed [15:0][15:0] fdct_coef;
  logic                     quant_valid;
  logic signed [15:0][17:0] quant_coef;
  levels_t                  quant_level;

  pv_xfm_fdct #(
      .IN_W (10),
      .OUT_W(16)
  ) u_fdct (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_tag  ('0),
      .i_resid(resid),
      .o_valid(fdct_valid),
      .o_tag  (fdct_tag),
      .o_coef (fdct_coef)
  );

  always_comb begin
    for (int p = 0; p < 16; p++) quant_coef[p] = 18'($signed(fdct_coef[p]));
  end

  pv_xfm_quant #(
      .IN_W(18)
  ) u_quant (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (fdct_valid),
      .i_tag      ('0),
      .i_coef     (quant_coef),
      .i_rem      (i_rem),
      .i_div      (i_div),
      .i_deadzone (i_deadzone),
      .i_dc       (1'b0),
      .i_skip_pos0(1'b0),
      .i_zero     (1'b0),
      .o_valid    (quant_valid),
      .o_tag      (quant_tag),
      .o_level    (quant_level)
  );

  // Hold the prediction until the levels return
  logic [PRED_DELAY-1:0][15:0][PIX_W-1:0] pred_pipe_r;

  always_ff @(posedge i_clk) begin
    pred_pipe_r <= {pred_pipe_r[PRED_DELAY-2:0], i_pred};
  end

  // Scale, inverse transform and add the prediction
  pv_xfm_inv #(
      .DC_W(28)
  ) u_inv (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (quant_valid),
      .i_tag   ('0),
      .i_level (quant_level),
      .i_use_dc(1'b0),
      .i_dc    ('0),
      .i_rem   (i_rem),
      .i_div   (i_div),
      .i_pred  (pred_pipe_r[PRED_DELAY-1]),
      .o_valid (o_valid),
      .o_tag   (recon_tag),
      .o_recon (o_recon)
  );

endmodule
