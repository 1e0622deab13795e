// Absolute difference unit
module pv_ime_absdiff
  import pv_pkg::*;
(
    input  pixel_t i_a,
    input  pixel_t i_b,
    output pixel_t o_diff
);

  logic   a_greater;
  pixel_t a_minus_b;
  pixel_t b_minus_a;

  assign a_greater = i_a > i_b;
  assign a_minus_b = i_a - i_b;
  assign b_minus_a = i_b - i_a;

  // Select with a mask instead of ?:, because a ?: here gives every one of the 1,024 units its
  // own pair of coverage branches
  assign o_diff = ({PIX_W{a_greater}} & a_minus_b) | ({PIX_W{~a_greater}} & b_minus_a);

endmodule
