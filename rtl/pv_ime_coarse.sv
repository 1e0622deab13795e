// Coarse decimated full search
module pv_ime_coarse
  import pv_pkg::*;
#(
    // A layout run can narrow the engine to fewer candidates a cycle
    parameter int unsigned LANES = 16
) (
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    input  logic                                             i_start,
    input  logic                                             i_two_refs,
    input  logic         [         5:0]                      i_range_x,
    input  logic         [         4:0]                      i_range_y,
    input  mb_col_t                                          i_mb_col,
    input  mb_row_t                                          i_mb_row,
    output pv_win_req_t                                      o_dwin_req,
    input  pv_dwin_rsp_t                                     i_dwin_rsp,
    output logic         [   LANES-1:0][7:0][7:0][PIX_W-1:0] o_ref,
    input  logic         [   LANES-1:0][7:0][7:0][PIX_W-1:0] i_diff,
    output imv_t         [NUM_REFS-1:0][1:0]                 o_center,
    output logic                                             o_done
);

  localparam int unsigned GROUPS = 3;
  localparam int unsigned ARRAY_ROWS = 8;
  localparam int unsigned ARRAY_COLS = GROUPS * LANES + 7;
  localparam int unsigned FILL_READS = 2 * (ARRAY_ROWS - 1);
  localparam int unsigned PASS_WIDTH = GROUPS * LANES;
  localparam int unsigned ROWSUM_W = 11;
  localparam int unsigned CCOST_W = 14;
  localparam int unsigned KEY_W = CCOST_W + 6 + 7;
  localparam int signed DX_BIAS = 46;
  localparam int signed DY_BIAS = 22;

  typedef logic [KEY_W-1:0] key_t;

  typedef struct packed {
    key_t first;
    key_t second;
  } pair_t;

  typedef enum logic [1:0] {
    SEQ_IDLE,
    SEQ_PROLOGUE,
    SEQ_RUN
  } seq_e;

  typedef struct packed {
    logic valid;
    logic half;
    logic arr;
    logic [2:0] shift;
    logic eval;
    logic last;
    logic [1:0] inst;
    logic [5:0] step;
  } tag_t;

  typedef struct packed {
    logic ref_sel;
    logic signed [7:0] base_dx;
    logic signed [7:0] lo_dx;
    logic signed [7:0] hi_dx;
  } inst_t;

  // Place an instance, references outer and passes inner.
  // A second pass is anchored at +range so that its reads stay inside the
  // window, and the candidates the first pass already covered are masked.
  function automatic inst_t inst_info(input logic [1:0] inst, input logic two_pass,
                                      input logic [5:0] range_x);
    inst_t info;
    logic  pass;
    info = '0;
    pass = two_pass & inst[0];
    info.ref_sel = two_pass ? inst[1] : inst[0];
    if (!pass) begin
      info.base_dx = -$signed({2'b0, range_x});
      info.lo_dx   = -$signed({2'b0, range_x});
      info.hi_dx   = two_pass ? 8'sd47 - $signed({2'b0, range_x}) : $signed({2'b0, range_x});
    end else begin
      info.base_dx = $signed({2'b0, range_x}) - 8'sd47;
      info.lo_dx   = 8'sd48 - $signed({2'b0, range_x});
      info.hi_dx   = $signed({2'b0, range_x});
    end
    return info;
  endfunction

  function automatic pair_t merge_pair(input pair_t a, input pair_t b);
    pair_t out;
    if (a.first < b.first) begin
      out.first  = a.first;
      out.second = (a.second < b.first) ? a.second : b.first;
    end else begin
      out.first  = b.first;
      out.second = (b.second < a.first) ? b.second : a.first;
    end
    return out;
  endfunction

  // Hold the slot settings
  logic [5:0] range_x_r;
  logic [4:0] range_y_r;
  logic two_refs_r;
  mb_col_t mb_col_r;
  mb_row_t mb_row_r;
  logic two_pass;
  logic [1:0] last_inst;
  logic [5:0] num_dy;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      range_x_r  <= i_range_x;
      range_y_r  <= i_range_y;
      two_refs_r <= i_two_refs;
      mb_col_r   <= i_mb_col;
      mb_row_r   <= i_mb_row;
    end
  end

  assign two_pass = range_x_r >= 6'(PASS_WIDTH / 2);
  assign last_inst = {two_refs_r & two_pass, two_refs_r | two_pass};
  assign num_dy = {range_y_r, 1'b1};

  // Step through the prologue and run reads.
  // A run step reads both halves of one row in slots 0 and 1 and spends
  // slot 2 on a fill row of the next instance, so only the first instance
  // waits for its seven fill rows.
  seq_e seq_r;
  logic [3:0] prologue_r;
  logic [1:0] inst_r;
  logic [5:0] step_r;
  logic [1:0] slot_r;
  logic inst_last;
  logic [5:0] step_count;

  assign inst_last  = inst_r == last_inst;
  assign step_count = (inst_last || num_dy >= 6'(FILL_READS)) ? num_dy : 6'(FILL_READS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r <= SEQ_IDLE;
      prologue_r <= '0;
      inst_r <= '0;
      step_r <= '0;
      slot_r <= '0;
    end else begin
      case (seq_r)
        SEQ_IDLE: begin
          prologue_r <= '0;
          inst_r <= '0;
          step_r <= '0;
          slot_r <= '0;
          if (i_start) seq_r <= SEQ_PROLOGUE;
        end
        SEQ_PROLOGUE: begin
          prologue_r <= prologue_r + 4'd1;
          if (prologue_r == 4'(FILL_READS - 1)) seq_r <= SEQ_RUN;
        end
        default: begin
          slot_r <= (slot_r == 2'd2) ? 2'd0 : slot_r + 2'd1;
          if (slot_r == 2'd2) begin
            step_r <= step_r + 6'd1;
            if (step_r == step_count - 6'd1) begin
              step_r <= '0;
              inst_r <= inst_r + 2'd1;
              if (inst_last) seq_r <= SEQ_IDLE;
            end
          end
        end
      endcase
    end
  end

  // Choose this cycle's read
  logic rd_fill;
  logic rd_valid;
  logic rd_half;
  logic [1:0] rd_inst;
  logic [5:0] rd_row;
  // The candidate bounds of an instance are only needed by the engine
  /* verilator lint_off UNUSEDSIGNAL */
  inst_t rd_info;
  /* verilator lint_on UNUSEDSIGNAL */
  tag_t rd_tag;

  always_comb begin
    rd_valid = 1'b0;
    rd_fill  = 1'b0;
    rd_half  = 1'b0;
    rd_inst  = inst_r;
    rd_row   = '0;
    if (seq_r == SEQ_PROLOGUE) begin
      rd_valid = 1'b1;
      rd_fill  = 1'b1;
      rd_half  = prologue_r[0];
      rd_row   = 6'(prologue_r[3:1]);
    end else if (seq_r == SEQ_RUN) begin
      if (slot_r == 2'd2) begin
        rd_valid = !inst_last && step_r < 6'(FILL_READS);
        rd_fill  = 1'b1;
        rd_inst  = inst_r + 2'd1;
        rd_half  = step_r[0];
        rd_row   = 6'(step_r[3:1]);
      end else begin
        rd_valid = step_r < num_dy;
        rd_half  = slot_r[0];
        rd_row   = step_r + 6'(ARRAY_ROWS - 1);
      end
    end
    rd_info = inst_info(rd_inst, two_pass, range_x_r);

    rd_tag = '0;
    rd_tag.valid = rd_valid;
    rd_tag.half = rd_half;
    rd_tag.arr = rd_inst[0];
    rd_tag.shift = rd_info.base_dx[2:0];
    rd_tag.eval = rd_valid && !rd_fill && rd_half;
    rd_tag.last = inst_last && step_r == num_dy - 6'd1;
    rd_tag.inst = rd_inst;
    rd_tag.step = step_r;
  end

  // Register the request and its tag
  pv_win_req_t dwin_req_r;
  tag_t [DWIN_LATENCY:0] tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dwin_req_r <= '0;
      tag_r <= '0;
    end else begin
      dwin_req_r <= '0;
      dwin_req_r.valid <= rd_valid;
      dwin_req_r.ref_sel <= rd_info.ref_sel;
      dwin_req_r.x <= coord_t'({mb_col_r, 3'b000}) + coord_t'($signed(
          {rd_info.base_dx[7:3], 3'b000}
      )) + coord_t'({rd_half, 5'b00000});
      dwin_req_r.y <= coord_t'({mb_row_r, 3'b000}) - coord_t'(range_y_r) + coord_t'(rd_row);
      tag_r[0] <= rd_tag;
      for (int i = 1; i <= DWIN_LATENCY; i++) tag_r[i] <= tag_r[i-1];
    end
  end

  assign o_dwin_req = dwin_req_r;

  // Land rows into the reference arrays.
  // The two arrays are separate registers because Yosys would infer one
  // array of both as a memory over the flow's 4,096-bit limit.
  tag_t land;
  logic [PIX_W-1:0] stage_r[2][32];
  logic [PIX_W-1:0] array0_r[ARRAY_ROWS][ARRAY_COLS];
  logic [PIX_W-1:0] array1_r[ARRAY_ROWS][ARRAY_COLS];
  logic [PIX_W-1:0] row_wide[64];
  logic [PIX_W-1:0] row_new[ARRAY_COLS];

  assign land = tag_r[DWIN_LATENCY];

  always_comb begin
    for (int j = 0; j < 32; j++) begin
      row_wide[j] = stage_r[land.arr][j];
      row_wide[j+32] = i_dwin_rsp.pix[j];
    end
    for (int k = 0; k < ARRAY_COLS; k++) row_new[k] = row_wide[32'(land.shift)+k];
  end

  always_ff @(posedge i_clk) begin
    if (land.valid && !land.half) begin
      for (int j = 0; j < 32; j++) stage_r[land.arr][j] <= i_dwin_rsp.pix[j];
    end
  end

  always_ff @(posedge i_clk) begin
    if (land.valid && land.half && !land.arr) begin
      for (int r = 0; r < ARRAY_ROWS - 1; r++) array0_r[r] <= array0_r[r+1];
      array0_r[ARRAY_ROWS-1] <= row_new;
    end
  end

  always_ff @(posedge i_clk) begin
    if (land.valid && land.half && land.arr) begin
      for (int r = 0; r < ARRAY_ROWS - 1; r++) array1_r[r] <= array1_r[r+1];
      array1_r[ARRAY_ROWS-1] <= row_new;
    end
  end

  // Run three groups on each new row
  logic eng_valid_r;
  logic [1:0] eng_group_r;
  logic [1:0] eng_inst_r;
  logic [5:0] eng_step_r;
  logic eng_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eng_valid_r <= 1'b0;
      eng_group_r <= '0;
      eng_inst_r  <= '0;
      eng_step_r  <= '0;
      eng_last_r  <= 1'b0;
    end else if (land.valid && land.eval) begin
      eng_valid_r <= 1'b1;
      eng_group_r <= '0;
      eng_inst_r  <= land.inst;
      eng_step_r  <= land.step;
      eng_last_r  <= land.last;
    end else if (eng_valid_r) begin
      eng_group_r <= eng_group_r + 2'd1;
      if (eng_group_r == 2'(GROUPS - 1)) eng_valid_r <= 1'b0;
    end
  end

  // Present 16 candidates to the difference units
  logic [PIX_W-1:0] operand[ARRAY_ROWS][LANES+7];

  always_comb begin
    for (int y = 0; y < ARRAY_ROWS; y++) begin
      for (int k = 0; k < LANES + 7; k++) begin
        operand[y][k] = eng_inst_r[0] ? array1_r[y][32'(eng_group_r)*LANES+k]
                                      : array0_r[y][32'(eng_group_r)*LANES+k];
      end
    end
    for (int l = 0; l < LANES; l++) begin
      for (int y = 0; y < ARRAY_ROWS; y++) begin
        for (int x = 0; x < 8; x++) o_ref[l][y][x] = operand[y][l+x];
      end
    end
  end

  // Sum the differences by row
  logic [LANES-1:0][ARRAY_ROWS-1:0][ROWSUM_W-1:0] rowsum_nxt;
  logic [LANES-1:0][ARRAY_ROWS-1:0][ROWSUM_W-1:0] rowsum_r;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int y = 0; y < ARRAY_ROWS; y++) begin
        rowsum_nxt[l][y] = '0;
        for (int x = 0; x < 8; x++) rowsum_nxt[l][y] += ROWSUM_W'(i_diff[l][y][x]);
      end
    end
  end

  inst_t eng_info;
  logic e1_valid_r;
  logic e1_last_r;
  logic e1_ref_r;
  logic signed [7:0] e1_dx_r;
  logic signed [7:0] e1_lo_r;
  logic signed [7:0] e1_hi_r;
  logic [5:0] e1_dy_r;

  assign eng_info = inst_info(eng_inst_r, two_pass, range_x_r);

  always_ff @(posedge i_clk) begin
    rowsum_r <= rowsum_nxt;
    e1_dx_r  <= eng_info.base_dx + 8'(32'(eng_group_r) * LANES);
    e1_lo_r  <= eng_info.lo_dx;
    e1_hi_r  <= eng_info.hi_dx;
    e1_ref_r <= eng_info.ref_sel;
    e1_dy_r  <= eng_step_r + 6'(DY_BIAS) - 6'(range_y_r);
  end

  // Form candidate keys
  key_t [LANES-1:0] key_nxt;
  key_t [LANES-1:0] key_r;
  logic e2_valid_r;
  logic e2_last_r;
  logic e2_ref_r;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      automatic logic signed [7:0] dx = e1_dx_r + 8'(l);
      automatic logic [CCOST_W-1:0] cost = '0;
      for (int y = 0; y < ARRAY_ROWS; y++) cost += CCOST_W'(rowsum_r[l][y]);
      key_nxt[l] = {cost, e1_dy_r, 7'(dx + 8'(DX_BIAS))};
      if (dx < e1_lo_r || dx > e1_hi_r) key_nxt[l] = '1;
    end
  end

  always_ff @(posedge i_clk) key_r <= key_nxt;

  // Pick the best two of sixteen in two stages
  pair_t [3:0] quad_nxt;
  pair_t [3:0] quad_r;
  pair_t top_nxt;
  pair_t top_r;
  logic e3_valid_r;
  logic e3_last_r;
  logic e3_ref_r;
  logic e4_valid_r;
  logic e4_last_r;
  logic e4_ref_r;

  // Give the lanes of a narrowed layout build the worst key
  key_t [15:0] pick_key;

  always_comb begin
    pick_key = '1;
    pick_key[LANES-1:0] = key_r;
  end

  always_comb begin
    pair_t leaf[8];
    pair_t mid [2];
    for (int i = 0; i < 8; i++) begin
      leaf[i].first  = (pick_key[2*i] < pick_key[2*i+1]) ? pick_key[2*i] : pick_key[2*i+1];
      leaf[i].second = (pick_key[2*i] < pick_key[2*i+1]) ? pick_key[2*i+1] : pick_key[2*i];
    end
    for (int i = 0; i < 4; i++) quad_nxt[i] = merge_pair(leaf[2*i], leaf[2*i+1]);
    mid[0]  = merge_pair(quad_r[0], quad_r[1]);
    mid[1]  = merge_pair(quad_r[2], quad_r[3]);
    top_nxt = merge_pair(mid[0], mid[1]);
  end

  always_ff @(posedge i_clk) begin
    quad_r <= quad_nxt;
    top_r  <= top_nxt;
  end

  // Carry valid and last flags down the pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e1_valid_r <= 1'b0;
      e2_valid_r <= 1'b0;
      e3_valid_r <= 1'b0;
      e4_valid_r <= 1'b0;
      e1_last_r  <= 1'b0;
      e2_last_r  <= 1'b0;
      e3_last_r  <= 1'b0;
      e4_last_r  <= 1'b0;
    end else begin
      e1_valid_r <= eng_valid_r;
      e2_valid_r <= e1_valid_r;
      e3_valid_r <= e2_valid_r;
      e4_valid_r <= e3_valid_r;
      e1_last_r  <= eng_valid_r && eng_last_r && eng_group_r == 2'(GROUPS - 1);
      e2_last_r  <= e1_last_r;
      e3_last_r  <= e2_last_r;
      e4_last_r  <= e3_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    e2_ref_r <= e1_ref_r;
    e3_ref_r <= e2_ref_r;
    e4_ref_r <= e3_ref_r;
  end

  // Keep the best two per reference
  pair_t best_r [NUM_REFS];
  logic  done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
    end else begin
      done_r <= e4_valid_r && e4_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      for (int r = 0; r < NUM_REFS; r++) best_r[r] <= '1;
    end else if (e4_valid_r) begin
      best_r[e4_ref_r] <= merge_pair(best_r[e4_ref_r], top_r);
    end
  end

  // Convert the winners to whole-sample centers
  always_comb begin
    for (int r = 0; r < NUM_REFS; r++) begin
      o_center[r][0].x = IMV_W'({best_r[r].first[6:0], 1'b0}) - IMV_W'(2 * DX_BIAS);
      o_center[r][0].y = IMV_W'({best_r[r].first[12:7], 1'b0}) - IMV_W'(2 * DY_BIAS);
      o_center[r][1].x = IMV_W'({best_r[r].second[6:0], 1'b0}) - IMV_W'(2 * DX_BIAS);
      o_center[r][1].y = IMV_W'({best_r[r].second[12:7], 1'b0}) - IMV_W'(2 * DY_BIAS);
    end
  end

  assign o_done = done_r;

`ifndef SYNTHESIS
  // Check response timing and engine spacing
  a_dwin_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dwin_rsp.valid == land.valid);
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> seq_r == SEQ_IDLE);
  a_engine_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    land.valid && land.eval |-> !eng_valid_r || eng_group_r == 2'(GROUPS - 1));
`endif

endmodule
