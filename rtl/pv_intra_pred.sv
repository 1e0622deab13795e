// Intra prediction generator
module pv_intra_pred
  import pv_pkg::*;
  import pv_s3_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_top_avail,
    input  logic                            i_left_avail,
    input  logic     [     15:0][PIX_W-1:0] i_top,
    input  logic     [     15:0][PIX_W-1:0] i_left,
    input  logic     [PIX_W-1:0]            i_corner,
    input  logic     [      7:0][PIX_W-1:0] i_top_cb,
    input  logic     [      7:0][PIX_W-1:0] i_left_cb,
    input  logic     [PIX_W-1:0]            i_corner_cb,
    input  logic     [      7:0][PIX_W-1:0] i_top_cr,
    input  logic     [      7:0][PIX_W-1:0] i_left_cr,
    input  logic     [PIX_W-1:0]            i_corner_cr,
    input  logic                            i_chroma,
    input  logic                            i_i4,
    input  i4_edge_t                        i_edge,
    input  logic     [      3:0]            i_i4_mode,
    // Intra 8x8 configuration
    input  logic                            i_i8,
    // The availability flags only matter to the loop, which drops the modes they rule out
    /* verilator lint_off UNUSEDSIGNAL */
    input  i8_edge_t                        i_i8_edge,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [      3:0]            i_i8_mode,
    input  logic     [      1:0]            i_i8_quarter,
    input  logic     [      1:0]            i_mode,
    input  logic     [      3:0]            i_row,
    output logic     [     15:0][PIX_W-1:0] o_pred
);

  localparam int unsigned ACC_W = 20;
  localparam int unsigned DIFF_W = PIX_W + 1;
  localparam int unsigned PAIR_W = DIFF_W + 5;
  localparam int unsigned QUAD_W = PIX_W + 2;

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic [QUAD_W-1:0] quad_t;

  // Gradient taps of one chroma component
  typedef struct packed {
    diff_t [3:0] top_diff;
    diff_t [3:0] left_diff;
    quad_t [1:0] top_quad;
    quad_t [1:0] left_quad;
    logic [PIX_W:0] edge_sum;
  } chroma_taps_t;

  // Plane tables: one term per row and one per column
  typedef struct packed {
    acc_t [15:0] row;
    acc_t [15:0] col;
  } luma_plane_t;

  typedef struct packed {
    acc_t [7:0] row;
    acc_t [7:0] col;
  } chroma_plane_t;

  function automatic acc_t pix(input logic [PIX_W-1:0] value);
    return acc_t'({1'b0, value});
  endfunction

  function automatic diff_t tap(input logic [PIX_W-1:0] far, input logic [PIX_W-1:0] near);
    return diff_t'({1'b0, far}) - diff_t'({1'b0, near});
  endfunction

  function automatic quad_t quad(input logic [3:0][PIX_W-1:0] value);
    return quad_t'(value[0]) + quad_t'(value[1]) + quad_t'(value[2]) + quad_t'(value[3]);
  endfunction

  function automatic chroma_taps_t chroma_taps(input logic [7:0][PIX_W-1:0] top,
                                               input logic [7:0][PIX_W-1:0] left,
                                               input logic [PIX_W-1:0] corner);
    chroma_taps_t result;
    for (int k = 0; k < 4; k++) begin
      result.top_diff[k]  = tap(top[4+k], k == 3 ? corner : top[2-k]);
      result.left_diff[k] = tap(left[4+k], k == 3 ? corner : left[2-k]);
    end
    result.top_quad[0]  = quad(top[3:0]);
    result.top_quad[1]  = quad(top[7:4]);
    result.left_quad[0] = quad(left[3:0]);
    result.left_quad[1] = quad(left[7:4]);
    result.edge_sum     = (PIX_W + 1)'(left[7]) + (PIX_W + 1)'(top[7]);
    return result;
  endfunction

  // DC of the four 4x4 blocks of one chroma component
  function automatic logic [3:0][PIX_W-1:0] chroma_dc(
      input quad_t [1:0] top, input quad_t [1:0] left, input logic top_avail,
      input logic left_avail);
    logic [3:0][PIX_W-1:0] result;
    result = {4{8'd128}};
    if (top_avail && left_avail) begin
      result[0] = PIX_W'((11'(top[0]) + 11'(left[0]) + 11'd4) >> 3);
      result[3] = PIX_W'((11'(top[1]) + 11'(left[1]) + 11'd4) >> 3);
    end else if (left_avail) begin
      result[0] = PIX_W'((left[0] + 10'd2) >> 2);
      result[3] = PIX_W'((left[1] + 10'd2) >> 2);
    end else if (top_avail) begin
      result[0] = PIX_W'((top[0] + 10'd2) >> 2);
      result[3] = PIX_W'((top[1] + 10'd2) >> 2);
    end
    if (top_avail) result[1] = PIX_W'((top[1] + 10'd2) >> 2);
    else if (left_avail) result[1] = PIX_W'((left[0] + 10'd2) >> 2);
    if (left_avail) result[2] = PIX_W'((left[1] + 10'd2) >> 2);
    else if (top_avail) result[2] = PIX_W'((top[0] + 10'd2) >> 2);
    return result;
  endfunction

  // Weight a pair of taps by k and k + 1
  function automatic pair_t weigh(input diff_t low, input diff_t high, input int k);
    return pair_t'(k) * pair_t'(low) + pair_t'(k + 1) * pair_t'(high);
  endfunction

  function automatic acc_t chroma_gradient(input diff_t [3:0] diff);
    return acc_t'(weigh(diff[0], diff[1], 1)) + acc_t'(weigh(diff[2], diff[3], 3));
  endfunction

  function automatic logic [PIX_W-1:0] clip_plane(input acc_t value);
    acc_t shifted;
    shifted = value >>> 5;
    if (shifted < 0) return '0;
    if (shifted > 255) return 8'd255;
    return PIX_W'(shifted);
  endfunction

  // Intra 4x4 prediction of one block, samples in raster order. Every
  // directional mode is a two-tap average or a three-tap filter over the
  // edge, so both are formed once for each edge position.
  function automatic logic [15:0][PIX_W-1:0] predict_4x4(input i4_edge_t edge_in,
                                                         input logic [3:0] mode);
    logic [15:0][PIX_W-1:0] result;
    logic [12:0][PIX_W-1:0] e;
    logic [12:0][PIX_W-1:0] filt;
    logic [11:0][PIX_W-1:0] avg;
    logic [3:0][PIX_W-1:0] left;
    logic [PIX_W+2:0] top_sum;
    logic [PIX_W+2:0] left_sum;
    logic [PIX_W-1:0] dc;
    e = edge_in.pix;
    for (int k = 0; k < 4; k++) left[k] = e[3-k];

    // Form the filtered edge
    for (int k = 0; k < 13; k++) begin
      logic [PIX_W+1:0] low;
      logic [PIX_W+1:0] high;
      low = k == 0 ? (PIX_W + 2)'(e[0]) : (PIX_W + 2)'(e[k-1]);
      high = k == 12 ? (PIX_W + 2)'(e[12]) : (PIX_W + 2)'(e[k+1]);
      filt[k] = PIX_W'((low + {(PIX_W + 1)'(e[k]), 1'b0} + high + (PIX_W + 2)'(2)) >> 2);
    end
    for (int k = 0; k < 12; k++) begin
      avg[k] = PIX_W'(((PIX_W + 1)'(e[k]) + (PIX_W + 1)'(e[k+1]) + (PIX_W + 1)'(1)) >> 1);
    end

    // Form DC
    top_sum  = (PIX_W + 3)'(e[5]) + (PIX_W + 3)'(e[6]) + (PIX_W + 3)'(e[7]) + (PIX_W + 3)'(e[8]);
    left_sum = (PIX_W + 3)'(e[0]) + (PIX_W + 3)'(e[1]) + (PIX_W + 3)'(e[2]) + (PIX_W + 3)'(e[3]);
    if (edge_in.top_avail && edge_in.left_avail) dc = PIX_W'((top_sum + left_sum + 11'd4) >> 3);
    else if (edge_in.left_avail) dc = PIX_W'((left_sum + 11'd2) >> 2);
    else if (edge_in.top_avail) dc = PIX_W'((top_sum + 11'd2) >> 2);
    else dc = 8'd128;

    // Select each sample
    for (int y = 0; y < 4; y++) begin
      for (int x = 0; x < 4; x++) begin
        int z;
        case (mode)
          4'd0: result[4*y+x] = e[5+x];
          4'd1: result[4*y+x] = left[y];
          4'd3: begin
            if (x == 3 && y == 3)
              result[4*y+x] = PIX_W'(((PIX_W + 2)'(e[11]) + 10'd3 * (PIX_W + 2)'(e[12]) + 10'd2) >> 2);
            else result[4*y+x] = filt[6+x+y];
          end
          4'd4: result[4*y+x] = filt[4+x-y];
          4'd5: begin
            z = 2 * x - y;
            if (z >= 0 && z % 2 == 0) result[4*y+x] = avg[4+x-y/2];
            else if (z >= 0) result[4*y+x] = filt[4+x-y/2];
            else if (z == -1) result[4*y+x] = filt[4];
            else result[4*y+x] = filt[5-y];
          end
          4'd6: begin
            z = 2 * y - x;
            if (z >= 0 && z % 2 == 0) result[4*y+x] = avg[3-y+x/2];
            else if (z >= 0) result[4*y+x] = filt[4-y+x/2];
            else if (z == -1) result[4*y+x] = filt[4];
            else result[4*y+x] = filt[3+x];
          end
          4'd7: begin
            if (y % 2 == 0) result[4*y+x] = avg[5+x+y/2];
            else result[4*y+x] = filt[6+x+y/2];
          end
          4'd8: begin
            z = x + 2 * y;
            // Horizontal up runs down the left edge, which the edge array holds reversed
            if (z > 5) result[4*y+x] = left[3];
            else if (z == 5)
              result[4*y+x] = PIX_W'(((PIX_W + 2)'(left[2]) + 10'd3 * (PIX_W + 2)'(left[3]) + 10'd2) >> 2);
            else if (z % 2 == 0) result[4*y+x] = avg[2-y-x/2];
            else result[4*y+x] = filt[2-y-x/2];
          end
          default: result[4*y+x] = dc;
        endcase
      end
    end
    return result;
  endfunction

  // Intra 8x8 configuration

  // Three-tap filter and two-tap average at each position of an 8x8 reference
  typedef struct packed {
    logic [24:0][PIX_W-1:0] pix;
    logic [23:1][PIX_W-1:0] filt;
    logic [23:0][PIX_W-1:0] avg;
    logic [PIX_W-1:0] dc;
  } i8_taps_t;

  function automatic i8_taps_t i8_taps(input logic [24:0][PIX_W-1:0] reference,
                                       input logic [PIX_W-1:0] dc);
    i8_taps_t result;
    result.pix = reference;
    result.dc  = dc;
    for (int c = 1; c < 24; c++) begin
      result.filt[c] = PIX_W'(((PIX_W + 2)'(reference[c-1]) + {(PIX_W + 1)'(reference[c]), 1'b0}
          + (PIX_W + 2)'(reference[c+1]) + (PIX_W + 2)'(2)) >> 2);
    end
    for (int c = 0; c < 24; c++) begin
      result.avg[c] = PIX_W'(((PIX_W + 1)'(reference[c]) + (PIX_W + 1)'(reference[c+1]) + (PIX_W + 1)'(1)) >> 1);
    end
    return result;
  endfunction

  // Two rows of an 8x8 prediction, rows 2q and 2q + 1 in raster order. In the
  // reference array p'[x, -1] sits at 9 + x and p'[-1, y] at 7 - y, so the
  // corner is at 8 from both sides and every tap index is linear in x and y.
  function automatic logic [15:0][PIX_W-1:0] predict_8x8(
      input i8_taps_t taps, input logic [3:0] mode, input logic [1:0] quarter);
    logic [15:0][PIX_W-1:0] result;
    for (int r = 0; r < 2; r++) begin
      for (int x = 0; x < 8; x++) begin
        int y;
        int z;
        y = 2 * int'(quarter) + r;
        case (mode)
          4'd0: result[8*r+x] = taps.pix[9+x];
          4'd1: result[8*r+x] = taps.pix[7-y];
          4'd3: begin
            if (x == 7 && y == 7)
              result[8*r+x] = PIX_W'(((PIX_W + 2)'(taps.pix[23]) + 10'd3 * (PIX_W + 2)'(taps.pix[24])
                  + 10'd2) >> 2);
            else result[8*r+x] = taps.filt[10+x+y];
          end
          4'd4: result[8*r+x] = taps.filt[8+x-y];
          4'd5: begin
            z = 2 * x - y;
            if (z >= 0 && z % 2 == 0) result[8*r+x] = taps.avg[8+x-y/2];
            else if (z >= 0) result[8*r+x] = taps.filt[8+x-y/2];
            else if (z == -1) result[8*r+x] = taps.filt[8];
            else result[8*r+x] = taps.filt[9+2*x-y];
          end
          4'd6: begin
            z = 2 * y - x;
            if (z >= 0 && z % 2 == 0) result[8*r+x] = taps.avg[7-y+x/2];
            else if (z >= 0) result[8*r+x] = taps.filt[8-y+x/2];
            else if (z == -1) result[8*r+x] = taps.filt[8];
            else result[8*r+x] = taps.filt[7+x-2*y];
          end
          4'd7: begin
            if (y % 2 == 0) result[8*r+x] = taps.avg[9+x+y/2];
            else result[8*r+x] = taps.filt[10+x+y/2];
          end
          4'd8: begin
            z = x + 2 * y;
            if (z > 13) result[8*r+x] = taps.pix[0];
            else if (z == 13)
              result[8*r+x] = PIX_W'(((PIX_W + 2)'(taps.pix[1]) + 10'd3 * (PIX_W + 2)'(taps.pix[0])
                  + 10'd2) >> 2);
            else if (z % 2 == 0) result[8*r+x] = taps.avg[6-y-x/2];
            else result[8*r+x] = taps.filt[6-y-x/2];
          end
          default: result[8*r+x] = taps.dc;
        endcase
      end
    end
    return result;
  endfunction

  // Form the taps, then select the two rows
  logic           i8_r;
  logic     [3:0] i8_mode_r;
  logic     [1:0] i8_quarter_r;
  i8_taps_t       i8_taps_r;

  always_ff @(posedge i_clk) begin
    i8_r         <= i_i8;
    i8_mode_r    <= i_i8_mode;
    i8_quarter_r <= i_i8_quarter;
    if (i_i8) i8_taps_r <= i8_taps(i_i8_edge.pix, i_i8_edge.dc);
  end

  // The parameter stages run without a valid. The neighbours hold still from
  // slot cycle 2 until the record is written, and the walk first needs DC at
  // cycle 36, long after the four stages settle.

  // Take taps and partial sums
  diff_t        [    7:0] top_diff_r;
  diff_t        [    7:0] left_diff_r;
  quad_t        [    3:0] top_quad_r;
  quad_t        [    3:0] left_quad_r;
  logic         [PIX_W:0] edge_sum_r;
  chroma_taps_t           cb_taps_r;
  chroma_taps_t           cr_taps_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 8; k++) begin
      top_diff_r[k]  <= tap(i_top[8+k], k == 7 ? i_corner : i_top[6-k]);
      left_diff_r[k] <= tap(i_left[8+k], k == 7 ? i_corner : i_left[6-k]);
    end
    for (int q = 0; q < 4; q++) begin
      top_quad_r[q]  <= quad(i_top[4*q+:4]);
      left_quad_r[q] <= quad(i_left[4*q+:4]);
    end
    edge_sum_r <= (PIX_W + 1)'(i_left[15]) + (PIX_W + 1)'(i_top[15]);
    cb_taps_r  <= chroma_taps(i_top_cb, i_left_cb, i_corner_cb);
    cr_taps_r  <= chroma_taps(i_top_cr, i_left_cr, i_corner_cr);
  end

  // Finish the DC values and sum the weighted gradients
  logic [11:0]            top_sum_r;
  logic [11:0]            left_sum_r;
  logic [ 3:0][PIX_W-1:0] dc_cb_r;
  logic [ 3:0][PIX_W-1:0] dc_cr_r;
  acc_t                   luma_h_r;
  acc_t                   luma_v_r;
  acc_t                   cb_h_r;
  acc_t                   cb_v_r;
  acc_t                   cr_h_r;
  acc_t                   cr_v_r;

  always_ff @(posedge i_clk) begin
    acc_t luma_h;
    acc_t luma_v;
    luma_h = '0;
    luma_v = '0;
    for (int j = 0; j < 4; j++) begin
      luma_h = luma_h + acc_t'(weigh(top_diff_r[2*j], top_diff_r[2*j+1], 2 * j + 1));
      luma_v = luma_v + acc_t'(weigh(left_diff_r[2*j], left_diff_r[2*j+1], 2 * j + 1));
    end
    luma_h_r <= luma_h;
    luma_v_r <= luma_v;
    cb_h_r <= chroma_gradient(cb_taps_r.top_diff);
    cb_v_r <= chroma_gradient(cb_taps_r.left_diff);
    cr_h_r <= chroma_gradient(cr_taps_r.top_diff);
    cr_v_r <= chroma_gradient(cr_taps_r.left_diff);
    top_sum_r <= 12'(top_quad_r[0]) + 12'(top_quad_r[1]) + 12'(top_quad_r[2]) + 12'(top_quad_r[3]);
    left_sum_r <= 12'(left_quad_r[0]) + 12'(left_quad_r[1]) + 12'(left_quad_r[2])
        + 12'(left_quad_r[3]);
    dc_cb_r <= chroma_dc(cb_taps_r.top_quad, cb_taps_r.left_quad, i_top_avail, i_left_avail);
    dc_cr_r <= chroma_dc(cr_taps_r.top_quad, cr_taps_r.left_quad, i_top_avail, i_left_avail);
  end

  // Finish the luma DC
  logic [PIX_W-1:0] dc_luma_r;

  always_ff @(posedge i_clk) begin
    if (i_top_avail && i_left_avail)
      dc_luma_r <= PIX_W'((13'(top_sum_r) + 13'(left_sum_r) + 13'd16) >> 5);
    else if (i_left_avail) dc_luma_r <= PIX_W'((left_sum_r + 12'd8) >> 4);
    else if (i_top_avail) dc_luma_r <= PIX_W'((top_sum_r + 12'd8) >> 4);
    else dc_luma_r <= 8'd128;
  end

  // Scale the gradients into plane slopes
  acc_t luma_b_r;
  acc_t luma_c_r;
  acc_t luma_base_r;
  acc_t cb_b_r;
  acc_t cb_c_r;
  acc_t cb_base_r;
  acc_t cr_b_r;
  acc_t cr_c_r;
  acc_t cr_base_r;

  always_ff @(posedge i_clk) begin
    luma_b_r    <= (5 * luma_h_r + 32) >>> 6;
    luma_c_r    <= (5 * luma_v_r + 32) >>> 6;
    luma_base_r <= 16 * acc_t'({1'b0, edge_sum_r}) + 16;
    cb_b_r      <= (34 * cb_h_r + 32) >>> 6;
    cb_c_r      <= (34 * cb_v_r + 32) >>> 6;
    cb_base_r   <= 16 * acc_t'({1'b0, cb_taps_r.edge_sum}) + 16;
    cr_b_r      <= (34 * cr_h_r + 32) >>> 6;
    cr_c_r      <= (34 * cr_v_r + 32) >>> 6;
    cr_base_r   <= 16 * acc_t'({1'b0, cr_taps_r.edge_sum}) + 16;
  end

  // Build the row and column tables
  luma_plane_t   luma_plane_r;
  chroma_plane_t cb_plane_r;
  chroma_plane_t cr_plane_r;

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < 16; r++) begin
      if (r < 7) begin
        luma_plane_r.row[r] <= luma_base_r - acc_t'(7 - r) * luma_c_r;
        luma_plane_r.col[r] <= -(acc_t'(7 - r) * luma_b_r);
      end else begin
        luma_plane_r.row[r] <= luma_base_r + acc_t'(r - 7) * luma_c_r;
        luma_plane_r.col[r] <= acc_t'(r - 7) * luma_b_r;
      end
    end
    for (int r = 0; r < 8; r++) begin
      if (r < 3) begin
        cb_plane_r.row[r] <= cb_base_r - acc_t'(3 - r) * cb_c_r;
        cb_plane_r.col[r] <= -(acc_t'(3 - r) * cb_b_r);
        cr_plane_r.row[r] <= cr_base_r - acc_t'(3 - r) * cr_c_r;
        cr_plane_r.col[r] <= -(acc_t'(3 - r) * cr_b_r);
      end else begin
        cb_plane_r.row[r] <= cb_base_r + acc_t'(r - 3) * cb_c_r;
        cb_plane_r.col[r] <= acc_t'(r - 3) * cb_b_r;
        cr_plane_r.row[r] <= cr_base_r + acc_t'(r - 3) * cr_c_r;
        cr_plane_r.col[r] <= acc_t'(r - 3) * cr_b_r;
      end
    end
  end

  // Select the row terms and the non-plane samples
  logic                   plane_r;
  logic                   chroma_r;
  acc_t                   row_low_r;
  acc_t                   row_high_r;
  logic [15:0][PIX_W-1:0] flat_r;

  always_ff @(posedge i_clk) begin
    plane_r  <= i_mode == 2'd3 && !i_i4;
    chroma_r <= i_chroma;
    if (i_i4) begin
      row_low_r  <= '0;
      row_high_r <= '0;
      flat_r     <= predict_4x4(i_edge, i_i4_mode);
    end else if (!i_chroma) begin
      row_low_r  <= luma_plane_r.row[i_row];
      row_high_r <= luma_plane_r.row[i_row];
      for (int x = 0; x < 16; x++) begin
        case (i_mode)
          2'd0: flat_r[x] <= i_top[x];
          2'd1: flat_r[x] <= i_left[i_row];
          default: flat_r[x] <= dc_luma_r;
        endcase
      end
    end else begin
      row_low_r  <= cb_plane_r.row[i_row[2:0]];
      row_high_r <= cr_plane_r.row[i_row[2:0]];
      for (int x = 0; x < 8; x++) begin
        case (i_mode)
          2'd0: begin
            flat_r[x]   <= dc_cb_r[{i_row[2], x>=4}];
            flat_r[8+x] <= dc_cr_r[{i_row[2], x>=4}];
          end
          2'd1: begin
            flat_r[x]   <= i_left_cb[i_row[2:0]];
            flat_r[8+x] <= i_left_cr[i_row[2:0]];
          end
          default: begin
            flat_r[x]   <= i_top_cb[x];
            flat_r[8+x] <= i_top_cr[x];
          end
        endcase
      end
    end
  end

  // Add the column terms and clip
  always_ff @(posedge i_clk) begin
    for (int x = 0; x < 16; x++) begin
      acc_t row_term;
      acc_t col_term;
      row_term = x < 8 ? row_low_r : row_high_r;
      if (!chroma_r) col_term = luma_plane_r.col[x];
      else if (x < 8) col_term = cb_plane_r.col[x];
      else col_term = cr_plane_r.col[x-8];
      o_pred[x] <= plane_r ? clip_plane(row_term + col_term) : flat_r[x];
    end
    if (i8_r) o_pred <= predict_8x8(i8_taps_r, i8_mode_r, i8_quarter_r);
  end

endmodule
