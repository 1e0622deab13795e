// Single-port RAM wrapper
module pv_ram_sp #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned DEPTH = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_en,
  input  logic              i_wr,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [WIDTH-1:0]  i_wr_data,
  output logic [WIDTH-1:0]  o_rd_data
);

  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rd_data_r;

  // Access, one cycle read latency
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_wr) mem[i_addr] <= i_wr_data;
      else rd_data_r <= mem[i_addr];
    end
  end

  assign o_rd_data = rd_data_r;

`ifndef SYNTHESIS
  always_ff @(posedge i_clk) begin
    if (i_en) assert (32'(i_addr) < DEPTH);
  end
`endif

endmodule
