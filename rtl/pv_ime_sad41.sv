// 41-partition SAD tree
module pv_ime_sad41
  import pv_pkg::*;
#(
    localparam int unsigned SAD_W = 16
) (
    input  logic                                       i_clk,
    input  logic [         15:0][     15:0][PIX_W-1:0] i_diff,
    output logic [NUM_PARTS-1:0][SAD_W-1:0]            o_sad
);

  localparam int unsigned ROW4_W = 10;
  localparam int unsigned SAD4_W = 12;

  logic [15:0][3:0][ROW4_W-1:0] row4_nxt;
  logic [15:0][3:0][ROW4_W-1:0] row4_r;
  logic [15:0][SAD4_W-1:0] sad4;
  logic [NUM_PARTS-1:0][SAD_W-1:0] small_nxt;
  logic [NUM_PARTS-1:0][SAD_W-1:0] small_r;
  logic [3:0][SAD_W-1:0] sad8;
  logic [NUM_PARTS-1:0][SAD_W-1:0] sad_nxt;
  logic [NUM_PARTS-1:0][SAD_W-1:0] sad_r;

  // Sum absolute differences along 4-sample rows
  always_comb begin
    for (int row = 0; row < 16; row++) begin
      for (int blk = 0; blk < 4; blk++) begin
        row4_nxt[row][blk] = '0;
        for (int x = 0; x < 4; x++) row4_nxt[row][blk] += ROW4_W'(i_diff[row][4*blk+x]);
      end
    end
  end

  always_ff @(posedge i_clk) row4_r <= row4_nxt;

  // Add up 4x4, 8x4 and 4x8 blocks
  always_comb begin
    for (int b = 0; b < 16; b++) begin
      sad4[b] = '0;
      for (int y = 0; y < 4; y++) sad4[b] += SAD4_W'(row4_r[4*(b/4)+y][b%4]);
    end
    small_nxt = '0;
    for (int b = 0; b < 16; b++) small_nxt[25+b] = SAD_W'(sad4[b]);
    for (int q = 0; q < 4; q++) begin
      automatic int b0 = 8 * (q / 2) + 2 * (q % 2);
      small_nxt[9+2*q]  = SAD_W'(sad4[b0]) + SAD_W'(sad4[b0+1]);
      small_nxt[10+2*q] = SAD_W'(sad4[b0+4]) + SAD_W'(sad4[b0+5]);
      small_nxt[17+2*q] = SAD_W'(sad4[b0]) + SAD_W'(sad4[b0+4]);
      small_nxt[18+2*q] = SAD_W'(sad4[b0+1]) + SAD_W'(sad4[b0+5]);
    end
  end

  always_ff @(posedge i_clk) small_r <= small_nxt;

  // Build 8x8 and larger from 8x4 pairs
  always_comb begin
    sad_nxt = small_r;
    for (int q = 0; q < 4; q++) begin
      sad8[q] = small_r[9+2*q] + small_r[10+2*q];
      sad_nxt[5+q] = sad8[q];
    end
    sad_nxt[1] = sad8[0] + sad8[1];
    sad_nxt[2] = sad8[2] + sad8[3];
    sad_nxt[3] = sad8[0] + sad8[2];
    sad_nxt[4] = sad8[1] + sad8[3];
    sad_nxt[0] = sad_nxt[1] + sad_nxt[2];
  end

  always_ff @(posedge i_clk) sad_r <= sad_nxt;

  assign o_sad = sad_r;

endmodule
