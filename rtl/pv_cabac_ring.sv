// Bitstream ring writer
module pv_cabac_ring
  import pv_pkg::*;
#(
    parameter int unsigned BEAT_DEPTH = 32,
    parameter int unsigned NAL_DEPTH  = 32
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic        [31:0] i_ring_base,
    input  logic        [31:0] i_ring_size,
    input  logic        [31:0] i_ring_rdptr,
    input  logic               i_reset_offset,
    input  logic               i_abandon,
    input  logic               i_byte_valid,
    output logic               o_byte_ready,
    input  logic               i_byte_en,
    input  logic        [ 7:0] i_byte,
    input  logic               i_byte_last,
    input  logic               i_byte_slice,
    input  logic               i_byte_frame,
    input  logic               i_byte_marker,
    output pv_wr_req_t         o_bs_req,
    input  logic               i_bs_ready,
    output pv_wr_beat_t        o_bs_beat,
    input  logic               i_bs_beat_ready,
    input  pv_wr_rsp_t         i_bs_rsp,
    output logic        [31:0] o_ring_wrptr,
    output logic               o_row_done,
    output logic               o_frame_done,
    output logic               o_error,
    output logic               o_too_big,
    output logic               o_busy
);

  localparam int unsigned MAX_BEATS = 16;
  localparam int unsigned BYTES_W = 9;
  localparam int unsigned BURSTS_W = 28;
  localparam int unsigned BEAT_W = AXI_DATA_W + AXI_STRB_W + 1;
  localparam int unsigned REQ_W = AXI_ADDR_W + BURST_LEN_W + BYTES_W;
  localparam int unsigned NAL_W = BURSTS_W + 32 + 3;
  localparam int unsigned OUTSTANDING_W = 6;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0]  addr;
    logic [BURST_LEN_W-1:0] len;
    logic [BYTES_W-1:0]     bytes;
  } burst_t;

  typedef struct packed {
    logic [BURSTS_W-1:0] bursts;
    logic [31:0]         end_off;
    logic                slice;
    logic                frame;
    logic                marker;
  } nal_t;

  // Forming side
  logic   [                    31:0] cur_off_r;
  logic   [                    31:0] cur_off_inc;
  logic   [          AXI_DATA_W-1:0] beat_data_r;
  logic   [          AXI_STRB_W-1:0] beat_strb_r;
  logic   [                    31:0] burst_off_r;
  logic   [                     4:0] burst_beats_r;
  logic   [             BYTES_W-1:0] burst_bytes_r;
  logic   [            BURSTS_W-1:0] nal_bursts_r;
  logic   [                    31:0] nal_bytes_r;

  // Issue side
  logic   [                    31:0] issued_off_r;
  logic   [                    31:0] issued_sum;
  logic   [                    31:0] rdptr_r;
  logic   [                    32:0] free_diff;
  logic   [                    31:0] free_r;
  logic                              issue_gap_r;
  logic                              req_hold_r;
  logic   [                     8:0] owed_r;
  logic   [       OUTSTANDING_W-1:0] outstanding_r;

  // Commit side
  logic   [                    31:0] wrptr_r;
  logic   [            BURSTS_W-1:0] resp_cnt_r;
  logic   [            BURSTS_W-1:0] resp_total;
  logic                              err_seen_r;
  logic                              abandon_r;
  logic                              drain_r;

  // Queues
  logic                              beat_push;
  logic   [              BEAT_W-1:0] beat_wdata;
  logic                              beat_full;
  logic                              beat_pop;
  logic   [              BEAT_W-1:0] beat_rdata;
  logic                              beat_empty;
  logic   [$clog2(BEAT_DEPTH+1)-1:0] beat_count;
  logic                              req_push;
  burst_t                            req_wdata;
  logic                              req_full;
  logic                              req_pop;
  burst_t                            req_head;
  logic                              req_empty;
  logic   [$clog2(BEAT_DEPTH+1)-1:0] req_count;
  logic                              nal_push;
  nal_t                              nal_wdata;
  logic                              nal_full;
  logic                              nal_pop;
  nal_t                              nal_head;
  logic                              nal_empty;
  logic   [ $clog2(NAL_DEPTH+1)-1:0] nal_count;

  logic                              take;
  logic   [                     3:0] lane;
  logic                              close_beat;
  logic                              form_burst;
  logic                              page_end;
  logic                              too_big;
  logic                              req_fire;
  logic                              beat_fire;
  logic                              commit;
  logic                              settle;
  logic                              drain_done;
  logic   [          AXI_DATA_W-1:0] beat_data_next;
  logic   [          AXI_STRB_W-1:0] beat_strb_next;
  logic   [             BYTES_W-1:0] burst_bytes_next;
  logic                              burst_first;
  logic   [                    31:0] burst_off_now;

  // Input acceptance
  assign lane = cur_off_r[3:0];
  assign too_big = i_byte_valid && i_byte_en && (nal_bytes_r >= i_ring_size - 32'd1);
  assign o_byte_ready = !abandon_r && !beat_full && !req_full && !nal_full && !too_big;
  assign take = i_byte_valid && o_byte_ready;
  assign cur_off_inc = (cur_off_r == i_ring_size - 32'd1) ? '0 : cur_off_r + 32'd1;

  always_comb begin
    beat_data_next = beat_data_r;
    beat_strb_next = beat_strb_r;
    if (i_byte_en) begin
      beat_data_next[8*lane+:8] = i_byte;
      beat_strb_next[lane] = 1'b1;
    end
  end

  assign close_beat = take && ((i_byte_en && (lane == 4'hF)) || i_byte_last);
  assign page_end = i_byte_en && (cur_off_r[11:0] == 12'hFFF);
  assign form_burst = close_beat
                      && ((burst_beats_r == 5'(MAX_BEATS - 1)) || page_end || i_byte_last);
  assign burst_bytes_next = burst_bytes_r + BYTES_W'(i_byte_en);
  assign burst_first = (burst_beats_r == '0) && (beat_strb_r == '0);
  assign burst_off_now = burst_first ? cur_off_r : burst_off_r;

  // Beat, burst and NAL records
  assign beat_push = close_beat;
  assign beat_wdata = {beat_data_next, beat_strb_next, form_burst};

  always_comb begin
    req_wdata = '0;
    req_wdata.addr = i_ring_base + (burst_off_now & ~32'hF);
    req_wdata.len = BURST_LEN_W'(burst_beats_r);
    req_wdata.bytes = burst_bytes_next;
  end
  assign req_push = form_burst;

  always_comb begin
    nal_wdata = '0;
    nal_wdata.bursts = nal_bursts_r + BURSTS_W'(form_burst);
    nal_wdata.end_off = i_byte_en ? cur_off_inc : cur_off_r;
    nal_wdata.slice = i_byte_slice;
    nal_wdata.frame = i_byte_frame;
    nal_wdata.marker = i_byte_marker && !i_byte_last;
  end
  assign nal_push = take && (i_byte_last || i_byte_marker);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_off_r     <= '0;
      beat_strb_r   <= '0;
      burst_off_r   <= '0;
      burst_beats_r <= '0;
      burst_bytes_r <= '0;
      nal_bursts_r  <= '0;
      nal_bytes_r   <= '0;
    end else if (i_reset_offset) begin
      cur_off_r     <= '0;
      beat_strb_r   <= '0;
      burst_off_r   <= '0;
      burst_beats_r <= '0;
      burst_bytes_r <= '0;
      nal_bursts_r  <= '0;
      nal_bytes_r   <= '0;
    end else if (abandon_r) begin
      beat_strb_r   <= '0;
      burst_beats_r <= '0;
      burst_bytes_r <= '0;
      nal_bursts_r  <= '0;
      nal_bytes_r   <= '0;
      if (drain_done) begin
        cur_off_r   <= wrptr_r;
        burst_off_r <= wrptr_r;
      end
    end else if (take) begin
      if (i_byte_en) cur_off_r <= cur_off_inc;
      if (burst_first) burst_off_r <= cur_off_r;
      if (close_beat) beat_strb_r <= '0;
      else beat_strb_r <= beat_strb_next;
      if (form_burst) begin
        burst_beats_r <= '0;
        burst_bytes_r <= '0;
      end else begin
        if (close_beat) burst_beats_r <= burst_beats_r + 5'd1;
        burst_bytes_r <= burst_bytes_next;
      end
      if (nal_push) begin
        nal_bursts_r <= '0;
        nal_bytes_r  <= '0;
      end else begin
        nal_bursts_r <= nal_bursts_r + BURSTS_W'(form_burst);
        nal_bytes_r  <= nal_bytes_r + 32'(i_byte_en);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) beat_data_r <= close_beat ? '0 : beat_data_next;
  end

  pv_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (beat_push),
      .i_data (beat_wdata),
      .o_full (beat_full),
      .i_pop  (beat_pop),
      .o_data (beat_rdata),
      .o_empty(beat_empty),
      .o_count(beat_count)
  );

  pv_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(BEAT_DEPTH)
  ) u_req_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (req_push),
      .i_data (req_wdata),
      .o_full (req_full),
      .i_pop  (req_pop),
      .o_data (req_head),
      .o_empty(req_empty),
      .o_count(req_count)
  );

  pv_fifo #(
      .WIDTH(NAL_W),
      .DEPTH(NAL_DEPTH)
  ) u_nal_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (nal_push),
      .i_data (nal_wdata),
      .o_full (nal_full),
      .i_pop  (nal_pop),
      .o_data (nal_head),
      .o_empty(nal_empty),
      .o_count(nal_count)
  );

  // Free space, one cycle behind the issue offset, so an issue is followed by a gap cycle
  assign free_diff = {1'b0, rdptr_r} - {1'b0, issued_off_r} - 33'd1;

  always_ff @(posedge i_clk) begin
    rdptr_r <= i_ring_rdptr;
    free_r  <= free_diff[32] ? free_diff[31:0] + i_ring_size : free_diff[31:0];
  end

  // Burst requests
  always_comb begin
    o_bs_req = '0;
    o_bs_req.addr = req_head.addr;
    o_bs_req.len = req_head.len;
    o_bs_req.valid = !req_empty
                     && (req_hold_r
                         || (!abandon_r && !issue_gap_r && (32'(req_head.bytes) <= free_r)
                             && (outstanding_r < OUTSTANDING_W'(MAX_BEATS))));
  end

  assign req_fire   = o_bs_req.valid && i_bs_ready;
  assign issued_sum = issued_off_r + 32'(req_head.bytes);

  // Write beats of accepted bursts
  always_comb begin
    o_bs_beat = '0;
    o_bs_beat.valid = (owed_r != '0) && !beat_empty;
    o_bs_beat.data = beat_rdata[BEAT_W-1-:AXI_DATA_W];
    o_bs_beat.strb = beat_rdata[AXI_STRB_W:1];
    o_bs_beat.last = beat_rdata[0];
  end

  assign beat_fire = o_bs_beat.valid && i_bs_beat_ready;

  // Commit NAL units whose bursts all returned OKAY
  assign resp_total = resp_cnt_r + BURSTS_W'(i_bs_rsp.valid && !i_bs_rsp.err);
  assign commit = !nal_empty && !drain_r && !err_seen_r && !(i_bs_rsp.valid && i_bs_rsp.err)
                  && (resp_total >= nal_head.bursts);

  // Abandon flush
  assign settle = abandon_r && !drain_r && (owed_r == '0) && (outstanding_r == '0) && !req_hold_r;
  assign drain_done = drain_r && (beat_count == '0) && (req_count == '0) && (nal_count == '0);
  assign beat_pop = beat_fire || (drain_r && !beat_empty);
  assign req_pop = req_fire || (drain_r && !req_empty);
  assign nal_pop = commit || (drain_r && !nal_empty);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_off_r  <= '0;
      issue_gap_r   <= 1'b0;
      req_hold_r    <= 1'b0;
      owed_r        <= '0;
      outstanding_r <= '0;
      wrptr_r       <= '0;
      resp_cnt_r    <= '0;
      err_seen_r    <= 1'b0;
      abandon_r     <= 1'b0;
      drain_r       <= 1'b0;
    end else begin
      issue_gap_r <= req_fire;
      req_hold_r <= o_bs_req.valid && !i_bs_ready;
      owed_r <= owed_r + (req_fire ? 9'(req_head.len) + 9'd1 : 9'd0) - 9'(beat_fire);
      outstanding_r <= outstanding_r + OUTSTANDING_W'(req_fire) - OUTSTANDING_W'(i_bs_rsp.valid);
      if (req_fire) begin
        issued_off_r <= (issued_sum >= i_ring_size) ? issued_sum - i_ring_size : issued_sum;
      end

      if (i_bs_rsp.valid && i_bs_rsp.err) err_seen_r <= 1'b1;
      if (commit) begin
        resp_cnt_r <= resp_total - nal_head.bursts;
        if (!nal_head.marker) wrptr_r <= nal_head.end_off;
      end else begin
        resp_cnt_r <= resp_total;
      end

      if (i_abandon) abandon_r <= 1'b1;
      if (settle) drain_r <= 1'b1;
      if (drain_done) begin
        drain_r      <= 1'b0;
        abandon_r    <= 1'b0;
        err_seen_r   <= 1'b0;
        resp_cnt_r   <= '0;
        issued_off_r <= wrptr_r;
      end

      if (i_reset_offset) begin
        issued_off_r <= '0;
        wrptr_r      <= '0;
      end
    end
  end

  // Events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_row_done   <= 1'b0;
      o_frame_done <= 1'b0;
      o_error      <= 1'b0;
      o_too_big    <= 1'b0;
    end else begin
      o_row_done <= commit && nal_head.slice && !nal_head.marker;
      o_frame_done <= (commit && (nal_head.frame || nal_head.marker))
                      || (drain_r && !nal_empty && (nal_head.frame || nal_head.marker));
      o_error <= i_bs_rsp.valid && i_bs_rsp.err && !err_seen_r;
      o_too_big <= too_big && !abandon_r && !i_abandon;
    end
  end

  assign o_ring_wrptr = wrptr_r;
  assign o_busy = abandon_r;

`ifdef FORMAL
  `define PV_CABAC_RING_CHECK
`elsif SYNTHESIS
`else
  `define PV_CABAC_RING_CHECK
`endif

`ifdef PV_CABAC_RING_CHECK
  // Checker state
  // The spare count is wider than resp_cnt_r and saturates, so it never wraps below it.
  localparam int unsigned SPARE_W = BURSTS_W + 6;

  logic               chk_err_r;
  logic [       31:0] chk_wrptr_r;
  logic [SPARE_W-1:0] chk_spare_r;
  logic [  SPARE_W:0] chk_spare_sum;
  logic [SPARE_W-1:0] chk_spare_ok;
  logic               chk_covered;

  // Count OK responses not yet used by a commit since the last flush
  assign chk_spare_sum = {1'b0, chk_spare_r} + (SPARE_W + 1)'(i_bs_rsp.valid && !i_bs_rsp.err);
  assign chk_spare_ok  = chk_spare_sum[SPARE_W] ? '1 : chk_spare_sum[SPARE_W-1:0];
  assign chk_covered   = !commit || (chk_spare_ok >= SPARE_W'(nal_head.bursts));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || drain_done) begin
      chk_err_r   <= 1'b0;
      chk_spare_r <= '0;
    end else begin
      if (i_bs_rsp.valid && i_bs_rsp.err && !chk_err_r) begin
        chk_err_r   <= 1'b1;
        chk_wrptr_r <= wrptr_r;
      end
      chk_spare_r <= chk_spare_ok - (commit ? SPARE_W'(nal_head.bursts) : '0);
    end
    if (i_reset_offset) chk_wrptr_r <= '0;
  end
`endif

`ifdef FORMAL
  // Check only after the first reset, because the checker registers start undefined
  logic checks_on_r = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) checks_on_r <= 1'b1;
  end

  always @(posedge i_clk) begin
    if (checks_on_r && i_rst_n) begin
      // Every burst under the committed pointer returned OKAY
      assert (chk_covered);
      assert (chk_spare_r >= SPARE_W'(resp_cnt_r));

      // After a failed burst the pointer holds until the unfinished NAL unit is flushed
      assert (chk_err_r == err_seen_r);
      if (chk_err_r) assert (wrptr_r == chk_wrptr_r);
    end
  end
`endif

`ifndef SYNTHESIS
  // Handshake and bookkeeping checks
  property p_req_held;
    @(posedge i_clk) disable iff (!i_rst_n) (o_bs_req.valid && !i_bs_ready) |=> o_bs_req.valid;
  endproperty
  assert property (p_req_held);

  property p_req_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_bs_req.valid && !i_bs_ready) |=> ($stable(
        o_bs_req.addr
    ) && $stable(
        o_bs_req.len
    ));
  endproperty
  assert property (p_req_stable);

  property p_no_4k_cross;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_bs_req.valid |-> ({1'b0, o_bs_req.addr[11:4]} + 9'(o_bs_req.len) <= 9'd255);
  endproperty
  assert property (p_no_4k_cross);

  property p_beats_after_request;
    @(posedge i_clk) disable iff (!i_rst_n) o_bs_beat.valid |-> (owed_r != '0);
  endproperty
  assert property (p_beats_after_request);

  property p_response_expected;
    @(posedge i_clk) disable iff (!i_rst_n) i_bs_rsp.valid |-> (outstanding_r != '0);
  endproperty
  assert property (p_response_expected);

  property p_no_push_full;
    @(posedge i_clk) disable iff (!i_rst_n)
      !((beat_push && beat_full) || (req_push && req_full) || (nal_push && nal_full));
  endproperty
  assert property (p_no_push_full);

  property p_wrptr_in_ring;
    @(posedge i_clk) disable iff (!i_rst_n) (i_ring_size != '0) |-> (wrptr_r < i_ring_size);
  endproperty
  assert property (p_wrptr_in_ring);

  // Commits only of bursts that returned OKAY
  property p_commit_covered;
    @(posedge i_clk) disable iff (!i_rst_n) chk_covered;
  endproperty
  assert property (p_commit_covered);

  property p_spare_count;
    @(posedge i_clk) disable iff (!i_rst_n) chk_spare_r >= SPARE_W'(resp_cnt_r);
  endproperty
  assert property (p_spare_count);

  // Pointer held from a failed burst to the flush
  property p_error_tracked;
    @(posedge i_clk) disable iff (!i_rst_n) chk_err_r == err_seen_r;
  endproperty
  assert property (p_error_tracked);

  property p_wrptr_held;
    @(posedge i_clk) disable iff (!i_rst_n) chk_err_r |-> wrptr_r == chk_wrptr_r;
  endproperty
  assert property (p_wrptr_held);
`endif

`ifdef PV_CABAC_RING_CHECK
  `undef PV_CABAC_RING_CHECK
`endif

endmodule
