// Fine full-resolution search
module pv_ime_fine
  import pv_pkg::*;
#(
    localparam int unsigned ENGINES = 4
) (
    input  logic                                                        i_clk,
    input  logic                                                        i_rst_n,
    input  logic                                                        i_start,
    input  logic                                                        i_two_refs,
    input  mb_col_t                                                     i_mb_col,
    input  mb_row_t                                                     i_mb_row,
    input  logic         [         6:0]                                 i_lambda,
    input  imv_t         [NUM_REFS-1:0][          2:0]                  i_center,
    input  mv_t          [NUM_REFS-1:0]                                 i_mvp,
    output pv_win_req_t                                                 o_lwin_req,
    input  pv_lwin_rsp_t                                                i_lwin_rsp,
    output logic         [ ENGINES-1:0][         15:0][15:0][PIX_W-1:0] o_ref,
    input  logic         [ ENGINES-1:0][         15:0][15:0][PIX_W-1:0] i_diff,
    output pv_part_t     [NUM_REFS-1:0][NUM_PARTS-1:0]                  o_part,
    output logic                                                        o_done
);

  localparam int unsigned REGION = 22;
  localparam int unsigned WORK_COLS = REGION + 1;
  localparam int unsigned CENTER_CYCLES = 14;
  localparam int unsigned READS = 4;
  localparam int unsigned SAD_W = 16;
  localparam int unsigned SAD_LATENCY = 3;
  localparam int unsigned DIFF_W = 14;
  localparam int unsigned BITS_W = 6;
  localparam int unsigned MVCOST_W = 13;
  localparam int unsigned KEY_W = COST_W + 2 + 3 + 3;
  localparam int signed WIN_RIGHT = 80;

  typedef logic [KEY_W-1:0] key_t;

  typedef struct packed {
    logic valid;
    logic [1:0] read;
    logic [3:0] shift;
    logic ref_sel;
    logic [1:0] center;
  } rd_tag_t;

  typedef struct packed {
    logic valid;
    logic last;
    logic ref_sel;
    logic [1:0] center;
    logic [2:0] row;
    logic half;
  } eng_tag_t;

  // Count signed Exp-Golomb bits
  function automatic logic [BITS_W-1:0] se_bits(input logic signed [DIFF_W-1:0] value);
    logic [  DIFF_W:0] code;
    logic [BITS_W-2:0] msb;
    code = (value > 0) ? {value, 1'b0} : {1'b0, DIFF_W'(0)} + 1'b1 - {value, 1'b0};
    msb  = '0;
    for (int b = 0; b <= DIFF_W; b++) if (code[b]) msb = (BITS_W - 1)'(b);
    return {msb, 1'b1};
  endfunction

  // Hold the slot settings
  logic two_refs_r;
  mb_col_t mb_col_r;
  mb_row_t mb_row_r;
  logic [6:0] lambda_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      two_refs_r <= i_two_refs;
      mb_col_r   <= i_mb_col;
      mb_row_r   <= i_mb_row;
      lambda_r   <= i_lambda;
    end
  end

  // Issue four reads per center
  logic rd_active_r;
  logic rd_ref_r;
  logic [1:0] rd_center_r;
  logic [3:0] rd_cycle_r;
  logic rd_last;

  assign rd_last = rd_center_r == 2'd2 && rd_ref_r == two_refs_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_active_r <= 1'b0;
      rd_ref_r <= 1'b0;
      rd_center_r <= '0;
      rd_cycle_r <= '0;
    end else if (i_start) begin
      rd_active_r <= 1'b1;
      rd_ref_r <= 1'b0;
      rd_center_r <= '0;
      rd_cycle_r <= '0;
    end else if (rd_active_r) begin
      rd_cycle_r <= rd_cycle_r + 4'd1;
      if (rd_cycle_r == 4'(CENTER_CYCLES - 1)) begin
        rd_cycle_r  <= '0;
        rd_center_r <= (rd_center_r == 2'd2) ? 2'd0 : rd_center_r + 2'd1;
        if (rd_center_r == 2'd2) rd_ref_r <= 1'b1;
        if (rd_last) rd_active_r <= 1'b0;
      end
    end
  end

  // Address the region around the center.
  // At the right window edge the second read falls back onto the first,
  // because the region then fits inside the first read alone.
  imv_t rd_center;
  coord_t region_x;
  coord_t region_y;
  coord_t left_x;
  coord_t right_x;
  coord_t limit_x;
  logic rd_valid;
  rd_tag_t rd_tag;

  always_comb begin
    rd_center = i_center[rd_ref_r][rd_center_r];
    region_x = coord_t'({mb_col_r, 4'b0000}) + coord_t'(rd_center.x) - coord_t'(3);
    region_y = coord_t'({mb_row_r, 4'b0000}) + coord_t'(rd_center.y) - coord_t'(3);
    left_x = {region_x[COORD_W-1:4], 4'b0000};
    limit_x = coord_t'({mb_col_r, 4'b0000}) + coord_t'(WIN_RIGHT);
    right_x = (left_x + coord_t'(16) > limit_x) ? left_x : left_x + coord_t'(16);
    rd_valid = rd_active_r && rd_cycle_r < 4'(READS);
    rd_tag = '0;
    rd_tag.valid = rd_valid;
    rd_tag.read = rd_cycle_r[1:0];
    rd_tag.shift = region_x[3:0];
    rd_tag.ref_sel = rd_ref_r;
    rd_tag.center = rd_center_r;
  end

  pv_win_req_t lwin_req_r;
  rd_tag_t [LWIN_LATENCY:0] rd_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lwin_req_r <= '0;
      rd_tag_r   <= '0;
    end else begin
      lwin_req_r <= '0;
      lwin_req_r.valid <= rd_valid;
      lwin_req_r.ref_sel <= rd_ref_r;
      lwin_req_r.x <= rd_cycle_r[0] ? right_x : left_x;
      lwin_req_r.y <= rd_cycle_r[1] ? region_y + coord_t'(REGION - 16) : region_y;
      rd_tag_r[0] <= rd_tag;
      for (int i = 1; i <= LWIN_LATENCY; i++) rd_tag_r[i] <= rd_tag_r[i-1];
    end
  end

  assign o_lwin_req = lwin_req_r;

  // Land responses into the load region
  rd_tag_t land;
  logic [PIX_W-1:0] load_r[REGION][WORK_COLS];

  assign land = rd_tag_r[LWIN_LATENCY];

  // Align each response row to the load region
  logic [PIX_W-1:0] aligned[16][REGION];
  logic [REGION-1:0] aligned_en;

  always_comb begin
    for (int k = 0; k < REGION; k++) begin
      automatic logic [5:0] col = 6'(land.shift) + 6'(k);
      aligned_en[k] = land.read[0] ? (col >= 6'd32) : (col < 6'd32);
      for (int i = 0; i < 16; i++) begin
        aligned[i][k] = land.read[0] ? i_lwin_rsp.pix[i][5'(col-6'd16)] : i_lwin_rsp.pix[i][col[4:0]];
      end
    end
  end

  // Write rows with fixed indices so the load region stays plain flops
  always_ff @(posedge i_clk) begin
    // Clear the spare column, which only feeds the masked fourth candidate
    if (land.valid) begin
      for (int r = 0; r < REGION; r++) load_r[r][REGION] <= '0;
    end
    if (land.valid && !land.read[1]) begin
      for (int r = 0; r < 16; r++) begin
        for (int k = 0; k < REGION; k++) begin
          if (aligned_en[k]) load_r[r][k] <= aligned[r][k];
        end
      end
    end
    if (land.valid && land.read[1]) begin
      for (int r = REGION - 16; r < REGION; r++) begin
        for (int k = 0; k < REGION; k++) begin
          if (aligned_en[k]) load_r[r][k] <= aligned[r-(REGION-16)][k];
        end
      end
    end
  end

  // Start one center every 14 cycles
  logic copy_r;
  logic copy_last_r;
  logic copy_ref_r;
  logic [1:0] copy_center_r;
  logic eng_valid_r;
  logic eng_last_r;
  logic eng_ref_r;
  logic [1:0] eng_center_r;
  logic [3:0] eng_cycle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_r <= 1'b0;
      copy_last_r <= 1'b0;
      copy_ref_r <= 1'b0;
      copy_center_r <= '0;
    end else begin
      copy_r <= land.valid && land.read == 2'(READS - 1);
      copy_last_r <= land.ref_sel == two_refs_r && land.center == 2'd2;
      copy_ref_r <= land.ref_sel;
      copy_center_r <= land.center;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eng_valid_r <= 1'b0;
      eng_last_r <= 1'b0;
      eng_ref_r <= 1'b0;
      eng_center_r <= '0;
      eng_cycle_r <= '0;
    end else if (copy_r) begin
      eng_valid_r <= 1'b1;
      eng_last_r <= copy_last_r;
      eng_ref_r <= copy_ref_r;
      eng_center_r <= copy_center_r;
      eng_cycle_r <= '0;
    end else if (eng_valid_r) begin
      eng_cycle_r <= eng_cycle_r + 4'd1;
      if (eng_cycle_r == 4'(CENTER_CYCLES - 1)) eng_valid_r <= 1'b0;
    end
  end

  // Shift the work region up one row per candidate row
  logic [PIX_W-1:0] work_r[REGION][WORK_COLS];

  always_ff @(posedge i_clk) begin
    if (copy_r) begin
      work_r <= load_r;
    end else if (eng_valid_r && eng_cycle_r[0]) begin
      for (int i = 0; i < REGION - 1; i++) work_r[i] <= work_r[i+1];
    end
  end

  // Present four candidates to the difference units
  logic [ENGINES-1:0][NUM_PARTS-1:0][SAD_W-1:0] sad;

  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      for (int y = 0; y < 16; y++) begin
        for (int x = 0; x < 16; x++) begin
          o_ref[e][y][x] = work_r[y][(eng_cycle_r[0]?ENGINES : 0)+e+x];
        end
      end
    end
  end

  // Add up the 41 partitions of each candidate
  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    pv_ime_sad41 u_sad41 (
        .i_clk (i_clk),
        .i_diff(i_diff[e]),
        .o_sad (sad[e])
    );
  end

  // Carry candidate tags beside the SAD trees
  eng_tag_t [SAD_LATENCY-1:0] tag_r;
  eng_tag_t eng_tag;

  always_comb begin
    eng_tag = '0;
    eng_tag.valid = eng_valid_r;
    eng_tag.last = eng_last_r && eng_cycle_r == 4'(CENTER_CYCLES - 1);
    eng_tag.ref_sel = eng_ref_r;
    eng_tag.center = eng_center_r;
    eng_tag.row = eng_cycle_r[3:1];
    eng_tag.half = eng_cycle_r[0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_r <= '0;
    end else begin
      tag_r[0] <= eng_tag;
      for (int i = 1; i < SAD_LATENCY; i++) tag_r[i] <= tag_r[i-1];
    end
  end

  // Compute the motion cost one cycle ahead of the SADs
  logic [ENGINES-1:0][MVCOST_W-1:0] mvcost_r;
  // Each stage reads only the tag fields it needs
  /* verilator lint_off UNUSEDSIGNAL */
  eng_tag_t mv_tag;
  eng_tag_t min_tag_r;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mv_tag = tag_r[SAD_LATENCY-2];

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENGINES; e++) begin
      automatic imv_t center = i_center[mv_tag.ref_sel][mv_tag.center];
      automatic mv_t mvp = i_mvp[mv_tag.ref_sel];
      automatic logic signed [DIFF_W-1:0] vx;
      automatic logic signed [DIFF_W-1:0] vy;
      automatic logic [BITS_W-1:0] bits;
      vx   = DIFF_W'(center.x) + DIFF_W'(32'(mv_tag.half) * ENGINES + e) - DIFF_W'(3);
      vy   = DIFF_W'(center.y) + DIFF_W'(mv_tag.row) - DIFF_W'(3);
      bits = se_bits((vx <<< 2) - DIFF_W'(mvp.x)) + se_bits((vy <<< 2) - DIFF_W'(mvp.y));
      mvcost_r[e] <= MVCOST_W'(lambda_r) * MVCOST_W'(bits);
    end
  end

  // Form keys {cost, center, j+3, i+3}
  eng_tag_t key_tag;
  logic [ENGINES-1:0][NUM_PARTS-1:0][KEY_W-1:0] key_r;
  eng_tag_t key_tag_r;

  assign key_tag = tag_r[SAD_LATENCY-1];

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENGINES; e++) begin
      automatic logic [2:0] col = 3'(32'(key_tag.half) * ENGINES + e);
      for (int p = 0; p < NUM_PARTS; p++) begin
        key_r[e][p] <= {
          COST_W'(sad[e][p]) + COST_W'(mvcost_r[e]), key_tag.center, key_tag.row, col
        };
        if (col == 3'd7) key_r[e][p] <= '1;
      end
    end
  end

  // Take the best of four engines per partition
  logic [NUM_PARTS-1:0][KEY_W-1:0] min_r;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      automatic key_t low = (key_r[0][p] < key_r[1][p]) ? key_r[0][p] : key_r[1][p];
      automatic key_t high = (key_r[2][p] < key_r[3][p]) ? key_r[2][p] : key_r[3][p];
      min_r[p] <= (low < high) ? low : high;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      key_tag_r <= '0;
      min_tag_r <= '0;
    end else begin
      key_tag_r <= key_tag;
      min_tag_r <= key_tag_r;
    end
  end

  // Keep the best per reference and partition
  key_t best_r [NUM_REFS][NUM_PARTS];
  logic done_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      for (int r = 0; r < NUM_REFS; r++) begin
        for (int p = 0; p < NUM_PARTS; p++) best_r[r][p] <= '1;
      end
    end else if (min_tag_r.valid) begin
      for (int p = 0; p < NUM_PARTS; p++) begin
        if (min_r[p] < best_r[min_tag_r.ref_sel][p]) best_r[min_tag_r.ref_sel][p] <= min_r[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) done_r <= 1'b0;
    else done_r <= min_tag_r.valid && min_tag_r.last;
  end

  // Decode vectors from the winning keys
  always_comb begin
    for (int r = 0; r < NUM_REFS; r++) begin
      for (int p = 0; p < NUM_PARTS; p++) begin
        automatic key_t key = best_r[r][p];
        automatic logic [1:0] center_sel = key[7:6];
        automatic imv_t center = (center_sel == 2'd3) ? '0 : i_center[r][center_sel];
        o_part[r][p].cost = key[KEY_W-1-:COST_W];
        o_part[r][p].mv.x = center.x + IMV_W'(key[2:0]) - IMV_W'(3);
        o_part[r][p].mv.y = center.y + IMV_W'(key[5:3]) - IMV_W'(3);
      end
    end
  end

  assign o_done = done_r;

`ifndef SYNTHESIS
  // Check response timing and engine spacing; the response bus also carries pv_fme's reads
  a_lwin_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) land.valid |-> i_lwin_rsp.valid);
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> !rd_active_r && !eng_valid_r);
  a_engine_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    copy_r |-> !eng_valid_r || eng_cycle_r == 4'(CENTER_CYCLES - 1));
`endif

endmodule
