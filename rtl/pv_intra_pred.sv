// Reconfigurable intra prediction generator
module pv_intra_pred
  import pv_pkg::*;
  import pv_s3_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_top_avail,
    input  logic                        i_left_avail,
    input  logic [     15:0][PIX_W-1:0] i_top,
    input  logic [     15:0][PIX_W-1:0] i_left,
    input  logic [PIX_W-1:0]            i_corner,
    input  logic [      7:0][PIX_W-1:0] i_top_cb,
    input  logic [      7:0][PIX_W-1:0] i_left_cb,
    input  logic [PIX_W-1:0]            i_corner_cb,
    input  logic [      7:0][PIX_W-1:0] i_top_cr,
    input  logic [      7:0][PIX_W-1:0] i_left_cr,
    input  logic [PIX_W-1:0]            i_corner_cr,
    input  logic                        i_chroma,
    input  logic [      1:0]            i_mode,
    input  logic [      3:0]            i_row,
    output logic [     15:0][PIX_W-1:0] o_pred
);

  localparam int unsigned ACC_W = 20;

  typedef logic signed [ACC_W-1:0] acc_t;

  typedef struct packed {
    acc_t a;
    acc_t b;
    acc_t c;
  } plane_t;

  logic   [PIX_W-1:0]            dc_luma_r;
  logic   [      3:0][PIX_W-1:0] dc_cb_r;
  logic   [      3:0][PIX_W-1:0] dc_cr_r;
  plane_t                        plane_luma_r;
  plane_t                        plane_cb_r;
  plane_t                        plane_cr_r;

  function automatic acc_t pix(input logic [PIX_W-1:0] value);
    return acc_t'({1'b0, value});
  endfunction

  // Chroma DC of the four 4x4 blocks of one component
  function automatic logic [3:0][PIX_W-1:0] chroma_dc(
      input logic [7:0][PIX_W-1:0] top, input logic [7:0][PIX_W-1:0] left, input logic top_avail,
      input logic left_avail);
    logic [3:0][PIX_W-1:0] result;
    logic [9:0] top0, top1, left0, left1;
    top0   = 10'(top[0]) + 10'(top[1]) + 10'(top[2]) + 10'(top[3]);
    top1   = 10'(top[4]) + 10'(top[5]) + 10'(top[6]) + 10'(top[7]);
    left0  = 10'(left[0]) + 10'(left[1]) + 10'(left[2]) + 10'(left[3]);
    left1  = 10'(left[4]) + 10'(left[5]) + 10'(left[6]) + 10'(left[7]);
    result = {4{8'd128}};
    if (top_avail && left_avail) begin
      result[0] = PIX_W'((11'(top0) + 11'(left0) + 11'd4) >> 3);
      result[3] = PIX_W'((11'(top1) + 11'(left1) + 11'd4) >> 3);
    end else if (left_avail) begin
      result[0] = PIX_W'((left0 + 10'd2) >> 2);
      result[3] = PIX_W'((left1 + 10'd2) >> 2);
    end else if (top_avail) begin
      result[0] = PIX_W'((top0 + 10'd2) >> 2);
      result[3] = PIX_W'((top1 + 10'd2) >> 2);
    end
    if (top_avail) result[1] = PIX_W'((top1 + 10'd2) >> 2);
    else if (left_avail) result[1] = PIX_W'((left0 + 10'd2) >> 2);
    if (left_avail) result[2] = PIX_W'((left1 + 10'd2) >> 2);
    else if (top_avail) result[2] = PIX_W'((top0 + 10'd2) >> 2);
    return result;
  endfunction

  // Plane parameters of an 8x8 chroma block
  function automatic plane_t chroma_plane(input logic [7:0][PIX_W-1:0] top,
                                          input logic [7:0][PIX_W-1:0] left,
                                          input logic [PIX_W-1:0] corner);
    plane_t result;
    acc_t h, v;
    h = '0;
    v = '0;
    for (int k = 0; k < 4; k++) begin
      h = h + acc_t'(k + 1) * (pix(top[4+k]) - pix(k == 3 ? corner : top[2-k]));
      v = v + acc_t'(k + 1) * (pix(left[4+k]) - pix(k == 3 ? corner : left[2-k]));
    end
    result.a = 16 * (pix(left[7]) + pix(top[7]));
    result.b = (34 * h + 32) >>> 6;
    result.c = (34 * v + 32) >>> 6;
    return result;
  endfunction

  // Derive DC values and plane parameters from the neighbours
  always_ff @(posedge i_clk) begin
    logic [11:0] top_sum, left_sum;
    acc_t h, v;
    top_sum  = '0;
    left_sum = '0;
    h        = '0;
    v        = '0;
    for (int k = 0; k < 16; k++) begin
      top_sum  = top_sum + 12'(i_top[k]);
      left_sum = left_sum + 12'(i_left[k]);
    end
    for (int k = 0; k < 8; k++) begin
      h = h + acc_t'(k + 1) * (pix(i_top[8+k]) - pix(k == 7 ? i_corner : i_top[6-k]));
      v = v + acc_t'(k + 1) * (pix(i_left[8+k]) - pix(k == 7 ? i_corner : i_left[6-k]));
    end
    if (i_top_avail && i_left_avail)
      dc_luma_r <= PIX_W'((13'(top_sum) + 13'(left_sum) + 13'd16) >> 5);
    else if (i_left_avail) dc_luma_r <= PIX_W'((left_sum + 12'd8) >> 4);
    else if (i_top_avail) dc_luma_r <= PIX_W'((top_sum + 12'd8) >> 4);
    else dc_luma_r <= 8'd128;
    plane_luma_r.a <= 16 * (pix(i_left[15]) + pix(i_top[15]));
    plane_luma_r.b <= (5 * h + 32) >>> 6;
    plane_luma_r.c <= (5 * v + 32) >>> 6;
    dc_cb_r    <= chroma_dc(i_top_cb, i_left_cb, i_top_avail, i_left_avail);
    dc_cr_r    <= chroma_dc(i_top_cr, i_left_cr, i_top_avail, i_left_avail);
    plane_cb_r <= chroma_plane(i_top_cb, i_left_cb, i_corner_cb);
    plane_cr_r <= chroma_plane(i_top_cr, i_left_cr, i_corner_cr);
  end

  function automatic logic [PIX_W-1:0] clip_plane(input acc_t value);
    acc_t shifted;
    shifted = value >>> 5;
    if (shifted < 0) return '0;
    if (shifted > 255) return 8'd255;
    return PIX_W'(shifted);
  endfunction

  // Generate one row of 16 samples
  always_comb begin
    acc_t row_term;
    o_pred = '0;
    if (!i_chroma) begin
      row_term = plane_luma_r.a + plane_luma_r.c * (acc_t'(i_row) - 7) + 16;
      for (int x = 0; x < 16; x++) begin
        case (i_mode)
          2'd0: o_pred[x] = i_top[x];
          2'd1: o_pred[x] = i_left[i_row];
          2'd2: o_pred[x] = dc_luma_r;
          default: o_pred[x] = clip_plane(row_term + plane_luma_r.b * acc_t'(x - 7));
        endcase
      end
    end else begin
      for (int x = 0; x < 8; x++) begin
        logic [1:0] block;
        block = {i_row[2], x >= 4};
        case (i_mode)
          2'd0: begin
            o_pred[x]   = dc_cb_r[block];
            o_pred[8+x] = dc_cr_r[block];
          end
          2'd1: begin
            o_pred[x]   = i_left_cb[i_row[2:0]];
            o_pred[8+x] = i_left_cr[i_row[2:0]];
          end
          2'd2: begin
            o_pred[x]   = i_top_cb[x];
            o_pred[8+x] = i_top_cr[x];
          end
          default: begin
            o_pred[x] = clip_plane(plane_cb_r.a + plane_cb_r.c * (acc_t'(i_row[2:0]) - 3) + 16
                                   + plane_cb_r.b * acc_t'(x - 3));
            o_pred[8+x] = clip_plane(plane_cr_r.a + plane_cr_r.c * (acc_t'(i_row[2:0]) - 3) + 16
                                     + plane_cr_r.b * acc_t'(x - 3));
          end
        endcase
      end
    end
  end

endmodule
