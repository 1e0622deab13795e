// Two-entry register stage
module pv_mem_stage #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_room,
    output logic             o_valid,
    output logic [WIDTH-1:0] o_data,
    input  logic             i_ready
);

  localparam int unsigned COUNT_W = 2;

  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic [  WIDTH-1:0] head_r;
  logic [  WIDTH-1:0] head_nxt;
  logic [  WIDTH-1:0] spare_r;
  logic [  WIDTH-1:0] spare_nxt;
  logic               push;
  logic               pop;

  // Accept only against registered occupancy so o_room has no path from i_ready
  assign push = i_push && o_room;
  assign pop  = o_valid && i_ready;

  // Next occupancy and contents
  always_comb begin
    count_nxt = count_r + COUNT_W'(push) - COUNT_W'(pop);
    head_nxt  = head_r;
    spare_nxt = spare_r;
    if (pop) begin
      head_nxt = (count_r == COUNT_W'(2)) ? spare_r : i_data;
    end else if (push && (count_r == '0)) begin
      head_nxt = i_data;
    end
    if (push && (count_nxt == COUNT_W'(2))) begin
      spare_nxt = i_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    head_r  <= head_nxt;
    spare_r <= spare_nxt;
  end

  assign o_room  = (count_r != COUNT_W'(2));
  assign o_valid = (count_r != '0);
  assign o_data  = head_r;

`ifdef FORMAL
  // Occupancy limits
  always_ff @(posedge i_clk) begin
    if (i_rst_n) assert (count_r <= COUNT_W'(2));
  end
`endif

`ifndef SYNTHESIS
  // Occupancy limits
  property p_count_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(2);
  endproperty
  assert property (p_count_bounded);
`endif

endmodule
