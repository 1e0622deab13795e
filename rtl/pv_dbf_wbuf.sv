// Reconstruction write buffer
module pv_dbf_wbuf
  import pv_pkg::*;
#(
    parameter int unsigned BEAT_DEPTH = 128,
    parameter int unsigned REQ_DEPTH = 32,
    localparam int unsigned BEAT_COUNT_W = $clog2(BEAT_DEPTH + 1),
    localparam int unsigned REQ_COUNT_W = $clog2(REQ_DEPTH + 1)
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // Beat pushes, the first beat of a burst also carries its request
    input  logic                           i_push,
    input  logic                           i_push_first,
    input  logic                           i_push_last,
    input  logic        [  AXI_ADDR_W-1:0] i_push_addr,
    input  logic        [ BURST_LEN_W-1:0] i_push_len,
    input  logic        [  AXI_DATA_W-1:0] i_push_data,
    output logic        [BEAT_COUNT_W-1:0] o_free_beats,
    output logic        [ REQ_COUNT_W-1:0] o_free_reqs,
    // Memory client port
    output pv_wr_req_t                     o_req,
    input  logic                           i_req_ready,
    output pv_wr_beat_t                    o_beat,
    input  logic                           i_beat_ready,
    // Response errors are taken by pv_slot directly
    /* verilator lint_off UNUSEDSIGNAL */
    input  pv_wr_rsp_t                     i_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           o_idle
);

  localparam int unsigned REQ_W = AXI_ADDR_W + BURST_LEN_W;
  localparam int unsigned BEAT_W = AXI_DATA_W + 1;
  localparam int unsigned OPEN_W = REQ_COUNT_W + 1;

  logic                    req_full;
  logic                    req_empty;
  logic [       REQ_W-1:0] req_head;
  logic [ REQ_COUNT_W-1:0] req_count;
  logic                    beat_full;
  logic                    beat_empty;
  logic [      BEAT_W-1:0] beat_head;
  logic [BEAT_COUNT_W-1:0] beat_count;
  logic                    req_pop;
  logic                    beat_pop;
  logic [      OPEN_W-1:0] open_bursts_r;
  logic [      OPEN_W-1:0] open_bursts_nxt;
  logic [      OPEN_W-1:0] pending_rsp_r;
  logic [      OPEN_W-1:0] pending_rsp_nxt;

  pv_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(REQ_DEPTH)
  ) u_req_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_push && i_push_first),
      .i_data ({i_push_addr, i_push_len}),
      .o_full (req_full),
      .i_pop  (req_pop),
      .o_data (req_head),
      .o_empty(req_empty),
      .o_count(req_count)
  );

  pv_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_push),
      .i_data ({i_push_last, i_push_data}),
      .o_full (beat_full),
      .i_pop  (beat_pop),
      .o_data (beat_head),
      .o_empty(beat_empty),
      .o_count(beat_count)
  );

  assign o_free_beats = BEAT_COUNT_W'(BEAT_DEPTH) - beat_count;
  assign o_free_reqs  = REQ_COUNT_W'(REQ_DEPTH) - req_count;

  // Present requests, then only beats of accepted requests
  always_comb begin
    o_req        = '0;
    o_req.valid  = !req_empty;
    o_req.addr   = req_head[REQ_W-1-:AXI_ADDR_W];
    o_req.len    = req_head[BURST_LEN_W-1:0];
    o_beat       = '0;
    o_beat.valid = !beat_empty && (open_bursts_r != '0);
    o_beat.data  = beat_head[AXI_DATA_W-1:0];
    o_beat.strb  = '1;
    o_beat.last  = beat_head[AXI_DATA_W];
  end

  assign req_pop  = o_req.valid && i_req_ready;
  assign beat_pop = o_beat.valid && i_beat_ready;

  // Count open bursts and unanswered bursts
  always_comb begin
    open_bursts_nxt = open_bursts_r + OPEN_W'(req_pop) - OPEN_W'(beat_pop && o_beat.last);
    pending_rsp_nxt = pending_rsp_r + OPEN_W'(req_pop) - OPEN_W'(i_rsp.valid);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_bursts_r <= '0;
      pending_rsp_r <= '0;
    end else begin
      open_bursts_r <= open_bursts_nxt;
      pending_rsp_r <= pending_rsp_nxt;
    end
  end

  assign o_idle = (req_count == '0) && (beat_count == '0) && (pending_rsp_r == '0);

`ifndef SYNTHESIS
  property p_no_push_into_full;
    @(posedge i_clk) disable iff (!i_rst_n) i_push |-> !beat_full && !(i_push_first && req_full);
  endproperty
  assert property (p_no_push_into_full);

  property p_response_expected;
    @(posedge i_clk) disable iff (!i_rst_n) i_rsp.valid |-> pending_rsp_r != '0;
  endproperty
  assert property (p_response_expected);

  property p_req_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_req.valid && !i_req_ready |=> $stable(
        o_req
    );
  endproperty
  assert property (p_req_stable);

  property p_beat_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_beat.valid && !i_beat_ready |=> $stable(
        o_beat
    );
  endproperty
  assert property (p_beat_stable);

  property p_no_4k_crossing;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_req.valid |-> (13'(o_req.addr[11:0]) + (13'(o_req.len) + 13'd1) * 13'd16) <= 13'd4096;
  endproperty
  assert property (p_no_4k_crossing);
`endif

endmodule
