// Single-port RAM wrapper
module pv_ram_sp #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_wr,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    output logic [ WIDTH-1:0] o_rd_data
);

  // Share one address between both ports
  pv_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_en && i_wr),
      .i_wr_addr(i_addr),
      .i_wr_data(i_wr_data),
      .i_rd_en  (i_en && !i_wr),
      .i_rd_addr(i_addr),
      .o_rd_data(o_rd_data)
  );

endmodule
