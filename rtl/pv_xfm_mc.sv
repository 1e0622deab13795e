// Eighth-sample chroma compensation
module pv_xfm_mc
  import pv_pkg::*;
  import pv_s3_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_start,
    input  logic         [ 3:0]            i_ref,
    input  mv_t          [15:0]            i_mv,
    input  mb_col_t                        i_mb_col,
    input  mb_row_t                        i_mb_row,
    output pv_win_req_t                    o_cwin_req,
    input  pv_cwin_rsp_t                   i_cwin_rsp,
    output logic                           o_row_valid,
    output logic         [ 2:0]            o_row,
    output logic         [15:0][PIX_W-1:0] o_pix,
    output logic                           o_busy
);

  localparam int unsigned SUPPORT_SIZE = 3;
  localparam int unsigned WHOLE_W = MV_W - 3;
  localparam int unsigned REL_W = WHOLE_W + 1;
  localparam int signed WINDOW_LEFT = -48;
  localparam int signed WINDOW_RIGHT = 40;
  localparam int signed WINDOW_TOP = -24;
  localparam int signed WINDOW_BOTTOM = 31;

  typedef logic signed [REL_W-1:0] rel_t;
  typedef logic [2:0][PIX_W-1:0] support_t;
  typedef logic [1:0][PIX_W-1:0] pair_t;

  // What travels with each support row through the window read
  typedef struct packed {
    logic [3:0] block;
    logic [1:0] line;
    logic [3:0] offset;
    logic [2:0] frac_x;
    logic [2:0] frac_y;
  } tag_t;

  // Latch the vectors and walk three support rows of every 2x2 block
  logic        walking_r;
  logic [ 3:0] block_r;
  logic [ 1:0] line_r;
  logic [ 3:0] ref_r;
  mv_t  [15:0] mv_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walking_r <= 1'b0;
      block_r   <= '0;
      line_r    <= '0;
    end else if (i_start) begin
      walking_r <= 1'b1;
      block_r   <= '0;
      line_r    <= '0;
    end else if (walking_r) begin
      if (line_r == 2'(SUPPORT_SIZE - 1)) begin
        line_r  <= '0;
        block_r <= block_r + 4'd1;
        if (block_r == 4'd15) walking_r <= 1'b0;
      end else begin
        line_r <= line_r + 2'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      ref_r <= i_ref;
      mv_r  <= i_mv;
    end
  end

  // Select the block vector and place the support relative to the macroblock
  logic sel_valid_r;
  logic sel_ref_r;
  rel_t sel_rel_x_r;
  rel_t sel_rel_y_r;
  tag_t sel_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) sel_valid_r <= 1'b0;
    else sel_valid_r <= walking_r;
  end

  always_ff @(posedge i_clk) begin
    mv_t block_mv;
    tag_t tag;
    logic signed [WHOLE_W-1:0] whole_x;
    logic signed [WHOLE_W-1:0] whole_y;
    block_mv   = mv_r[block_r];
    whole_x    = block_mv.x[MV_W-1:3];
    whole_y    = block_mv.y[MV_W-1:3];
    tag        = '0;
    tag.block  = block_r;
    tag.line   = line_r;
    tag.frac_x = block_mv.x[2:0];
    tag.frac_y = block_mv.y[2:0];
    sel_ref_r   <= ref_r[{block_r[3], block_r[1]}];
    sel_rel_x_r <= rel_t'({block_r[1:0], 1'b0}) + rel_t'(whole_x);
    sel_rel_y_r <= rel_t'({block_r[3:2], 1'b0}) + rel_t'(whole_y) + rel_t'(line_r);
    sel_tag_r   <= tag;
  end

  // Align the request to 8 samples. Supports that start right of the last
  // aligned column the window serves take it, and the offset grows to 12.
  pv_win_req_t req_r;
  tag_t        req_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) req_r.valid <= 1'b0;
    else req_r.valid <= sel_valid_r;
  end

  always_ff @(posedge i_clk) begin
    rel_t base_x;
    tag_t tag;
    base_x = {sel_rel_x_r[REL_W-1:3], 3'b000};
    if (sel_rel_x_r > rel_t'(WINDOW_RIGHT + 7)) base_x = rel_t'(WINDOW_RIGHT);
    tag        = sel_tag_r;
    tag.offset = 4'(sel_rel_x_r - base_x);
    req_r.ref_sel <= sel_ref_r;
    req_r.x       <= coord_t'({i_mb_col, 3'b000}) + coord_t'(base_x);
    req_r.y       <= coord_t'({i_mb_row, 3'b000}) + coord_t'(sel_rel_y_r);
    req_tag_r     <= tag;
  end

  assign o_cwin_req = req_r;

  // Track rows in flight
  logic [CWIN_LATENCY-1:0] pending_r;
  tag_t [CWIN_LATENCY-1:0] pending_tag_r;
  tag_t                    rsp_tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pending_r <= '0;
    else pending_r <= {pending_r[CWIN_LATENCY-2:0], req_r.valid};
    pending_tag_r <= {pending_tag_r[CWIN_LATENCY-2:0], req_tag_r};
  end

  assign rsp_tag = pending_tag_r[CWIN_LATENCY-1];

  // Pick the three support samples and keep the row above
  logic           align_valid_r;
  logic     [3:0] align_block_r;
  logic     [1:0] align_line_r;
  support_t       align_cb_r;
  support_t       align_cr_r;
  support_t       above_cb_r;
  support_t       above_cr_r;
  logic     [6:0] weight_a_r;
  logic     [6:0] weight_b_r;
  logic     [6:0] weight_c_r;
  logic     [6:0] weight_d_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) align_valid_r <= 1'b0;
    else align_valid_r <= pending_r[CWIN_LATENCY-1] && i_cwin_rsp.valid;
  end

  always_ff @(posedge i_clk) begin
    if (pending_r[CWIN_LATENCY-1] && i_cwin_rsp.valid) begin
      align_block_r <= rsp_tag.block;
      align_line_r  <= rsp_tag.line;
      above_cb_r    <= align_cb_r;
      above_cr_r    <= align_cr_r;
      for (int j = 0; j < SUPPORT_SIZE; j++) begin
        align_cb_r[j] <= i_cwin_rsp.cb[32'(rsp_tag.offset)+j];
        align_cr_r[j] <= i_cwin_rsp.cr[32'(rsp_tag.offset)+j];
      end
      weight_a_r <= (7'd8 - 7'(rsp_tag.frac_x)) * (7'd8 - 7'(rsp_tag.frac_y));
      weight_b_r <= 7'(rsp_tag.frac_x) * (7'd8 - 7'(rsp_tag.frac_y));
      weight_c_r <= (7'd8 - 7'(rsp_tag.frac_x)) * 7'(rsp_tag.frac_y);
      weight_d_r <= 7'(rsp_tag.frac_x) * 7'(rsp_tag.frac_y);
    end
  end

  // Interpolate two samples of each component from two support rows
  function automatic logic [PIX_W-1:0] blend(input logic [6:0] weight_a, input logic [6:0] weight_b,
                                             input logic [6:0] weight_c, input logic [6:0] weight_d,
                                             input logic [PIX_W-1:0] a, input logic [PIX_W-1:0] b,
                                             input logic [PIX_W-1:0] c, input logic [PIX_W-1:0] d);
    logic [15:0] sum;
    sum = 16'(weight_a * a) + 16'(weight_b * b) + 16'(weight_c * c) + 16'(weight_d * d) + 16'd32;
    return PIX_W'(sum >> 6);
  endfunction

  logic        interp_valid_r;
  logic  [3:0] interp_block_r;
  logic        interp_half_r;
  pair_t       interp_cb_r;
  pair_t       interp_cr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) interp_valid_r <= 1'b0;
    else interp_valid_r <= align_valid_r && align_line_r != 2'd0;
  end

  always_ff @(posedge i_clk) begin
    interp_block_r <= align_block_r;
    interp_half_r  <= align_line_r == 2'd2;
    for (int j = 0; j < 2; j++) begin
      interp_cb_r[j] <= blend(
          weight_a_r,
          weight_b_r,
          weight_c_r,
          weight_d_r,
          above_cb_r[j],
          above_cb_r[j+1],
          align_cb_r[j],
          align_cb_r[j+1]
      );
      interp_cr_r[j] <= blend(
          weight_a_r,
          weight_b_r,
          weight_c_r,
          weight_d_r,
          above_cr_r[j],
          above_cr_r[j+1],
          align_cr_r[j],
          align_cr_r[j+1]
      );
    end
  end

  // Assemble rows and hand each one over when its last block lands
  logic [ 1:0][     15:0][PIX_W-1:0] assembly_r;
  logic [15:0][PIX_W-1:0]            merged;

  always_comb begin
    merged = assembly_r[interp_half_r];
    for (int j = 0; j < 2; j++) begin
      merged[2*32'(interp_block_r[1:0])+j]   = interp_cb_r[j];
      merged[8+2*32'(interp_block_r[1:0])+j] = interp_cr_r[j];
    end
  end

  always_ff @(posedge i_clk) begin
    if (interp_valid_r) assembly_r[interp_half_r] <= merged;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_row_valid <= 1'b0;
    else o_row_valid <= interp_valid_r && interp_block_r[1:0] == 2'd3;
    o_row <= {interp_block_r[3:2], interp_half_r};
    o_pix <= merged;
  end

  assign o_busy = walking_r || sel_valid_r || req_r.valid || (|pending_r) || align_valid_r
      || interp_valid_r || o_row_valid;

`ifndef SYNTHESIS
  // Every read stays inside what the window holds for the macroblock
  coord_t req_rel_x;
  coord_t req_rel_y;

  assign req_rel_x = req_r.x - coord_t'({i_mb_col, 3'b000});
  assign req_rel_y = req_r.y - coord_t'({i_mb_row, 3'b000});

  a_window_x :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_r.valid |-> req_r.x[2:0] == 3'b000 && req_rel_x >= coord_t'(WINDOW_LEFT)
        && req_rel_x <= coord_t'(WINDOW_RIGHT));

  a_window_y :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_r.valid |-> req_rel_y >= coord_t'(WINDOW_TOP) && req_rel_y <= coord_t'(WINDOW_BOTTOM));

  // The support and its right neighbour fit in the 16 samples returned
  a_support_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pending_r[CWIN_LATENCY-1] |-> 32'(rsp_tag.offset) + SUPPORT_SIZE <= 16);

  // Responses come back at the fixed latency
  a_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pending_r[CWIN_LATENCY-1] |-> i_cwin_rsp.valid);

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);
`endif

endmodule
