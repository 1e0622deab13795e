// Chroma window
// Shared struct ports and wide intermediates are used in part, so unused bits are waived.
/* verilator lint_off UNUSEDSIGNAL */
module pv_win_chroma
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
    input  logic         [           2:0] i_wr_row,
    input  logic         [AXI_DATA_W-1:0] i_wr_data,
    // Read for the S3 macroblock
    input  pv_win_req_t                   i_cwin_req,
    input  mb_idx_t                       i_cwin_mb,
    input  mb_col_t                       i_cwin_col,
    input  mb_row_t                       i_cwin_row,
    output pv_cwin_rsp_t                  o_cwin_rsp
);

  localparam int unsigned CHROMA_ROWS = WIN_ROWS / 2;
  localparam int unsigned REF_DEPTH = (WIN_COLS / 2) * CHROMA_ROWS;
  localparam int unsigned DEPTH = NUM_REFS * REF_DEPTH;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned POS_W = 14;

  typedef logic signed [POS_W-1:0] pos_t;
  typedef logic [AXI_DATA_W-1:0] line_t;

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

  function automatic logic [ADDR_W-1:0] chroma_addr(logic ref_sel, logic [2:0] pair,
                                                    logic [5:0] row);
    logic [ADDR_W-1:0] base;
    base = ref_sel ? ADDR_W'(REF_DEPTH) : '0;
    return base + ADDR_W'({pair, 6'b000000}) - ADDR_W'({pair, 3'b000}) + ADDR_W'(row);
  endfunction

  pos_t bottom;
  pos_t last_col;

  assign bottom   = pos_t'({i_mb_rows, 3'b000}) - pos_t'(1);
  assign last_col = pos_t'(i_mb_cols) - pos_t'(1);

  // Map the two columns to the parity banks
  logic               rd_en;
  logic  [ADDR_W-1:0] rd_addr[2];
  logic               parity [2];
  edge_e              edges  [2];

  assign rd_en = i_cwin_req.valid;

  always_comb begin
    pos_t row;
    logic [3:0] slot[2];
    row = clamp(pos_t'(i_cwin_req.y), bottom) - (pos_t'({i_cwin_row, 3'b000}) - pos_t'(24));
    for (int h = 0; h < 2; h++) begin
      pos_t column;
      column = (pos_t'(i_cwin_req.x) >>> 3) + pos_t'(h);
      slot[h] = 4'(i_cwin_mb) + 4'(clamp(column, last_col)) - 4'(i_cwin_col);
      parity[h] = slot[h][0];
      edges[h] = (column < 0) ? EDGE_LEFT : (column > last_col) ? EDGE_RIGHT : EDGE_NONE;
    end
    for (int p = 0; p < 2; p++) begin
      logic [3:0] chosen;
      chosen = (slot[0][0] == 1'(p)) ? slot[0] : slot[1];
      rd_addr[p] = chroma_addr(i_cwin_req.ref_sel, chosen[3:1], row[5:0]);
    end
  end

  // Chroma RAMs by column parity
  logic  [ADDR_W-1:0] wr_addr;
  line_t              rd_data [2];

  assign wr_addr = chroma_addr(i_wr_ref, i_wr_slot[3:1], {i_wr_tile, i_wr_row});

  for (genvar p = 0; p < 2; p++) begin : g_bank
    pv_ram_1r1w #(
        .WIDTH(AXI_DATA_W),
        .DEPTH(DEPTH)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (i_wr_valid && (i_wr_slot[0] == 1'(p))),
        .i_wr_addr(wr_addr),
        .i_wr_data(i_wr_data),
        .i_rd_en  (rd_en),
        .i_rd_addr(rd_addr[p]),
        .o_rd_data(rd_data[p])
    );
  end

  // Register the routing for the RAM output
  logic  valid_r;
  logic  parity_r[2];
  edge_e edges_r [2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_cwin_req.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cwin_req.valid) begin
      parity_r <= parity;
      edges_r  <= edges;
    end
  end

  // Split pairs into Cb and Cr and replicate edges
  pv_cwin_rsp_t rsp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r.valid <= 1'b0;
    end else begin
      rsp_r.valid <= valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r) begin
      for (int h = 0; h < 2; h++) begin
        line_t line;
        line = rd_data[parity_r[h]];
        for (int j = 0; j < 8; j++) begin
          int pair;
          case (edges_r[h])
            EDGE_LEFT: pair = 0;
            EDGE_RIGHT: pair = 7;
            default: pair = j;
          endcase
          rsp_r.cb[8*h+j] <= line[16*pair+:PIX_W];
          rsp_r.cr[8*h+j] <= line[16*pair+8+:PIX_W];
        end
      end
    end
  end

  assign o_cwin_rsp = rsp_r;

endmodule
/* verilator lint_on UNUSEDSIGNAL */
