// QP map rows
module pv_slot_map
  import pv_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  mb_col_t                      i_mb_cols,
    input  logic                         i_map_en,
    input  logic        [AXI_ADDR_W-1:0] i_map_addr,
    // Slot position
    input  logic                         i_frame_start,
    input  logic                         i_boundary,
    input  slot_num_t                    i_slot_num,
    input  slot_cycle_t                  i_slot_cycle,
    input  slot_cycle_t                  i_slot_last,
    // Macroblock in the prefetch stage, with the start of its slot
    input  logic                         i_pre_start,
    input  logic                         i_pre_valid,
    input  mb_col_t                      i_pre_col,
    input  mb_row_t                      i_pre_row,
    input  mb_idx_t                      i_pre_idx,
    // Macroblock that enters S1 at the next boundary
    input  logic                         i_next_valid,
    input  logic                         i_next_live,
    input  mb_col_t                      i_next_col,
    input  mb_row_t                      i_next_row,
    input  mb_idx_t                      i_next_idx,
    // Memory client
    output pv_rd_req_t                   o_req,
    input  logic                         i_ready,
    // Errors come from pv_mem on its report, not from the beat
    /* verilator lint_off UNUSEDSIGNAL */
    input  pv_rd_beat_t                  i_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    // Offsets at S1 entry and of the S3 candidate, and the landing check
    output map_offset_t                  o_s1_offset,
    output map_offset_t                  o_cand_offset,
    output pv_rd_err_t                   o_late
);

  localparam int unsigned STAGE_LEAD = 2;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned ROW_SHIFT = $clog2(MAP_ROW_BYTES);
  localparam int unsigned COUNT_W = $clog2(MAX_READS_IN_FLIGHT + 1);
  localparam int unsigned BEAT_W = $clog2(MAP_ROW_BYTES / BEAT_BYTES);
  localparam logic signed [7:0] BYTE_LIMIT = 8'(MAP_OFFSET_MAX);
  localparam map_offset_t OFFSET_HIGH = map_offset_t'(MAP_OFFSET_MAX);
  localparam map_offset_t OFFSET_LOW = -OFFSET_HIGH;

  function automatic map_offset_t clamp_offset(input logic signed [7:0] value);
    if (value < -BYTE_LIMIT) return OFFSET_LOW;
    if (value > BYTE_LIMIT) return OFFSET_HIGH;
    return value[MAP_OFFSET_W-1:0];
  endfunction

  logic                          enable_r;
  logic        [ AXI_ADDR_W-1:0] base_r;
  logic        [BURST_LEN_W-1:0] len;
  logic                          row_start;

  pv_rd_req_t                    req_r;
  logic                          accept;
  logic                          done;
  logic        [    COUNT_W-1:0] outstanding_r;
  logic        [    COUNT_W-1:0] outstanding_nxt;
  logic        [    COUNT_W-1:0] stale_r;

  logic                          take;
  mb_row_t                       land_row_r;
  logic        [     BEAT_W-1:0] beat_r;
  logic        [            1:0] full_r;
  mb_row_t                       held_row_r      [2];
  map_offset_t                   table_r         [2] [MAX_MB_COLS];

  logic                          check;
  logic                          landed;
  map_offset_t                   s1_offset_r;
  map_offset_t                   off_s1_r;
  map_offset_t                   off_s2_r;
  pv_rd_err_t                    late_r;

  assign len = BURST_LEN_W'((i_mb_cols - mb_col_t'(1)) >> $clog2(BEAT_BYTES));
  assign row_start = enable_r && i_pre_start && i_pre_valid && i_pre_col == '0 && i_pre_row != '0;

  // Keep the map of the picture
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
      base_r   <= '0;
    end else if (i_frame_start) begin
      enable_r <= i_map_en;
      base_r   <= i_map_addr;
    end
  end

  // Request row 0 with priming and row r with (r, 0) in prefetch
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r <= '0;
    end else if (i_frame_start) begin
      req_r          <= '0;
      req_r.valid    <= i_map_en;
      req_r.addr     <= i_map_addr;
      req_r.len      <= len;
      req_r.deadline <= i_slot_num + slot_num_t'(PRIME_SLOTS);
    end else if (row_start) begin
      req_r.valid    <= 1'b1;
      req_r.addr     <= base_r + (AXI_ADDR_W'(i_pre_row) << ROW_SHIFT);
      req_r.len      <= len;
      req_r.deadline <= i_slot_num + slot_num_t'(STAGE_LEAD);
      req_r.mb_idx   <= i_pre_idx;
    end else if (i_ready) begin
      req_r.valid <= 1'b0;
    end
  end

  // Count bursts in flight
  // Bursts still in flight at a frame start belong to an ended frame, so their beats are dropped.
  assign accept = req_r.valid && i_ready;
  assign done = i_beat.valid && i_beat.last;
  assign outstanding_nxt = outstanding_r + COUNT_W'(accept) - COUNT_W'(done);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
      stale_r       <= '0;
    end else begin
      outstanding_r <= outstanding_nxt;
      if (i_frame_start) stale_r <= outstanding_nxt;
      else if (done && stale_r != '0) stale_r <= stale_r - COUNT_W'(1);
    end
  end

  // Land the rows in order
  assign take = i_beat.valid && stale_r == '0 && !i_frame_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_frame_start) begin
      land_row_r <= '0;
      beat_r     <= '0;
      full_r     <= '0;
    end else if (take) begin
      full_r[land_row_r[0]] <= i_beat.last;
      if (i_beat.last) begin
        held_row_r[land_row_r[0]] <= land_row_r;
        land_row_r <= land_row_r + mb_row_t'(1);
        beat_r <= '0;
      end else begin
        beat_r <= beat_r + BEAT_W'(1);
      end
    end
  end

  // Clamp each byte as it lands
  always_ff @(posedge i_clk) begin
    if (take) begin
      for (int col = 0; col < MAX_MB_COLS; col++) begin
        if (BEAT_W'(col / BEAT_BYTES) == beat_r) begin
          table_r[land_row_r[0]][col] <= clamp_offset(i_beat.data[8*(col%BEAT_BYTES)+:8]);
        end
      end
    end
  end

  // Load the offset of the next S1 macroblock every cycle
  assign landed = full_r[i_next_row[0]] && held_row_r[i_next_row[0]] == i_next_row;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_offset_r <= '0;
    end else if (enable_r && i_next_valid && landed && 32'(i_next_col) < MAX_MB_COLS) begin
      s1_offset_r <= table_r[i_next_row[0]][i_next_col];
    end else begin
      s1_offset_r <= '0;
    end
  end

  // Carry the offsets with S1 and S2
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      off_s1_r <= '0;
      off_s2_r <= '0;
    end else if (i_boundary) begin
      off_s1_r <= s1_offset_r;
      off_s2_r <= off_s1_r;
    end
  end

  // Check the row in the second-to-last cycle before (r, 0) enters S1
  // The offset register takes the row in this cycle, so a row that lands later is late even
  // when pv_mem still sees it inside its deadline.
  assign check = i_slot_cycle == i_slot_last - slot_cycle_t'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_r <= '0;
    end else begin
      late_r <= '0;
      if (enable_r && check && i_next_live && i_next_col == '0 && !landed) begin
        late_r.valid  <= 1'b1;
        late_r.kind   <= ERR_LATE;
        late_r.client <= 2'(RD_MAP);
        late_r.mb_idx <= i_next_idx;
      end
    end
  end

  assign o_req = req_r;
  assign o_s1_offset = s1_offset_r;
  assign o_cand_offset = off_s2_r;
  assign o_late = late_r;

  // Map client checks, as immediate assertions for the formal proof and as concurrent properties
  // in simulation
`ifndef SYNTHESIS
  `define PV_SLOT_MAP_CHECKS
`endif
`ifdef FORMAL
  `define PV_SLOT_MAP_CHECKS
`endif

`ifdef PV_SLOT_MAP_CHECKS
  logic chk_pending_r;
  logic chk_enable_r;
  logic chk_req_ok;
  logic chk_one_request;
  logic chk_flight_ok;
  logic chk_beat_ok;
  logic chk_offset_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_pending_r <= 1'b0;
      chk_enable_r  <= 1'b0;
    end else begin
      chk_pending_r <= req_r.valid && !i_ready && !i_frame_start;
      chk_enable_r  <= enable_r;
    end
  end

  // Derive the properties
  always_comb begin
    // Requests only with a map, whole aligned rows, held until taken
    chk_req_ok = (!req_r.valid || (enable_r && req_r.len == len &&
                                   32'(req_r.len) < MAP_ROW_BYTES / BEAT_BYTES &&
                                   req_r.addr[ROW_SHIFT-1:0] == '0)) &&
                 (!chk_pending_r || req_r.valid) &&
                 (!(i_frame_start && i_map_en) || i_map_addr[ROW_SHIFT-1:0] == '0) &&
                 (!enable_r || base_r[ROW_SHIFT-1:0] == '0);

    // One request at a time. A row that found the previous request still waiting would replace
    // it, and the landing check would then report that row late.
    chk_one_request = !row_start || !chk_pending_r;

    // Beats only for bursts in flight, as many as the burst length. pv_mem holds two requests
    // of a client in its queue besides the reads in flight.
    chk_flight_ok = (!i_beat.valid || outstanding_r != '0) &&
                    32'(outstanding_r) <= MAX_READS_IN_FLIGHT + 2 && stale_r <= outstanding_r;
    chk_beat_ok = (i_frame_start || BURST_LEN_W'(beat_r) <= len) &&
                  (!take || i_beat.last == (BURST_LEN_W'(beat_r) == len));

    // Offsets inside the clamp, and none without a map
    chk_offset_ok = s1_offset_r <= OFFSET_HIGH && s1_offset_r >= OFFSET_LOW &&
                    off_s1_r <= OFFSET_HIGH && off_s1_r >= OFFSET_LOW &&
                    off_s2_r <= OFFSET_HIGH && off_s2_r >= OFFSET_LOW &&
                    (enable_r || chk_enable_r || s1_offset_r == '0);
    for (int half = 0; half < 2; half++) begin
      for (int col = 0; col < MAX_MB_COLS; col++) begin
        if (full_r[half] && mb_col_t'(col) < i_mb_cols &&
            (table_r[half][col] > OFFSET_HIGH || table_r[half][col] < OFFSET_LOW)) begin
          chk_offset_ok = 1'b0;
        end
      end
    end
  end

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (chk_req_ok);
      assert (chk_flight_ok);
      assert (chk_beat_ok);
      assert (chk_offset_ok);
    end
  end
`else
  a_map_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chk_req_ok);
  a_map_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chk_one_request);
  a_map_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chk_flight_ok);
  a_map_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chk_beat_ok);
  a_map_offset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chk_offset_ok);
`endif
`endif
  `undef PV_SLOT_MAP_CHECKS

endmodule
