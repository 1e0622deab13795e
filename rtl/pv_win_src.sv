// Source macroblock store
// Shared struct ports and wide intermediates are used in part, so unused bits are waived.
/* verilator lint_off UNUSEDSIGNAL */
module pv_win_src
  import pv_pkg::*;
#(
    localparam int unsigned NUM_PORTS = 4
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  pv_cfg_t                      i_cfg,
    // Lines landing, one macroblock row of 16 bytes per beat
    input  logic                         i_wr_valid,
    input  logic        [           3:0] i_wr_slot,
    input  logic        [           4:0] i_wr_entry,
    input  logic        [AXI_DATA_W-1:0] i_wr_data,
    // Reads by stage: S1, S2, S3 intra, S3 transform
    input  pv_src_req_t                  i_req     [NUM_PORTS],
    input  mb_idx_t                      i_req_mb  [NUM_PORTS],
    input  mb_col_t                      i_req_col [NUM_PORTS],
    input  mb_row_t                      i_req_row [NUM_PORTS],
    output pv_src_rsp_t                  o_rsp     [NUM_PORTS]
);

  localparam int unsigned BANKS = 4;
  localparam int unsigned ENTRIES = 24;
  localparam int unsigned DEPTH = (16 / BANKS) * ENTRIES;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned COPY_PORT = NUM_PORTS - 1;

  typedef logic [AXI_DATA_W-1:0] line_t;

  function automatic logic [ADDR_W-1:0] src_addr(logic [1:0] group, logic [4:0] entry);
    return ADDR_W'({group, 4'b0000}) + ADDR_W'({group, 3'b000}) + ADDR_W'(entry);
  endfunction

  // Last visible row and column inside the bottom and right macroblocks
  logic [3:0] last_luma_row;
  logic [2:0] last_chroma_row;
  logic [3:0] last_luma_col;
  logic [2:0] last_chroma_pair;

  assign last_luma_row = 4'd15 - {i_cfg.crop_bottom, 1'b0};
  assign last_chroma_row = 3'd7 - i_cfg.crop_bottom;
  assign last_luma_col = 4'd15 - {i_cfg.crop_right, 1'b0};
  assign last_chroma_pair = 3'd7 - i_cfg.crop_right;

  // Entry and limits per port
  logic [ADDR_W-1:0] port_addr [NUM_PORTS];
  logic [       3:0] port_limit[NUM_PORTS];

  always_comb begin
    for (int n = 0; n < NUM_PORTS; n++) begin
      logic bottom;
      logic right;
      logic [4:0] entry;
      bottom = (i_req_row[n] == i_cfg.mb_rows - 1'b1);
      right  = (i_req_col[n] == i_cfg.mb_cols - 1'b1);
      if (i_req[n].chroma) begin
        entry = 5'd16 + 5'((bottom && i_req[n].row[2:0] > last_chroma_row) ?
                           last_chroma_row : i_req[n].row[2:0]);
        port_limit[n] = right ? 4'(last_chroma_pair) : 4'd7;
      end else begin
        entry = 5'((bottom && i_req[n].row > last_luma_row) ? last_luma_row : i_req[n].row);
        port_limit[n] = right ? last_luma_col : 4'd15;
      end
      port_addr[n] = src_addr(i_req_mb[n][3:2], entry);
    end
  end

  // Stages hold distinct macroblocks, so each bank serves at most one of the first three ports.
  // The S3 transform port reads a second copy because it shares its macroblock with S3 intra.
  logic [ADDR_W-1:0] bank_addr[BANKS];
  logic              bank_en  [BANKS];

  always_comb begin
    for (int q = 0; q < BANKS; q++) begin
      bank_addr[q] = '0;
      bank_en[q]   = 1'b0;
      for (int n = 0; n < COPY_PORT; n++) begin
        if (i_req[n].valid && i_req_mb[n][1:0] == 2'(q)) begin
          bank_addr[q] = port_addr[n];
          bank_en[q]   = 1'b1;
        end
      end
    end
  end

  // Source RAMs, two copies of each bank
  logic  [ADDR_W-1:0] wr_addr;
  line_t              rd_data [2][BANKS];

  assign wr_addr = src_addr(i_wr_slot[3:2], i_wr_entry);

  for (genvar c = 0; c < 2; c++) begin : g_copy
    for (genvar q = 0; q < BANKS; q++) begin : g_bank
      pv_ram_1r1w #(
          .WIDTH(AXI_DATA_W),
          .DEPTH(DEPTH)
      ) u_ram (
          .i_clk(i_clk),
          .i_wr_en(i_wr_valid && (i_wr_slot[1:0] == 2'(q))),
          .i_wr_addr(wr_addr),
          .i_wr_data(i_wr_data),
          .i_rd_en  ((c == 0) ? bank_en[q] : (i_req[COPY_PORT].valid &&
                                           i_req_mb[COPY_PORT][1:0] == 2'(q))),
          .i_rd_addr((c == 0) ? bank_addr[q] : port_addr[COPY_PORT]),
          .o_rd_data(rd_data[c][q])
      );
    end
  end

  // Register routing for the RAM output
  logic       valid_r [NUM_PORTS];
  logic [1:0] bank_r  [NUM_PORTS];
  logic       chroma_r[NUM_PORTS];
  logic [3:0] limit_r [NUM_PORTS];

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < NUM_PORTS; n++) begin
      if (!i_rst_n) valid_r[n] <= 1'b0;
      else valid_r[n] <= i_req[n].valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < NUM_PORTS; n++) begin
      if (i_req[n].valid) begin
        bank_r[n]   <= i_req_mb[n][1:0];
        chroma_r[n] <= i_req[n].chroma;
        limit_r[n]  <= port_limit[n];
      end
    end
  end

  // Replicate the last visible column
  pv_src_rsp_t rsp_r[NUM_PORTS];

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < NUM_PORTS; n++) begin
      if (!i_rst_n) rsp_r[n].valid <= 1'b0;
      else rsp_r[n].valid <= valid_r[n];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < NUM_PORTS; n++) begin
      if (valid_r[n]) begin
        line_t line;
        line = rd_data[(n==COPY_PORT)?1 : 0][bank_r[n]];
        for (int j = 0; j < 16; j++) begin
          int source;
          if (chroma_r[n])
            source = 2 * ((j / 2 > int'(limit_r[n])) ? int'(limit_r[n]) : j / 2) + j % 2;
          else source = (j > int'(limit_r[n])) ? int'(limit_r[n]) : j;
          rsp_r[n].pix[j] <= line[PIX_W*source+:PIX_W];
        end
      end
    end
  end

  assign o_rsp = rsp_r;

endmodule
/* verilator lint_on UNUSEDSIGNAL */
