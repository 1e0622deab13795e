// One-read one-write RAM wrapper
module pv_ram_1r1w #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned DEPTH = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_wr_en,
  input  logic [ADDR_W-1:0] i_wr_addr,
  input  logic [WIDTH-1:0]  i_wr_data,
  input  logic              i_rd_en,
  input  logic [ADDR_W-1:0] i_rd_addr,
  output logic [WIDTH-1:0]  o_rd_data
);

  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rd_data_r;

  // Write port
  always_ff @(posedge i_clk) begin
    if (i_wr_en) mem[i_wr_addr] <= i_wr_data;
  end

  // Read port, one cycle latency, old data on a same-address collision
  always_ff @(posedge i_clk) begin
    if (i_rd_en) rd_data_r <= mem[i_rd_addr];
  end

  assign o_rd_data = rd_data_r;

`ifndef SYNTHESIS
  always_ff @(posedge i_clk) begin
    if (i_wr_en) assert (32'(i_wr_addr) < DEPTH);
    if (i_rd_en) assert (32'(i_rd_addr) < DEPTH);
  end
`endif

endmodule
