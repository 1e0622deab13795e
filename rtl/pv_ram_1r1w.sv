// One-read one-write RAM wrapper
module pv_ram_1r1w #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);

  // Keep arrays up to this size in flops
  localparam int unsigned FLOP_MAX_BITS = 4096;

  // Take macro areas from the liberty, in 0.001 um2
  localparam int unsigned AREA_128X64 = 275188;
  localparam int unsigned AREA_64X64 = 229324;
  localparam int unsigned AREA_32X46 = 82413;

  function automatic int unsigned tiled_area(int unsigned macro_depth, int unsigned macro_width,
                                             int unsigned macro_area);
    return ((DEPTH + macro_depth - 1) / macro_depth) * ((WIDTH + macro_width - 1) / macro_width) *
        macro_area;
  endfunction

  // Pick the macro with the smallest tiled area
  localparam int unsigned TILED_128X64 = tiled_area(128, 64, AREA_128X64);
  localparam int unsigned TILED_64X64 = tiled_area(64, 64, AREA_64X64);
  localparam int unsigned TILED_32X46 = tiled_area(32, 46, AREA_32X46);
  localparam int unsigned MACRO_DEPTH =
      (TILED_32X46 < TILED_64X64 && TILED_32X46 < TILED_128X64) ? 32 :
      (TILED_64X64 < TILED_128X64) ? 64 : 128;
  localparam int unsigned MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
  localparam int unsigned ROW_W = $clog2(MACRO_DEPTH);
  localparam int unsigned BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned WORD_W = COLUMNS * MACRO_WIDTH;

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    // Write
    always_ff @(posedge i_clk) begin
      if (i_wr_en) mem[i_wr_addr] <= i_wr_data;
    end

    // Read, old data on a same-address collision
    always_ff @(posedge i_clk) begin
      if (i_rd_en) rd_data_r <= mem[i_rd_addr];
    end

    assign o_rd_data = rd_data_r;

  end else begin : g_macros
    logic [ ROW_W-1:0] wr_row;
    logic [ ROW_W-1:0] rd_row;
    logic [ BANKS-1:0] wr_bank_en;
    logic [ BANKS-1:0] rd_bank_en;
    logic [ BANKS-1:0] rd_bank_r;
    logic [WORD_W-1:0] wr_word;
    logic [WORD_W-1:0] bank_word  [BANKS];
    logic [ WIDTH-1:0] rd_word;
    logic [ WIDTH-1:0] hold_r;

    // Decode the bank
    if (BANKS > 1) begin : g_banked
      logic [ADDR_W-ROW_W-1:0] wr_bank;
      logic [ADDR_W-ROW_W-1:0] rd_bank;

      assign {wr_bank, wr_row} = i_wr_addr;
      assign {rd_bank, rd_row} = i_rd_addr;

      for (genvar bank = 0; bank < BANKS; bank++) begin : g_decode
        assign wr_bank_en[bank] = i_wr_en && (wr_bank == (ADDR_W - ROW_W)'(bank));
        assign rd_bank_en[bank] = i_rd_en && (rd_bank == (ADDR_W - ROW_W)'(bank));
      end
    end else begin : g_single
      assign wr_row = ROW_W'(i_wr_addr);
      assign rd_row = ROW_W'(i_rd_addr);
      assign wr_bank_en = i_wr_en;
      assign rd_bank_en = i_rd_en;
    end

    assign wr_word = WORD_W'(i_wr_data);

    // Tile banks and columns
    // Both clocks take i_clk and every mask bit is tied high, so a write always covers the
    // whole word. A read and a write of one address in the same cycle return the old word.
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (MACRO_DEPTH == 128) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (rd_bank_en[bank]),
              .raddr_in (rd_row),
              .rdata_out(bank_word[bank][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (wr_bank_en[bank]),
              .waddr_in (wr_row),
              .wdata_in (wr_word[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else if (MACRO_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (rd_bank_en[bank]),
              .raddr_in (rd_row),
              .rdata_out(bank_word[bank][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (wr_bank_en[bank]),
              .waddr_in (wr_row),
              .wdata_in (wr_word[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (i_clk),
              .ren_in   (rd_bank_en[bank]),
              .raddr_in (rd_row),
              .rdata_out(bank_word[bank][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (wr_bank_en[bank]),
              .waddr_in (wr_row),
              .wdata_in (wr_word[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
      end
    end

    // Register the read bank
    always_ff @(posedge i_clk) begin
      rd_bank_r <= rd_bank_en;
    end

    // Select the read bank
    // Unread macro outputs are not defined, so the word of the last read is kept in hold_r
    // and replayed in every cycle after a cycle without a read.
    always_comb begin
      rd_word = (rd_bank_r == '0) ? hold_r : '0;
      for (int bank = 0; bank < BANKS; bank++) begin
        rd_word |= bank_word[bank][WIDTH-1:0] & {WIDTH{rd_bank_r[bank]}};
      end
    end

    always_ff @(posedge i_clk) begin
      if (rd_bank_r != '0) hold_r <= rd_word;
    end

    assign o_rd_data = rd_word;

    // Drop the pad bits of the last column
    if (WORD_W > WIDTH) begin : g_padding
      logic [WORD_W-WIDTH-1:0] unused_bits;

      always_comb begin
        unused_bits = '0;
        for (int bank = 0; bank < BANKS; bank++) begin
          unused_bits |= bank_word[bank][WORD_W-1:WIDTH];
        end
      end
    end
  end

`ifndef SYNTHESIS
  always_ff @(posedge i_clk) begin
    if (i_wr_en) assert (32'(i_wr_addr) < DEPTH);
    if (i_rd_en) assert (32'(i_rd_addr) < DEPTH);
  end
`endif

endmodule
