// Absolute difference unit
module pv_ime_absdiff
  import pv_pkg::*;
(
    input  pixel_t i_a,
    input  pixel_t i_b,
    output pixel_t o_diff
);

  assign o_diff = (i_a > i_b) ? i_a - i_b : i_b - i_a;

endmodule
