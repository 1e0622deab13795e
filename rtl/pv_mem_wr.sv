// AXI write path
module pv_mem_wr
  import pv_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_run,
    // Write clients
    input  pv_wr_req_t  [NUM_WR_CLIENTS-1:0] i_wr_req,
    output logic        [NUM_WR_CLIENTS-1:0] o_wr_ready,
    input  pv_wr_beat_t [NUM_WR_CLIENTS-1:0] i_wr_beat,
    output logic        [NUM_WR_CLIENTS-1:0] o_wr_beat_ready,
    output pv_wr_rsp_t  [NUM_WR_CLIENTS-1:0] o_wr_rsp,
    // AXI4 write address
    output logic        [      AXI_ID_W-1:0] o_axi_awid,
    output logic        [    AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic        [     AXI_LEN_W-1:0] o_axi_awlen,
    output logic                             o_axi_awvalid,
    input  logic                             i_axi_awready,
    // AXI4 write data
    output logic        [    AXI_DATA_W-1:0] o_axi_wdata,
    output logic        [    AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                             o_axi_wlast,
    output logic                             o_axi_wvalid,
    input  logic                             i_axi_wready,
    // AXI4 write response
    input  logic        [      AXI_ID_W-1:0] i_axi_bid,
    input  logic        [               1:0] i_axi_bresp,
    input  logic                             i_axi_bvalid,
    input  logic                             i_axi_bready
);

  localparam int unsigned CLIENT_W = $clog2(NUM_WR_CLIENTS);
  localparam int unsigned MAX_OUTSTANDING = 16;
  localparam int unsigned OUT_W = $clog2(MAX_OUTSTANDING + 1);
  localparam int unsigned W_ORDER_DEPTH = 4;
  localparam int unsigned PEND_W = $clog2(W_ORDER_DEPTH + 1);
  localparam int unsigned ORDER_COUNT_W = $clog2(W_ORDER_DEPTH + 1);
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  typedef struct packed {
    logic [AXI_ID_W-1:0]    id;
    logic [AXI_ADDR_W-1:0]  addr;
    logic [BURST_LEN_W-1:0] len;
  } aw_t;

  typedef struct packed {
    logic [CLIENT_W-1:0]    client;
    logic [BURST_LEN_W-1:0] len;
  } w_order_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } w_t;

  if (NUM_WR_CLIENTS != 2) begin : g_client_count
    $error("pv_mem_wr arbitrates exactly two write clients");
  end

  // Address arbitration
  logic        [NUM_WR_CLIENTS-1:0] want;
  logic        [NUM_WR_CLIENTS-1:0] pick;
  logic                             prefer_r;
  logic                             can_grant;
  logic                             grant;
  logic        [      CLIENT_W-1:0] grant_idx;
  pv_wr_req_t                       grant_req;
  logic        [         OUT_W-1:0] outstanding_r[NUM_WR_CLIENTS];
  logic        [        PEND_W-1:0] w_pending_r;
  aw_t                              aw_in;
  aw_t                              aw_out;
  logic                             aw_room;
  logic                             aw_valid;
  logic                             aw_fire;

  // Write data
  w_order_t                         order_in;
  w_order_t                         order_head;
  logic                             order_empty;
  logic                             order_full;
  logic        [ ORDER_COUNT_W-1:0] order_count;
  logic        [   BURST_LEN_W-1:0] w_beat_r;
  logic                             w_room;
  logic                             w_valid;
  logic                             w_take;
  logic                             w_last;
  pv_wr_beat_t                      w_beat;
  w_t                               w_in;
  w_t                               w_out;

  // Write responses
  logic                             b_fire;
  logic                             b_take;
  logic        [      CLIENT_W-1:0] b_client;
  logic        [NUM_WR_CLIENTS-1:0] rsp_valid_r;
  logic                             rsp_err_r;

  // Pick a client, alternating on a tie
  always_comb begin
    for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
      want[c] = i_wr_req[c].valid && (32'(outstanding_r[c]) < MAX_OUTSTANDING);
    end
    pick = '0;
    if (want[prefer_r]) begin
      pick[prefer_r] = 1'b1;
    end else if (want[!prefer_r]) begin
      pick[!prefer_r] = 1'b1;
    end
  end

  assign can_grant  = aw_room && (32'(w_pending_r) < W_ORDER_DEPTH) && i_run;
  assign o_wr_ready = pick & {NUM_WR_CLIENTS{can_grant && i_rst_n}};
  assign grant      = |o_wr_ready;
  assign grant_idx  = CLIENT_W'(pick[1]);
  assign grant_req  = i_wr_req[grant_idx];

  always_comb begin
    aw_in      = '0;
    aw_in.id   = AXI_ID_W'(grant_idx);
    aw_in.addr = grant_req.addr;
    aw_in.len  = grant_req.len;
  end

  // Hold the AW channel
  pv_mem_stage #(
      .WIDTH($bits(aw_t))
  ) u_aw (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (grant),
      .i_data (aw_in),
      .o_room (aw_room),
      .o_valid(aw_valid),
      .o_data (aw_out),
      .i_ready(i_axi_awready && i_rst_n)
  );

  assign o_axi_awvalid = aw_valid && i_rst_n;
  assign o_axi_awid    = aw_out.id;
  assign o_axi_awaddr  = aw_out.addr;
  assign o_axi_awlen   = AXI_LEN_W'(aw_out.len);
  assign aw_fire       = o_axi_awvalid && i_axi_awready;

  // Queue W order behind each accepted AW
  always_comb begin
    order_in        = '0;
    order_in.client = CLIENT_W'(aw_out.id);
    order_in.len    = aw_out.len;
  end

  pv_fifo #(
      .WIDTH($bits(w_order_t)),
      .DEPTH(W_ORDER_DEPTH)
  ) u_w_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (aw_fire),
      .i_data (order_in),
      .o_full (order_full),
      .i_pop  (w_take && w_last),
      .o_data (order_head),
      .o_empty(order_empty),
      .o_count(order_count)
  );

  // Move beats of the head burst
  always_comb begin
    o_wr_beat_ready = '0;
    if (!order_empty && w_room && i_rst_n) begin
      o_wr_beat_ready[order_head.client] = 1'b1;
    end
  end

  assign w_beat = i_wr_beat[order_head.client];
  assign w_take = w_beat.valid && o_wr_beat_ready[order_head.client];
  assign w_last = (w_beat_r == order_head.len);

  always_comb begin
    w_in      = '0;
    w_in.data = w_beat.data;
    w_in.strb = w_beat.strb;
    w_in.last = w_last;
  end

  pv_mem_stage #(
      .WIDTH($bits(w_t))
  ) u_w (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (w_take),
      .i_data (w_in),
      .o_room (w_room),
      .o_valid(w_valid),
      .o_data (w_out),
      .i_ready(i_axi_wready && i_rst_n)
  );

  assign o_axi_wvalid = w_valid && i_rst_n;
  assign o_axi_wdata = w_out.data;
  assign o_axi_wstrb = w_out.strb;
  assign o_axi_wlast = w_out.last;

  // Route write responses by BID
  assign b_fire = i_axi_bvalid && i_axi_bready;
  assign b_client = CLIENT_W'(i_axi_bid);
  assign b_take   = b_fire && i_run && (32'(i_axi_bid) < NUM_WR_CLIENTS) &&
      (outstanding_r[b_client] != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= '0;
    end else begin
      for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
        rsp_valid_r[c] <= b_take && (b_client == CLIENT_W'(c));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_take) rsp_err_r <= (i_axi_bresp == RESP_SLVERR) || (i_axi_bresp == RESP_DECERR);
  end

  always_comb begin
    for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
      o_wr_rsp[c]       = '0;
      o_wr_rsp[c].valid = rsp_valid_r[c] && i_rst_n;
      o_wr_rsp[c].err   = rsp_err_r;
    end
  end

  // Count bursts and beats
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefer_r    <= 1'(WR_REC);
      w_pending_r <= '0;
      w_beat_r    <= '0;
      for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
        outstanding_r[c] <= '0;
      end
    end else begin
      if (grant) prefer_r <= !grant_idx[0];
      w_pending_r <= w_pending_r + PEND_W'(grant) - PEND_W'(w_take && w_last);
      if (w_take) w_beat_r <= w_last ? '0 : w_beat_r + 1'b1;
      for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
        outstanding_r[c] <= outstanding_r[c]
            + OUT_W'(grant && (grant_idx == CLIENT_W'(c)))
            - OUT_W'(b_take && (b_client == CLIENT_W'(c)));
      end
    end
  end

`ifdef FORMAL
  `define PV_MEM_WR_CHECK
`elsif SYNTHESIS
`else
  `define PV_MEM_WR_CHECK
`endif

`ifdef PV_MEM_WR_CHECK
  // Checker state
  logic [ OUT_W-1:0] aw_issued_r [NUM_WR_CLIENTS];
  logic [PEND_W-1:0] w_open_r;
  logic              w_fire;
  logic              aw_crosses;
  logic              req_crosses;
  logic              b_matched;

  assign w_fire      = o_axi_wvalid && i_axi_wready;
  assign aw_crosses  = ({1'b0, o_axi_awaddr[11:4]} + 9'(o_axi_awlen)) > 9'd255;
  assign req_crosses = ({1'b0, grant_req.addr[11:4]} + 9'(grant_req.len)) > 9'd255;
  assign b_matched   = (32'(i_axi_bid) < NUM_WR_CLIENTS) && (aw_issued_r[b_client] != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_open_r <= '0;
      for (int c = 0; c < NUM_WR_CLIENTS; c++) aw_issued_r[c] <= '0;
    end else begin
      w_open_r <= w_open_r + PEND_W'(aw_fire) - PEND_W'(w_fire && o_axi_wlast);
      for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
        aw_issued_r[c] <= aw_issued_r[c]
            + OUT_W'(aw_fire && (o_axi_awid == AXI_ID_W'(c)))
            - OUT_W'(b_take && (b_client == CLIENT_W'(c)));
      end
    end
  end

  // Note an empty write path, as it stays through the quiet period
  logic chk_idle;

  always_comb begin
    chk_idle = u_aw.count_r == '0 && order_empty && u_w.count_r == '0 && w_pending_r == '0 &&
               w_beat_r == '0 && w_open_r == '0 && rsp_valid_r == '0;
    for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
      if (outstanding_r[c] != '0 || aw_issued_r[c] != '0) chk_idle = 1'b0;
    end
  end

  // Derive the invariants behind the burst counts
  // A burst is counted in w_pending_r from its grant until its last beat enters the W stage,
  // and in w_open_r from its AW handshake until that beat leaves on the bus.
  localparam int unsigned AW_ID_TOP = $bits(aw_t) - 1;

  logic [ OUT_W-1:0] chk_aw_held         [NUM_WR_CLIENTS];
  logic [PEND_W-1:0] chk_w_lasts;
  logic              chk_w_young_last;
  logic              chk_burst_counts_ok;
  logic              chk_aw_ids_ok;
  logic              chk_w_beat_ok;

  always_comb begin
    chk_w_lasts = PEND_W'(u_w.count_r != '0 && u_w.head_r[0]) +
                  PEND_W'(u_w.count_r == 2'd2 && u_w.spare_r[0]);
    chk_w_young_last = (u_w.count_r == 2'd2) ? u_w.spare_r[0] : u_w.head_r[0];
    chk_burst_counts_ok = (32'(w_pending_r) <= W_ORDER_DEPTH) &&
                          (32'(w_pending_r) == 32'(u_aw.count_r) + 32'(order_count)) &&
                          (32'(w_open_r) == 32'(order_count) + 32'(chk_w_lasts));
    for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
      chk_aw_held[c] = OUT_W'(u_aw.count_r != '0 &&
                              u_aw.head_r[AW_ID_TOP-:AXI_ID_W] == AXI_ID_W'(c)) +
                       OUT_W'(u_aw.count_r == 2'd2 &&
                              u_aw.spare_r[AW_ID_TOP-:AXI_ID_W] == AXI_ID_W'(c));
      if (32'(outstanding_r[c]) != 32'(aw_issued_r[c]) + 32'(chk_aw_held[c])) begin
        chk_burst_counts_ok = 1'b0;
      end
    end
    chk_aw_ids_ok = (u_aw.count_r == '0 || 32'(u_aw.head_r[AW_ID_TOP-:AXI_ID_W]) < NUM_WR_CLIENTS)
        && (u_aw.count_r != 2'd2 || 32'(u_aw.spare_r[AW_ID_TOP-:AXI_ID_W]) < NUM_WR_CLIENTS);
    chk_w_beat_ok = order_empty ? (w_beat_r == '0) : (w_beat_r <= order_head.len);
    if (u_w.count_r != '0 && !chk_w_young_last && order_empty) chk_w_beat_ok = 1'b0;
  end
`endif

`ifdef FORMAL
  // History for immediate assertions
  logic past_valid_r;
  logic past_aw_wait_r;
  logic past_w_wait_r;
  aw_t  past_aw_r;
  w_t   past_w_r;

  always_ff @(posedge i_clk) begin
    past_valid_r   <= i_rst_n;
    past_aw_wait_r <= o_axi_awvalid && !i_axi_awready;
    past_w_wait_r  <= o_axi_wvalid && !i_axi_wready;
    past_aw_r      <= aw_out;
    past_w_r       <= w_out;
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      if (o_axi_awvalid) assert (!aw_crosses);
      if (grant) assert (grant_req.valid && !req_crosses);
      assert (32'(order_count) <= 32'(w_pending_r));
      if (o_axi_wvalid) assert (w_open_r != '0);
      if (b_fire && i_run) assert (b_matched);
      if (aw_fire) assert (!order_full);
      if (past_valid_r && past_aw_wait_r) assert (o_axi_awvalid && (aw_out == past_aw_r));
      if (past_valid_r && past_w_wait_r) assert (o_axi_wvalid && (w_out == past_w_r));
      assert (chk_burst_counts_ok && chk_aw_ids_ok && chk_w_beat_ok);
    end
  end
`endif

`ifndef SYNTHESIS
  // AW and W held until accepted
  property p_aw_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
        aw_out
    );
  endproperty
  assert property (p_aw_stable);

  property p_w_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
        w_out
    );
  endproperty
  assert property (p_w_stable);

  // No write burst crosses 4 KB
  property p_aw_page;
    @(posedge i_clk) disable iff (!i_rst_n) o_axi_awvalid |-> !aw_crosses && (o_axi_awaddr[3:0] == '0);
  endproperty
  assert property (p_aw_page);

  property p_req_page;
    @(posedge i_clk) disable iff (!i_rst_n)
      grant |-> grant_req.valid && !req_crosses && (grant_req.addr[3:0] == '0);
  endproperty
  assert property (p_req_page);

  // Every queued W order has its grant counted
  property p_order_count;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(order_count) <= 32'(w_pending_r);
  endproperty
  assert property (p_order_count);

  // W beats only for bursts already on AW
  property p_w_after_aw;
    @(posedge i_clk) disable iff (!i_rst_n) o_axi_wvalid |-> w_open_r != '0;
  endproperty
  assert property (p_w_after_aw);

  // Client marks the burst end where the length says
  property p_client_last;
    @(posedge i_clk) disable iff (!i_rst_n) w_take |-> w_beat.last == w_last;
  endproperty
  assert property (p_client_last);

  // W order queue never overflows
  property p_order_room;
    @(posedge i_clk) disable iff (!i_rst_n) aw_fire |-> !order_full;
  endproperty
  assert property (p_order_room);

  // Every response belongs to an issued burst of its ID
  property p_b_matched;
    @(posedge i_clk) disable iff (!i_rst_n) b_fire && i_run |-> b_matched;
  endproperty
  assert property (p_b_matched);

  // Burst counts agree with the stages, and the beat count stays inside the head burst
  property p_burst_counts;
    @(posedge i_clk) disable iff (!i_rst_n) chk_burst_counts_ok && chk_aw_ids_ok && chk_w_beat_ok;
  endproperty
  assert property (p_burst_counts);
`endif

`ifdef PV_MEM_WR_CHECK
  `undef PV_MEM_WR_CHECK
`endif

endmodule
