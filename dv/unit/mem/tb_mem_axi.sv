// AXI4 memory model
module tb_mem_axi
  import tb_mem_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    // Bus conditions
    input  int unsigned         i_busy_pct,
    input  int unsigned         i_stall_pct,
    input  int unsigned         i_lat_min,
    input  int unsigned         i_lat_max,
    input  int unsigned         i_slow_lat,
    // Write address
    input  logic        [  3:0] i_awid,
    input  logic        [ 31:0] i_awaddr,
    input  logic        [  7:0] i_awlen,
    input  logic        [  2:0] i_awsize,
    input  logic        [  1:0] i_awburst,
    input  logic                i_awlock,
    input  logic        [  3:0] i_awcache,
    input  logic        [  2:0] i_awprot,
    input  logic                i_awvalid,
    output logic                o_awready,
    // Write data
    input  logic        [127:0] i_wdata,
    input  logic        [ 15:0] i_wstrb,
    input  logic                i_wlast,
    input  logic                i_wvalid,
    output logic                o_wready,
    // Write response
    output logic        [  3:0] o_bid,
    output logic        [  1:0] o_bresp,
    output logic                o_bvalid,
    input  logic                i_bready,
    // Read address
    input  logic        [  3:0] i_arid,
    input  logic        [ 31:0] i_araddr,
    input  logic        [  7:0] i_arlen,
    input  logic        [  2:0] i_arsize,
    input  logic        [  1:0] i_arburst,
    input  logic                i_arlock,
    input  logic        [  3:0] i_arcache,
    input  logic        [  2:0] i_arprot,
    input  logic                i_arvalid,
    output logic                o_arready,
    // Read data
    output logic        [  3:0] o_rid,
    output logic        [127:0] o_rdata,
    output logic        [  1:0] o_rresp,
    output logic                o_rlast,
    output logic                o_rvalid,
    input  logic                i_rready,
    // Status for the testbench
    output int                  o_live_reads,
    output int                  o_live_per_id[16],
    output int                  o_stale_left,
    output longint              o_last_stale_cycle,
    output int                  o_errors
);

  localparam int NUM_IDS = 16;
  localparam int B_LAT_MAX = 20;

  typedef struct {
    int unsigned addr;
    int          len;
    int          beat;
    longint      ready;
    bit          stale;
  } burst_t;

  typedef struct {
    int          id;
    int unsigned addr;
    int          len;
  } aw_t;

  typedef struct {
    logic [1:0] resp;
    longint     ready;
    bit         stale;
  } b_t;

  burst_t             read_q     [NUM_IDS]      [$];
  b_t                 b_q        [NUM_IDS]      [$];
  aw_t                aw_q       [      $];
  byte unsigned       w_bytes    [int unsigned];
  int                 w_beat;
  logic         [1:0] w_resp;
  longint             now;
  bit                 in_reset;
  int                 live_reads;
  int                 live_per_id[NUM_IDS];
  int                 stale_left;
  int                 errors;
  longint             last_stale;

  // Current outputs
  bit                 r_valid;
  int                 r_id;
  bit                 b_valid;
  int                 b_id;
  bit                 ar_ready;
  bit                 aw_ready;
  bit                 w_ready;

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  task automatic fail(string msg);
    $display("[%0t] AXI model error: %s", $time, msg);
    errors++;
  endtask

  // Check the fixed burst attributes
  task automatic check_attr(string ch, int unsigned addr, int len, logic [2:0] size,
                            logic [1:0] burst, logic lock, logic [3:0] cache, logic [2:0] prot);
    if (size != 3'd4 || burst != 2'b01 || lock || cache != 4'b0011 || prot != 3'b000) begin
      fail($sformatf(
           "%s attributes size %0d burst %0d lock %0d cache %0h prot %0h",
           ch,
           size,
           burst,
           lock,
           cache,
           prot
           ));
    end
    if (len > 15) fail($sformatf("%s length %0d beats", ch, len + 1));
    if (addr[3:0] != 0) fail($sformatf("%s address %h not 16-byte aligned", ch, addr));
    if (crosses_4k(addr, len + 1))
      fail($sformatf("%s burst %h+%0d crosses 4 KB", ch, addr, len + 1));
  endtask

  initial begin
    now = 0;
    errors = 0;
    w_beat = 0;
    w_resp = RESP_OKAY;
    r_valid = 0;
    b_valid = 0;
    r_id = 0;
    b_id = 0;
    in_reset = 0;
    last_stale = 0;
  end

  always @(posedge i_clk) begin
    bit busy;
    int cand [$];

    now++;
    busy = chance(i_busy_pct);

    // Drop writes cut by the port reset. Reads and responses already owed are still returned.
    if (!i_rst_n && !in_reset) begin
      for (int id = 0; id < NUM_IDS; id++) begin
        foreach (read_q[id][i]) read_q[id][i].stale = 1;
        foreach (b_q[id][i]) b_q[id][i].stale = 1;
      end
      aw_q.delete();
      w_bytes.delete();
      w_beat = 0;
      w_resp = RESP_OKAY;
    end
    in_reset = !i_rst_n;

    // Take read addresses
    if (i_arvalid && ar_ready) begin
      burst_t b;
      int unsigned lat;
      check_attr("AR", i_araddr, int'(i_arlen), i_arsize, i_arburst, i_arlock, i_arcache, i_arprot);
      lat = $urandom_range(i_lat_max, i_lat_min);
      if (is_slow(i_araddr)) lat = i_slow_lat;
      b.addr  = i_araddr;
      b.len   = int'(i_arlen);
      b.beat  = 0;
      b.ready = now + longint'(lat);
      b.stale = 0;
      read_q[i_arid].push_back(b);
    end

    // Finish read beats
    if (r_valid && i_rready) begin
      if (read_q[r_id][0].stale) last_stale = now;
      if (read_q[r_id][0].beat == read_q[r_id][0].len) begin
        void'(read_q[r_id].pop_front());
      end else begin
        read_q[r_id][0].beat++;
      end
      r_valid = 0;
    end

    // Take write addresses
    if (i_awvalid && aw_ready) begin
      aw_t a;
      check_attr("AW", i_awaddr, int'(i_awlen), i_awsize, i_awburst, i_awlock, i_awcache, i_awprot);
      a.id   = int'(i_awid);
      a.addr = i_awaddr;
      a.len  = int'(i_awlen);
      aw_q.push_back(a);
    end

    // Take write beats
    if (i_wvalid && w_ready) begin
      if (aw_q.size() == 0) begin
        fail("W beat before its AW");
      end else begin
        int unsigned beat_addr;
        beat_addr = aw_q[0].addr + 16 * w_beat;
        if (resp_of(beat_addr) != RESP_OKAY && w_resp == RESP_OKAY) w_resp = resp_of(beat_addr);
        for (int i = 0; i < 16; i++) begin
          if (i_wstrb[i]) w_bytes[beat_addr+i] = i_wdata[8*i+:8];
        end
        if (i_wlast != (w_beat == aw_q[0].len)) begin
          fail($sformatf("WLAST %0d on beat %0d of %0d", i_wlast, w_beat, aw_q[0].len + 1));
        end
        if (w_beat == aw_q[0].len) begin
          b_t b;
          if (w_resp == RESP_OKAY) begin
            foreach (w_bytes[a]) mem_bytes[a] = w_bytes[a];
          end
          b.resp  = w_resp;
          b.ready = now + longint'($urandom_range(B_LAT_MAX));
          b.stale = 0;
          b_q[aw_q[0].id].push_back(b);
          void'(aw_q.pop_front());
          w_bytes.delete();
          w_beat = 0;
          w_resp = RESP_OKAY;
        end else begin
          w_beat++;
        end
      end
    end

    // Finish write responses
    if (b_valid && i_bready) begin
      if (b_q[b_id][0].stale) last_stale = now;
      void'(b_q[b_id].pop_front());
      b_valid = 0;
    end

    // Offer the next read beat, oldest burst of a randomly chosen ID
    if (!r_valid && !busy && !chance(i_stall_pct)) begin
      cand.delete();
      for (int id = 0; id < NUM_IDS; id++) begin
        if (read_q[id].size() != 0 && read_q[id][0].ready <= now) cand.push_back(id);
      end
      if (cand.size() != 0) begin
        int unsigned beat_addr;
        r_id      = cand[$urandom_range(cand.size()-1)];
        beat_addr = read_q[r_id][0].addr + 16 * read_q[r_id][0].beat;
        r_valid   = 1;
        o_rid   <= 4'(r_id);
        o_rdata <= mem_beat(beat_addr);
        o_rresp <= resp_of(beat_addr);
        o_rlast <= (read_q[r_id][0].beat == read_q[r_id][0].len);
      end
    end

    // Offer the next write response
    if (!b_valid && !busy && !chance(i_stall_pct)) begin
      cand.delete();
      for (int id = 0; id < NUM_IDS; id++) begin
        if (b_q[id].size() != 0 && b_q[id][0].ready <= now) cand.push_back(id);
      end
      if (cand.size() != 0) begin
        b_id    = cand[$urandom_range(cand.size()-1)];
        b_valid = 1;
        o_bid   <= 4'(b_id);
        o_bresp <= b_q[b_id][0].resp;
      end
    end

    // Withhold the address and data channels while the bus is busy
    ar_ready = !busy && !chance(i_stall_pct);
    aw_ready = !busy && !chance(i_stall_pct);
    w_ready = !busy && !chance(i_stall_pct);

    // Status
    live_reads = 0;
    stale_left = 0;
    for (int id = 0; id < NUM_IDS; id++) begin
      live_per_id[id] = 0;
      foreach (read_q[id][i]) begin
        if (read_q[id][i].stale) stale_left++;
        else live_per_id[id]++;
      end
      live_reads += live_per_id[id];
      foreach (b_q[id][i]) if (b_q[id][i].stale) stale_left++;
    end

    o_rvalid           <= r_valid;
    o_bvalid           <= b_valid;
    o_arready          <= ar_ready;
    o_awready          <= aw_ready;
    o_wready           <= w_ready;
    o_live_reads       <= live_reads;
    o_live_per_id      <= live_per_id;
    o_stale_left       <= stale_left;
    o_errors           <= errors;
    o_last_stale_cycle <= last_stale;
  end

endmodule
