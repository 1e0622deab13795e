// ASAP7 flop for Verilator gate runs

// Update with a nonblocking assignment instead of the table primitive of the library model.
// With the primitive, Verilator can let a flop fed straight from another flop take the new
// value of that flop at the same edge.
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always @(posedge CLK) Q <= D;

endmodule
