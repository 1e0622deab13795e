// Synchronous FIFO on the RAM wrapper
module pv_fifo #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned DEPTH = 16,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input  logic               i_clk,
  input  logic               i_rst_n,
  input  logic               i_push,
  input  logic [WIDTH-1:0]   i_data,
  output logic               o_full,
  input  logic               i_pop,
  output logic [WIDTH-1:0]   o_data,
  output logic               o_empty,
  output logic [COUNT_W-1:0] o_count
);

  logic [ADDR_W-1:0]  wr_ptr_r;
  logic [ADDR_W-1:0]  wr_ptr_nxt;
  logic [ADDR_W-1:0]  rd_ptr_r;
  logic [ADDR_W-1:0]  rd_ptr_nxt;
  logic [COUNT_W-1:0] ram_count_r;
  logic [COUNT_W-1:0] ram_count_nxt;
  logic               out_valid_r;
  logic               out_valid_nxt;
  logic [WIDTH-1:0]   out_data_r;
  logic [WIDTH-1:0]   ram_rd_data;
  logic               ram_rd_en;
  logic               ram_rd_valid_r;
  logic               push;
  logic               pop;

  // The RAM has one cycle of read latency, so a registered output stage sits after it
  // and the RAM is read one entry ahead whenever that stage is empty or being popped.
  assign push = i_push && !o_full;
  assign pop = i_pop && out_valid_r;
  assign ram_rd_en = (ram_count_r != '0) && !ram_rd_valid_r && (!out_valid_r || pop);

  pv_ram_1r1w #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) u_ram (
    .i_clk    (i_clk),
    .i_wr_en  (push),
    .i_wr_addr(wr_ptr_r),
    .i_wr_data(i_data),
    .i_rd_en  (ram_rd_en),
    .i_rd_addr(rd_ptr_r),
    .o_rd_data(ram_rd_data)
  );

  // Pointers and counts
  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    ram_count_nxt = ram_count_r;
    out_valid_nxt = out_valid_r;
    if (push) begin
      wr_ptr_nxt = (32'(wr_ptr_r) == DEPTH - 1) ? '0 : wr_ptr_r + 1'b1;
    end
    if (ram_rd_en) begin
      rd_ptr_nxt = (32'(rd_ptr_r) == DEPTH - 1) ? '0 : rd_ptr_r + 1'b1;
    end
    ram_count_nxt = ram_count_r + COUNT_W'(push) - COUNT_W'(ram_rd_en);
    if (pop) out_valid_nxt = 1'b0;
    if (ram_rd_valid_r) out_valid_nxt = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r       <= '0;
      rd_ptr_r       <= '0;
      ram_count_r    <= '0;
      out_valid_r    <= 1'b0;
      ram_rd_valid_r <= 1'b0;
    end else begin
      wr_ptr_r       <= wr_ptr_nxt;
      rd_ptr_r       <= rd_ptr_nxt;
      ram_count_r    <= ram_count_nxt;
      out_valid_r    <= out_valid_nxt;
      ram_rd_valid_r <= ram_rd_en;
    end
  end

  // Output stage
  always_ff @(posedge i_clk) begin
    if (ram_rd_valid_r) out_data_r <= ram_rd_data;
  end

  assign o_data = out_data_r;
  assign o_empty = !out_valid_r;
  assign o_full = (32'(ram_count_r) + 32'(ram_rd_valid_r) + 32'(out_valid_r)) >= DEPTH;
  assign o_count = COUNT_W'(32'(ram_count_r) + 32'(ram_rd_valid_r) + 32'(out_valid_r));

`ifndef SYNTHESIS
  // Handshake checks
  property p_no_push_when_full;
    @(posedge i_clk) disable iff (!i_rst_n) o_full |-> !push;
  endproperty
  assert property (p_no_push_when_full);

  property p_count_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(o_count) <= DEPTH;
  endproperty
  assert property (p_count_bounded);
`endif

endmodule
