// Eighth-sample chroma compensation
module pv_xfm_mc
  import pv_pkg::*;
  import pv_s3_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_start,
    input  logic                           i_ref,
    input  mv_t                            i_mv,
    input  mb_col_t                        i_mb_col,
    input  mb_row_t                        i_mb_row,
    output pv_win_req_t                    o_cwin_req,
    input  pv_cwin_rsp_t                   i_cwin_rsp,
    output logic                           o_row_valid,
    output logic         [ 2:0]            o_row,
    output logic         [15:0][PIX_W-1:0] o_pix,
    output logic                           o_busy
);

  localparam int unsigned FETCH_ROWS = 9;

  typedef logic [8:0][PIX_W-1:0] support_t;

  logic                             active_r;
  logic     [             3:0]      fetch_r;
  logic                             ref_r;
  coord_t                           base_x_r;
  coord_t                           base_y_r;
  logic     [             2:0]      offset_r;
  logic     [             2:0]      frac_x_r;
  logic     [             2:0]      frac_y_r;

  logic     [CWIN_LATENCY-1:0]      pending_r;
  logic     [CWIN_LATENCY-1:0][3:0] pending_row_r;

  logic                             align_valid_r;
  logic     [             3:0]      align_row_r;
  support_t                         align_cb_r;
  support_t                         align_cr_r;
  support_t                         above_cb_r;
  support_t                         above_cr_r;

  logic     [             6:0]      weight_a;
  logic     [             6:0]      weight_b;
  logic     [             6:0]      weight_c;
  logic     [             6:0]      weight_d;

  // Latch the vector and walk the nine support rows
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      fetch_r  <= '0;
    end else if (i_start) begin
      active_r <= 1'b1;
      fetch_r  <= '0;
    end else if (active_r) begin
      if (fetch_r == 4'(FETCH_ROWS - 1)) active_r <= 1'b0;
      fetch_r <= fetch_r + 4'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      logic signed [MV_W-4:0] whole_x;
      logic signed [MV_W-4:0] whole_y;
      whole_x = i_mv.x[MV_W-1:3];
      whole_y = i_mv.y[MV_W-1:3];
      ref_r    <= i_ref;
      base_x_r <= coord_t'({i_mb_col, 3'b000}) + coord_t'($signed({whole_x[MV_W-4:3], 3'b000}));
      base_y_r <= coord_t'({i_mb_row, 3'b000}) + coord_t'(whole_y);
      offset_r <= whole_x[2:0];
      frac_x_r <= i_mv.x[2:0];
      frac_y_r <= i_mv.y[2:0];
    end
  end

  // Request one row of 16 Cb and 16 Cr per cycle
  always_comb begin
    o_cwin_req         = '0;
    o_cwin_req.valid   = active_r;
    o_cwin_req.ref_sel = ref_r;
    o_cwin_req.x       = base_x_r;
    o_cwin_req.y       = base_y_r + coord_t'(fetch_r);
  end

  // Track rows in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pending_r <= '0;
    else pending_r <= {pending_r[CWIN_LATENCY-2:0], active_r};
    pending_row_r <= {pending_row_r[CWIN_LATENCY-2:0], fetch_r};
  end

  // Select the nine samples of the support
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) align_valid_r <= 1'b0;
    else align_valid_r <= pending_r[CWIN_LATENCY-1] && i_cwin_rsp.valid;
    align_row_r <= pending_row_r[CWIN_LATENCY-1];
    if (pending_r[CWIN_LATENCY-1] && i_cwin_rsp.valid) begin
      above_cb_r <= align_cb_r;
      above_cr_r <= align_cr_r;
      for (int j = 0; j < 9; j++) begin
        align_cb_r[j] <= i_cwin_rsp.cb[32'(offset_r)+j];
        align_cr_r[j] <= i_cwin_rsp.cr[32'(offset_r)+j];
      end
    end
  end

  // Bilinear weights
  assign weight_a = (7'd8 - 7'(frac_x_r)) * (7'd8 - 7'(frac_y_r));
  assign weight_b = 7'(frac_x_r) * (7'd8 - 7'(frac_y_r));
  assign weight_c = (7'd8 - 7'(frac_x_r)) * 7'(frac_y_r);
  assign weight_d = 7'(frac_x_r) * 7'(frac_y_r);

  // Interpolate one output row from two support rows
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_row_valid <= 1'b0;
    else o_row_valid <= align_valid_r && align_row_r != 4'd0;
    o_row <= 3'(align_row_r - 4'd1);
    for (int j = 0; j < 8; j++) begin
      logic [15:0] sum_cb;
      logic [15:0] sum_cr;
      sum_cb = 16'(weight_a * above_cb_r[j]) + 16'(weight_b * above_cb_r[j+1])
             + 16'(weight_c * align_cb_r[j]) + 16'(weight_d * align_cb_r[j+1]) + 16'd32;
      sum_cr = 16'(weight_a * above_cr_r[j]) + 16'(weight_b * above_cr_r[j+1])
             + 16'(weight_c * align_cr_r[j]) + 16'(weight_d * align_cr_r[j+1]) + 16'd32;
      o_pix[j]   <= PIX_W'(sum_cb >> 6);
      o_pix[8+j] <= PIX_W'(sum_cr >> 6);
    end
  end

  assign o_busy = active_r || (|pending_r) || align_valid_r || o_row_valid;

endmodule
