// Modified motion-vector predictor
module pv_ime_pred
  import pv_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Only the kind, references and bottom vectors of a record are kept
    /* verilator lint_off UNUSEDSIGNAL */
    input  pv_mb_rec_t                i_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      i_start,
    input  mb_col_t                   i_mb_col,
    input  mb_col_t                   i_mb_cols,
    input  logic                      i_slice_top,
    output mv_t        [NUM_REFS-1:0] o_mvp,
    output logic                      o_valid
);

  localparam int unsigned BOTTOM_LEFT = 12;
  localparam int unsigned BOTTOM_RIGHT = 15;
  localparam int unsigned BOTTOM_LEFT_8X8 = 2;
  localparam int unsigned BOTTOM_RIGHT_8X8 = 3;
  localparam int unsigned NEIGHBOURS = 3;

  typedef struct packed {
    logic inter;
    logic left_ref;
    logic right_ref;
    mv_t  left_mv;
    mv_t  right_mv;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);
  localparam int unsigned ADDR_W = $clog2(MAX_MB_COLS);

  function automatic logic signed [MV_W-1:0] median3(input logic signed [MV_W-1:0] a,
                                                     input logic signed [MV_W-1:0] b,
                                                     input logic signed [MV_W-1:0] c);
    logic signed [MV_W-1:0] low;
    logic signed [MV_W-1:0] high;
    low  = (a < b) ? a : b;
    high = (a < b) ? b : a;
    return (c < low) ? low : (c > high) ? high : c;
  endfunction

  // Store the bottom blocks of every final record
  entry_t wr_entry;
  entry_t rd_entry;
  logic rd_en;
  logic [ADDR_W-1:0] rd_addr;

  always_comb begin
    wr_entry = '0;
    wr_entry.inter = i_rec.kind inside {MB_P_SKIP, MB_P_16X16, MB_P_16X8, MB_P_8X16, MB_P_8X8};
    wr_entry.left_ref = i_rec.ref_idx[BOTTOM_LEFT_8X8];
    wr_entry.right_ref = i_rec.ref_idx[BOTTOM_RIGHT_8X8];
    wr_entry.left_mv = i_rec.mv[BOTTOM_LEFT];
    wr_entry.right_mv = i_rec.mv[BOTTOM_RIGHT];
  end

  pv_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(MAX_MB_COLS)
  ) u_row (
      .i_clk    (i_clk),
      .i_wr_en  (i_rec.valid),
      .i_wr_addr(ADDR_W'(i_rec.mb_col)),
      .i_wr_data(wr_entry),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_entry)
  );

  // Read upper-left, upper and upper-right in turn
  logic [1:0] rd_count_r;
  logic rd_active_r;
  logic [NEIGHBOURS-1:0] avail_r;
  logic [1:0] got_count_r;
  logic got_valid_r;
  mb_col_t mb_col_r;
  entry_t [NEIGHBOURS-1:0] nb_r;
  logic valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_active_r <= 1'b0;
      rd_count_r <= '0;
      got_valid_r <= 1'b0;
      got_count_r <= '0;
      valid_r <= 1'b0;
    end else begin
      if (i_start) begin
        rd_active_r <= 1'b1;
        rd_count_r  <= '0;
      end else if (rd_active_r) begin
        rd_count_r <= rd_count_r + 2'd1;
        if (rd_count_r == 2'(NEIGHBOURS - 1)) rd_active_r <= 1'b0;
      end
      got_valid_r <= rd_active_r;
      got_count_r <= rd_count_r;
      valid_r <= got_valid_r && got_count_r == 2'(NEIGHBOURS - 1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      mb_col_r   <= i_mb_col;
      avail_r[0] <= !i_slice_top && i_mb_col != '0;
      avail_r[1] <= !i_slice_top;
      avail_r[2] <= !i_slice_top && i_mb_col + mb_col_t'(1) < i_mb_cols;
    end
    if (got_valid_r) nb_r[got_count_r] <= rd_entry;
  end

  assign rd_en   = rd_active_r && avail_r[rd_count_r];
  assign rd_addr = ADDR_W'(mb_col_r + mb_col_t'(rd_count_r) - mb_col_t'(1));

  // Take the median per reference
  mv_t [NUM_REFS-1:0] mvp_r;

  always_ff @(posedge i_clk) begin
    if (valid_r) begin
      for (int r = 0; r < NUM_REFS; r++) begin
        automatic mv_t [NEIGHBOURS-1:0] cand = '0;
        if (avail_r[0] && nb_r[0].inter && nb_r[0].right_ref == 1'(r)) cand[0] = nb_r[0].right_mv;
        if (avail_r[1] && nb_r[1].inter && nb_r[1].left_ref == 1'(r)) cand[1] = nb_r[1].left_mv;
        if (avail_r[2] && nb_r[2].inter && nb_r[2].left_ref == 1'(r)) cand[2] = nb_r[2].left_mv;
        mvp_r[r].x <= median3(cand[0].x, cand[1].x, cand[2].x);
        mvp_r[r].y <= median3(cand[0].y, cand[1].y, cand[2].y);
      end
    end
  end

  logic mvp_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) mvp_valid_r <= 1'b0;
    else mvp_valid_r <= valid_r;
  end

  assign o_mvp   = mvp_r;
  assign o_valid = mvp_valid_r;

`ifndef SYNTHESIS
  // Records stay inside the row
  a_rec_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rec.valid |-> 32'(i_rec.mb_col) < MAX_MB_COLS);
`endif

endmodule
