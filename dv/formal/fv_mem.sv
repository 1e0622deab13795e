// Memory manager proof harness
module fv_mem
  import pv_pkg::*;
#(
    parameter int unsigned QUIET_CYCLES = 2,
    parameter bit          FILL_FIRST   = 1'b0,
    parameter bit          CHECK_RD     = 1'b1,
    parameter bit          CHECK_WR     = 1'b1
) (
    input logic                             i_clk,
    input logic                             i_rst_n,
    input slot_num_t                        i_slot_num,
    input logic                             i_slot_start,
    input pv_rd_req_t  [NUM_RD_CLIENTS-1:0] i_rd_req,
    input pv_wr_req_t  [NUM_WR_CLIENTS-1:0] i_wr_req,
    input pv_wr_beat_t [NUM_WR_CLIENTS-1:0] i_wr_beat,
    input logic        [   BURST_LEN_W-1:0] i_rd_len     [NUM_RD_CLIENTS],
    input logic        [   BURST_LEN_W-1:0] i_wr_len     [NUM_WR_CLIENTS],
    input logic                             i_axi_awready,
    input logic                             i_axi_wready,
    input logic        [      AXI_ID_W-1:0] i_axi_bid,
    input logic        [               1:0] i_axi_bresp,
    input logic                             i_axi_bvalid,
    input logic                             i_axi_arready,
    input logic        [      AXI_ID_W-1:0] i_axi_rid,
    input logic        [    AXI_DATA_W-1:0] i_axi_rdata,
    input logic        [               1:0] i_axi_rresp,
    input logic                             i_axi_rlast,
    input logic                             i_axi_rvalid
);

  localparam int unsigned QUIET_W = $clog2(QUIET_CYCLES + 1);
  localparam int unsigned SEQ_W = 4;
  localparam int unsigned COUNT_W = 5;
  localparam int unsigned AW_QUEUE = 8;
  localparam int unsigned AW_PTR_W = $clog2(AW_QUEUE);
  localparam int unsigned BEAT_TAG_W = 8;

  // Manager outputs
  logic        [NUM_RD_CLIENTS-1:0] rd_ready;
  pv_rd_beat_t [NUM_RD_CLIENTS-1:0] rd_beat;
  pv_rd_err_t                       rd_err;
  logic        [NUM_WR_CLIENTS-1:0] wr_ready;
  logic        [NUM_WR_CLIENTS-1:0] wr_beat_ready;
  pv_wr_rsp_t  [NUM_WR_CLIENTS-1:0] wr_rsp;
  logic        [      AXI_ID_W-1:0] awid;
  logic        [    AXI_ADDR_W-1:0] awaddr;
  logic        [     AXI_LEN_W-1:0] awlen;
  logic        [               2:0] awsize;
  logic        [               1:0] awburst;
  logic                             awlock;
  logic        [               3:0] awcache;
  logic        [               2:0] awprot;
  logic                             awvalid;
  logic        [    AXI_DATA_W-1:0] wdata;
  logic        [    AXI_STRB_W-1:0] wstrb;
  logic                             wlast;
  logic                             wvalid;
  logic                             bready;
  logic        [      AXI_ID_W-1:0] arid;
  logic        [    AXI_ADDR_W-1:0] araddr;
  logic        [     AXI_LEN_W-1:0] arlen;
  logic        [               2:0] arsize;
  logic        [               1:0] arburst;
  logic                             arlock;
  logic        [               3:0] arcache;
  logic        [               2:0] arprot;
  logic                             arvalid;
  logic                             rready;

  // Harness state
  logic                             init_r = 1'b1;
  logic        [       QUIET_W-1:0] since_r;
  logic                             running;
  logic        [   BURST_LEN_W-1:0] rd_len_r      [NUM_RD_CLIENTS];
  logic        [   BURST_LEN_W-1:0] wr_len_r      [NUM_WR_CLIENTS];
  logic        [         SEQ_W-1:0] rd_asked_r    [NUM_RD_CLIENTS];
  logic        [         SEQ_W-1:0] rd_issued_r   [NUM_RD_CLIENTS];
  logic        [       COUNT_W-1:0] rd_open_r     [NUM_RD_CLIENTS];
  logic        [   BURST_LEN_W-1:0] rd_beat_r     [NUM_RD_CLIENTS];
  logic        [       COUNT_W-1:0] rd_total;
  logic                             filled_r;
  logic        [         SEQ_W-1:0] wr_asked_r    [NUM_WR_CLIENTS];
  logic        [         SEQ_W-1:0] wr_issued_r   [NUM_WR_CLIENTS];
  logic        [    BEAT_TAG_W-1:0] wr_given_r    [NUM_WR_CLIENTS];
  logic        [    BEAT_TAG_W-1:0] wr_sent_r     [NUM_WR_CLIENTS];
  logic        [       COUNT_W-1:0] wr_done_r     [NUM_WR_CLIENTS];
  logic                             aw_id_r       [      AW_QUEUE];
  logic        [      AW_PTR_W-1:0] aw_head_r;
  logic        [      AW_PTR_W-1:0] aw_tail_r;
  logic        [        AW_PTR_W:0] aw_count_r;
  logic        [   BURST_LEN_W-1:0] w_beat_r;
  logic                             head_id;
  logic                             ar_fire;
  logic                             r_fire;
  logic                             aw_fire;
  logic                             w_fire;
  logic                             b_fire;
  logic                             r_taken_r;
  logic        [      AXI_ID_W-1:0] r_id_r;
  logic        [    AXI_DATA_W-1:0] r_data_r;
  logic                             r_last_r;
  logic                             r_err_r;
  logic                             b_taken_r;
  logic        [      AXI_ID_W-1:0] b_id_r;
  logic                             b_err_r;

  assign running = since_r == QUIET_W'(QUIET_CYCLES);
  assign ar_fire = arvalid && i_axi_arready;
  assign r_fire  = i_axi_rvalid && rready;
  assign aw_fire = awvalid && i_axi_awready;
  assign w_fire  = wvalid && i_axi_wready;
  assign b_fire  = i_axi_bvalid && bready;
  assign head_id = aw_id_r[aw_head_r];

  always_comb begin
    rd_total = '0;
    for (int c = 0; c < NUM_RD_CLIENTS; c++) rd_total = rd_total + rd_open_r[c];
  end

  // Count out the quiet period and hold each client's burst length
  always @(posedge i_clk) begin
    init_r <= 1'b0;
    for (int c = 0; c < NUM_RD_CLIENTS; c++) rd_len_r[c] <= i_rd_len[c];
    for (int c = 0; c < NUM_WR_CLIENTS; c++) wr_len_r[c] <= i_wr_len[c];
    if (!i_rst_n) since_r <= '0;
    else if (!running) since_r <= since_r + QUIET_W'(1);
  end

  // Tag client requests and beats with their client and sequence number
  // Slot numbers and deadlines stay below four, which still gives every order of the four heads.
  always @(*) begin
    if (init_r) assume (!i_rst_n);
    assume (i_slot_num < slot_num_t'(4));
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      if (!init_r) assume (i_rd_len[c] == rd_len_r[c]);
      assume (i_rd_len[c] <= BURST_LEN_W'(2));
      if (i_rd_req[c].valid) begin
        assume (i_rd_req[c].len == i_rd_len[c]);
        assume (i_rd_req[c].deadline < slot_num_t'(4));
        assume (i_rd_req[c].addr[3:0] == '0);
        assume ({1'b0, i_rd_req[c].addr[11:4]} + 9'(i_rd_req[c].len) <= 9'd255);
        assume (i_rd_req[c].addr[13:12] == 2'(c));
        assume (i_rd_req[c].addr[17:14] == rd_asked_r[c]);
      end
    end
    for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
      if (!init_r) assume (i_wr_len[c] == wr_len_r[c]);
      assume (i_wr_len[c] <= BURST_LEN_W'(2));
      if (i_wr_req[c].valid) begin
        assume (i_wr_req[c].len == i_wr_len[c]);
        assume (i_wr_req[c].addr[3:0] == '0);
        assume ({1'b0, i_wr_req[c].addr[11:4]} + 9'(i_wr_req[c].len) <= 9'd255);
        assume (i_wr_req[c].addr[12] == 1'(c));
        assume (i_wr_req[c].addr[16:13] == wr_asked_r[c]);
      end
      if (i_wr_beat[c].valid) begin
        assume (i_wr_beat[c].data[0] == 1'(c));
        assume (i_wr_beat[c].data[BEAT_TAG_W:1] == wr_given_r[c]);
      end
    end
  end

  // Answer only open bursts once running, anything stale before that
  // With FILL_FIRST no read data returns and no write is requested until all read credits are in use.
  always @(*) begin
    if (FILL_FIRST && !filled_r) begin
      assume (!(running && i_axi_rvalid));
      assume (i_wr_req == '0);
    end
    if (running && i_axi_rvalid) begin
      assume (32'(i_axi_rid) < NUM_RD_CLIENTS);
      assume (rd_open_r[2'(i_axi_rid)] != '0);
      assume (i_axi_rlast == (rd_beat_r[2'(i_axi_rid)] == rd_len_r[2'(i_axi_rid)]));
    end
    if (running && i_axi_bvalid) begin
      assume (32'(i_axi_bid) < NUM_WR_CLIENTS);
      assume (wr_done_r[1'(i_axi_bid)] != '0);
    end
  end

  // Track requests, bursts and beats on both sides
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
        rd_asked_r[c]  <= '0;
        rd_issued_r[c] <= '0;
        rd_open_r[c]   <= '0;
        rd_beat_r[c]   <= '0;
      end
      for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
        wr_asked_r[c]  <= '0;
        wr_issued_r[c] <= '0;
        wr_given_r[c]  <= '0;
        wr_sent_r[c]   <= '0;
        wr_done_r[c]   <= '0;
      end
      aw_head_r  <= '0;
      aw_tail_r  <= '0;
      aw_count_r <= '0;
      w_beat_r   <= '0;
    end else begin
      for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
        if (i_rd_req[c].valid && rd_ready[c]) rd_asked_r[c] <= rd_asked_r[c] + SEQ_W'(1);
        if (ar_fire && arid == AXI_ID_W'(c)) rd_issued_r[c] <= rd_issued_r[c] + SEQ_W'(1);
        rd_open_r[c] <= rd_open_r[c] + COUNT_W'(ar_fire && arid == AXI_ID_W'(c)) -
                        COUNT_W'(running && r_fire && i_axi_rlast && i_axi_rid == AXI_ID_W'(c));
        if (running && r_fire && i_axi_rid == AXI_ID_W'(c)) begin
          rd_beat_r[c] <= i_axi_rlast ? '0 : rd_beat_r[c] + BURST_LEN_W'(1);
        end
      end

      for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
        if (i_wr_req[c].valid && wr_ready[c]) wr_asked_r[c] <= wr_asked_r[c] + SEQ_W'(1);
        if (aw_fire && awid == AXI_ID_W'(c)) wr_issued_r[c] <= wr_issued_r[c] + SEQ_W'(1);
        if (i_wr_beat[c].valid && wr_beat_ready[c]) wr_given_r[c] <= wr_given_r[c] + BEAT_TAG_W'(1);
        if (w_fire && head_id == 1'(c)) wr_sent_r[c] <= wr_sent_r[c] + BEAT_TAG_W'(1);
        wr_done_r[c] <= wr_done_r[c] + COUNT_W'(w_fire && wlast && head_id == 1'(c)) -
                        COUNT_W'(running && b_fire && i_axi_bid == AXI_ID_W'(c));
      end

      if (aw_fire) begin
        aw_id_r[aw_tail_r] <= awid[0];
        aw_tail_r <= aw_tail_r + AW_PTR_W'(1);
      end
      if (w_fire && wlast) aw_head_r <= aw_head_r + AW_PTR_W'(1);
      aw_count_r <= aw_count_r + (AW_PTR_W + 1)'(aw_fire) - (AW_PTR_W + 1)'(w_fire && wlast);
      if (w_fire) w_beat_r <= wlast ? '0 : w_beat_r + BURST_LEN_W'(1);
    end
  end

  // Note when every read credit has been in use
  always @(posedge i_clk) begin
    if (!i_rst_n) filled_r <= 1'b0;
    else if (rd_total == COUNT_W'(MAX_READS_IN_FLIGHT)) filled_r <= 1'b1;
  end

  // Remember each response for the delivery check
  always @(posedge i_clk) begin
    r_taken_r <= i_rst_n && running && r_fire;
    r_id_r    <= i_axi_rid;
    r_data_r  <= i_axi_rdata;
    r_last_r  <= i_axi_rlast;
    r_err_r   <= i_axi_rresp[1];
    b_taken_r <= i_rst_n && running && b_fire;
    b_id_r    <= i_axi_bid;
    b_err_r   <= i_axi_bresp[1];
  end

  // Tie the harness counts to the block, so the checks hold over any number of cycles
  always @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      assert (since_r <= QUIET_W'(QUIET_CYCLES));
      assert (32'(since_r) + 32'(u_mem.quiet_count_r) == QUIET_CYCLES);
      assert (u_mem.run_r == running);
      for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
        assert (rd_open_r[c] == u_mem.u_rd.issued_r[c]);
      end

      // Repeat the credit invariants, which mem_credit and mem_route_rd remove with the unit checks
      assert (7'(u_mem.u_rd.in_flight_r) == u_mem.u_rd.chk_issued_sum);
      assert (u_mem.u_rd.chk_order_ok && u_mem.u_rd.chk_ar_ok);
      assert (u_mem.u_rd.chk_order_sum <= 7'(u_mem.u_rd.chk_entries));
    end
  end

  // Route invariants on the read side
  typedef struct packed {
    logic [AXI_ID_W-1:0]    id;
    logic [AXI_ADDR_W-1:0]  addr;
    logic [BURST_LEN_W-1:0] len;
  } stage_t;

  localparam int unsigned W_LAST_BIT = 0;
  localparam int unsigned W_DATA_LSB = AXI_STRB_W + 1;

  function automatic logic page_ok(logic [AXI_ADDR_W-1:0] addr, logic [BURST_LEN_W-1:0] len);
    return addr[3:0] == '0 && {1'b0, addr[11:4]} + 9'(len) <= 9'd255;
  endfunction

  stage_t ar_head;
  stage_t ar_spare;

  assign ar_head  = u_mem.u_rd.u_ar.head_r;
  assign ar_spare = u_mem.u_rd.u_ar.spare_r;

  for (genvar c = 0; c < NUM_RD_CLIENTS; c++) begin : g_rd_inv
    pv_rd_req_t       req_head;
    pv_rd_req_t       req_spare;
    logic       [1:0] req_count;

    assign req_head  = u_mem.u_rd.g_client[c].u_req.head_r;
    assign req_spare = u_mem.u_rd.g_client[c].u_req.spare_r;
    assign req_count = u_mem.u_rd.g_client[c].u_req.count_r;

    // Tie each buffered request to the client tag count
    always @(posedge i_clk) begin
      if (i_rst_n && !init_r && !FILL_FIRST && CHECK_RD) begin
        assert (rd_asked_r[c] == rd_issued_r[c] + SEQ_W'(u_mem.u_rd.chk_ar_held[c]) +
                SEQ_W'(req_count));
        if (req_count != '0) begin
          assert (req_head.addr[13:12] == 2'(c) && req_head.len == rd_len_r[c]);
          assert (req_head.addr[17:14] == rd_asked_r[c] - SEQ_W'(req_count));
          assert (page_ok(req_head.addr, req_head.len));
        end
        if (req_count == 2'd2) begin
          assert (req_spare.addr[13:12] == 2'(c) && req_spare.len == rd_len_r[c]);
          assert (req_spare.addr[17:14] == rd_asked_r[c] - SEQ_W'(1));
          assert (page_ok(req_spare.addr, req_spare.len));
        end
        assert (u_mem.u_rd.beat_r[c] == rd_beat_r[c]);
      end
    end
  end

  // Tie the AR stage and the issue order to the client tags and lengths
  always @(posedge i_clk) begin
    if (i_rst_n && !init_r && !FILL_FIRST && CHECK_RD) begin
      if (u_mem.u_rd.u_ar.count_r != '0) begin
        assert (ar_head.addr[13:12] == 2'(ar_head.id));
        assert (ar_head.addr[17:14] == rd_issued_r[2'(ar_head.id)]);
        assert (ar_head.len == rd_len_r[2'(ar_head.id)]);
        assert (page_ok(ar_head.addr, ar_head.len));
      end
      if (u_mem.u_rd.u_ar.count_r == 2'd2) begin
        assert (ar_spare.addr[13:12] == 2'(ar_spare.id));
        assert (ar_spare.addr[17:14] ==
                rd_issued_r[2'(ar_spare.id)] + SEQ_W'(ar_head.id == ar_spare.id));
        assert (ar_spare.len == rd_len_r[2'(ar_spare.id)]);
        assert (page_ok(ar_spare.addr, ar_spare.len));
      end
    end
  end

  // Repeat the unit read checks that mem_route_rd removes, all but the burst length check
  always @(posedge i_clk) begin
    if (i_rst_n && !init_r && !FILL_FIRST && CHECK_RD) begin
      assert (u_mem.u_rd.chk_stored_ok);
      if (u_mem.u_rd.grant) assert (u_mem.u_rd.grant_req.valid);
      if (running && i_axi_rvalid && rready) assert (u_mem.u_rd.r_matched);
      if (u_mem.u_rd.past_valid_r && u_mem.u_rd.past_ar_wait_r) begin
        assert (arvalid && u_mem.u_rd.ar_out == u_mem.u_rd.past_ar_r);
      end
    end
  end

  // Route invariants on the write side
  stage_t                           aw_head;
  stage_t                           aw_spare;
  logic   [AXI_STRB_W+AXI_DATA_W:0] w_head;
  logic   [AXI_STRB_W+AXI_DATA_W:0] w_spare;
  logic   [                    1:0] w_count;
  logic   [                    2:0] w_lasts;
  logic                             queue_id    [      AW_QUEUE];
  logic   [                    2:0] order_count;
  logic   [        BURST_LEN_W-1:0] unit_beat;
  logic   [         BEAT_TAG_W-1:0] w_held      [NUM_WR_CLIENTS];
  logic   [            COUNT_W-1:0] queued      [NUM_WR_CLIENTS];

  assign aw_head = u_mem.u_wr.u_aw.head_r;
  assign aw_spare = u_mem.u_wr.u_aw.spare_r;
  assign w_head = u_mem.u_wr.u_w.head_r;
  assign w_spare = u_mem.u_wr.u_w.spare_r;
  assign w_count = u_mem.u_wr.u_w.count_r;
  assign w_lasts = 3'(u_mem.u_wr.chk_w_lasts);
  assign order_count = 3'(u_mem.u_wr.order_count);

  always_comb begin
    for (int i = 0; i < AW_QUEUE; i++) queue_id[i] = aw_id_r[AW_PTR_W'(aw_head_r+AW_PTR_W'(i))];
    for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
      w_held[c] = BEAT_TAG_W'(w_count != '0 && w_head[W_DATA_LSB] == 1'(c)) +
                  BEAT_TAG_W'(w_count == 2'd2 && w_spare[W_DATA_LSB] == 1'(c));
      queued[c] = '0;
      for (int i = 0; i < AW_QUEUE; i++) begin
        if (AW_PTR_W'(i) < aw_count_r && queue_id[i] == 1'(c)) queued[c] = queued[c] + COUNT_W'(1);
      end
    end
    case (w_count)
      2'd0: unit_beat = w_beat_r;
      2'd1: unit_beat = w_head[W_LAST_BIT] ? '0 : w_beat_r + BURST_LEN_W'(1);
      default:
      unit_beat = w_spare[W_LAST_BIT] ? '0 :
          w_head[W_LAST_BIT] ? BURST_LEN_W'(1) : w_beat_r + BURST_LEN_W'(2);
    endcase
  end

  // Tie the AW stage, the W order queue and the W stage to the client tags and the bus
  always @(posedge i_clk) begin
    if (i_rst_n && !init_r && !FILL_FIRST && CHECK_WR) begin
      for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
        assert (wr_asked_r[c] == wr_issued_r[c] + SEQ_W'(u_mem.u_wr.chk_aw_held[c]));
        assert (wr_given_r[c] == wr_sent_r[c] + w_held[c]);
        assert (32'(u_mem.u_wr.aw_issued_r[c]) == 32'(wr_done_r[c]) + 32'(queued[c]));
      end
      if (u_mem.u_wr.u_aw.count_r != '0) begin
        assert (aw_head.addr[12] == aw_head.id[0]);
        assert (aw_head.addr[16:13] == wr_issued_r[1'(aw_head.id)]);
        assert (aw_head.len == wr_len_r[1'(aw_head.id)]);
        assert (page_ok(aw_head.addr, aw_head.len));
      end
      if (u_mem.u_wr.u_aw.count_r == 2'd2) begin
        assert (aw_spare.addr[12] == aw_spare.id[0]);
        assert (aw_spare.addr[16:13] ==
                wr_issued_r[1'(aw_spare.id)] + SEQ_W'(aw_head.id == aw_spare.id));
        assert (aw_spare.len == wr_len_r[1'(aw_spare.id)]);
        assert (page_ok(aw_spare.addr, aw_spare.len));
      end

      assert (32'(aw_count_r) == 32'(order_count) + 32'(w_lasts));
      assert (aw_tail_r == aw_head_r + AW_PTR_W'(aw_count_r));
      if (aw_count_r == '0) assert (w_beat_r == '0);
      for (int j = 0; j < 4; j++) begin
        if (3'(j) < order_count) begin
          assert (u_mem.u_wr.u_w_order.g_flops.mem_r[2'(u_mem.u_wr.u_w_order.rd_ptr_r + 2'(j))] ==
                  {queue_id[3'(j)+w_lasts], wr_len_r[queue_id[3'(j)+w_lasts]]});
        end
      end
      if (!u_mem.u_wr.order_empty) assert (u_mem.u_wr.w_beat_r == unit_beat);

      if (w_count != '0) begin
        assert (w_head[W_DATA_LSB] == queue_id[0]);
        assert (w_head[W_DATA_LSB+1+:BEAT_TAG_W] == wr_sent_r[queue_id[0]]);
        assert (w_head[W_LAST_BIT] == (w_beat_r == wr_len_r[queue_id[0]]));
      end
      if (w_count == 2'd2 && !w_head[W_LAST_BIT]) begin
        assert (w_spare[W_DATA_LSB] == queue_id[0]);
        assert (w_spare[W_DATA_LSB+1+:BEAT_TAG_W] == wr_sent_r[queue_id[0]] + BEAT_TAG_W'(1));
        assert (w_spare[W_LAST_BIT] == (w_beat_r + BURST_LEN_W'(1) == wr_len_r[queue_id[0]]));
      end
      if (w_count == 2'd2 && w_head[W_LAST_BIT]) begin
        assert (w_spare[W_DATA_LSB] == queue_id[1]);
        assert (w_spare[W_DATA_LSB+1+:BEAT_TAG_W] ==
                wr_sent_r[queue_id[1]] + BEAT_TAG_W'(queue_id[1] == queue_id[0]));
        assert (w_spare[W_LAST_BIT] == (wr_len_r[queue_id[1]] == '0));
      end
    end
  end

  // Check requests reach the bus in order and responses reach their client
  always @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      assert (rd_total <= COUNT_W'(MAX_READS_IN_FLIGHT));
    end

    // The credit job checks the limit alone, to keep its deeper run short
    if (i_rst_n && !init_r && !FILL_FIRST) begin
      if (!running) begin
        assert (!arvalid && !awvalid);
        assert (rd_ready == '0 && wr_ready == '0);
      end

    end

    // Check the read side
    if (i_rst_n && !init_r && !FILL_FIRST && CHECK_RD) begin
      if (ar_fire) begin
        assert (32'(arid) < NUM_RD_CLIENTS);
        assert (araddr[13:12] == 2'(arid));
        assert (araddr[17:14] == rd_issued_r[2'(arid)]);
        assert (arlen == AXI_LEN_W'(rd_len_r[2'(arid)]));
      end

      for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
        if (r_taken_r && r_id_r == AXI_ID_W'(c)) begin
          assert (rd_beat[c].valid);
          assert (rd_beat[c].data == r_data_r);
          assert (rd_beat[c].last == r_last_r);
          assert (rd_beat[c].err == r_err_r);
        end else begin
          assert (!rd_beat[c].valid);
        end
      end

    end

    // Check the write side
    if (i_rst_n && !init_r && !FILL_FIRST && CHECK_WR) begin
      if (aw_fire) begin
        assert (32'(awid) < NUM_WR_CLIENTS);
        assert (awaddr[12] == awid[0]);
        assert (awaddr[16:13] == wr_issued_r[1'(awid)]);
        assert (awlen == AXI_LEN_W'(wr_len_r[1'(awid)]));
      end

      if (wvalid) begin
        assert (aw_count_r != '0);
        assert (wdata[0] == head_id);
        assert (wdata[BEAT_TAG_W:1] == wr_sent_r[head_id]);
        assert (wlast == (w_beat_r == wr_len_r[head_id]));
      end

      for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
        if (b_taken_r && b_id_r == AXI_ID_W'(c)) begin
          assert (wr_rsp[c].valid && wr_rsp[c].err == b_err_r);
        end else begin
          assert (!wr_rsp[c].valid);
        end
      end
    end
  end

  // Reach a delivered read burst, a delivered write response, a full W order queue and the
  // credit limit
  always @(posedge i_clk) begin
    if (i_rst_n && !init_r && !FILL_FIRST) begin
      cover (r_taken_r && r_last_r);
      cover (b_taken_r);
      cover (u_mem.u_wr.order_full);
    end
    if (i_rst_n && !init_r && FILL_FIRST) cover (rd_total == COUNT_W'(MAX_READS_IN_FLIGHT));
  end

  pv_mem #(
      .QUIET_CYCLES(QUIET_CYCLES)
  ) u_mem (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_slot_num     (i_slot_num),
      .i_slot_start   (i_slot_start),
      .i_rd_req       (i_rd_req),
      .o_rd_ready     (rd_ready),
      .o_rd_beat      (rd_beat),
      .o_rd_err       (rd_err),
      .i_wr_req       (i_wr_req),
      .o_wr_ready     (wr_ready),
      .i_wr_beat      (i_wr_beat),
      .o_wr_beat_ready(wr_beat_ready),
      .o_wr_rsp       (wr_rsp),
      .o_axi_awid     (awid),
      .o_axi_awaddr   (awaddr),
      .o_axi_awlen    (awlen),
      .o_axi_awsize   (awsize),
      .o_axi_awburst  (awburst),
      .o_axi_awlock   (awlock),
      .o_axi_awcache  (awcache),
      .o_axi_awprot   (awprot),
      .o_axi_awvalid  (awvalid),
      .i_axi_awready  (i_axi_awready),
      .o_axi_wdata    (wdata),
      .o_axi_wstrb    (wstrb),
      .o_axi_wlast    (wlast),
      .o_axi_wvalid   (wvalid),
      .i_axi_wready   (i_axi_wready),
      .i_axi_bid      (i_axi_bid),
      .i_axi_bresp    (i_axi_bresp),
      .i_axi_bvalid   (i_axi_bvalid),
      .o_axi_bready   (bready),
      .o_axi_arid     (arid),
      .o_axi_araddr   (araddr),
      .o_axi_arlen    (arlen),
      .o_axi_arsize   (arsize),
      .o_axi_arburst  (arburst),
      .o_axi_arlock   (arlock),
      .o_axi_arcache  (arcache),
      .o_axi_arprot   (arprot),
      .o_axi_arvalid  (arvalid),
      .i_axi_arready  (i_axi_arready),
      .i_axi_rid      (i_axi_rid),
      .i_axi_rdata    (i_axi_rdata),
      .i_axi_rresp    (i_axi_rresp),
      .i_axi_rlast    (i_axi_rlast),
      .i_axi_rvalid   (i_axi_rvalid),
      .o_axi_rready   (rready)
  );

endmodule
