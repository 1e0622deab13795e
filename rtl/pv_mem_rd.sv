// AXI read path and deadline tracking
module pv_mem_rd
  import pv_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_run,
    input  slot_num_t                        i_slot_num,
    input  logic                             i_slot_start,
    // Read clients
    input  pv_rd_req_t  [NUM_RD_CLIENTS-1:0] i_rd_req,
    output logic        [NUM_RD_CLIENTS-1:0] o_rd_ready,
    output pv_rd_beat_t [NUM_RD_CLIENTS-1:0] o_rd_beat,
    output pv_rd_err_t                       o_rd_err,
    // AXI4 read address
    output logic        [      AXI_ID_W-1:0] o_axi_arid,
    output logic        [    AXI_ADDR_W-1:0] o_axi_araddr,
    output logic        [     AXI_LEN_W-1:0] o_axi_arlen,
    output logic                             o_axi_arvalid,
    input  logic                             i_axi_arready,
    // AXI4 read data
    input  logic        [      AXI_ID_W-1:0] i_axi_rid,
    input  logic        [    AXI_DATA_W-1:0] i_axi_rdata,
    input  logic        [               1:0] i_axi_rresp,
    input  logic                             i_axi_rlast,
    input  logic                             i_axi_rvalid,
    input  logic                             i_axi_rready
);

  localparam int unsigned ENTRIES = MAX_READS_IN_FLIGHT;
  localparam int unsigned IDX_W = $clog2(ENTRIES);
  localparam int unsigned COUNT_W = IDX_W + 1;
  localparam int unsigned CLIENT_W = $clog2(NUM_RD_CLIENTS);
  localparam int unsigned GROUP = 4;
  localparam int unsigned GROUPS = ENTRIES / GROUP;
  localparam int unsigned AR_W = AXI_ID_W + AXI_ADDR_W + BURST_LEN_W;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  typedef struct packed {
    logic [AXI_ID_W-1:0]    id;
    logic [AXI_ADDR_W-1:0]  addr;
    logic [BURST_LEN_W-1:0] len;
  } ar_t;

  // Client request stages
  pv_rd_req_t [NUM_RD_CLIENTS-1:0]                     head;
  logic       [NUM_RD_CLIENTS-1:0]                     head_valid;
  logic       [NUM_RD_CLIENTS-1:0]                     client_room;
  logic       [NUM_RD_CLIENTS-1:0]                     client_push;
  logic       [NUM_RD_CLIENTS-1:0]                     client_pop;

  // Arbitration
  slot_num_t  [NUM_RD_CLIENTS-1:0]                     slack;
  logic       [NUM_RD_CLIENTS-1:0]                     overdue;
  logic       [NUM_RD_CLIENTS-1:0][NUM_RD_CLIENTS-1:0] precedes;
  logic       [NUM_RD_CLIENTS-1:0]                     winner;
  logic       [      CLIENT_W-1:0]                     winner_idx;
  logic                                                grant;
  logic                                                grant_late;
  pv_rd_req_t                                          grant_req;
  ar_t                                                 ar_in;
  ar_t                                                 ar_out;
  logic                                                ar_room;
  logic                                                ar_valid;

  // Outstanding bursts
  logic       [       ENTRIES-1:0]                     entry_valid_r;
  logic       [       ENTRIES-1:0]                     entry_late_r;
  err_kind_e                                           entry_err_r     [       ENTRIES];
  logic       [      CLIENT_W-1:0]                     entry_client_r  [       ENTRIES];
  slot_num_t                                           entry_deadline_r[       ENTRIES];
  mb_idx_t                                             entry_mb_r      [       ENTRIES];
  logic       [         IDX_W-1:0]                     alloc_idx;
  logic                                                free_any;

  // Per-client issue order, as entry numbers
  logic       [         IDX_W-1:0]                     order_r         [NUM_RD_CLIENTS] [ENTRIES];
  logic       [         IDX_W-1:0]                     order_wr_r      [NUM_RD_CLIENTS];
  logic       [         IDX_W-1:0]                     order_rd_r      [NUM_RD_CLIENTS];
  logic       [       COUNT_W-1:0]                     order_count_r   [NUM_RD_CLIENTS];

  // Read data
  logic                                                r_fire;
  logic                                                r_take;
  logic       [      CLIENT_W-1:0]                     r_client;
  logic                                                r_known;
  logic       [         IDX_W-1:0]                     r_entry;
  logic                                                r_err;
  err_kind_e                                           r_kind;
  err_kind_e                                           r_entry_err;
  logic       [NUM_RD_CLIENTS-1:0]                     beat_valid_r;
  logic       [    AXI_DATA_W-1:0]                     beat_data_r;
  logic                                                beat_last_r;
  logic                                                beat_err_r;

  // Error reports
  logic       [       ENTRIES-1:0]                     late_due;
  logic       [       ENTRIES-1:0]                     late_hit;
  logic       [       ENTRIES-1:0]                     late_hit_r;
  pv_rd_err_t [        GROUPS-1:0]                     group_best;
  pv_rd_err_t [        GROUPS-1:0]                     group_best_r;
  pv_rd_err_t                                          late_best;
  pv_rd_err_t                                          late_best_r;
  pv_rd_err_t                                          done_err;
  pv_rd_err_t                                          done_err_r;
  pv_rd_err_t                                          report;
  pv_rd_err_t                                          report_r;

  if (ENTRIES != GROUP * GROUPS || GROUPS != GROUP) begin : g_entry_check
    $error("late report reduction expects 16 entries");
  end

  // Pick the report with the smaller macroblock index
  function automatic pv_rd_err_t first_report(pv_rd_err_t a, pv_rd_err_t b);
    if (!a.valid) return b;
    if (!b.valid) return a;
    return (b.mb_idx < a.mb_idx) ? b : a;
  endfunction

`ifdef FORMAL
  `define PV_MEM_RD_CHECK
`elsif SYNTHESIS
`else
  `define PV_MEM_RD_CHECK
`endif

`ifdef PV_MEM_RD_CHECK
  localparam int unsigned REQ_VALID_BIT = $bits(pv_rd_req_t) - 1;

  logic [NUM_RD_CLIENTS-1:0] chk_stored_valid;
`endif

  // Buffer client requests
  for (genvar c = 0; c < NUM_RD_CLIENTS; c++) begin : g_client
    assign o_rd_ready[c]  = client_room[c] && i_run && i_rst_n;
    assign client_push[c] = i_rd_req[c].valid && o_rd_ready[c];

    pv_mem_stage #(
        .WIDTH($bits(pv_rd_req_t))
    ) u_req (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (client_push[c]),
        .i_data (i_rd_req[c]),
        .o_room (client_room[c]),
        .o_valid(head_valid[c]),
        .o_data (head[c]),
        .i_ready(client_pop[c])
    );

`ifdef PV_MEM_RD_CHECK
    assign chk_stored_valid[c] = (!head_valid[c] || head[c].valid) &&
        (u_req.count_r != 2'd2 || u_req.spare_r[REQ_VALID_BIT]);
`endif
  end

  // Rank heads by signed slack, ties to the lower client number
  always_comb begin
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      slack[c]   = head[c].deadline - i_slot_num;
      overdue[c] = slack[c][SLOT_NUM_W-1] || (slack[c] == '0);
    end
    for (int a = 0; a < NUM_RD_CLIENTS; a++) begin
      precedes[a][a] = 1'b1;
      for (int b = a + 1; b < NUM_RD_CLIENTS; b++) begin
        precedes[a][b] = head_valid[a] &&
            (!head_valid[b] || ($signed(slack[a]) <= $signed(slack[b])));
        precedes[b][a] = head_valid[b] && !precedes[a][b];
      end
    end
    for (int a = 0; a < NUM_RD_CLIENTS; a++) begin
      winner[a] = head_valid[a] && (&precedes[a]);
    end
  end

  // Find a free entry
  always_comb begin
    alloc_idx = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (!entry_valid_r[e]) alloc_idx = IDX_W'(e);
    end
  end

  assign free_any = !(&entry_valid_r);

  // Grant one request
  always_comb begin
    winner_idx = '0;
    grant_req  = '0;
    grant_late = 1'b0;
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      if (winner[c]) begin
        winner_idx = CLIENT_W'(c);
        grant_req  = head[c];
        grant_late = overdue[c];
      end
    end
  end

  assign grant      = (|head_valid) && free_any && ar_room && i_run;
  assign client_pop = winner & {NUM_RD_CLIENTS{grant}};

  always_comb begin
    ar_in      = '0;
    ar_in.id   = AXI_ID_W'(winner_idx);
    ar_in.addr = grant_req.addr;
    ar_in.len  = grant_req.len;
  end

  // Hold the AR channel
  pv_mem_stage #(
      .WIDTH(AR_W)
  ) u_ar (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (grant),
      .i_data (ar_in),
      .o_room (ar_room),
      .o_valid(ar_valid),
      .o_data (ar_out),
      .i_ready(i_axi_arready && i_rst_n)
  );

  assign o_axi_arvalid = ar_valid && i_rst_n;
  assign o_axi_arid    = ar_out.id;
  assign o_axi_araddr  = ar_out.addr;
  assign o_axi_arlen   = AXI_LEN_W'(ar_out.len);

  // Match read data to its burst
  assign r_fire        = i_axi_rvalid && i_axi_rready;
  assign r_client      = CLIENT_W'(i_axi_rid);
  assign r_known       = (32'(i_axi_rid) < NUM_RD_CLIENTS) && (order_count_r[r_client] != '0);
  assign r_take        = r_fire && i_run && r_known;
  assign r_entry       = order_r[r_client][order_rd_r[r_client]];
  assign r_entry_err   = entry_err_r[r_entry];
  assign r_err         = i_axi_rresp[1];
  assign r_kind        = (i_axi_rresp == RESP_DECERR) ? ERR_DECERR : ERR_SLVERR;

  // Find bursts that missed their slot
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      slot_num_t entry_slack;
      entry_slack = entry_deadline_r[e] - i_slot_num;
      late_due[e] = entry_valid_r[e] && !entry_late_r[e] &&
          (entry_slack[SLOT_NUM_W-1] || (entry_slack == '0));
    end
    late_hit = late_due & {ENTRIES{i_slot_start}};
    if (grant && grant_late) late_hit[alloc_idx] = 1'b1;
  end

  // Update entries
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_valid_r <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (grant && (alloc_idx == IDX_W'(e))) begin
          entry_valid_r[e] <= 1'b1;
        end else if (r_take && i_axi_rlast && (r_entry == IDX_W'(e))) begin
          entry_valid_r[e] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (grant && (alloc_idx == IDX_W'(e))) begin
        entry_late_r[e]     <= grant_late;
        entry_err_r[e]      <= ERR_NONE;
        entry_client_r[e]   <= winner_idx;
        entry_deadline_r[e] <= grant_req.deadline;
        entry_mb_r[e]       <= grant_req.mb_idx;
      end else begin
        if (late_hit[e]) entry_late_r[e] <= 1'b1;
        if (r_take && r_err && (r_entry == IDX_W'(e)) && (entry_err_r[e] == ERR_NONE)) begin
          entry_err_r[e] <= r_kind;
        end
      end
    end
  end

  // Update issue order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
        order_wr_r[c]    <= '0;
        order_rd_r[c]    <= '0;
        order_count_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
        logic push;
        logic pop;
        push = client_pop[c];
        pop  = r_take && i_axi_rlast && (r_client == CLIENT_W'(c));
        if (push) order_wr_r[c] <= order_wr_r[c] + 1'b1;
        if (pop) order_rd_r[c] <= order_rd_r[c] + 1'b1;
        order_count_r[c] <= order_count_r[c] + COUNT_W'(push) - COUNT_W'(pop);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      if (client_pop[c]) order_r[c][order_wr_r[c]] <= alloc_idx;
    end
  end

  // Deliver read beats
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= '0;
    end else begin
      for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
        beat_valid_r[c] <= r_take && (r_client == CLIENT_W'(c));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_take) begin
      beat_data_r <= i_axi_rdata;
      beat_last_r <= i_axi_rlast;
      beat_err_r  <= r_err;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      o_rd_beat[c]       = '0;
      o_rd_beat[c].valid = beat_valid_r[c] && i_rst_n;
      o_rd_beat[c].data  = beat_data_r;
      o_rd_beat[c].last  = beat_last_r;
      o_rd_beat[c].err   = beat_err_r;
    end
  end

  // Report a failed burst on its last beat
  always_comb begin
    done_err        = '0;
    done_err.valid  = r_take && i_axi_rlast && (r_err || (r_entry_err != ERR_NONE));
    done_err.kind   = (r_entry_err != ERR_NONE) ? r_entry_err : r_kind;
    done_err.client = 2'(r_client);
    done_err.mb_idx = entry_mb_r[r_entry];
  end

  // Reduce late bursts in two steps
  // An entry freed in the cycle of its hit cannot be reallocated before the group step reads it.
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      pv_rd_err_t cand[GROUP];
      for (int i = 0; i < GROUP; i++) begin
        cand[i]        = '0;
        cand[i].valid  = late_hit_r[g*GROUP+i];
        cand[i].kind   = ERR_LATE;
        cand[i].client = 2'(entry_client_r[g*GROUP+i]);
        cand[i].mb_idx = entry_mb_r[g*GROUP+i];
      end
      group_best[g] = first_report(first_report(cand[0], cand[1]), first_report(cand[2], cand[3]));
    end
    late_best = first_report(first_report(group_best_r[0], group_best_r[1]),
                             first_report(group_best_r[2], group_best_r[3]));
  end

  // Merge late and failed bursts
  // Only one report fits a cycle, so the one with the smaller mb_idx is kept and the other is
  // dropped. pv_slot needs only the first failing macroblock.
  assign report = first_report(late_best_r, done_err_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_hit_r   <= '0;
      group_best_r <= '0;
      late_best_r  <= '0;
      done_err_r   <= '0;
      report_r     <= '0;
    end else begin
      late_hit_r   <= late_hit;
      group_best_r <= group_best;
      late_best_r  <= late_best;
      done_err_r   <= done_err;
      report_r     <= report;
    end
  end

  always_comb begin
    o_rd_err       = report_r;
    o_rd_err.valid = report_r.valid && i_rst_n;
  end

`ifdef PV_MEM_RD_CHECK
  // Checker state
  logic [    COUNT_W-1:0] issued_r    [NUM_RD_CLIENTS];
  logic [      COUNT_W:0] in_flight_r;
  logic [BURST_LEN_W-1:0] len_r       [       ENTRIES];
  logic [BURST_LEN_W-1:0] beat_r      [NUM_RD_CLIENTS];
  logic                   ar_fire;
  logic                   r_done;
  logic                   ar_crosses;
  logic                   r_matched;
  logic                   r_last_ok;

  assign ar_fire    = o_axi_arvalid && i_axi_arready;
  assign r_done     = r_take && i_axi_rlast;
  assign ar_crosses = ({1'b0, o_axi_araddr[11:4]} + 9'(o_axi_arlen)) > 9'd255;
  assign r_matched  = r_known && (issued_r[r_client] != '0);
  assign r_last_ok  = i_axi_rlast == (beat_r[r_client] == len_r[r_entry]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= '0;
      for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
        issued_r[c] <= '0;
        beat_r[c]   <= '0;
      end
    end else begin
      in_flight_r <= in_flight_r + (COUNT_W + 1)'(ar_fire) - (COUNT_W + 1)'(r_done);
      for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
        issued_r[c] <= issued_r[c]
            + COUNT_W'(ar_fire && (o_axi_arid == AXI_ID_W'(c)))
            - COUNT_W'(r_done && (r_client == CLIENT_W'(c)));
        if (r_take && (r_client == CLIENT_W'(c))) begin
          beat_r[c] <= i_axi_rlast ? '0 : beat_r[c] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (grant && (alloc_idx == IDX_W'(e))) len_r[e] <= grant_req.len;
    end
  end

  // Derive the invariants behind the credit limit
  // A granted read waits in the AR stage until it is issued, and it holds its entry until its
  // last beat, so the issued reads never outnumber the entries in use.
  logic [ COUNT_W-1:0] chk_ar_held     [NUM_RD_CLIENTS];
  logic [ COUNT_W+1:0] chk_issued_sum;
  logic [ COUNT_W+1:0] chk_order_sum;
  logic [   COUNT_W:0] chk_entries;
  logic                chk_order_ok;
  logic                chk_ar_ok;
  logic [AXI_ID_W-1:0] chk_ar_head_id;
  logic [AXI_ID_W-1:0] chk_ar_spare_id;

  assign chk_ar_head_id  = u_ar.head_r[AR_W-1-:AXI_ID_W];
  assign chk_ar_spare_id = u_ar.spare_r[AR_W-1-:AXI_ID_W];

  always_comb begin
    chk_issued_sum = '0;
    chk_order_sum = '0;
    chk_entries = '0;
    chk_order_ok = 1'b1;
    for (int e = 0; e < ENTRIES; e++) chk_entries = chk_entries + (COUNT_W + 1)'(entry_valid_r[e]);
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      chk_ar_held[c] = COUNT_W'(u_ar.count_r != '0 && chk_ar_head_id == AXI_ID_W'(c)) +
                       COUNT_W'(u_ar.count_r == 2'd2 && chk_ar_spare_id == AXI_ID_W'(c));
      chk_issued_sum = chk_issued_sum + (COUNT_W + 2)'(issued_r[c]);
      chk_order_sum = chk_order_sum + (COUNT_W + 2)'(order_count_r[c]);
      if (order_count_r[c] != issued_r[c] + chk_ar_held[c] || issued_r[c] > order_count_r[c]) begin
        chk_order_ok = 1'b0;
      end
    end
    chk_ar_ok = u_ar.count_r <= 2'd2 &&
                (u_ar.count_r == '0 || 32'(chk_ar_head_id) < NUM_RD_CLIENTS) &&
                (u_ar.count_r != 2'd2 || 32'(chk_ar_spare_id) < NUM_RD_CLIENTS);
  end

  // Note an empty read path, as it stays through the quiet period
  logic chk_idle;

  always_comb begin
    chk_idle = entry_valid_r == '0 && head_valid == '0 && u_ar.count_r == '0 &&
               in_flight_r == '0 && beat_valid_r == '0 && late_hit_r == '0 &&
               !late_best_r.valid && !done_err_r.valid && !report_r.valid;
    for (int g = 0; g < GROUPS; g++) begin
      if (group_best_r[g].valid) chk_idle = 1'b0;
    end
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      if (order_count_r[c] != '0 || issued_r[c] != '0 || beat_r[c] != '0) chk_idle = 1'b0;
    end
  end

  // Derive the invariants behind the issue order
  // Each entry remembers the order slot it was given, so a live slot that names a valid entry
  // of its own client, whose slot is that one, is the only slot naming it.
  logic [  IDX_W-1:0] chk_slot_r        [       ENTRIES];
  logic [ENTRIES-1:0] chk_slot_live     [NUM_RD_CLIENTS];
  logic               chk_slots_ok;
  logic               chk_order_ptrs_ok;
  logic               chk_stored_ok;

  assign chk_stored_ok = &chk_stored_valid;

  always_ff @(posedge i_clk) begin
    if (grant) chk_slot_r[alloc_idx] <= order_wr_r[winner_idx];
  end

  always_comb begin
    chk_slots_ok = 1'b1;
    chk_order_ptrs_ok = 1'b1;
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      if (32'(order_count_r[c]) > ENTRIES ||
          order_wr_r[c] != order_rd_r[c] + IDX_W'(order_count_r[c])) begin
        chk_order_ptrs_ok = 1'b0;
      end
      for (int s = 0; s < ENTRIES; s++) begin
        logic [IDX_W-1:0] offset;
        logic [IDX_W-1:0] entry;
        offset = IDX_W'(s) - order_rd_r[c];
        entry = order_r[c][s];
        chk_slot_live[c][s] = COUNT_W'(offset) < order_count_r[c];
        for (int e = 0; e < ENTRIES; e++) begin
          if (chk_slot_live[c][s] && entry == IDX_W'(e) &&
              (!entry_valid_r[e] || entry_client_r[e] != CLIENT_W'(c) ||
               chk_slot_r[e] != IDX_W'(s))) begin
            chk_slots_ok = 1'b0;
          end
        end
      end
    end
    for (int e = 0; e < ENTRIES; e++) begin
      if (entry_valid_r[e] && 32'(entry_client_r[e]) >= NUM_RD_CLIENTS) chk_slots_ok = 1'b0;
    end
  end
`endif

`ifdef FORMAL
  // History for immediate assertions
  logic past_valid_r;
  logic past_ar_wait_r;
  ar_t  past_ar_r;

  always_ff @(posedge i_clk) begin
    past_valid_r   <= i_rst_n;
    past_ar_wait_r <= o_axi_arvalid && !i_axi_arready;
    past_ar_r      <= ar_out;
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (32'(in_flight_r) <= ENTRIES);
      if (o_axi_arvalid) assert (!ar_crosses);
      if (grant) assert (grant_req.valid);
      if (r_fire && i_run) assert (r_matched && r_last_ok);
      if (past_valid_r && past_ar_wait_r) assert (o_axi_arvalid && (ar_out == past_ar_r));
      assert ((COUNT_W + 2)'(in_flight_r) == chk_issued_sum);
      assert (chk_order_ok);
      assert (chk_order_sum <= (COUNT_W + 2)'(chk_entries));
      assert (chk_ar_ok);
      assert (chk_order_ptrs_ok && chk_slots_ok);
      assert (chk_stored_ok);
    end
  end
`endif

`ifndef SYNTHESIS
  // AR held until accepted
  property p_ar_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
        ar_out
    );
  endproperty
  assert property (p_ar_stable);

  // Reads in flight within credits
  property p_in_flight;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(in_flight_r) <= ENTRIES;
  endproperty
  assert property (p_in_flight);

  // No read burst crosses 4 KB
  property p_ar_page;
    @(posedge i_clk) disable iff (!i_rst_n) o_axi_arvalid |-> !ar_crosses && (o_axi_araddr[3:0] == '0);
  endproperty
  assert property (p_ar_page);

  // Every beat belongs to an issued burst of its ID
  property p_r_matched;
    @(posedge i_clk) disable iff (!i_rst_n) r_fire && i_run |-> r_matched && r_last_ok;
  endproperty
  assert property (p_r_matched);

  // Grant only a buffered request, never in the quiet period
  property p_grant_valid;
    @(posedge i_clk) disable iff (!i_rst_n) grant |-> grant_req.valid;
  endproperty
  assert property (p_grant_valid);

  property p_quiet;
    @(posedge i_clk) disable iff (!i_rst_n) !i_run |-> !grant && (o_rd_ready == '0);
  endproperty
  assert property (p_quiet);

  // Issued reads, AR stage and entries in use agree
  property p_in_flight_sum;
    @(posedge i_clk) disable iff (!i_rst_n) (COUNT_W + 2)'(in_flight_r) == chk_issued_sum;
  endproperty
  assert property (p_in_flight_sum);

  property p_order_count;
    @(posedge i_clk) disable iff (!i_rst_n) chk_order_ok && chk_ar_ok;
  endproperty
  assert property (p_order_count);

  property p_entries_used;
    @(posedge i_clk) disable iff (!i_rst_n) chk_order_sum <= (COUNT_W + 2)'(chk_entries);
  endproperty
  assert property (p_entries_used);

  // Live order slots name distinct valid entries of their client
  property p_order_slots;
    @(posedge i_clk) disable iff (!i_rst_n) chk_order_ptrs_ok && chk_slots_ok;
  endproperty
  assert property (p_order_slots);

  // Buffered requests are valid
  property p_stored_valid;
    @(posedge i_clk) disable iff (!i_rst_n) chk_stored_ok;
  endproperty
  assert property (p_stored_valid);
`endif

`ifdef PV_MEM_RD_CHECK
  `undef PV_MEM_RD_CHECK
`endif

endmodule
