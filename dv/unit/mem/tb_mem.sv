// pv_mem unit testbench
module tb_mem;
  import pv_pkg::*;
  import tb_mem_pkg::*;

  localparam int NR = NUM_RD_CLIENTS;
  localparam int NW = NUM_WR_CLIENTS;
  localparam longint WATCHDOG_CYCLES = 200000;
  localparam int DROP_WINDOW = 40;
  localparam int MB_WRAP = 8000;

  typedef struct {
    int unsigned addr;
    int          len;
    longint      deadline;
    int          mb;
    int          beat;
    bit          late;
    bit          err_seen;
    err_kind_e   err_kind;
  } rd_t;

  typedef struct {
    int unsigned        addr;
    int                 len;
    logic [15:0][127:0] data;
    logic [15:0][15:0]  strb;
    bit                 err;
    int                 sent;
  } wr_t;

  typedef struct {
    err_kind_e kind;
    int        client;
    int        mb;
    longint    cycle;
    int        delay;
    bit        exact;
  } report_t;

  typedef struct {
    int          id;
    int unsigned addr;
    longint      cycle;
  } ar_log_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  slot_num_t                    slot_num;
  logic                         slot_start;
  pv_rd_req_t  [        NR-1:0] rd_req;
  logic        [        NR-1:0] rd_ready;
  pv_rd_beat_t [        NR-1:0] rd_beat;
  pv_rd_err_t                   rd_err;
  pv_wr_req_t  [        NW-1:0] wr_req;
  logic        [        NW-1:0] wr_ready;
  pv_wr_beat_t [        NW-1:0] wr_beat;
  logic        [        NW-1:0] wr_beat_ready;
  pv_wr_rsp_t  [        NW-1:0] wr_rsp;
  logic        [  AXI_ID_W-1:0] awid;
  logic        [AXI_ADDR_W-1:0] awaddr;
  logic        [ AXI_LEN_W-1:0] awlen;
  logic        [           2:0] awsize;
  logic        [           1:0] awburst;
  logic                         awlock;
  logic        [           3:0] awcache;
  logic        [           2:0] awprot;
  logic                         awvalid;
  logic                         awready;
  logic        [AXI_DATA_W-1:0] wdata;
  logic        [AXI_STRB_W-1:0] wstrb;
  logic                         wlast;
  logic                         wvalid;
  logic                         wready;
  logic        [  AXI_ID_W-1:0] bid;
  logic        [           1:0] bresp;
  logic                         bvalid;
  logic                         bready;
  logic        [  AXI_ID_W-1:0] arid;
  logic        [AXI_ADDR_W-1:0] araddr;
  logic        [ AXI_LEN_W-1:0] arlen;
  logic        [           2:0] arsize;
  logic        [           1:0] arburst;
  logic                         arlock;
  logic        [           3:0] arcache;
  logic        [           2:0] arprot;
  logic                         arvalid;
  logic                         arready;
  logic        [  AXI_ID_W-1:0] rid;
  logic        [AXI_DATA_W-1:0] rdata;
  logic        [           1:0] rresp;
  logic                         rlast;
  logic                         rvalid;
  logic                         rready;

  // Bus conditions
  int unsigned                  busy_pct = 0;
  int unsigned                  stall_pct = 0;
  int unsigned                  lat_min = 0;
  int unsigned                  lat_max = 0;
  int unsigned                  slow_lat = 1500;
  int                           live_reads;
  int                           live_per_id                 [16];
  int                           stale_left;
  longint                       last_stale_cycle;
  int                           axi_errors;

  pv_mem #(
      .QUIET_CYCLES(TB_QUIET)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_slot_num     (slot_num),
      .i_slot_start   (slot_start),
      .i_rd_req       (rd_req),
      .o_rd_ready     (rd_ready),
      .o_rd_beat      (rd_beat),
      .o_rd_err       (rd_err),
      .i_wr_req       (wr_req),
      .o_wr_ready     (wr_ready),
      .i_wr_beat      (wr_beat),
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
      .i_axi_awready  (awready),
      .o_axi_wdata    (wdata),
      .o_axi_wstrb    (wstrb),
      .o_axi_wlast    (wlast),
      .o_axi_wvalid   (wvalid),
      .i_axi_wready   (wready),
      .i_axi_bid      (bid),
      .i_axi_bresp    (bresp),
      .i_axi_bvalid   (bvalid),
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
      .i_axi_arready  (arready),
      .i_axi_rid      (rid),
      .i_axi_rdata    (rdata),
      .i_axi_rresp    (rresp),
      .i_axi_rlast    (rlast),
      .i_axi_rvalid   (rvalid),
      .o_axi_rready   (rready)
  );

  tb_mem_axi u_axi (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_busy_pct        (busy_pct),
      .i_stall_pct       (stall_pct),
      .i_lat_min         (lat_min),
      .i_lat_max         (lat_max),
      .i_slow_lat        (slow_lat),
      .i_awid            (awid),
      .i_awaddr          (awaddr),
      .i_awlen           (awlen),
      .i_awsize          (awsize),
      .i_awburst         (awburst),
      .i_awlock          (awlock),
      .i_awcache         (awcache),
      .i_awprot          (awprot),
      .i_awvalid         (awvalid),
      .o_awready         (awready),
      .i_wdata           (wdata),
      .i_wstrb           (wstrb),
      .i_wlast           (wlast),
      .i_wvalid          (wvalid),
      .o_wready          (wready),
      .o_bid             (bid),
      .o_bresp           (bresp),
      .o_bvalid          (bvalid),
      .i_bready          (bready),
      .i_arid            (arid),
      .i_araddr          (araddr),
      .i_arlen           (arlen),
      .i_arsize          (arsize),
      .i_arburst         (arburst),
      .i_arlock          (arlock),
      .i_arcache         (arcache),
      .i_arprot          (arprot),
      .i_arvalid         (arvalid),
      .o_arready         (arready),
      .o_rid             (rid),
      .o_rdata           (rdata),
      .o_rresp           (rresp),
      .o_rlast           (rlast),
      .o_rvalid          (rvalid),
      .i_rready          (rready),
      .o_live_reads      (live_reads),
      .o_live_per_id     (live_per_id),
      .o_stale_left      (stale_left),
      .o_last_stale_cycle(last_stale_cycle),
      .o_errors          (axi_errors)
  );

  // Testbench state
  rd_t          rd_pend                     [NR]           [$];
  rd_t          rd_out                      [NR]           [$];
  bit           rd_show                     [NR];
  wr_t          wr_pend                     [NW]           [$];
  wr_t          wr_data_q                   [NW]           [$];
  wr_t          wr_rsp_q                    [NW]           [$];
  bit           wr_show                     [NW];
  bit           beat_show                   [NW];
  report_t      exp_rep                     [ $];
  report_t      act_rep                     [ $];
  ar_log_t      ar_log                      [ $];
  byte unsigned exp_mem                     [int unsigned];

  longint       cyc = 0;
  longint       slot_abs = 0;
  int           slot_count = 0;
  longint       since_release = -1;
  longint       release_cycle = 0;
  int           errors = 0;
  bit           gen_on = 0;
  int unsigned  err_pct = 0;
  int unsigned  gap_pct = 20;
  bit           measure_on = 0;
  longint       min_margin = 64'sh7FFF_FFFF;
  int           max_live = 0;
  longint       full_with_map = 0;
  bit           log_ar = 0;
  int unsigned  rec_ptr = REC_BASE;
  int unsigned  bs_ptr = BS_BASE;
  longint       bursts_read = 0;
  longint       bursts_written = 0;
  bit           first_access_read           [NR];
  bit           first_access_write          [NW];
  int           first_access_seen = 0;
  int           last_wr_grant = WR_BS;
  int           wr_ties = 0;
  int           reports_matched = 0;

  task automatic fail(string msg);
    $display("[cycle %0d] ERROR: %s", cyc, msg);
    errors++;
  endtask

  function automatic longint slot_start_cycle(longint slot);
    return slot * SLOT_CYCLES;
  endfunction

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  // Choose an address in a region, or now and then in an error range
  function automatic int unsigned pick_addr(int unsigned base, int unsigned align);
    int unsigned offset;
    if (chance(err_pct)) begin
      if (chance(25)) return MIXED_BASE + 32'h40;
      offset = $urandom_range(32'h1FFF) & ~(align - 1);
      return (chance(50) ? SLVERR_BASE : DECERR_BASE) + offset;
    end
    offset = $urandom_range(REGION_SIZE - 1) & ~(align - 1);
    return base + offset;
  endfunction

  // Choose a map row, 128-byte aligned, or now and then one in an error range
  function automatic int unsigned pick_map_addr();
    int unsigned offset;
    offset = $urandom_range(32'h1FFF) & ~32'h7F;
    if (chance(err_pct)) return (chance(50) ? SLVERR_BASE : DECERR_BASE) + offset;
    offset = $urandom_range(REGION_SIZE - 1) & ~32'h7F;
    return MAP_BASE + offset;
  endfunction

  // Queue one read for a client
  task automatic post_read(int client, int unsigned addr, int len, longint deadline, int mb);
    rd_t r;
    r.addr     = addr;
    r.len      = len;
    r.deadline = deadline;
    r.mb       = mb;
    r.beat     = 0;
    r.late     = 0;
    r.err_seen = 0;
    r.err_kind = ERR_NONE;
    rd_pend[client].push_back(r);
  endtask

  // Queue one write for a client, split by the caller at 4 KB
  task automatic post_write(int client, int unsigned addr, int len, bit full_strobes);
    wr_t w;
    w.addr = addr;
    w.len  = len;
    w.err  = 0;
    w.sent = 0;
    w.data = '0;
    w.strb = '0;
    for (int b = 0; b <= len; b++) begin
      w.data[b] = {$urandom, $urandom, $urandom, $urandom};
      w.strb[b] = full_strobes ? 16'hFFFF : 16'($urandom);
      if (resp_of(addr + 16 * b) != RESP_OKAY) w.err = 1;
    end
    wr_pend[client].push_back(w);
  endtask

  // Write stream with bursts kept inside 4 KB pages
  task automatic post_stream(input int client, ref int unsigned ptr, input int beats,
                             input bit full_strobes);
    int unsigned addr;
    int room;
    addr = ptr;
    if (chance(err_pct))
      addr = (chance(50) ? SLVERR_BASE : DECERR_BASE) + ($urandom_range(32'h1FFF) & ~32'hF);
    room = (4096 - (addr & 32'hFFF)) / 16;
    if (beats > room) beats = room;
    post_write(client, addr, beats - 1, full_strobes);
    if (addr == ptr) ptr += beats * 16;
  endtask

  // Traffic of one slot at two references
  task automatic post_slot(longint slot);
    int rec_left;
    for (int i = 0; i < 14; i++) begin
      post_read(RD_LUMA, pick_addr(LUMA_BASE, 256), 15, slot + 2, int'((slot + 2) % MB_WRAP));
    end
    for (int i = 0; i < 14; i++) begin
      post_read(RD_CHROMA, pick_addr(CHROMA_BASE, 128), 7, slot + 2, int'(slot % MB_WRAP));
    end
    for (int i = 0; i < 3; i++) begin
      post_read(RD_SRC, pick_addr(SRC_BASE, 128), 7, slot + 2, int'((slot + 2) % MB_WRAP));
    end

    // Post a map row of 1 to 8 beats, due with the source or, as at priming, PRIME_SLOTS ahead
    post_read(RD_MAP, pick_map_addr(), $urandom_range(7), chance(20) ? slot + PRIME_SLOTS : slot + 2,
              int'((slot + 2) % MB_WRAP));
    rec_left = 24;
    for (int i = 0; i < 4; i++) begin
      int beats;
      beats = (i == 3) ? rec_left : $urandom_range(
          rec_left - (3 - i) > 13 ? 13 : rec_left - (3 - i),
          rec_left - 13 * (3 - i) < 1 ? 1 : rec_left - 13 * (3 - i)
      );
      rec_left -= beats;
      post_stream(WR_REC, rec_ptr, beats, 1'b1);
    end
    post_stream(WR_BS, bs_ptr, $urandom_range(16, 1), chance(50));
  endtask

  // Match one error report against the expected list
  task automatic take_report(pv_rd_err_t rep);
    report_t a;
    int found;
    a.kind   = rep.kind;
    a.client = int'(rep.client);
    a.mb     = int'(rep.mb_idx);
    a.cycle  = cyc;
    act_rep.push_back(a);
    found = -1;
    foreach (exp_rep[i]) begin
      longint delay;
      delay = a.cycle - exp_rep[i].cycle;
      if (found < 0 && exp_rep[i].kind == a.kind && exp_rep[i].client == a.client &&
          exp_rep[i].mb == a.mb && (exp_rep[i].exact ? delay == exp_rep[i].delay : delay >= exp_rep[i].delay)) begin
        found = i;
      end
    end
    if (found < 0) begin
      fail($sformatf(
           "unexpected o_rd_err kind %s client %0d mb %0d, or at the wrong time",
           a.kind.name(),
           a.client,
           a.mb
           ));
    end else begin
      exp_rep.delete(found);
      reports_matched++;
    end
  endtask

  // Expected reports left over must have lost to a smaller mb_idx in the same cycle
  task automatic check_reports(string phase);
    foreach (exp_rep[i]) begin
      bit covered;
      covered = 0;
      foreach (act_rep[j]) begin
        if (act_rep[j].mb <= exp_rep[i].mb && act_rep[j].cycle >= exp_rep[i].cycle &&
            act_rep[j].cycle <= exp_rep[i].cycle + DROP_WINDOW) begin
          covered = 1;
        end
      end
      if (!covered) begin
        fail($sformatf(
             "%s: missing o_rd_err kind %s client %0d mb %0d",
             phase,
             exp_rep[i].kind.name(),
             exp_rep[i].client,
             exp_rep[i].mb
             ));
      end
    end
    exp_rep.delete();
  endtask

  // Drop everything the DUT forgets in reset
  task automatic clear_traffic();
    for (int c = 0; c < NR; c++) begin
      rd_pend[c].delete();
      rd_out[c].delete();
      rd_show[c] = 0;
    end
    for (int c = 0; c < NW; c++) begin
      wr_pend[c].delete();
      wr_data_q[c].delete();
      wr_rsp_q[c].delete();
      wr_show[c]   = 0;
      beat_show[c] = 0;
    end
    exp_rep.delete();
    last_wr_grant = WR_BS;
  endtask

  function automatic bit traffic_idle();
    for (int c = 0; c < NR; c++) begin
      if (rd_pend[c].size() != 0 || rd_out[c].size() != 0) return 0;
    end
    for (int c = 0; c < NW; c++) begin
      if (wr_pend[c].size() != 0 || wr_rsp_q[c].size() != 0) return 0;
    end
    return 1;
  endfunction

  // Check the quiet period and the first cycle after it
  task automatic check_quiet();
    if (!rst_n) begin
      if (rready || bready || arvalid || awvalid || wvalid || (rd_ready != '0) || (wr_ready != '0)) begin
        fail("port active while in reset");
      end
      return;
    end
    if (since_release < TB_QUIET) begin
      if (arvalid || awvalid || (rd_ready != '0) || (wr_ready != '0) || rd_err.valid) begin
        fail($sformatf("request side active %0d cycles into the quiet period", since_release));
      end
      for (int c = 0; c < NR; c++)
      if (rd_beat[c].valid) fail("read beat delivered in the quiet period");
      for (int c = 0; c < NW; c++)
      if (wr_rsp[c].valid) fail("write response delivered in the quiet period");
      if (since_release >= 1 && (!rready || !bready))
        fail("RREADY or BREADY low in the quiet period");
    end
    if (since_release == TB_QUIET) begin
      if (stale_left != 0)
        fail($sformatf("%0d stale responses still owed when the quiet period ended", stale_left));
      for (int c = 0; c < NR; c++) begin
        if (first_access_read[c]) begin
          if (!(rd_show[c] && rd_ready[c]))
            fail($sformatf("read client %0d not taken in the first cycle after quiet", c));
          else first_access_seen++;
        end
      end
      for (int c = 0; c < NW; c++) begin
        if (first_access_write[c]) begin
          if (!(wr_show[c] && wr_ready[c]))
            fail($sformatf("write client %0d not taken in the first cycle after quiet", c));
          else first_access_seen++;
        end
      end
      $display("[cycle %0d] quiet period over, last stale response %0d cycles after reset release",
               cyc,
               (last_stale_cycle - 1 > release_cycle) ? last_stale_cycle - 1 - release_cycle : 0);
    end
  endtask

  // Sample the cycle that just ended, then drive the next one
  always @(posedge clk) begin
    // Reset and quiet period
    if (!rst_n) begin
      check_quiet();
      clear_traffic();
      since_release = -1;
    end else begin
      if (since_release < 0) release_cycle = cyc;
      since_release++;
      check_quiet();
    end

    // Read requests taken
    for (int c = 0; c < NR; c++) begin
      if (rd_show[c] && rd_ready[c]) begin
        rd_t r;
        r = rd_pend[c].pop_front();
        if (r.deadline <= slot_abs) begin
          report_t e;
          r.late   = 1;
          e.kind   = ERR_LATE;
          e.client = c;
          e.mb     = r.mb;
          e.cycle  = cyc;
          e.delay  = 5;
          e.exact  = 0;
          exp_rep.push_back(e);
        end
        rd_out[c].push_back(r);
        rd_show[c] = 0;
      end
    end

    // Read beats delivered
    for (int c = 0; c < NR; c++) begin
      if (rd_beat[c].valid) begin
        if (rd_out[c].size() == 0) begin
          fail($sformatf("read beat for client %0d with no request outstanding", c));
        end else begin
          rd_t r;
          int unsigned addr;
          logic [1:0] resp;
          r    = rd_out[c][0];
          addr = r.addr + 16 * r.beat;
          resp = resp_of(addr);
          if (rd_beat[c].data !== mem_beat(addr)) begin
            fail($sformatf(
                 "client %0d beat %0d of %h: data %h, memory holds %h",
                 c,
                 r.beat,
                 r.addr,
                 rd_beat[c].data,
                 mem_beat(
                     addr
                 )
                 ));
          end
          if (rd_beat[c].err !== (resp != RESP_OKAY))
            fail($sformatf("client %0d beat at %h err %0d", c, addr, rd_beat[c].err));
          if (rd_beat[c].last !== (r.beat == r.len))
            fail($sformatf(
                 "client %0d beat %0d of %0d last %0d", c, r.beat, r.len + 1, rd_beat[c].last));
          if (resp != RESP_OKAY && !r.err_seen) begin
            r.err_seen = 1;
            r.err_kind = (resp == RESP_DECERR) ? ERR_DECERR : ERR_SLVERR;
          end
          if (r.beat == r.len) begin
            longint margin;
            margin = slot_start_cycle(r.deadline) - cyc;
            if (measure_on && margin < min_margin) min_margin = margin;
            if (measure_on && margin < 0)
              fail($sformatf("client %0d mb %0d missed its slot by %0d cycles", c, r.mb, -margin));
            if (r.err_seen) begin
              report_t e;
              e.kind   = r.err_kind;
              e.client = c;
              e.mb     = r.mb;
              e.cycle  = cyc;
              e.delay  = 1;
              e.exact  = 1;
              exp_rep.push_back(e);
            end
            void'(rd_out[c].pop_front());
            bursts_read++;
          end else begin
            r.beat++;
            rd_out[c][0] = r;
          end
        end
      end
    end

    // Bursts still open at their deadline slot
    if (slot_start && rst_n) begin
      for (int c = 0; c < NR; c++) begin
        foreach (rd_out[c][i]) begin
          if (!rd_out[c][i].late && rd_out[c][i].deadline <= slot_abs) begin
            report_t e;
            rd_out[c][i].late = 1;
            e.kind            = ERR_LATE;
            e.client          = c;
            e.mb              = rd_out[c][i].mb;
            e.cycle           = cyc;
            e.delay           = 4;
            e.exact           = 0;
            exp_rep.push_back(e);
          end
        end
      end
    end

    // Error reports
    if (rd_err.valid) take_report(rd_err);

    // Write grants alternate when both clients ask
    for (int c = 0; c < NW; c++) begin
      if (wr_show[c] && wr_ready[c]) begin
        if (wr_show[0] && wr_show[1] && c == last_wr_grant)
          fail($sformatf("write client %0d granted twice in a row", c));
        last_wr_grant = c;
        if (wr_show[0] && wr_show[1]) wr_ties++;
      end
    end

    // Write requests, beats and responses
    for (int c = 0; c < NW; c++) begin
      if (wr_show[c] && wr_ready[c]) begin
        wr_t w;
        w = wr_pend[c].pop_front();
        wr_data_q[c].push_back(w);
        wr_rsp_q[c].push_back(w);
        wr_show[c] = 0;
      end
      if (beat_show[c] && wr_beat_ready[c]) begin
        wr_data_q[c][0].sent++;
        if (wr_data_q[c][0].sent > wr_data_q[c][0].len) void'(wr_data_q[c].pop_front());
        beat_show[c] = 0;
      end
      if (wr_rsp[c].valid) begin
        if (wr_rsp_q[c].size() == 0) begin
          fail($sformatf("write response for client %0d with no burst outstanding", c));
        end else begin
          wr_t w;
          w = wr_rsp_q[c].pop_front();
          if (wr_data_q[c].size() > wr_rsp_q[c].size())
            fail($sformatf("write response for client %0d before its data", c));
          if (wr_rsp[c].err !== w.err)
            fail($sformatf("write at %h err %0d, expected %0d", w.addr, wr_rsp[c].err, w.err));
          if (!w.err) begin
            for (int b = 0; b <= w.len; b++) begin
              for (int i = 0; i < 16; i++) begin
                if (w.strb[b][i]) exp_mem[w.addr+16*b+i] = w.data[b][8*i+:8];
              end
            end
          end
          bursts_written++;
        end
      end
    end

    // Bus monitors
    if (live_reads > max_live) max_live = live_reads;
    if (measure_on && live_reads == MAX_READS_IN_FLIGHT && live_per_id[RD_MAP] != 0) begin
      full_with_map++;
    end
    if (live_reads > MAX_READS_IN_FLIGHT) fail($sformatf("%0d reads in flight", live_reads));
    if (axi_errors != 0) fail("AXI model reported a protocol error");
    if (log_ar && arvalid && arready) begin
      ar_log_t l;
      l.id    = int'(arid);
      l.addr  = araddr;
      l.cycle = cyc;
      ar_log.push_back(l);
    end
    if (cyc > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog at cycle %0d", cyc);
      $finish;
    end

    // Slot counter and per-slot traffic
    cyc++;
    slot_start <= 1'b0;
    if (cyc % SLOT_CYCLES == 0) begin
      slot_abs = cyc / SLOT_CYCLES;
      slot_start <= 1'b1;
      slot_num   <= FIRST_SLOT_NUM + 16'(slot_abs);
      if (gen_on && rst_n) begin
        post_slot(slot_abs);
        slot_count++;
      end
    end

    // Present read requests, held until taken
    for (int c = 0; c < NR; c++) begin
      if (!rd_show[c] && rd_pend[c].size() != 0 && !chance(gap_pct)) rd_show[c] = 1;
      rd_req[c] <= '0;
      if (rd_show[c]) begin
        rd_req[c].valid    <= 1'b1;
        rd_req[c].addr     <= rd_pend[c][0].addr;
        rd_req[c].len      <= 4'(rd_pend[c][0].len);
        rd_req[c].deadline <= FIRST_SLOT_NUM + 16'(rd_pend[c][0].deadline);
        rd_req[c].mb_idx   <= 13'(rd_pend[c][0].mb);
      end
    end

    // Present write requests and beats
    for (int c = 0; c < NW; c++) begin
      if (!wr_show[c] && wr_pend[c].size() != 0 && !chance(gap_pct)) wr_show[c] = 1;
      wr_req[c] <= '0;
      if (wr_show[c]) begin
        wr_req[c].valid <= 1'b1;
        wr_req[c].addr  <= wr_pend[c][0].addr;
        wr_req[c].len   <= 4'(wr_pend[c][0].len);
      end
      if (!beat_show[c] && wr_data_q[c].size() != 0 && !chance(gap_pct)) beat_show[c] = 1;
      wr_beat[c] <= '0;
      if (beat_show[c]) begin
        wr_beat[c].valid <= 1'b1;
        wr_beat[c].data  <= wr_data_q[c][0].data[wr_data_q[c][0].sent];
        wr_beat[c].strb  <= wr_data_q[c][0].strb[wr_data_q[c][0].sent];
        wr_beat[c].last  <= (wr_data_q[c][0].sent == wr_data_q[c][0].len);
      end
    end
  end

  // Wait for all traffic to finish
  task automatic drain(string phase, int limit);
    int waited;
    waited = 0;
    while (!traffic_idle() || live_reads != 0) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf("%s: traffic did not drain in %0d cycles", phase, limit));
        return;
      end
    end
    repeat (DROP_WINDOW) @(posedge clk);
    check_reports(phase);
  endtask

  task automatic wait_slot_start();
    @(posedge clk);
    while (!slot_start) @(posedge clk);
  endtask

  // Reset, then present a read and a write so the first cycle after quiet is exercised
  task automatic do_reset(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    gen_on = 0;
    rst_n <= 1'b1;
    @(posedge clk);
    for (int c = 0; c < NR; c++) first_access_read[c] = (c == RD_LUMA || c == RD_MAP);
    for (int c = 0; c < NW; c++) first_access_write[c] = (c == WR_REC);
    post_read(RD_LUMA, LUMA_BASE + 32'h4000, 3, slot_abs + 6, 1);
    post_read(RD_MAP, MAP_BASE + 32'h4000, 7, slot_abs + 6, 1);
    post_write(WR_REC, rec_ptr, 1, 1'b1);
    rec_ptr += 32;
    gap_pct = 0;
    repeat (TB_QUIET + 2) @(posedge clk);
    for (int c = 0; c < NR; c++) first_access_read[c] = 0;
    for (int c = 0; c < NW; c++) first_access_write[c] = 0;
    gap_pct = 20;
  endtask

  // Run per-slot traffic for a number of slots
  task automatic run_slots(string phase, int slots, bit measure);
    int start;
    $display(
        "[cycle %0d] %s: %0d slots, latency %0d..%0d, bus busy %0d%%, stalls %0d%%, errors %0d%%",
        cyc, phase, slots, lat_min, lat_max, busy_pct, stall_pct, err_pct);
    min_margin = 64'sh7FFF_FFFF;
    measure_on = measure;
    start = slot_count;
    gen_on = 1;
    while (slot_count - start < slots) @(posedge clk);
    gen_on = 0;
    drain(phase, 20 * SLOT_CYCLES);
    measure_on = 0;
    if (measure) begin
      $display(
          "[cycle %0d] %s: worst margin before the deadline slot %0d cycles, most reads in flight %0d",
          cyc, phase, min_margin, max_live);
      $display("[cycle %0d] %s: %0d cycles so far with 16 reads in flight, a map read among them",
               cyc, phase, full_with_map);
    end
  endtask

  // Order reads by earliest deadline among client heads, ties to the lower client
  function automatic void edf_order(input longint dl[NR][$], input int unsigned ad[NR][$],
                                    ref int unsigned order[$]);
    longint d[NR][$];
    int unsigned a[NR][$];
    for (int c = 0; c < NR; c++) begin
      d[c] = dl[c];
      a[c] = ad[c];
    end
    order.delete();
    forever begin
      int best;
      best = -1;
      for (int c = 0; c < NR; c++) begin
        if (d[c].size() != 0 && (best < 0 || d[c][0] < d[best][0])) best = c;
      end
      if (best < 0) break;
      order.push_back(a[best][0]);
      void'(d[best].pop_front());
      void'(a[best].pop_front());
    end
  endfunction

  // Hold every credit with slow reads, queue competing requests, then check the grant order
  task automatic edf_round(string name, longint dl[NR][$]);
    int unsigned ad[NR][$];
    int unsigned expect_order[$];
    int unsigned blocker;
    blocker = SLOW_BASE + 32'h8000 * ($urandom_range(1));
    for (int i = 0; i < MAX_READS_IN_FLIGHT; i++)
      post_read(RD_LUMA, blocker + 16 * i, 0, slot_abs + 40, 0);
    while (live_reads < MAX_READS_IN_FLIGHT) @(posedge clk);
    for (int c = 0; c < NR; c++) begin
      foreach (dl[c][i]) begin
        int unsigned addr;
        addr = (c == RD_LUMA ? LUMA_BASE : c == RD_CHROMA ? CHROMA_BASE : c == RD_SRC ? SRC_BASE :
            MAP_BASE) + 32'h8_0000 + 32'h100 * ad[c].size() + 32'h1000 * (cyc % 64);
        ad[c].push_back(addr);
        post_read(c, addr, 0, slot_abs + dl[c][i], 2);
      end
    end
    edf_order(dl, ad, expect_order);
    repeat (20) @(posedge clk);
    ar_log.delete();
    log_ar = 1;
    drain(name, 4 * SLOT_CYCLES);
    log_ar = 0;
    if (ar_log.size() != expect_order.size()) begin
      fail($sformatf("%s: %0d reads issued, expected %0d", name, ar_log.size(), expect_order.size()
           ));
    end else begin
      foreach (expect_order[i]) begin
        if (ar_log[i].addr != expect_order[i]) begin
          fail($sformatf(
               "%s: read %0d went to %h, expected %h", name, i, ar_log[i].addr, expect_order[i]));
        end
      end
    end
    $display("[cycle %0d] %s: %0d grants checked against earliest-deadline order", cyc, name,
             expect_order.size());
  endtask

  // Phases
  initial begin
    longint dl[NR][$];
    int unsigned s;

    $display("tb_mem: reset with random state, quiet period %0d cycles", TB_QUIET);
    for (int c = 0; c < NR; c++) rd_req[c] = '0;
    for (int c = 0; c < NW; c++) begin
      wr_req[c]  = '0;
      wr_beat[c] = '0;
    end
    slot_start = 1'b0;
    slot_num   = FIRST_SLOT_NUM;
    do_reset(10);
    drain("first access", 2000);
    if (first_access_seen != 3) fail("first access after the quiet period not seen");

    // Grant order, deadlines across the slot number wrap
    $display("[cycle %0d] grant order: slot number %h", cyc, slot_num);
    slow_lat = 400;
    dl[RD_LUMA] = '{8, 4};
    dl[RD_CHROMA] = '{6, 6};
    dl[RD_SRC] = '{5, 9};
    dl[RD_MAP] = '{3, 7};
    edf_round("grant order", dl);
    dl[RD_LUMA] = '{5, 7};
    dl[RD_CHROMA] = '{5, 7};
    dl[RD_SRC] = '{5, 7};
    dl[RD_MAP] = '{5, 7};
    edf_round("grant ties", dl);

    // The map loses ties to the source and wins with an earlier deadline
    dl[RD_LUMA] = '{};
    dl[RD_CHROMA] = '{};
    dl[RD_SRC] = '{4, 6};
    dl[RD_MAP] = '{4, 5};
    edf_round("map against source", dl);

    // One read per cycle on an idle bus
    $display("[cycle %0d] AR throughput: idle bus, zero latency", cyc);
    gap_pct = 0;
    for (int c = 0; c < NR; c++) begin
      for (int i = 0; i < 60; i++)
      post_read(c, SRC_BASE + 32'h4_0000 + 32'h1000 * c + 16 * i, 0, slot_abs + 40, 3);
    end
    ar_log.delete();
    log_ar = 1;
    drain("AR throughput", 2000);
    log_ar  = 0;
    gap_pct = 20;
    if (ar_log.size() != NR * 60) begin
      fail($sformatf("AR throughput: %0d reads issued", ar_log.size()));
    end else begin
      longint span;
      span = ar_log[NR*60-1].cycle - ar_log[0].cycle + 1;
      $display("[cycle %0d] AR throughput: %0d reads in %0d cycles", cyc, NR * 60, span);
      if (span > NR * 60 + 4) fail("AR channel does not sustain one read per cycle");
    end

    // Both writers at once
    $display("[cycle %0d] write arbitration: both writers busy", cyc);
    gap_pct = 0;
    for (int i = 0; i < 8; i++) begin
      post_stream(WR_REC, rec_ptr, 2, 1'b1);
      post_stream(WR_BS, bs_ptr, 1, 1'b0);
    end
    drain("write arbitration", 2000);
    gap_pct = 20;
    $display("[cycle %0d] write arbitration: %0d grants with both clients asking", cyc, wr_ties);
    if (wr_ties < 8) fail("write arbitration saw too few ties");

    // Per-slot load with two references
    busy_pct  = 40;
    stall_pct = 10;
    lat_min   = 0;
    lat_max   = 300;
    run_slots("load, random latency", 20, 1);
    lat_min = 300;
    run_slots("load, 300-cycle latency", 12, 1);
    if (full_with_map == 0) fail("16 reads never in flight with a map read among them");

    // Error responses
    lat_min = 0;
    err_pct = 10;
    reports_matched = 0;
    run_slots("error responses", 8, 0);
    err_pct = 0;
    $display("[cycle %0d] error responses: %0d reports matched", cyc, reports_matched);
    if (reports_matched < 10) fail("error phase produced too few reports");

    // Deadline misses
    $display("[cycle %0d] deadline misses", cyc);
    lat_min  = 0;
    lat_max  = 40;
    slow_lat = 1500;
    wait_slot_start();
    act_rep.delete();
    s = 0;
    post_read(RD_LUMA, SLOW_BASE + 32'h100, 15, slot_abs + 1, 40);
    post_read(RD_CHROMA, SLOW_BASE + 32'h400, 7, slot_abs + 1, 37);
    post_read(RD_SRC, SLOW_BASE + 32'h800, 7, slot_abs + 1, 45);
    post_read(RD_MAP, SLOW_BASE + 32'hC00, 7, slot_abs + 1, 42);
    wait_slot_start();
    wait_slot_start();
    post_read(RD_SRC, SLOW_SLVERR_BASE + 32'h80, 7, slot_abs + 1, 60);
    post_read(RD_CHROMA, CHROMA_BASE + 32'h900, 7, slot_abs, 70);
    drain("deadline misses", 6 * SLOT_CYCLES);
    foreach (act_rep[i]) begin
      $display("[cycle %0d] report kind %s client %0d mb %0d", act_rep[i].cycle,
               act_rep[i].kind.name(), act_rep[i].client, act_rep[i].mb);
      if (act_rep[i].kind == ERR_LATE &&
          (act_rep[i].mb == 40 || act_rep[i].mb == 42 || act_rep[i].mb == 45)) s++;
    end
    if (s != 0) fail("a report that shared its cycle with a smaller mb_idx was not dropped");

    // Map reads that fail, miss their slot or are late at the grant, one at a time
    $display("[cycle %0d] map read errors", cyc);
    act_rep.delete();
    wait_slot_start();
    post_read(RD_MAP, SLOW_SLVERR_BASE + 32'h100, 3, slot_abs + 1, 90);
    drain("map read late then SLVERR", 6 * SLOT_CYCLES);
    wait_slot_start();
    post_read(RD_MAP, DECERR_BASE + 32'h200, 7, slot_abs + 3, 95);
    drain("map read DECERR", 6 * SLOT_CYCLES);
    wait_slot_start();
    post_read(RD_MAP, MAP_BASE + 32'h900, 7, slot_abs, 99);
    drain("map read late at its grant", 6 * SLOT_CYCLES);
    s = 0;
    foreach (act_rep[i]) begin
      $display("[cycle %0d] report kind %s client %0d mb %0d", act_rep[i].cycle,
               act_rep[i].kind.name(), act_rep[i].client, act_rep[i].mb);
      if (act_rep[i].client == RD_MAP &&
          ((act_rep[i].kind == ERR_LATE && act_rep[i].mb == 90) ||
           (act_rep[i].kind == ERR_SLVERR && act_rep[i].mb == 90) ||
           (act_rep[i].kind == ERR_DECERR && act_rep[i].mb == 95) ||
           (act_rep[i].kind == ERR_LATE && act_rep[i].mb == 99))) s++;
    end
    if (s != 4 || act_rep.size() != 4) fail($sformatf(
         "map read errors: %0d of %0d reports as expected, 4 expected", s, act_rep.size()));

    // Reset in mid-traffic at full latency
    $display("[cycle %0d] reset in mid-traffic", cyc);
    lat_min = 300;
    lat_max = 300;
    gen_on  = 1;
    wait_slot_start();
    while (live_reads < 12) @(posedge clk);
    repeat ($urandom_range(40)) @(posedge clk);
    $display("[cycle %0d] reset with %0d reads in flight", cyc, live_reads);
    do_reset(8);
    drain("after reset", 2000);
    if (first_access_seen != 6) fail("first access after the second quiet period not seen");
    lat_min = 0;
    run_slots("load after reset", 5, 1);

    // Written data against the memory model
    s = 0;
    foreach (exp_mem[a]) begin
      if (mem_peek(a) != exp_mem[a]) begin
        if (s < 10)
          fail($sformatf("memory at %h holds %h, expected %h", a, mem_peek(a), exp_mem[a]));
        s++;
      end
    end
    $display("[cycle %0d] %0d written bytes compared, %0d read bursts and %0d write bursts checked",
             cyc, exp_mem.size(), bursts_read, bursts_written);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // Stop at the first error on +stop_on_error
  tb_stop_on_error u_stop_on_error (.i_failed(errors != 0));

endmodule
