// Syntax neighbour row
module pv_syn_nb
  import pv_pkg::*;
  import pv_syn_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_start,
    input  logic                                 i_bubble,
    input  mb_col_t                              i_mb_col,
    input  logic                                 i_write,
    input  logic                                 i_intra,
    input  logic                                 i_pcm,
    input  logic                                 i_no_residual,
    input  logic      [ 3:0]                     i_ref_idx,
    input  mv_t       [15:0]                     i_mv,
    input  logic      [15:0][TC_W-1:0]           i_tc_luma,
    input  logic      [ 1:0][     3:0][TC_W-1:0] i_tc_chroma,
    input  logic                                 i_i4,
    input  logic      [15:0][     3:0]           i_i4_modes,
    output logic                                 o_ready,
    output logic                                 o_last_read,
    output syn_edge_t                            o_up,
    output syn_edge_t                            o_up_right,
    output syn_edge_t                            o_up_left,
    output syn_edge_t                            o_left,
    output logic                                 o_up_i4,
    output logic      [ 3:0][     3:0]           o_up_modes,
    output logic                                 o_left_i4,
    output logic      [ 3:0][     3:0]           o_left_modes
);

  localparam int unsigned NB_DEPTH = 128;
  localparam int unsigned NB_W = $bits(syn_edge_t);
  localparam int unsigned ADDR_W = $clog2(NB_DEPTH);
  localparam logic [TC_W-1:0] TC_PCM = TC_W'(16);

  // Upper neighbour row
  logic                   rd_en;
  logic      [ADDR_W-1:0] rd_addr;
  logic      [  NB_W-1:0] rd_data;
  syn_edge_t              bottom;
  syn_edge_t              right;
  logic      [       1:0] step_r;

  assign rd_en   = (step_r == 2'd1) || (step_r == 2'd2);
  assign rd_addr = (step_r == 2'd1) ? ADDR_W'(i_mb_col) : ADDR_W'(i_mb_col) + ADDR_W'(1);

  pv_ram_1r1w #(
      .WIDTH(NB_W),
      .DEPTH(NB_DEPTH)
  ) u_nb_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_write),
      .i_wr_addr(ADDR_W'(i_mb_col)),
      .i_wr_data(bottom),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data)
  );

  // Intra 4x4 modes of the bottom blocks, for predIntra4x4PredMode
  logic [16:0] mode_rd_data;

  pv_ram_1r1w #(
      .WIDTH(17),
      .DEPTH(NB_DEPTH)
  ) u_mode_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_write),
      .i_wr_addr(ADDR_W'(i_mb_col)),
      .i_wr_data({i_i4, i_i4_modes[15:12]}),
      .i_rd_en  (step_r == 2'd1),
      .i_rd_addr(ADDR_W'(i_mb_col)),
      .o_rd_data(mode_rd_data)
  );

  always_ff @(posedge i_clk) begin
    if (step_r == 2'd2) {o_up_i4, o_up_modes} <= mode_rd_data;
    if (i_write) begin
      o_left_i4 <= i_i4;
      for (int i = 0; i < 4; i++) o_left_modes[i] <= i_i4_modes[4*i+3];
    end
  end

  // Read the upper and upper-right entries at slot start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r  <= '0;
      o_ready <= 1'b0;
    end else if (i_start) begin
      step_r  <= i_bubble ? 2'd0 : 2'd1;
      o_ready <= 1'b0;
    end else if (step_r != '0) begin
      step_r <= step_r + 2'd1;
      if (step_r == 2'd3) o_ready <= 1'b1;
    end
  end

  assign o_last_read = (step_r == 2'd3);

  always_ff @(posedge i_clk) begin
    if (step_r == 2'd2) o_up <= rd_data;
    if (step_r == 2'd3) o_up_right <= rd_data;
  end

  // Form the edges of the coded macroblock
  always_comb begin
    bottom = '0;
    right = '0;
    bottom.intra = i_intra;
    right.intra = i_intra;
    for (int i = 0; i < 4; i++) begin
      bottom.ref_idx[i] = !i_intra && i_ref_idx[2+i/2];
      right.ref_idx[i] = !i_intra && i_ref_idx[2*(i/2)+1];
      bottom.mv[i] = i_intra ? '0 : i_mv[12+i];
      right.mv[i] = i_intra ? '0 : i_mv[4*i+3];
      bottom.tc_luma[i] = i_pcm ? TC_PCM : i_no_residual ? '0 : i_tc_luma[12+i];
      right.tc_luma[i] = i_pcm ? TC_PCM : i_no_residual ? '0 : i_tc_luma[4*i+3];
    end
    for (int c = 0; c < 2; c++) begin
      for (int i = 0; i < 2; i++) begin
        bottom.tc_chroma[c][i] = i_pcm ? TC_PCM : i_no_residual ? '0 : i_tc_chroma[c][2+i];
        right.tc_chroma[c][i]  = i_pcm ? TC_PCM : i_no_residual ? '0 : i_tc_chroma[c][2*i+1];
      end
    end
  end

  // Keep the left and upper-left entries of the next macroblock
  always_ff @(posedge i_clk) begin
    if (i_write) begin
      o_left <= right;
      o_up_left <= o_up;
    end
  end

`ifndef SYNTHESIS
  // Row access checks
  property p_no_write_while_reading;
    @(posedge i_clk) disable iff (!i_rst_n) i_write |-> (step_r == '0);
  endproperty
  assert property (p_no_write_while_reading);

  property p_ready_after_read;
    @(posedge i_clk) disable iff (!i_rst_n) $rose(
        o_ready
    ) |-> $past(
        step_r
    ) == 2'd3;
  endproperty
  assert property (p_ready_after_read);
`endif

endmodule
