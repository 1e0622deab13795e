// 8x8 block transform and reconstruction
module pv_xfm_blk8
  import pv_pkg::*;
  import pv_s3_pkg::*;
#(
    parameter int unsigned TAG_W = 4
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_valid,
    input  logic        [      1:0]              i_beat,
    input  logic        [TAG_W-1:0]              i_tag,
    input  logic        [     15:0][  PIX_W-1:0] i_src,
    input  logic        [     15:0][  PIX_W-1:0] i_pred,
    input  logic        [      2:0]              i_rem,
    input  logic        [      3:0]              i_div,
    input  logic        [      9:0]              i_deadzone,
    output logic                                 o_level_valid,
    output logic        [      1:0]              o_level_beat,
    output logic        [TAG_W-1:0]              o_level_tag,
    output logic signed [     15:0][LEVEL_W-1:0] o_level,
    output logic                                 o_recon_valid,
    output logic        [      1:0]              o_recon_beat,
    output logic        [TAG_W-1:0]              o_recon_tag,
    output logic        [     15:0][  PIX_W-1:0] o_recon
);

  localparam int unsigned FWD_W = 18;
  localparam int unsigned INV_W = 32;
  localparam int unsigned RES_W = INV_W - 6;

  // Pipeline depths, in cycles
  localparam int unsigned FWD_ROW_STAGES = 3;
  localparam int unsigned FWD_COL_STAGES = 3;
  localparam int unsigned QUANT_STAGES = 3;
  localparam int unsigned SCALE_STAGES = 1;
  localparam int unsigned INV_ROW_STAGES = 2;
  localparam int unsigned INV_COL_STAGES = 2;
  localparam int unsigned PRED_DELAY = FWD_ROW_STAGES + FWD_COL_STAGES + QUANT_STAGES +
      SCALE_STAGES + INV_ROW_STAGES + INV_COL_STAGES + 2 * (BLK8_BEATS - 1);

  typedef logic signed [FWD_W-1:0] fwd_t;
  typedef fwd_t [7:0] fwd_vec_t;
  typedef logic signed [INV_W-1:0] inv_t;
  typedef inv_t [7:0] inv_vec_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [2:0] rem;
    logic [3:0] div;
    logic [9:0] deadzone;
  } block_param_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [2:0] rem;
    logic [3:0] div;
  } scale_param_t;

  // Split the forward butterfly into sums and differences, odd terms, outputs
  function automatic fwd_vec_t fwd_split(input fwd_vec_t x);
    fwd_vec_t v;
    for (int k = 0; k < 4; k++) begin
      v[k]   = x[k] + x[7-k];
      v[4+k] = x[k] - x[7-k];
    end
    return v;
  endfunction

  function automatic fwd_vec_t fwd_terms(input fwd_vec_t v);
    fwd_vec_t e;
    e[0] = v[0] + v[3];
    e[1] = v[1] + v[2];
    e[2] = v[0] - v[3];
    e[3] = v[1] - v[2];
    e[4] = v[5] + v[6] + (v[4] >>> 1) + v[4];
    e[5] = v[4] - v[7] - (v[6] >>> 1) - v[6];
    e[6] = v[4] + v[7] - (v[5] >>> 1) - v[5];
    e[7] = v[5] - v[6] + (v[7] >>> 1) + v[7];
    return e;
  endfunction

  function automatic fwd_vec_t fwd_out(input fwd_vec_t e);
    fwd_vec_t y;
    y[0] = e[0] + e[1];
    y[1] = e[4] + (e[7] >>> 2);
    y[2] = e[2] + (e[3] >>> 1);
    y[3] = e[5] + (e[6] >>> 2);
    y[4] = e[0] - e[1];
    y[5] = e[6] - (e[5] >>> 2);
    y[6] = (e[2] >>> 1) - e[3];
    y[7] = (e[4] >>> 2) - e[7];
    return y;
  endfunction

  // Inverse butterfly of clause 8.5.13.2 in two steps. The bias is added to
  // d0, which reaches every output exactly once.
  function automatic inv_vec_t inv_terms(input inv_vec_t d, input inv_t bias);
    inv_vec_t e;
    e[0] = d[0] + d[4] + bias;
    e[1] = d[5] - d[3] - d[7] - (d[7] >>> 1);
    e[2] = d[0] - d[4] + bias;
    e[3] = d[1] + d[7] - d[3] - (d[3] >>> 1);
    e[4] = (d[2] >>> 1) - d[6];
    e[5] = d[7] - d[1] + d[5] + (d[5] >>> 1);
    e[6] = d[2] + (d[6] >>> 1);
    e[7] = d[3] + d[5] + d[1] + (d[1] >>> 1);
    return e;
  endfunction

  function automatic inv_vec_t inv_out(input inv_vec_t e);
    inv_vec_t f;
    inv_vec_t g;
    f[0] = e[0] + e[6];
    f[1] = e[1] + (e[7] >>> 2);
    f[2] = e[2] + e[4];
    f[3] = e[3] + (e[5] >>> 2);
    f[4] = e[2] - e[4];
    f[5] = (e[3] >>> 2) - e[5];
    f[6] = e[0] - e[6];
    f[7] = e[7] - (e[1] >>> 2);
    g[0] = f[0] + f[7];
    g[1] = f[2] + f[5];
    g[2] = f[4] + f[3];
    g[3] = f[6] + f[1];
    g[4] = f[6] - f[1];
    g[5] = f[4] - f[3];
    g[6] = f[2] - f[5];
    g[7] = f[0] - f[7];
    return g;
  endfunction

  // Take the parameters of each block with its first beat
  block_param_t in_param;
  block_param_t in_param_r;

  always_ff @(posedge i_clk) begin
    if (i_valid && i_beat == 2'd0) in_param_r <= in_param;
  end

  always_comb begin
    if (i_beat == 2'd0) in_param = '{tag: i_tag, rem: i_rem, div: i_div, deadzone: i_deadzone};
    else in_param = in_param_r;
  end

  // Transform the two rows of each beat
  logic               row_split_valid_r;
  logic         [1:0] row_split_beat_r;
  block_param_t       row_split_param_r;
  fwd_vec_t     [1:0] row_split_r;
  logic               row_terms_valid_r;
  logic         [1:0] row_terms_beat_r;
  block_param_t       row_terms_param_r;
  fwd_vec_t     [1:0] row_terms_r;
  logic               row_valid_r;
  logic         [1:0] row_beat_r;
  block_param_t       row_param_r;
  fwd_vec_t     [1:0] row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_split_valid_r <= 1'b0;
      row_terms_valid_r <= 1'b0;
      row_valid_r       <= 1'b0;
    end else begin
      row_split_valid_r <= i_valid;
      row_terms_valid_r <= row_split_valid_r;
      row_valid_r       <= row_terms_valid_r;
    end
    row_split_beat_r  <= i_beat;
    row_split_param_r <= in_param;
    for (int r = 0; r < 2; r++) begin
      fwd_vec_t x;
      for (int c = 0; c < 8; c++) begin
        x[c] = fwd_t'($signed({1'b0, i_src[8*r+c]})) - fwd_t'($signed({1'b0, i_pred[8*r+c]}));
      end
      row_split_r[r] <= fwd_split(x);
      row_terms_r[r] <= fwd_terms(row_split_r[r]);
      row_r[r]       <= fwd_out(row_terms_r[r]);
    end
    row_terms_beat_r  <= row_split_beat_r;
    row_terms_param_r <= row_split_param_r;
    row_beat_r        <= row_terms_beat_r;
    row_param_r       <= row_terms_param_r;
  end

  // Gather rows until the last beat of the block
  fwd_vec_t [5:0] row_store_r;
  fwd_vec_t [7:0] row_all;

  always_ff @(posedge i_clk) begin
    if (row_valid_r && row_beat_r != 2'd3) begin
      row_store_r[2*row_beat_r]   <= row_r[0];
      row_store_r[2*row_beat_r+1] <= row_r[1];
    end
  end

  assign row_all = {row_r[1], row_r[0], row_store_r};

  // Transform the columns of the whole block
  logic               col_split_valid_r;
  block_param_t       col_split_param_r;
  fwd_vec_t     [7:0] col_split_r;
  logic               col_terms_valid_r;
  block_param_t       col_terms_param_r;
  fwd_vec_t     [7:0] col_terms_r;
  fwd_vec_t     [7:0] col_out;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_split_valid_r <= 1'b0;
      col_terms_valid_r <= 1'b0;
    end else begin
      col_split_valid_r <= row_valid_r && row_beat_r == 2'd3;
      col_terms_valid_r <= col_split_valid_r;
    end
    col_split_param_r <= row_param_r;
    col_terms_param_r <= col_split_param_r;
    for (int c = 0; c < 8; c++) begin
      fwd_vec_t x;
      for (int r = 0; r < 8; r++) x[r] = row_all[r][c];
      col_split_r[c] <= fwd_split(x);
      col_terms_r[c] <= fwd_terms(col_split_r[c]);
    end
  end

  always_comb begin
    for (int c = 0; c < 8; c++) col_out[c] = fwd_out(col_terms_r[c]);
  end

  // Quantize two coefficient rows a cycle
  logic                             quant_valid;
  logic         [ 1:0]              quant_beat;
  scale_param_t                     quant_param;
  logic signed  [15:0][LEVEL_W-1:0] quant_level;

  pv_xfm_quant8 #(
      .TAG_W(TAG_W),
      .IN_W (FWD_W)
  ) u_quant (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (col_terms_valid_r),
      .i_tag     (col_terms_param_r.tag),
      .i_rem     (col_terms_param_r.rem),
      .i_div     (col_terms_param_r.div),
      .i_deadzone(col_terms_param_r.deadzone),
      .i_coef    (col_out),
      .o_valid   (quant_valid),
      .o_beat    (quant_beat),
      .o_tag     (quant_param.tag),
      .o_rem     (quant_param.rem),
      .o_div     (quant_param.div),
      .o_level   (quant_level)
  );

  // Gather the levels of the block and hand them out in zig-zag order
  logic signed [     47:0][LEVEL_W-1:0] level_store_r;
  logic signed [     63:0][LEVEL_W-1:0] level_all;
  logic signed [     63:0][LEVEL_W-1:0] scan_r;
  logic                                 scan_valid_r;
  logic                                 scan_busy_r;
  logic        [      1:0]              scan_beat_r;
  logic        [TAG_W-1:0]              scan_tag_r;
  logic                                 scan_issue;
  logic        [      1:0]              scan_beat;

  always_ff @(posedge i_clk) begin
    if (quant_valid && quant_beat != 2'd3) begin
      for (int p = 0; p < 16; p++) level_store_r[16*quant_beat+p] <= quant_level[p];
    end
  end

  assign level_all = {quant_level, level_store_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) scan_valid_r <= 1'b0;
    else scan_valid_r <= quant_valid && quant_beat == 2'd3;
    if (quant_valid && quant_beat == 2'd3) begin
      scan_tag_r <= quant_param.tag;
      for (int p = 0; p < 64; p++) scan_r[p] <= level_all[zigzag8(p)];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_busy_r <= 1'b0;
      scan_beat_r <= '0;
    end else if (scan_issue) begin
      scan_busy_r <= scan_beat != 2'd3;
      scan_beat_r <= scan_beat + 2'd1;
    end
  end

  assign scan_issue = scan_valid_r || scan_busy_r;
  assign scan_beat  = scan_valid_r ? 2'd0 : scan_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_level_valid <= 1'b0;
    else o_level_valid <= scan_issue;
    o_level_beat <= scan_beat;
    o_level_tag  <= scan_tag_r;
    for (int p = 0; p < 16; p++) o_level[p] <= scan_r[16*scan_beat+p];
  end

  // Scale the levels by clause 8.5.13.1. LevelScale8x8 is 16 times
  // normAdjust8x8, so the shift of the standard loses four places.
  logic                 scale_valid_r;
  logic     [      1:0] scale_beat_r;
  logic     [TAG_W-1:0] scale_tag_r;
  inv_vec_t [      1:0] scale_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) scale_valid_r <= 1'b0;
    else scale_valid_r <= quant_valid;
    scale_beat_r <= quant_beat;
    scale_tag_r  <= quant_param.tag;
    for (int p = 0; p < 16; p++) begin
      int   i;
      int   j;
      inv_t product;
      i = 2 * int'(quant_beat) + p / 8;
      j = p % 8;
      product = inv_t'($signed(quant_level[p])) *
          $signed({1'b0, norm_adjust8(quant_param.rem, pos_class8(i, j))});
      if (quant_param.div >= 4'd2) scale_r[p/8][j] <= product <<< (quant_param.div - 4'd2);
      else if (quant_param.div == 4'd1) scale_r[p/8][j] <= (product + inv_t'(1)) >>> 1;
      else scale_r[p/8][j] <= (product + inv_t'(2)) >>> 2;
    end
  end

  // Inverse transform the two rows of each beat
  logic                 irow_terms_valid_r;
  logic     [      1:0] irow_terms_beat_r;
  logic     [TAG_W-1:0] irow_terms_tag_r;
  inv_vec_t [      1:0] irow_terms_r;
  logic                 irow_valid_r;
  logic     [      1:0] irow_beat_r;
  logic     [TAG_W-1:0] irow_tag_r;
  inv_vec_t [      1:0] irow_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irow_terms_valid_r <= 1'b0;
      irow_valid_r       <= 1'b0;
    end else begin
      irow_terms_valid_r <= scale_valid_r;
      irow_valid_r       <= irow_terms_valid_r;
    end
    irow_terms_beat_r <= scale_beat_r;
    irow_terms_tag_r  <= scale_tag_r;
    irow_beat_r       <= irow_terms_beat_r;
    irow_tag_r        <= irow_terms_tag_r;
    for (int r = 0; r < 2; r++) begin
      irow_terms_r[r] <= inv_terms(scale_r[r], '0);
      irow_r[r]       <= inv_out(irow_terms_r[r]);
    end
  end

  // Gather rows, then inverse transform the columns with the rounding bias
  inv_vec_t    [      5:0]                 irow_store_r;
  inv_vec_t    [      7:0]                 irow_all;
  logic                                    icol_terms_valid_r;
  logic        [TAG_W-1:0]                 icol_terms_tag_r;
  inv_vec_t    [      7:0]                 icol_terms_r;
  logic                                    resid_valid_r;
  logic        [TAG_W-1:0]                 resid_tag_r;
  logic signed [      7:0][7:0][RES_W-1:0] resid_r;

  always_ff @(posedge i_clk) begin
    if (irow_valid_r && irow_beat_r != 2'd3) begin
      irow_store_r[2*irow_beat_r]   <= irow_r[0];
      irow_store_r[2*irow_beat_r+1] <= irow_r[1];
    end
  end

  assign irow_all = {irow_r[1], irow_r[0], irow_store_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      icol_terms_valid_r <= 1'b0;
      resid_valid_r      <= 1'b0;
    end else begin
      icol_terms_valid_r <= irow_valid_r && irow_beat_r == 2'd3;
      resid_valid_r      <= icol_terms_valid_r;
    end
    icol_terms_tag_r <= irow_tag_r;
    resid_tag_r      <= icol_terms_tag_r;
    for (int c = 0; c < 8; c++) begin
      inv_vec_t d;
      inv_vec_t g;
      for (int r = 0; r < 8; r++) d[r] = irow_all[r][c];
      icol_terms_r[c] <= inv_terms(d, inv_t'(32));
      g = inv_out(icol_terms_r[c]);
      if (icol_terms_valid_r) begin
        for (int r = 0; r < 8; r++) resid_r[r][c] <= RES_W'(g[r] >>> 6);
      end
    end
  end

  // Delay the prediction of each beat to its reconstruction
  logic [PRED_DELAY-1:0][15:0][PIX_W-1:0] pred_pipe_r;

  always_ff @(posedge i_clk) begin
    pred_pipe_r <= {pred_pipe_r[PRED_DELAY-2:0], i_pred};
  end

  // Add the prediction two rows a cycle and clip
  logic             out_busy_r;
  logic [      1:0] out_beat_r;
  logic [TAG_W-1:0] out_tag_r;
  logic             out_issue;
  logic [      1:0] out_beat;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_busy_r <= 1'b0;
      out_beat_r <= '0;
    end else if (out_issue) begin
      out_busy_r <= out_beat != 2'd3;
      out_beat_r <= out_beat + 2'd1;
    end
    if (resid_valid_r) out_tag_r <= resid_tag_r;
  end

  assign out_issue = resid_valid_r || out_busy_r;
  assign out_beat  = resid_valid_r ? 2'd0 : out_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_recon_valid <= 1'b0;
    else o_recon_valid <= out_issue;
    o_recon_beat <= out_beat;
    o_recon_tag  <= resid_valid_r ? resid_tag_r : out_tag_r;
    for (int p = 0; p < 16; p++) begin
      logic signed [RES_W:0] sample;
      sample = (RES_W + 1)'($signed(resid_r[2*out_beat+p/8][p%8])) +
          (RES_W + 1)'($signed({1'b0, pred_pipe_r[PRED_DELAY-1][p]}));
      if (sample < 0) o_recon[p] <= '0;
      else if (sample > 255) o_recon[p] <= 8'd255;
      else o_recon[p] <= PIX_W'(sample);
    end
  end

`ifndef SYNTHESIS
  logic       in_busy_r;
  logic [1:0] in_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_busy_r <= 1'b0;
      in_beat_r <= '0;
    end else if (i_valid) begin
      in_busy_r <= i_beat != 2'd3;
      in_beat_r <= i_beat + 2'd1;
    end
  end

  // The four beats of a block come on consecutive cycles
  a_beats_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_busy_r |-> i_valid && i_beat == in_beat_r);

  a_block_starts_at_beat0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && !in_busy_r |-> i_beat == 2'd0);

  // Samples of a block leave four cycles after its levels
  a_recon_follows_levels :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_level_valid && o_level_beat == 2'd0 |-> ##4 o_recon_valid && o_recon_beat == 2'd0);
`endif

endmodule
