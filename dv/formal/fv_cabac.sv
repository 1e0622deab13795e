// CABAC engine proof harness
module fv_cabac
  import pv_pkg::*;
  import pv_cabac_tables_pkg::*;
  import pv_cabac_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_flush,
    input cabac_op_t  i_op,
    input cabac_ctx_t i_ctx
);

  logic                        init_r = 1'b1;
  logic                        wr_en;
  logic       [CTX_ADDR_W-1:0] wr_addr;
  cabac_ctx_t                  wr_ctx;
  logic                        rec_valid;
  cabac_rec_t                  rec;

  // Start from reset
  always @(posedge i_clk) init_r <= 1'b0;

  // Bins of any kind and value on any context state a slice can hold
  always @(*) begin
    if (init_r) assume (!i_rst_n);
    if (i_op.valid) assume (i_op.kind != OP_CTX_INIT);
    assume (i_ctx.state <= 6'd62);
  end

  pv_cabac_arith #(
      .OUTSTANDING_W(8)
  ) u_arith (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_op       (i_op),
      .i_ctx      (i_ctx),
      .i_lps_row  (range_lps_row(i_ctx.state)),
      .i_trans_lps(trans_idx_lps(i_ctx.state)),
      .o_wr_en    (wr_en),
      .o_wr_addr  (wr_addr),
      .o_wr_ctx   (wr_ctx),
      .o_rec_valid(rec_valid),
      .o_rec      (rec)
  );

  // Reach a resolved run of outstanding bits and a carry into one
  always @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      cover (rec_valid && rec.kind == REC_BITS && rec.run_len >= RUN_W'(4));
      cover (rec_valid && rec.kind == REC_BITS && rec.lead && rec.lead_bit);
    end
  end

endmodule
