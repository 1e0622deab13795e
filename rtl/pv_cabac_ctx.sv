// CABAC context store
module pv_cabac_ctx
  import pv_pkg::*;
  import pv_cabac_tables_pkg::*;
  import pv_cabac_pkg::*;
#(
    // A layout run can keep the first CONTEXTS entries alone
    parameter int unsigned CONTEXTS = NUM_CONTEXTS
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_flush,
    input  cabac_op_t                   i_op,
    input  logic                        i_wr_en,
    input  logic       [CTX_ADDR_W-1:0] i_wr_addr,
    input  cabac_ctx_t                  i_wr_ctx,
    output cabac_op_t                   o_op,
    output cabac_ctx_t                  o_ctx,
    output logic       [          31:0] o_lps_row,
    output logic       [           5:0] o_trans_lps,
    output logic                        o_init_busy
);

  localparam int unsigned ROWS = (CONTEXTS + INIT_LANES - 1) / INIT_LANES;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned QP_MAX = 51;
  localparam int unsigned PROD_W = 14;

  // Hold the contexts in flops, because a table load writes eight of them per cycle
  cabac_ctx_t                      ctx_r        [  CONTEXTS];

  // Initialization pipeline
  logic                            init_run_r;
  logic        [        ROW_W-1:0] init_row_r;
  logic        [              1:0] init_table_r;
  logic        [              5:0] init_qp_r;
  logic                            mn_valid_r;
  logic        [        ROW_W-1:0] mn_row_r;
  logic        [16*INIT_LANES-1:0] mn_r;
  logic                            prod_valid_r;
  logic        [        ROW_W-1:0] prod_row_r;
  logic signed [       PROD_W-1:0] prod_r       [INIT_LANES];
  logic signed [              7:0] n_r          [INIT_LANES];
  cabac_ctx_t                      init_ctx     [INIT_LANES];

  // Read stage
  cabac_op_t                       op_r;
  cabac_ctx_t                      ctx_read;
  cabac_ctx_t                      ctx_out_r;
  logic        [             31:0] lps_row_r;
  logic        [              5:0] trans_lps_r;

  // Start a table load on OP_CTX_INIT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      init_run_r   <= 1'b0;
      mn_valid_r   <= 1'b0;
      prod_valid_r <= 1'b0;
    end else begin
      if (i_op.valid && i_op.kind == OP_CTX_INIT) begin
        init_run_r <= 1'b1;
      end else if (init_run_r && 32'(init_row_r) == ROWS - 1) begin
        init_run_r <= 1'b0;
      end
      mn_valid_r   <= init_run_r;
      prod_valid_r <= mn_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_op.valid && i_op.kind == OP_CTX_INIT) begin
      init_row_r <= '0;
      init_table_r <= i_op.token.value[INIT_I_SLICE] ? 2'd0 :
          2'd1 + i_op.token.value[INIT_IDC_LSB+:2];
      init_qp_r <= (i_op.token.value[INIT_QP_LSB+:6] > 6'(QP_MAX)) ? 6'(QP_MAX) :
          i_op.token.value[INIT_QP_LSB+:6];
    end else if (init_run_r) begin
      init_row_r <= init_row_r + 1'b1;
    end
    mn_r     <= init_row(init_table_r, init_row_r);
    mn_row_r <= init_row_r;
  end

  // Multiply m by SliceQPY
  always_ff @(posedge i_clk) begin
    prod_row_r <= mn_row_r;
    for (int lane = 0; lane < INIT_LANES; lane++) begin
      prod_r[lane] <= PROD_W'($signed(mn_r[16*lane+8+:8]) * $signed({1'b0, init_qp_r}));
      n_r[lane]    <= $signed(mn_r[16*lane+:8]);
    end
  end

  // Clip preCtxState and split it into pStateIdx and valMPS
  always_comb begin
    for (int lane = 0; lane < INIT_LANES; lane++) begin
      logic signed [PROD_W-1:0] pre;
      pre = (prod_r[lane] >>> 4) + PROD_W'(n_r[lane]);
      if (pre < 1) pre = 1;
      if (pre > 126) pre = 126;
      if (pre <= 63) begin
        init_ctx[lane].state = 6'(63 - pre);
        init_ctx[lane].mps   = 1'b0;
      end else begin
        init_ctx[lane].state = 6'(pre - 64);
        init_ctx[lane].mps   = 1'b1;
      end
    end
  end

  // Write the store, initialization first
  always_ff @(posedge i_clk) begin
    if (i_wr_en) ctx_r[i_wr_addr] <= i_wr_ctx;
    if (prod_valid_r) begin
      for (int lane = 0; lane < INIT_LANES; lane++) begin
        if (32'(prod_row_r) * INIT_LANES + lane < CONTEXTS) begin
          ctx_r[32'(prod_row_r)*INIT_LANES+lane] <= init_ctx[lane];
        end
      end
    end
  end

  // Read with the state the engine writes in this cycle
  always_comb begin
    ctx_read = ctx_r[i_op.ctx];
    if (i_wr_en && i_wr_addr == i_op.ctx) ctx_read = i_wr_ctx;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) op_r <= '0;
    else op_r <= i_op;
  end

  always_ff @(posedge i_clk) begin
    ctx_out_r   <= ctx_read;
    lps_row_r   <= range_lps_row(ctx_read.state);
    trans_lps_r <= trans_idx_lps(ctx_read.state);
  end

  assign o_op = op_r;
  assign o_ctx = ctx_out_r;
  assign o_lps_row = lps_row_r;
  assign o_trans_lps = trans_lps_r;
  assign o_init_busy = init_run_r || mn_valid_r || prod_valid_r;

`ifndef SYNTHESIS
  // No bin reads a context while the tables load
  property p_no_read_during_init;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (i_op.valid && i_op.kind == OP_REGULAR) |-> !o_init_busy;
  endproperty
  assert property (p_no_read_during_init);

  property p_address_in_range;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (i_op.valid && i_op.kind == OP_REGULAR) |-> 32'(i_op.ctx) < NUM_CONTEXTS;
  endproperty
  assert property (p_address_in_range);
`endif

endmodule
