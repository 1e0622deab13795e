// S3 source and prediction rows
module pv_xfm_rows
  import pv_pkg::*;
  import pv_s3_pkg::*;
(
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_fetch,
    output pv_src_req_t                              o_src_req,
    input  pv_src_rsp_t                              i_src_rsp,
    output logic                                     o_fetch_busy,
    input  logic                                     i_bank,
    input  pv_pred_wr_t                              i_pred_wr,
    input  logic                                     i_local_wr_en,
    input  logic        [ 4:0]                       i_local_wr_row,
    input  logic        [15:0][PIX_W-1:0]            i_local_wr_pix,
    input  logic                                     i_src_rd_en,
    input  logic        [ 2:0]                       i_src_rd_group,
    input  logic                                     i_pred_rd_en,
    input  logic        [ 2:0]                       i_pred_rd_group,
    input  logic                                     i_inter,
    output logic        [ 3:0][     15:0][PIX_W-1:0] o_src_rows,
    output logic        [ 3:0][     15:0][PIX_W-1:0] o_pred_rows
);

  localparam int unsigned ROW_BITS = 16 * PIX_W;

  typedef logic [15:0][PIX_W-1:0] row_t;

  // Source fetch, 16 luma rows then 8 chroma rows
  logic [            4:0]      fetch_r;
  logic                        fetching_r;
  logic [SRC_LATENCY-1:0]      src_pending_r;
  logic [SRC_LATENCY-1:0][4:0] src_row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetching_r <= 1'b0;
      fetch_r    <= '0;
    end else if (i_fetch) begin
      fetching_r <= 1'b1;
      fetch_r    <= '0;
    end else if (fetching_r) begin
      if (fetch_r == 5'(S3_ROWS - 1)) fetching_r <= 1'b0;
      fetch_r <= fetch_r + 5'd1;
    end
  end

  always_comb begin
    o_src_req        = '0;
    o_src_req.valid  = fetching_r;
    o_src_req.chroma = fetch_r[4];
    o_src_req.row    = fetch_r[3:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) src_pending_r <= '0;
    else src_pending_r <= {src_pending_r[SRC_LATENCY-2:0], fetching_r};
    src_row_r <= {src_row_r[SRC_LATENCY-2:0], fetch_r};
  end

  assign o_fetch_busy = fetching_r || (|src_pending_r);

  // Source rows of the macroblock, four RAMs by row modulo 4
  row_t       src_wr_row;
  logic [4:0] src_wr_index;

  assign src_wr_index = src_row_r[SRC_LATENCY-1];

  // Split interleaved chroma into Cb and Cr halves
  always_comb begin
    src_wr_row = i_src_rsp.pix;
    if (src_wr_index[4]) begin
      for (int j = 0; j < 8; j++) begin
        src_wr_row[j]   = i_src_rsp.pix[2*j];
        src_wr_row[8+j] = i_src_rsp.pix[2*j+1];
      end
    end
  end

  for (genvar k = 0; k < 4; k++) begin : g_src
    pv_ram_1r1w #(
        .WIDTH(ROW_BITS),
        .DEPTH(8)
    ) u_src (
        .i_clk    (i_clk),
        .i_wr_en  (src_pending_r[SRC_LATENCY-1] && i_src_rsp.valid && src_wr_index[1:0] == 2'(k)),
        .i_wr_addr(src_wr_index[4:2]),
        .i_wr_data(src_wr_row),
        .i_rd_en  (i_src_rd_en),
        .i_rd_addr(i_src_rd_group),
        .o_rd_data(o_src_rows[k])
    );
  end

  // Luma prediction from pv_fme, banked
  row_t [3:0] fme_rows;

  for (genvar k = 0; k < 4; k++) begin : g_fme
    pv_ram_1r1w #(
        .WIDTH(ROW_BITS),
        .DEPTH(8)
    ) u_fme (
        .i_clk    (i_clk),
        .i_wr_en  (i_pred_wr.valid && i_pred_wr.row[1:0] == 2'(k)),
        .i_wr_addr({i_bank, i_pred_wr.row[3:2]}),
        .i_wr_data(i_pred_wr.pix),
        .i_rd_en  (i_pred_rd_en),
        .i_rd_addr({~i_bank, i_pred_rd_group[1:0]}),
        .o_rd_data(fme_rows[k])
    );
  end

  // Intra and chroma prediction of this slot, intra chroma of the loop in
  // rows 24 to 31
  row_t [3:0] local_rows;
  logic       use_fme_r;

  for (genvar k = 0; k < 4; k++) begin : g_local
    pv_ram_1r1w #(
        .WIDTH(ROW_BITS),
        .DEPTH(8)
    ) u_local (
        .i_clk    (i_clk),
        .i_wr_en  (i_local_wr_en && i_local_wr_row[1:0] == 2'(k)),
        .i_wr_addr(i_local_wr_row[4:2]),
        .i_wr_data(i_local_wr_pix),
        .i_rd_en  (i_pred_rd_en),
        .i_rd_addr(i_pred_rd_group),
        .o_rd_data(local_rows[k])
    );
  end

  // Luma comes from pv_fme for inter macroblocks
  always_ff @(posedge i_clk) begin
    if (i_pred_rd_en) use_fme_r <= i_inter && i_pred_rd_group < 3'd4;
  end

  assign o_pred_rows = use_fme_r ? fme_rows : local_rows;

`ifndef SYNTHESIS
  // Source rows come back at the fixed latency, one fetch per macroblock
  a_src_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    src_pending_r[SRC_LATENCY-1] |-> i_src_rsp.valid);

  a_fetch_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fetch |-> !o_fetch_busy);
`endif

endmodule
