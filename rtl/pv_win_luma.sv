// Luma and decimated search windows
// Shared struct ports and wide intermediates are used in part, so unused bits are waived.
/* verilator lint_off UNUSEDSIGNAL */
module pv_win_luma
  import pv_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  mb_col_t                       i_mb_cols,
    input  mb_row_t                       i_mb_rows,
    // Tile rows landing
    input  logic                          i_wr_valid,
    input  logic                          i_wr_ref,
    input  logic         [           3:0] i_wr_slot,
    input  logic         [           2:0] i_wr_tile,
    input  logic         [           3:0] i_wr_row,
    input  logic         [AXI_DATA_W-1:0] i_wr_data,
    // Full-resolution read
    input  pv_win_req_t                   i_lwin_req,
    input  mb_idx_t                       i_lwin_mb,
    input  mb_col_t                       i_lwin_col,
    input  mb_row_t                       i_lwin_row,
    output pv_lwin_rsp_t                  o_lwin_rsp,
    // Decimated read
    input  pv_win_req_t                   i_dwin_req,
    input  mb_idx_t                       i_dwin_mb,
    input  mb_col_t                       i_dwin_col,
    input  mb_row_t                       i_dwin_row,
    output pv_dwin_rsp_t                  o_dwin_rsp
);

  localparam int unsigned ROW_BANKS = 16;
  localparam int unsigned TILES_PER_SLOT = WIN_ROWS / 16;
  localparam int unsigned LUMA_REF_DEPTH = (WIN_COLS / 2) * TILES_PER_SLOT;
  localparam int unsigned LUMA_DEPTH = NUM_REFS * LUMA_REF_DEPTH;
  localparam int unsigned LUMA_ADDR_W = $clog2(LUMA_DEPTH);
  localparam int unsigned DEC_BANKS = 4;
  localparam int unsigned DEC_ROWS = WIN_ROWS / 2;
  localparam int unsigned DEC_REF_DEPTH = (WIN_COLS / DEC_BANKS) * DEC_ROWS;
  localparam int unsigned DEC_DEPTH = NUM_REFS * DEC_REF_DEPTH;
  localparam int unsigned DEC_ADDR_W = $clog2(DEC_DEPTH);
  localparam int unsigned DEC_W = 8 * PIX_W;
  localparam int unsigned POS_W = 14;
  localparam int unsigned WRITE_GROUPS = 4;
  localparam int unsigned GROUP_BANKS = 2 * ROW_BANKS / WRITE_GROUPS;

  typedef logic signed [POS_W-1:0] pos_t;
  typedef logic [AXI_DATA_W-1:0] line_t;
  typedef logic [DEC_W-1:0] dec_line_t;

  typedef enum logic [1:0] {
    EDGE_NONE  = 2'd0,
    EDGE_LEFT  = 2'd1,
    EDGE_RIGHT = 2'd2
  } edge_e;

  function automatic pos_t clamp(pos_t value, pos_t high);
    if (value < 0) return '0;
    if (value > high) return high;
    return value;
  endfunction

  function automatic logic [LUMA_ADDR_W-1:0] luma_addr(logic ref_sel, logic [2:0] pair,
                                                       logic [2:0] tile);
    logic [LUMA_ADDR_W-1:0] base;
    base = ref_sel ? LUMA_ADDR_W'(LUMA_REF_DEPTH) : '0;
    return base + LUMA_ADDR_W'({pair, 3'b000}) - LUMA_ADDR_W'(pair) + LUMA_ADDR_W'(tile);
  endfunction

  function automatic logic [DEC_ADDR_W-1:0] dec_addr(logic ref_sel, logic [1:0] group,
                                                     logic [5:0] row);
    logic [DEC_ADDR_W-1:0] base;
    base = ref_sel ? DEC_ADDR_W'(DEC_REF_DEPTH) : '0;
    return base + DEC_ADDR_W'({group, 6'b000000}) - DEC_ADDR_W'({group, 3'b000}) + DEC_ADDR_W'(row);
  endfunction

  // Picture bounds
  pos_t luma_bottom;
  pos_t dec_bottom;
  pos_t last_col;

  assign luma_bottom = pos_t'({i_mb_rows, 4'b0000}) - pos_t'(1);
  assign dec_bottom = pos_t'({i_mb_rows, 3'b000}) - pos_t'(1);
  assign last_col = pos_t'(i_mb_cols) - pos_t'(1);

  // Write side
  logic      [LUMA_ADDR_W-1:0] luma_wr_addr;
  line_t                       even_row_r;
  dec_line_t                   dec_wr_data;
  logic      [ DEC_ADDR_W-1:0] dec_wr_addr;
  logic                        dec_wr_valid;

  assign luma_wr_addr = luma_addr(i_wr_ref, i_wr_slot[3:1], i_wr_tile);

  // Register the luma write once per group of eight RAMs
  // Unregistered, each address bit drives 64 macro pins and each data bit 32, which misses
  // 400 MHz before placement. A copy loads only for its own RAMs, so synthesis cannot merge
  // the copies. Every luma write lands one cycle after its beat.
  typedef struct packed {
    logic [GROUP_BANKS-1:0] en;
    logic [LUMA_ADDR_W-1:0] addr;
    line_t                  data;
  } luma_write_t;

  luma_write_t luma_write_r[WRITE_GROUPS];

  for (genvar g = 0; g < WRITE_GROUPS; g++) begin : g_luma_write
    localparam int unsigned PARITY = g / 2;

    logic hit;

    assign hit = i_wr_valid && (i_wr_slot[0] == 1'(PARITY)) && (i_wr_row[3] == 1'(g % 2));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        luma_write_r[g].en <= '0;
      end else begin
        for (int b = 0; b < GROUP_BANKS; b++) begin
          luma_write_r[g].en[b] <= hit && (i_wr_row[2:0] == 3'(b));
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (hit) begin
        luma_write_r[g].addr <= luma_wr_addr;
        luma_write_r[g].data <= i_wr_data;
      end
    end
  end

  // Hold the even row of each pair
  always_ff @(posedge i_clk) begin
    if (i_wr_valid && !i_wr_row[0]) even_row_r <= i_wr_data;
  end

  // Average 2x2 blocks as the odd row lands
  always_comb begin
    for (int i = 0; i < 8; i++) begin
      logic [PIX_W+1:0] sum;
      sum = (PIX_W + 2)'(even_row_r[16*i+:PIX_W]) + (PIX_W + 2)'(even_row_r[16*i+8+:PIX_W]) +
          (PIX_W + 2)'(i_wr_data[16*i+:PIX_W]) + (PIX_W + 2)'(i_wr_data[16*i+8+:PIX_W]) +
          (PIX_W + 2)'(2);
      dec_wr_data[PIX_W*i+:PIX_W] = sum[PIX_W+1:2];
    end
  end

  assign dec_wr_valid = i_wr_valid && i_wr_row[0];
  assign dec_wr_addr  = dec_addr(i_wr_ref, i_wr_slot[3:2], {i_wr_tile, i_wr_row[3:1]});

  // Stage A: clamp the request into the picture
  logic          la_valid_r;
  logic          la_ref_r;
  pos_t          la_y_r;
  pos_t          la_top_r;
  pos_t          la_bottom_r;
  mb_row_t       la_mb_row_r;
  logic    [3:0] la_slot_r   [2];
  edge_e         la_edge_r   [2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      la_valid_r <= 1'b0;
    end else begin
      la_valid_r <= i_lwin_req.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_lwin_req.valid) begin
      pos_t y;
      pos_t column;
      pos_t held;
      y = pos_t'(i_lwin_req.y);
      la_ref_r <= i_lwin_req.ref_sel;
      la_y_r <= y;
      la_top_r <= clamp(y, luma_bottom);
      la_bottom_r <= clamp(y + pos_t'(15), luma_bottom);
      la_mb_row_r <= i_lwin_row;
      for (int h = 0; h < 2; h++) begin
        column = (pos_t'(i_lwin_req.x) >>> 4) + pos_t'(h);
        held   = clamp(column, last_col);
        la_slot_r[h] <= 4'(i_lwin_mb) + 4'(held) - 4'(i_lwin_col);
        la_edge_r[h] <= (column < 0) ? EDGE_LEFT : (column > last_col) ? EDGE_RIGHT : EDGE_NONE;
      end
    end
  end

  // Stage B: one row per bank, two column slots by parity
  logic                   luma_rd_en;
  logic [LUMA_ADDR_W-1:0] luma_rd_addr    [ 2] [ROW_BANKS];
  logic [            2:0] lb_row_pick     [16];
  logic [            2:0] lb_row_pick_r   [16];
  logic [            3:0] lb_keep_r;
  logic [            3:0] lb_move_r;
  logic                   lb_valid_r;
  logic [            1:0] lb_parity_pick_r[ 2];
  logic [            2:0] lb_column_pick_r[ 2];

  assign luma_rd_en = la_valid_r;

  always_comb begin
    for (int b = 0; b < ROW_BANKS; b++) begin
      logic [3:0] offset;
      pos_t row;
      pos_t tile;
      offset = 4'(b) - la_top_r[3:0];
      row = la_top_r + pos_t'(offset);
      tile = (row >>> 4) - pos_t'(la_mb_row_r) + pos_t'(3);
      for (int p = 0; p < 2; p++) begin
        logic [3:0] slot;
        slot = (la_slot_r[0][0] == 1'(p)) ? la_slot_r[0] : la_slot_r[1];
        luma_rd_addr[p][b] = luma_addr(la_ref_r, slot[3:1], tile[2:0]);
      end
    end
    for (int i = 0; i < 16; i++) begin
      pos_t row;
      logic above;
      logic below;
      row = la_y_r + pos_t'(i);
      above = row < la_top_r;
      below = row > la_bottom_r;
      lb_row_pick[i] = {below, above, !above && !below};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lb_valid_r <= 1'b0;
    end else begin
      lb_valid_r <= la_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (la_valid_r) begin
      lb_keep_r <= ~la_y_r[3:0];
      lb_move_r <= la_y_r[3:0];
      lb_row_pick_r <= lb_row_pick;
      for (int h = 0; h < 2; h++) begin
        lb_parity_pick_r[h] <= {la_slot_r[h][0], !la_slot_r[h][0]};
        lb_column_pick_r[h] <= {
          la_edge_r[h] == EDGE_RIGHT, la_edge_r[h] == EDGE_LEFT, la_edge_r[h] == EDGE_NONE
        };
      end
    end
  end

  // Luma RAMs, one per column parity and row modulo 16
  line_t luma_rd_data[2][ROW_BANKS];

  for (genvar p = 0; p < 2; p++) begin : g_luma_parity
    for (genvar b = 0; b < ROW_BANKS; b++) begin : g_luma_bank
      localparam int unsigned GROUP = 2 * p + b / GROUP_BANKS;

      pv_ram_1r1w #(
          .WIDTH(AXI_DATA_W),
          .DEPTH(LUMA_DEPTH)
      ) u_ram (
          .i_clk    (i_clk),
          .i_wr_en  (luma_write_r[GROUP].en[b%GROUP_BANKS]),
          .i_wr_addr(luma_write_r[GROUP].addr),
          .i_wr_data(luma_write_r[GROUP].data),
          .i_rd_en  (luma_rd_en),
          .i_rd_addr(luma_rd_addr[p][b]),
          .o_rd_data(luma_rd_data[p][b])
      );
    end
  end

  // Stage C: pick the column parity of each half
  // Every select below is a one-hot pick held in its own flop, and every step is an AND-OR of
  // the picks. The flow maps a two-input multiplexer to two cells, but such an AND-OR to a
  // single AO22 or AO222 cell.
  line_t half_line[2][ROW_BANKS];
  line_t rotated_line[2][16];
  line_t row_line[2][16];

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      for (int b = 0; b < ROW_BANKS; b++) begin
        half_line[h][b] = (luma_rd_data[0][b] & {AXI_DATA_W{lb_parity_pick_r[h][0]}}) |
            (luma_rd_data[1][b] & {AXI_DATA_W{lb_parity_pick_r[h][1]}});
      end
    end
  end

  // Rotate the banks so that row i comes from bank y + i
  always_comb begin
    for (int h = 0; h < 2; h++) begin
      line_t level  [16];
      line_t shifted[16];
      level = half_line[h];
      for (int k = 0; k < 4; k++) begin
        for (int i = 0; i < 16; i++) begin
          shifted[i] = (level[i] & {AXI_DATA_W{lb_keep_r[k]}}) |
              (level[(i+(1<<k))%16] & {AXI_DATA_W{lb_move_r[k]}});
        end
        level = shifted;
      end
      rotated_line[h] = level;
    end
  end

  // Repeat the edge rows
  // A row above the picture takes picture row 0 from bank 0, and a row below it takes the last
  // row from bank 15, because the coded height is a whole number of macroblocks.
  always_comb begin
    for (int h = 0; h < 2; h++) begin
      for (int i = 0; i < 16; i++) begin
        row_line[h][i] = (rotated_line[h][i] & {AXI_DATA_W{lb_row_pick_r[i][0]}}) |
            (half_line[h][0] & {AXI_DATA_W{lb_row_pick_r[i][1]}}) |
            (half_line[h][ROW_BANKS-1] & {AXI_DATA_W{lb_row_pick_r[i][2]}});
      end
    end
  end

  // Replicate edge columns
  pv_lwin_rsp_t lwin_rsp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lwin_rsp_r.valid <= 1'b0;
    end else begin
      lwin_rsp_r.valid <= lb_valid_r;
    end
  end

  // Load the samples in every cycle
  // The RAMs replay their last word and the stage B picks hold until the next read, so the
  // register keeps the last response between reads as a load enable would, without its
  // multiplexer.
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < 16; i++) begin
      for (int h = 0; h < 2; h++) begin
        for (int j = 0; j < 16; j++) begin
          lwin_rsp_r.pix[i][16*h+j] <=
              (row_line[h][i][PIX_W*j+:PIX_W] & {PIX_W{lb_column_pick_r[h][0]}}) |
              (row_line[h][i][0+:PIX_W] & {PIX_W{lb_column_pick_r[h][1]}}) |
              (row_line[h][i][15*PIX_W+:PIX_W] & {PIX_W{lb_column_pick_r[h][2]}});
        end
      end
    end
  end

  assign o_lwin_rsp = lwin_rsp_r;

  // Stage A: clamp, map four columns to the four banks
  logic                   dec_rd_en;
  logic  [DEC_ADDR_W-1:0] dec_rd_addr[DEC_BANKS];
  logic  [           1:0] da_bank    [        4];
  edge_e                  da_edge    [        4];
  logic                   db_valid_r;
  logic  [           1:0] db_bank_r  [        4];
  edge_e                  db_edge_r  [        4];

  assign dec_rd_en = i_dwin_req.valid;

  always_comb begin
    pos_t row;
    logic [3:0] slot[4];
    row = clamp(pos_t'(i_dwin_req.y), dec_bottom) - (pos_t'({i_dwin_row, 3'b000}) - pos_t'(24));
    for (int i = 0; i < 4; i++) begin
      pos_t column;
      column = (pos_t'(i_dwin_req.x) >>> 3) + pos_t'(i);
      slot[i] = 4'(i_dwin_mb) + 4'(clamp(column, last_col)) - 4'(i_dwin_col);
      da_bank[i] = slot[i][1:0];
      da_edge[i] = (column < 0) ? EDGE_LEFT : (column > last_col) ? EDGE_RIGHT : EDGE_NONE;
    end
    for (int q = 0; q < DEC_BANKS; q++) begin
      dec_rd_addr[q] = dec_addr(i_dwin_req.ref_sel, slot[0][3:2], row[5:0]);
      for (int i = 1; i < 4; i++) begin
        if (slot[i][1:0] == 2'(q))
          dec_rd_addr[q] = dec_addr(i_dwin_req.ref_sel, slot[i][3:2], row[5:0]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      db_valid_r <= 1'b0;
    end else begin
      db_valid_r <= i_dwin_req.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_dwin_req.valid) begin
      db_bank_r <= da_bank;
      db_edge_r <= da_edge;
    end
  end

  // Decimated RAMs, one per column slot modulo 4
  dec_line_t dec_rd_data[DEC_BANKS];

  for (genvar q = 0; q < DEC_BANKS; q++) begin : g_dec_bank
    pv_ram_1r1w #(
        .WIDTH(DEC_W),
        .DEPTH(DEC_DEPTH)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (dec_wr_valid && (i_wr_slot[1:0] == 2'(q))),
        .i_wr_addr(dec_wr_addr),
        .i_wr_data(dec_wr_data),
        .i_rd_en  (dec_rd_en),
        .i_rd_addr(dec_rd_addr[q]),
        .o_rd_data(dec_rd_data[q])
    );
  end

  // Stage B: route columns and replicate edges
  pv_dwin_rsp_t dwin_rsp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dwin_rsp_r.valid <= 1'b0;
    end else begin
      dwin_rsp_r.valid <= db_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (db_valid_r) begin
      for (int i = 0; i < 4; i++) begin
        dec_line_t line;
        line = dec_rd_data[db_bank_r[i]];
        for (int j = 0; j < 8; j++) begin
          case (db_edge_r[i])
            EDGE_LEFT: dwin_rsp_r.pix[8*i+j] <= line[0+:PIX_W];
            EDGE_RIGHT: dwin_rsp_r.pix[8*i+j] <= line[7*PIX_W+:PIX_W];
            default: dwin_rsp_r.pix[8*i+j] <= line[PIX_W*j+:PIX_W];
          endcase
        end
      end
    end
  end

  assign o_dwin_rsp = dwin_rsp_r;

`ifndef SYNTHESIS
  // Select rows directly for the routing check
  logic [                3:0] check_bank    [16];
  logic [                3:0] check_bank_r  [16];
  logic                       check_parity_r[ 2];
  logic [2*16*AXI_DATA_W-1:0] routed_rows;
  logic [2*16*AXI_DATA_W-1:0] direct_rows;

  always_comb begin
    for (int i = 0; i < 16; i++) begin
      pos_t row;
      row = la_y_r + pos_t'(i);
      if (row < la_top_r) row = la_top_r;
      if (row > la_bottom_r) row = la_bottom_r;
      check_bank[i] = row[3:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (la_valid_r) begin
      check_bank_r <= check_bank;
      for (int h = 0; h < 2; h++) check_parity_r[h] <= la_slot_r[h][0];
    end
  end

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      for (int i = 0; i < 16; i++) begin
        routed_rows[(16*h+i)*AXI_DATA_W+:AXI_DATA_W] = row_line[h][i];
        direct_rows[(16*h+i)*AXI_DATA_W+:AXI_DATA_W] =
            luma_rd_data[check_parity_r[h]][check_bank_r[i]];
      end
    end
  end

  // Rotated rows match the direct selection
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lb_valid_r |-> routed_rows == direct_rows);
`endif

endmodule
/* verilator lint_on UNUSEDSIGNAL */
