// Half-sample interpolator of one 4x4 block
module pv_fme_interp
  import pv_pkg::*;
(
    input  logic                         i_clk,
    input  logic [15:0][31:0][PIX_W-1:0] i_pix,
    input  logic [ 2:0]                  i_row_offset,
    input  logic [ 4:0]                  i_col_offset,
    output logic [10:0][10:0][PIX_W-1:0] o_grid
);

  localparam int unsigned PATCH = 10;
  localparam int unsigned PAIR_W = PIX_W + 1;
  localparam int unsigned TAP_W = 15;
  localparam int unsigned JPAIR_W = TAP_W + 1;
  localparam int unsigned JTAP_W = 21;

  typedef logic signed [TAP_W-1:0] tap_t;
  typedef logic signed [JPAIR_W-1:0] jpair_t;
  typedef logic signed [JTAP_W-1:0] jtap_t;

  // Outer, middle and inner tap pairs of one 6-tap filter
  typedef struct packed {
    logic [PAIR_W-1:0] outer;
    logic [PAIR_W-1:0] middle;
    logic [PAIR_W-1:0] inner;
  } pair_t;

  typedef struct packed {
    jpair_t outer;
    jpair_t middle;
    jpair_t inner;
  } jpairs_t;

  function automatic pair_t pairs_of(input logic [5:0][PIX_W-1:0] taps);
    pair_t result;
    result.outer  = PAIR_W'(taps[0]) + PAIR_W'(taps[5]);
    result.middle = PAIR_W'(taps[1]) + PAIR_W'(taps[4]);
    result.inner  = PAIR_W'(taps[2]) + PAIR_W'(taps[3]);
    return result;
  endfunction

  function automatic tap_t filter(input pair_t pair);
    return tap_t'(pair.outer) - (tap_t'(pair.middle) <<< 2) - tap_t'(pair.middle) +
        (tap_t'(pair.inner) <<< 4) + (tap_t'(pair.inner) <<< 2);
  endfunction

  function automatic jtap_t jfilter(input jpairs_t pair);
    return jtap_t'(pair.outer) - (jtap_t'(pair.middle) <<< 2) - jtap_t'(pair.middle) +
        (jtap_t'(pair.inner) <<< 4) + (jtap_t'(pair.inner) <<< 2);
  endfunction

  function automatic logic [PIX_W-1:0] clip_pixel(input jtap_t value);
    if (value < 0) return '0;
    if (value > jtap_t'(255)) return '1;
    return value[PIX_W-1:0];
  endfunction

  // Select the 10 rows of the support
  logic [PATCH-1:0][31:0][PIX_W-1:0] rows_r;
  logic [4:0] col_offset_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < PATCH; i++) rows_r[i] <= i_pix[4'(i)+4'(i_row_offset)];
    col_offset_r <= i_col_offset;
  end

  // Select the 10 columns of the support
  logic [PATCH-1:0][PATCH-1:0][PIX_W-1:0] patch_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < PATCH; i++) begin
      for (int j = 0; j < PATCH; j++) patch_r[i][j] <= rows_r[i][5'(j)+col_offset_r];
    end
  end

  // Filter the half samples b and the vertical taps of h and j
  tap_t [5:0][4:0] b_taps_r;
  tap_t [4:0][PATCH-1:0] v_taps_r;
  logic [5:0][5:0][PIX_W-1:0] full_r[2];

  always_ff @(posedge i_clk) begin
    for (int a = 0; a < 6; a++) begin
      for (int b = 0; b < 5; b++) begin
        b_taps_r[a][b] <= filter(
            pairs_of(
                {
                  patch_r[a+2][b+5],
                  patch_r[a+2][b+4],
                  patch_r[a+2][b+3],
                  patch_r[a+2][b+2],
                  patch_r[a+2][b+1],
                  patch_r[a+2][b]
                })
        );
      end
    end
    for (int a = 0; a < 5; a++) begin
      for (int c = 0; c < PATCH; c++) begin
        v_taps_r[a][c] <= filter(
            pairs_of(
                {
                  patch_r[a+5][c],
                  patch_r[a+4][c],
                  patch_r[a+3][c],
                  patch_r[a+2][c],
                  patch_r[a+1][c],
                  patch_r[a][c]
                })
        );
      end
    end
    for (int a = 0; a < 6; a++) begin
      for (int b = 0; b < 6; b++) full_r[0][a][b] <= patch_r[a+2][b+2];
    end
  end

  // Round b and h, and filter the vertical taps into j
  logic [5:0][4:0][PIX_W-1:0] b_half_r;
  logic [4:0][5:0][PIX_W-1:0] h_half_r;
  jtap_t [4:0][4:0] j_taps_r;

  always_ff @(posedge i_clk) begin
    for (int a = 0; a < 6; a++) begin
      for (int b = 0; b < 5; b++)
      b_half_r[a][b] <= clip_pixel((jtap_t'(b_taps_r[a][b]) + 16) >>> 5);
    end
    for (int a = 0; a < 5; a++) begin
      for (int b = 0; b < 6; b++)
      h_half_r[a][b] <= clip_pixel((jtap_t'(v_taps_r[a][b+2]) + 16) >>> 5);
      for (int b = 0; b < 5; b++) begin
        jpairs_t pair;
        pair.outer  = jpair_t'(v_taps_r[a][b]) + jpair_t'(v_taps_r[a][b+5]);
        pair.middle = jpair_t'(v_taps_r[a][b+1]) + jpair_t'(v_taps_r[a][b+4]);
        pair.inner  = jpair_t'(v_taps_r[a][b+2]) + jpair_t'(v_taps_r[a][b+3]);
        j_taps_r[a][b] <= jfilter(pair);
      end
    end
    full_r[1] <= full_r[0];
  end

  // Round j and place every plane in the half-sample grid
  logic [10:0][10:0][PIX_W-1:0] grid_r;

  always_ff @(posedge i_clk) begin
    for (int a = 0; a < 6; a++) begin
      for (int b = 0; b < 6; b++) grid_r[2*a][2*b] <= full_r[1][a][b];
      for (int b = 0; b < 5; b++) grid_r[2*a][2*b+1] <= b_half_r[a][b];
    end
    for (int a = 0; a < 5; a++) begin
      for (int b = 0; b < 6; b++) grid_r[2*a+1][2*b] <= h_half_r[a][b];
      for (int b = 0; b < 5; b++) grid_r[2*a+1][2*b+1] <= clip_pixel((j_taps_r[a][b] + 512) >>> 10);
    end
  end

  assign o_grid = grid_r;

endmodule
