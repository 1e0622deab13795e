// Chroma stores of both alternatives
module pv_xfm_chroma
  import pv_pkg::*;
  import pv_s3_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_intra,
    input  logic                      i_level_valid,
    input  logic    [ 4:0]            i_level_tag,
    input  levels_t                   i_level,
    input  logic                      i_inv_read,
    input  logic    [ 4:0]            i_inv_tag,
    output levels_t                   o_inv_level,
    input  logic                      i_recon_valid,
    input  logic    [ 2:0]            i_recon_block,
    input  logic    [15:0][PIX_W-1:0] i_recon,
    input  logic                      i_pass_intra,
    input  logic                      i_pass_none,
    input  logic                      i_replay_level_read,
    input  logic    [ 4:0]            i_replay_level_tag,
    input  logic                      i_replay_recon_read,
    input  logic    [ 2:0]            i_replay_recon_block,
    output logic                      o_replay_level_valid,
    output logic    [ 4:0]            o_replay_level_tag,
    output levels_t                   o_replay_level,
    output levels_t                   o_replay_dc,
    output logic                      o_replay_recon_valid,
    output logic    [ 4:0]            o_replay_recon_index,
    output logic    [15:0][PIX_W-1:0] o_replay_recon
);

  localparam int unsigned CHROMA_BLOCKS = 8;
  localparam logic [4:0] FIRST_AC_TAG = 5'd19;
  localparam logic [4:0] DC_TAG = 5'd17;

  // AC levels, intra alternative in the upper half
  logic    [3:0] wr_entry;
  logic    [4:0] rd_tag;
  logic    [3:0] rd_entry;
  levels_t       level;

  assign wr_entry = {i_intra, 3'(i_level_tag - FIRST_AC_TAG)};
  assign rd_tag   = i_replay_level_read ? i_replay_level_tag : i_inv_tag;
  assign rd_entry = {i_replay_level_read ? i_pass_intra : i_intra, 3'(rd_tag - FIRST_AC_TAG)};

  pv_ram_1r1w #(
      .WIDTH(16 * LEVEL_W),
      .DEPTH(2 * CHROMA_BLOCKS)
  ) u_levels (
      .i_clk    (i_clk),
      .i_wr_en  (i_level_valid && i_level_tag >= FIRST_AC_TAG),
      .i_wr_addr(wr_entry),
      .i_wr_data(i_level),
      .i_rd_en  (i_inv_read || i_replay_level_read),
      .i_rd_addr(rd_entry),
      .o_rd_data(level)
  );

  assign o_inv_level = level;

  // DC levels
  logic signed [1:0][7:0][LEVEL_W-1:0] dc_r;

  always_ff @(posedge i_clk) begin
    if (i_level_valid && i_level_tag == DC_TAG) begin
      for (int p = 0; p < 8; p++) dc_r[i_intra][p] <= i_level[p];
    end
  end

  // Reconstructed blocks
  pv_ram_1r1w #(
      .WIDTH(16 * PIX_W),
      .DEPTH(2 * CHROMA_BLOCKS)
  ) u_recon (
      .i_clk    (i_clk),
      .i_wr_en  (i_recon_valid),
      .i_wr_addr({i_intra, i_recon_block}),
      .i_wr_data(i_recon),
      .i_rd_en  (i_replay_recon_read),
      .i_rd_addr({i_pass_intra, i_replay_recon_block}),
      .o_rd_data(o_replay_recon)
  );

  // Replay the chosen alternative, zero levels without residual
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_replay_level_valid <= 1'b0;
      o_replay_recon_valid <= 1'b0;
    end else begin
      o_replay_level_valid <= i_replay_level_read;
      o_replay_recon_valid <= i_replay_recon_read;
    end
    o_replay_level_tag   <= i_replay_level_tag;
    o_replay_recon_index <= {2'b10, i_replay_recon_block};
  end

  assign o_replay_level = i_pass_none ? '0 : level;

  always_comb begin
    o_replay_dc = '0;
    if (!i_pass_none) begin
      for (int p = 0; p < 8; p++) o_replay_dc[p] = dc_r[i_pass_intra][p];
    end
  end

`ifndef SYNTHESIS
  // The loop and the pass never read the levels in the same cycle
  a_one_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_inv_read && i_replay_level_read));

  // Only chroma AC and DC levels are stored
  a_chroma_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_level_valid |-> i_level_tag == DC_TAG
        || (i_level_tag >= FIRST_AC_TAG && i_level_tag < FIRST_AC_TAG + 5'(CHROMA_BLOCKS)));
`endif

endmodule
