// Window column fetch
// Shared struct ports and wide intermediates are used in part, so unused bits are waived.
/* verilator lint_off UNUSEDSIGNAL */
module pv_win_fetch
  import pv_pkg::*;
#(
    parameter bit CHROMA = 1'b0
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  pv_cfg_t                      i_cfg,
    input  pv_frame_t                    i_frame,
    input  mb_idx_t                      i_mb_total,
    input  logic        [AXI_ADDR_W-1:0] i_chroma_offset,
    // Slot events, each in cycle 1 of its slot
    input  slot_num_t                    i_slot_num,
    input  logic                         i_prime,
    input  logic                         i_trigger,
    input  mb_idx_t                      i_trigger_mb,
    // Oldest macroblock still reading the window
    input  logic                         i_reader_valid,
    input  mb_idx_t                      i_reader_mb,
    // Memory client
    output pv_rd_req_t                   o_req,
    input  logic                         i_ready,
    input  pv_rd_beat_t                  i_beat,
    // Tile rows landing
    output logic                         o_wr_valid,
    output logic                         o_wr_ref,
    output logic        [           3:0] o_wr_slot,
    output logic        [           2:0] o_wr_tile,
    output logic        [           3:0] o_wr_row,
    output logic        [AXI_DATA_W-1:0] o_wr_data
);

  localparam int unsigned TILE_BEATS = CHROMA ? 8 : 16;
  localparam int unsigned TILE_SHIFT = CHROMA ? 7 : 8;
  localparam int unsigned PRIME_COLS = 8;
  localparam int unsigned COL_LEAD = 6;
  localparam int unsigned STAGE_LEAD = 2;
  localparam int unsigned TAG_DEPTH = MAX_READS_IN_FLIGHT;
  localparam int unsigned TAG_PTR_W = $clog2(TAG_DEPTH);
  localparam int unsigned TILE_W = MB_IDX_W + 1;

  typedef logic signed [TILE_W-1:0] tile_t;

  typedef struct packed {
    logic       ref_sel;
    logic [3:0] slot;
    logic [2:0] tile;
  } tag_t;

  // Frame geometry
  logic  [1:0] num_refs;
  tile_t       back_tiles;

  assign num_refs   = i_frame.num_refs_active;
  assign back_tiles = tile_t'({i_cfg.mb_cols, 1'b0}) + tile_t'(i_cfg.mb_cols);

  // Column queue: entries below target are due, next_k is the next to start
  mb_idx_t                    next_k_r;
  mb_col_t                    next_col_r;
  mb_row_t                    next_row_r;
  mb_idx_t                    target_r;
  mb_idx_t                    prime_end_r;
  slot_num_t                  prime_slot_r;
  slot_num_t                  anchor_slot_r;
  mb_idx_t                    anchor_mb_r;

  // Column in progress
  logic                       busy_r;
  mb_idx_t                    col_k_r;
  mb_col_t                    col_col_r;
  logic                       col_ref_r;
  logic       [          2:0] col_tile_r;
  tile_t                      col_t_r;

  // Request and tag queue
  pv_rd_req_t                 req_r;
  tag_t                       req_tag_r;
  tag_t                       tags_r        [TAG_DEPTH];
  logic       [TAG_PTR_W-1:0] tag_wr_r;
  logic       [TAG_PTR_W-1:0] tag_rd_r;
  logic       [  TAG_PTR_W:0] tag_count_r;
  logic       [          3:0] beat_r;

  logic                       step;
  logic                       last_tile;
  logic                       tile_inside;
  mb_idx_t                    first_user;
  mb_idx_t                    limit;
  logic                       push;
  logic                       pop;

  // Advance one tile position per cycle while the request register is free
  assign step = busy_r && (!req_r.valid || i_ready) && (32'(tag_count_r) < TAG_DEPTH - 1);
  assign last_tile = (col_tile_r == 3'd6);
  assign tile_inside = (col_t_r >= 0) && (col_t_r < tile_t'(i_mb_total));

  // First macroblock whose search range reaches the column
  assign first_user = (col_col_r >= mb_col_t'(COL_LEAD)) ? col_k_r - mb_idx_t'(COL_LEAD) :
      col_k_r - mb_idx_t'(col_col_r);

  always_comb begin
    limit = i_trigger_mb + mb_idx_t'(COL_LEAD + 1);
    if (limit > i_mb_total) limit = i_mb_total;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_k_r      <= '0;
      next_col_r    <= '0;
      next_row_r    <= '0;
      target_r      <= '0;
      prime_end_r   <= '0;
      prime_slot_r  <= '0;
      anchor_slot_r <= '0;
      anchor_mb_r   <= '0;
      busy_r        <= 1'b0;
      col_k_r       <= '0;
      col_col_r     <= '0;
      col_ref_r     <= 1'b0;
      col_tile_r    <= '0;
      col_t_r       <= '0;
    end else if (i_prime) begin
      next_k_r    <= '0;
      next_col_r  <= '0;
      next_row_r  <= '0;
      target_r    <= '0;
      prime_end_r <= '0;
      if (num_refs != 2'd0) begin
        target_r    <= (i_mb_total < mb_idx_t'(PRIME_COLS)) ? i_mb_total : mb_idx_t'(PRIME_COLS);
        prime_end_r <= (i_mb_total < mb_idx_t'(PRIME_COLS)) ? i_mb_total : mb_idx_t'(PRIME_COLS);
      end
      prime_slot_r  <= i_slot_num + slot_num_t'(PRIME_SLOTS);
      anchor_slot_r <= i_slot_num + slot_num_t'(PRIME_SLOTS);
      anchor_mb_r   <= '0;
      busy_r        <= 1'b0;
    end else begin
      // Take the new due range from the trigger stage
      if (i_trigger) begin
        anchor_slot_r <= i_slot_num + slot_num_t'(STAGE_LEAD);
        anchor_mb_r   <= i_trigger_mb;
        if (num_refs != 2'd0 && limit > target_r) target_r <= limit;
      end

      // Start the next due column
      if (!busy_r && next_k_r < target_r) begin
        busy_r     <= 1'b1;
        col_k_r    <= next_k_r;
        col_col_r  <= next_col_r;
        col_ref_r  <= 1'b0;
        col_tile_r <= '0;
        col_t_r    <= tile_t'(next_k_r) - back_tiles;
        next_k_r   <= next_k_r + 1'b1;
        if (next_col_r == i_cfg.mb_cols - 1'b1) begin
          next_col_r <= '0;
          next_row_r <= next_row_r + 1'b1;
        end else begin
          next_col_r <= next_col_r + 1'b1;
        end
      end

      // Walk seven tile rows per reference
      if (step) begin
        if (!last_tile) begin
          col_tile_r <= col_tile_r + 1'b1;
          col_t_r    <= col_t_r + tile_t'(i_cfg.mb_cols);
        end else if (!col_ref_r && num_refs == 2'd2) begin
          col_ref_r  <= 1'b1;
          col_tile_r <= '0;
          col_t_r    <= tile_t'(col_k_r) - back_tiles;
        end else begin
          busy_r <= 1'b0;
        end
      end
    end
  end

  // Build the burst for the current tile
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_prime) begin
      req_r <= '0;
    end else if (step) begin
      logic [AXI_ADDR_W-1:0] base;
      logic [1:0] buf_sel;
      buf_sel = col_ref_r ? i_frame.ref1_buf : i_frame.ref0_buf;
      case (buf_sel)
        2'd1: base = i_cfg.rec_base1;
        2'd2: base = i_cfg.rec_base2;
        default: base = i_cfg.rec_base0;
      endcase
      if (CHROMA) base = base + i_chroma_offset;
      req_r <= '0;
      req_r.valid <= tile_inside;
      req_r.addr <= base + (AXI_ADDR_W'(col_t_r) << TILE_SHIFT);
      req_r.len <= BURST_LEN_W'(TILE_BEATS - 1);
      req_r.mb_idx <= first_user;
      req_r.deadline <= (col_k_r < prime_end_r) ? prime_slot_r :
          anchor_slot_r + slot_num_t'(first_user) - slot_num_t'(anchor_mb_r);
      req_tag_r.ref_sel <= col_ref_r;
      req_tag_r.slot <= col_k_r[3:0];
      req_tag_r.tile <= col_tile_r;
    end else if (i_ready) begin
      req_r.valid <= 1'b0;
    end
  end

  assign o_req = req_r;

  // Tag queue, popped on the last beat of each burst
  assign push  = req_r.valid && i_ready;
  assign pop   = i_beat.valid && i_beat.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_prime) begin
      tag_wr_r    <= '0;
      tag_rd_r    <= '0;
      tag_count_r <= '0;
      beat_r      <= '0;
    end else begin
      if (push) tag_wr_r <= tag_wr_r + 1'b1;
      if (pop) tag_rd_r <= tag_rd_r + 1'b1;
      tag_count_r <= tag_count_r + (TAG_PTR_W + 1)'(push) - (TAG_PTR_W + 1)'(pop);
      if (i_beat.valid) beat_r <= i_beat.last ? '0 : beat_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) tags_r[tag_wr_r] <= req_tag_r;
  end

  assign o_wr_valid = i_beat.valid;
  assign o_wr_ref   = tags_r[tag_rd_r].ref_sel;
  assign o_wr_slot  = tags_r[tag_rd_r].slot;
  assign o_wr_tile  = tags_r[tag_rd_r].tile;
  assign o_wr_row   = beat_r;
  assign o_wr_data  = i_beat.data;

`ifndef SYNTHESIS
  // Handshake and landing checks
  property p_req_stable;
    @(posedge i_clk) disable iff (!i_rst_n || i_prime)
      req_r.valid && !i_ready |=> req_r.valid && $stable(
        req_r.addr
    );
  endproperty
  assert property (p_req_stable);

  property p_beat_has_tag;
    @(posedge i_clk) disable iff (!i_rst_n) i_beat.valid |-> tag_count_r != '0;
  endproperty
  assert property (p_beat_has_tag);

  property p_burst_length;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_beat.valid |-> (i_beat.last == (32'(beat_r) == TILE_BEATS - 1));
  endproperty
  assert property (p_burst_length);

  property p_tags_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(tag_count_r) <= TAG_DEPTH;
  endproperty
  assert property (p_tags_bounded);

  // The column slot is reused only after every reader has moved past its old column
  property p_landing_reserved;
    @(posedge i_clk) disable iff (!i_rst_n)
      step && tile_inside && i_reader_valid |->
      32'(col_k_r) < 32'(i_reader_mb) + WIN_COLS - COL_LEAD;
  endproperty
  assert property (p_landing_reserved);

  property p_tile_aligned;
    @(posedge i_clk) disable iff (!i_rst_n) req_r.valid |-> req_r.addr[TILE_SHIFT-1:0] == '0;
  endproperty
  assert property (p_tile_aligned);
`endif

endmodule
/* verilator lint_on UNUSEDSIGNAL */
