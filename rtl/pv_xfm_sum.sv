// Residual summary and the I_PCM bound
module pv_xfm_sum
  import pv_pkg::*;
  import pv_s3_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_clear,
    input  logic                           i_quant_valid,
    input  logic    [            4:0]      i_quant_tag,
    input  levels_t                        i_quant_level,
    input  logic                           i_intra16,
    input  logic                           i_blk8,
    output logic    [PCM_BOUND_W-1:0]      o_bound,
    output logic                           o_all_zero,
    output logic    [            5:0]      o_cbp,
    output logic    [           15:0][4:0] o_luma_nz,
    output logic    [            7:0][4:0] o_chroma_nz
);

  localparam int unsigned LEVEL_COST_W = 5;
  localparam int unsigned BLOCK_BOUND_W = LEVEL_COST_W + 4;

  logic                                       summary_valid_r;
  logic [              4:0]                   summary_tag_r;
  logic [             15:0]                   level_nonzero_r;
  logic [             15:0][LEVEL_COST_W-1:0] level_cost_r;
  logic                                       count_valid_r;
  logic [              4:0]                   count_tag_r;
  logic                                       count_any_r;
  logic [              4:0]                   level_count_r;
  logic [BLOCK_BOUND_W-1:0]                   block_bound_r;
  logic [  PCM_BOUND_W-1:0]                   bound_r;
  logic [              3:0]                   luma_cbp_r;
  logic                                       luma_ac_any_r;
  logic                                       chroma_dc_any_r;
  logic                                       chroma_ac_any_r;
  logic                                       any_level_r;
  logic [             15:0][             4:0] luma_nz_r;
  logic [              7:0][             4:0] chroma_nz_r;
  logic [              6:0]                   blk8_count_r;

  // Price each level, capped cost plus three
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) summary_valid_r <= 1'b0;
    else summary_valid_r <= i_quant_valid;
    summary_tag_r <= i_quant_tag;
    for (int p = 0; p < 16; p++) begin
      logic [LEVEL_W-1:0] magnitude;
      logic [LEVEL_W+1:0] cost;
      magnitude = i_quant_level[p][LEVEL_W-1] ? LEVEL_W'(-i_quant_level[p]) : LEVEL_W'(i_quant_level[p]);
      cost = {magnitude, 1'b0} + (LEVEL_W + 2)'(7);
      level_nonzero_r[p] <= i_quant_level[p] != '0;
      if (i_quant_level[p] == '0) level_cost_r[p] <= '0;
      else
        level_cost_r[p] <= LEVEL_COST_W'(cost > (LEVEL_W + 2)'(28) ? 28 : cost) + LEVEL_COST_W'(3);
    end
  end

  // Count and sum the block
  always_ff @(posedge i_clk) begin
    logic [              4:0] count;
    logic [BLOCK_BOUND_W-1:0] total;
    count = '0;
    total = '0;
    for (int p = 0; p < 16; p++) begin
      count = count + 5'(level_nonzero_r[p]);
      total = total + BLOCK_BOUND_W'(level_cost_r[p]);
    end
    if (!i_rst_n) count_valid_r <= 1'b0;
    else count_valid_r <= summary_valid_r;
    count_tag_r   <= summary_tag_r;
    count_any_r   <= |level_nonzero_r;
    level_count_r <= count;
    block_bound_r <= total;
  end

  // Accumulate the summary. The clear comes while the pipeline above is
  // empty, because the previous macroblock has ended.
  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      bound_r         <= PCM_BOUND_W'(PCM_BOUND_BASE);
      luma_cbp_r      <= '0;
      luma_ac_any_r   <= 1'b0;
      chroma_dc_any_r <= 1'b0;
      chroma_ac_any_r <= 1'b0;
      any_level_r     <= 1'b0;
      luma_nz_r       <= '0;
      chroma_nz_r     <= '0;
    end else if (count_valid_r) begin
      bound_r <= bound_r + PCM_BOUND_W'(block_bound_r);
      if (count_any_r) any_level_r <= 1'b1;
      if (count_tag_r < 5'd16 && i_blk8) begin
        logic [6:0] blk8_count;
        logic [1:0] blk8;
        blk8 = count_tag_r[3:2];
        blk8_count = (count_tag_r[1:0] == 2'd0 ? 7'd0 : blk8_count_r) + 7'(level_count_r);
        blk8_count_r <= blk8_count;
        if (count_any_r) luma_cbp_r[blk8] <= 1'b1;
        if (count_tag_r[1:0] == 2'd3) begin
          for (int b = 0; b < 4; b++) begin
            luma_nz_r[{
              blk8[1], b[1], blk8[0], b[0]
            }] <= blk8_count > 7'd16 ? 5'd16 : 5'(blk8_count);
          end
        end
      end else if (count_tag_r < 5'd16) begin
        luma_nz_r[count_tag_r[3:0]] <= level_count_r;
        if (count_any_r) begin
          luma_ac_any_r <= 1'b1;
          luma_cbp_r[{count_tag_r[3], count_tag_r[1]}] <= 1'b1;
        end
      end else if (count_tag_r == 5'd17) begin
        if (count_any_r) chroma_dc_any_r <= 1'b1;
      end else if (count_tag_r >= 5'd19) begin
        chroma_nz_r[3'(count_tag_r-5'd19)] <= level_count_r;
        if (count_any_r) chroma_ac_any_r <= 1'b1;
      end
    end
  end

  assign o_bound     = bound_r;
  assign o_all_zero  = !any_level_r;
  assign o_cbp[5:4]  = chroma_ac_any_r ? 2'd2 : (chroma_dc_any_r ? 2'd1 : 2'd0);
  assign o_cbp[3:0]  = i_intra16 ? {4{luma_ac_any_r}} : luma_cbp_r;
  assign o_luma_nz   = luma_nz_r;
  assign o_chroma_nz = chroma_nz_r;

`ifndef SYNTHESIS
  // The summary is cleared only between macroblocks
  a_clear_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_clear |-> !i_quant_valid && !summary_valid_r && !count_valid_r);
`endif

endmodule
