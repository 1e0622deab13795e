// Source group fetch
// Shared struct ports and wide intermediates are used in part, so unused bits are waived.
/* verilator lint_off UNUSEDSIGNAL */
module pv_win_srcfetch
  import pv_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  pv_cfg_t                      i_cfg,
    input  pv_frame_t                    i_frame,
    // Slot events, each in cycle 1 of its slot
    input  slot_num_t                    i_slot_num,
    input  logic                         i_prime,
    input  logic                         i_trigger,
    input  mb_idx_t                      i_trigger_mb,
    input  mb_row_t                      i_trigger_row,
    // Oldest macroblock still reading the store
    input  logic                         i_reader_valid,
    input  mb_idx_t                      i_reader_mb,
    // Memory client
    output pv_rd_req_t                   o_req,
    input  logic                         i_ready,
    input  pv_rd_beat_t                  i_beat,
    // Lines landing
    output logic                         o_wr_valid,
    output logic        [           3:0] o_wr_slot,
    output logic        [           4:0] o_wr_entry,
    output logic        [AXI_DATA_W-1:0] o_wr_data
);

  localparam int unsigned GROUP_MBS = 8;
  localparam int unsigned GROUP_LEAD = 4;
  localparam int unsigned STORE_MBS = 16;
  localparam int unsigned LUMA_LINES = 16;
  localparam int unsigned LINES = 24;
  localparam int unsigned STAGE_LEAD = 2;
  localparam int unsigned TAG_DEPTH = MAX_READS_IN_FLIGHT;
  localparam int unsigned TAG_PTR_W = $clog2(TAG_DEPTH);

  typedef struct packed {
    logic [3:0] slot;
    logic [4:0] entry;
  } tag_t;

  // Lines kept in the bottom macroblock row
  logic [3:0] last_luma_line;
  logic [2:0] last_chroma_line;

  assign last_luma_line   = 4'd15 - {i_cfg.crop_bottom, 1'b0};
  assign last_chroma_line = 3'd7 - i_cfg.crop_bottom;

  // Next group of the frame
  mb_row_t                  group_row_r;
  logic    [           3:0] group_idx_r;
  mb_idx_t                  group_mb_r;
  logic                     group_done_r;
  logic    [AXI_ADDR_W-1:0] luma_row_base_r;
  logic    [AXI_ADDR_W-1:0] chroma_row_base_r;
  logic    [           3:0] group_len;
  logic                     group_row_end;
  logic    [    MB_COL_W:0] cols_left;

  assign cols_left = (MB_COL_W + 1)'(i_cfg.mb_cols) - (MB_COL_W + 1)'({group_idx_r, 3'b000});
  assign group_len = (cols_left > (MB_COL_W + 1)'(GROUP_MBS)) ? 4'(GROUP_MBS) : 4'(cols_left);
  assign group_row_end = (cols_left <= (MB_COL_W + 1)'(GROUP_MBS));

  // Prefetch position
  logic                        prime_pending_r;
  slot_num_t                   prime_slot_r;
  logic                        pre_seen_r;
  mb_idx_t                     pre_mb_r;
  mb_row_t                     pre_row_r;
  slot_num_t                   anchor_slot_r;

  // Group in progress
  logic                        busy_r;
  logic       [           4:0] line_r;
  logic       [AXI_ADDR_W-1:0] line_addr_r;
  logic       [AXI_ADDR_W-1:0] chroma_addr_r;
  logic       [           3:0] cur_slot_r;
  logic       [           3:0] cur_len_r;
  logic                        cur_bottom_r;
  mb_idx_t                     cur_mb_r;
  slot_num_t                   cur_deadline_r;

  pv_rd_req_t                  req_r;
  tag_t                        req_tag_r;
  tag_t                        tags_r          [TAG_DEPTH];
  logic       [ TAG_PTR_W-1:0] tag_wr_r;
  logic       [ TAG_PTR_W-1:0] tag_rd_r;
  logic       [   TAG_PTR_W:0] tag_count_r;
  logic       [           3:0] beat_r;

  logic                        start;
  logic                        step;
  logic                        line_kept;
  logic                        push;
  logic                        pop;

  // Groups of a new row wait until the prefetch stage has entered that row, because only then is
  // its source known to be written.
  assign start = !busy_r && !group_done_r &&
      (prime_pending_r || (pre_seen_r && group_row_r <= pre_row_r &&
                           group_mb_r <= pre_mb_r + mb_idx_t'(GROUP_LEAD)));
  assign step = busy_r && (!req_r.valid || i_ready) && (32'(tag_count_r) < TAG_DEPTH - 1);

  always_comb begin
    if (line_r < 5'(LUMA_LINES)) line_kept = !cur_bottom_r || line_r[3:0] <= last_luma_line;
    else line_kept = !cur_bottom_r || line_r[2:0] <= last_chroma_line;
  end

  // Sequence groups and lines
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_row_r       <= '0;
      group_idx_r       <= '0;
      group_mb_r        <= '0;
      group_done_r      <= 1'b1;
      luma_row_base_r   <= '0;
      chroma_row_base_r <= '0;
      prime_pending_r   <= 1'b0;
      prime_slot_r      <= '0;
      pre_seen_r        <= 1'b0;
      pre_mb_r          <= '0;
      pre_row_r         <= '0;
      anchor_slot_r     <= '0;
      busy_r            <= 1'b0;
      line_r            <= '0;
      line_addr_r       <= '0;
      chroma_addr_r     <= '0;
      cur_slot_r        <= '0;
      cur_len_r         <= '0;
      cur_bottom_r      <= 1'b0;
      cur_mb_r          <= '0;
      cur_deadline_r    <= '0;
    end else if (i_prime) begin
      group_row_r       <= '0;
      group_idx_r       <= '0;
      group_mb_r        <= '0;
      group_done_r      <= 1'b0;
      luma_row_base_r   <= i_frame.src_luma;
      chroma_row_base_r <= i_frame.src_chroma;
      prime_pending_r   <= 1'b1;
      prime_slot_r      <= i_slot_num + slot_num_t'(PRIME_SLOTS);
      pre_seen_r        <= 1'b0;
      busy_r            <= 1'b0;
    end else begin
      // Track the prefetch stage
      if (i_trigger) begin
        pre_seen_r    <= 1'b1;
        pre_mb_r      <= i_trigger_mb;
        pre_row_r     <= i_trigger_row;
        anchor_slot_r <= i_slot_num + slot_num_t'(STAGE_LEAD);
      end

      // Open the next group
      if (start) begin
        busy_r <= 1'b1;
        prime_pending_r <= 1'b0;
        line_r <= '0;
        line_addr_r <= luma_row_base_r + (AXI_ADDR_W'(group_idx_r) << 7);
        chroma_addr_r <= chroma_row_base_r + (AXI_ADDR_W'(group_idx_r) << 7);
        cur_slot_r <= group_mb_r[3:0];
        cur_len_r <= group_len;
        cur_bottom_r <= (group_row_r == i_cfg.mb_rows - 1'b1);
        cur_mb_r <= group_mb_r;
        cur_deadline_r  <= prime_pending_r ? prime_slot_r :
            anchor_slot_r + slot_num_t'(group_mb_r) - slot_num_t'(pre_mb_r);
        group_mb_r <= group_mb_r + mb_idx_t'(group_len);
        if (group_row_end) begin
          group_idx_r       <= '0;
          group_row_r       <= group_row_r + 1'b1;
          group_done_r      <= (group_row_r == i_cfg.mb_rows - 1'b1);
          luma_row_base_r   <= luma_row_base_r + (AXI_ADDR_W'(i_cfg.src_stride) << 4);
          chroma_row_base_r <= chroma_row_base_r + (AXI_ADDR_W'(i_cfg.src_stride) << 3);
        end else begin
          group_idx_r <= group_idx_r + 1'b1;
        end
      end

      // Walk sixteen luma and eight chroma lines
      if (step) begin
        line_r <= line_r + 1'b1;
        if (line_r == 5'(LUMA_LINES - 1)) line_addr_r <= chroma_addr_r;
        else line_addr_r <= line_addr_r + AXI_ADDR_W'(i_cfg.src_stride);
        if (line_r == 5'(LINES - 1)) busy_r <= 1'b0;
      end
    end
  end

  // Build the line burst
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_prime) begin
      req_r <= '0;
    end else if (step) begin
      req_r           <= '0;
      req_r.valid     <= line_kept;
      req_r.addr      <= line_addr_r;
      req_r.len       <= BURST_LEN_W'(cur_len_r - 1'b1);
      req_r.deadline  <= cur_deadline_r;
      req_r.mb_idx    <= cur_mb_r;
      req_tag_r.slot  <= cur_slot_r;
      req_tag_r.entry <= line_r;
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
  assign o_wr_slot  = tags_r[tag_rd_r].slot + beat_r;
  assign o_wr_entry = tags_r[tag_rd_r].entry;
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

  property p_tags_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(tag_count_r) <= TAG_DEPTH;
  endproperty
  assert property (p_tags_bounded);

  // A group may overwrite only macroblocks that every stage has finished with
  property p_landing_reserved;
    @(posedge i_clk) disable iff (!i_rst_n)
      start && i_reader_valid |->
      32'(group_mb_r) + 32'(group_len) <= 32'(i_reader_mb) + STORE_MBS;
  endproperty
  assert property (p_landing_reserved);

  property p_no_burst_past_4k;
    @(posedge i_clk) disable iff (!i_rst_n)
      req_r.valid |-> 32'(req_r.addr[11:0]) + 16 * (32'(req_r.len) + 1) <= 4096;
  endproperty
  assert property (p_no_burst_past_4k);
`endif

endmodule
/* verilator lint_on UNUSEDSIGNAL */
