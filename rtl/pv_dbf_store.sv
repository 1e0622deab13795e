// Deblocking sample store
module pv_dbf_store
  import pv_pkg::*;
  import pv_dbf_pkg::*;
(
    input  logic                           i_clk,
    // Unfiltered macroblock rows, luma 0 to 15 and chroma pairs 16 to 23
    input  logic                           i_load_valid,
    input  logic           [ROW_SEL_W-1:0] i_load_row,
    input  dbf_row_t                       i_load_data,
    // Upper neighbour rows, luma 0 to 3 and chroma pairs 4 and 5
    input  logic                           i_top_valid,
    input  logic           [          2:0] i_top_row,
    input  dbf_row_t                       i_top_data,
    // Current macroblock becomes the left neighbour
    input  logic                           i_shift,
    // Filter line read, combinational
    input  dbf_line_addr_t                 i_rd_addr,
    output dbf_line_t                      o_rd_line,
    // Filter line write
    input  logic                           i_wr_valid,
    input  dbf_line_addr_t                 i_wr_addr,
    input  dbf_line_t                      i_wr_line,
    // Output row read, combinational: left neighbour rows 0 to 23 or upper rows 0 to 5
    input  logic                           i_out_top,
    input  logic           [ROW_SEL_W-1:0] i_out_row,
    output dbf_row_t                       o_out_data
);

  // Luma rows -4..15 by columns -4..15 and chroma rows -2..7 by columns -2..7 are
  // addressed around the current macroblock. Negative rows are the upper rows and
  // negative columns the right edge of the left neighbour.
  pixel_t luma_cur_r [16][16];
  pixel_t luma_prev_r[16][16];
  pixel_t luma_top_r [4][16];
  pixel_t cb_cur_r   [8][8];
  pixel_t cb_prev_r  [8][8];
  pixel_t cb_top_r   [2][8];
  pixel_t cr_cur_r   [8][8];
  pixel_t cr_prev_r  [8][8];
  pixel_t cr_top_r   [2][8];

  function automatic int line_row(dbf_line_addr_t addr, int k);
    int reach;
    reach = (addr.plane == PLANE_LUMA) ? 4 : 2;
    if (addr.vertical) return int'(addr.pos);
    return 4 * int'(addr.edge_num) - reach + k;
  endfunction

  function automatic int line_col(dbf_line_addr_t addr, int k);
    int reach;
    reach = (addr.plane == PLANE_LUMA) ? 4 : 2;
    if (addr.vertical) return 4 * int'(addr.edge_num) - reach + k;
    return int'(addr.pos);
  endfunction

  // Read one filter line
  always_comb begin
    int row;
    int col;
    o_rd_line = '0;
    if (i_rd_addr.plane == PLANE_LUMA) begin
      for (int k = 0; k < 8; k++) begin
        row = line_row(i_rd_addr, k);
        col = line_col(i_rd_addr, k);
        if (row < 0) o_rd_line[k] = luma_top_r[(row+4)&3][col&15];
        else if (col < 0) o_rd_line[k] = luma_prev_r[row&15][(col+16)&15];
        else o_rd_line[k] = luma_cur_r[row&15][col&15];
      end
    end else begin
      for (int k = 0; k < 4; k++) begin
        row = line_row(i_rd_addr, k);
        col = line_col(i_rd_addr, k);
        if (i_rd_addr.plane == PLANE_CB) begin
          if (row < 0) o_rd_line[k+2] = cb_top_r[(row+2)&1][col&7];
          else if (col < 0) o_rd_line[k+2] = cb_prev_r[row&7][(col+8)&7];
          else o_rd_line[k+2] = cb_cur_r[row&7][col&7];
        end else begin
          if (row < 0) o_rd_line[k+2] = cr_top_r[(row+2)&1][col&7];
          else if (col < 0) o_rd_line[k+2] = cr_prev_r[row&7][(col+8)&7];
          else o_rd_line[k+2] = cr_cur_r[row&7][col&7];
        end
      end
    end
  end

  // Load, filter write-back and shift never overlap in the slot schedule
  always_ff @(posedge i_clk) begin
    int row;
    int col;
    if (i_load_valid) begin
      for (int j = 0; j < 16; j++) begin
        if (i_load_row < ROW_SEL_W'(16)) luma_cur_r[i_load_row[3:0]][j] <= i_load_data[j];
      end
      for (int j = 0; j < 8; j++) begin
        if (i_load_row >= ROW_SEL_W'(16)) begin
          cb_cur_r[i_load_row[2:0]][j] <= i_load_data[2*j];
          cr_cur_r[i_load_row[2:0]][j] <= i_load_data[2*j+1];
        end
      end
    end

    if (i_top_valid) begin
      for (int j = 0; j < 16; j++) begin
        if (i_top_row < 3'd4) luma_top_r[i_top_row[1:0]][j] <= i_top_data[j];
      end
      for (int j = 0; j < 8; j++) begin
        if (i_top_row >= 3'd4) begin
          cb_top_r[i_top_row[0]][j] <= i_top_data[2*j];
          cr_top_r[i_top_row[0]][j] <= i_top_data[2*j+1];
        end
      end
    end

    if (i_wr_valid) begin
      if (i_wr_addr.plane == PLANE_LUMA) begin
        for (int k = 1; k < 7; k++) begin
          row = line_row(i_wr_addr, k);
          col = line_col(i_wr_addr, k);
          if (row < 0) luma_top_r[(row+4)&3][col&15] <= i_wr_line[k];
          else if (col < 0) luma_prev_r[row&15][(col+16)&15] <= i_wr_line[k];
          else luma_cur_r[row&15][col&15] <= i_wr_line[k];
        end
      end else begin
        for (int k = 0; k < 4; k++) begin
          row = line_row(i_wr_addr, k);
          col = line_col(i_wr_addr, k);
          if (i_wr_addr.plane == PLANE_CB) begin
            if (row < 0) cb_top_r[(row+2)&1][col&7] <= i_wr_line[k+2];
            else if (col < 0) cb_prev_r[row&7][(col+8)&7] <= i_wr_line[k+2];
            else cb_cur_r[row&7][col&7] <= i_wr_line[k+2];
          end else begin
            if (row < 0) cr_top_r[(row+2)&1][col&7] <= i_wr_line[k+2];
            else if (col < 0) cr_prev_r[row&7][(col+8)&7] <= i_wr_line[k+2];
            else cr_cur_r[row&7][col&7] <= i_wr_line[k+2];
          end
        end
      end
    end

    if (i_shift) begin
      luma_prev_r <= luma_cur_r;
      cb_prev_r   <= cb_cur_r;
      cr_prev_r   <= cr_cur_r;
    end
  end

  // Read one output row
  always_comb begin
    o_out_data = '0;
    if (i_out_top) begin
      for (int j = 0; j < 16; j++) begin
        if (i_out_row < ROW_SEL_W'(4)) o_out_data[j] = luma_top_r[i_out_row[1:0]][j];
      end
      for (int j = 0; j < 8; j++) begin
        if (i_out_row >= ROW_SEL_W'(4)) begin
          o_out_data[2*j]   = cb_top_r[i_out_row[0]][j];
          o_out_data[2*j+1] = cr_top_r[i_out_row[0]][j];
        end
      end
    end else begin
      for (int j = 0; j < 16; j++) begin
        if (i_out_row < ROW_SEL_W'(16)) o_out_data[j] = luma_prev_r[i_out_row[3:0]][j];
      end
      for (int j = 0; j < 8; j++) begin
        if (i_out_row >= ROW_SEL_W'(16)) begin
          o_out_data[2*j]   = cb_prev_r[i_out_row[2:0]][j];
          o_out_data[2*j+1] = cr_prev_r[i_out_row[2:0]][j];
        end
      end
    end
  end

endmodule
