// AXI4 memory model for the top-level testbench
module tb_axi_mem #(
  parameter int unsigned MEM_BYTES = 1 << 24,
  parameter int unsigned ID_W = 4,
  parameter int unsigned ADDR_W = 32,
  parameter int unsigned DATA_W = 128
) (
  input  logic                clk,
  input  logic                rst_n,
  input  logic                port_rst_n,
  // write address
  input  logic [ID_W-1:0]     awid,
  input  logic [ADDR_W-1:0]   awaddr,
  input  logic [7:0]          awlen,
  input  logic [2:0]          awsize,
  input  logic [1:0]          awburst,
  input  logic                awvalid,
  output logic                awready,
  // write data
  input  logic [DATA_W-1:0]   wdata,
  input  logic [DATA_W/8-1:0] wstrb,
  input  logic                wlast,
  input  logic                wvalid,
  output logic                wready,
  // write response
  output logic [ID_W-1:0]     bid,
  output logic [1:0]          bresp,
  output logic                bvalid,
  input  logic                bready,
  // read address
  input  logic [ID_W-1:0]     arid,
  input  logic [ADDR_W-1:0]   araddr,
  input  logic [7:0]          arlen,
  input  logic [2:0]          arsize,
  input  logic [1:0]          arburst,
  input  logic                arvalid,
  output logic                arready,
  // read data
  output logic [ID_W-1:0]     rid,
  output logic [DATA_W-1:0]   rdata,
  output logic [1:0]          rresp,
  output logic                rlast,
  output logic                rvalid,
  input  logic                rready
);

  localparam int unsigned BEAT_BYTES = DATA_W / 8;

  typedef struct {
    logic [ID_W-1:0]   id;
    logic [ADDR_W-1:0] addr;
    int unsigned       beats;
    longint unsigned   due;
    logic [1:0]        resp;
  } burst_t;

  logic [7:0] mem[MEM_BYTES];

  // Bus conditions, set from plusargs
  int unsigned max_latency = 300;
  int unsigned min_latency = 0;
  int unsigned withhold_pct = 40;
  int unsigned backpressure_pct = 20;
  longint unsigned err_rd_lo = 0;
  longint unsigned err_rd_hi = 0;
  longint unsigned err_wr_lo = 0;
  longint unsigned err_wr_hi = 0;
  int unsigned err_resp = 2;
  int unsigned err_rd_count = 0;
  int unsigned err_wr_count = 0;
  longint unsigned late_rd_lo = 0;
  longint unsigned late_rd_hi = 0;
  int unsigned late_cycles = 0;
  int unsigned late_count = 1;
  int err_rd_id = -1;
  int late_rd_id = -1;
  int unsigned trace = 0;

  // Injected faults so far
  int unsigned rd_failed = 0;
  int unsigned wr_failed = 0;
  int unsigned rd_delayed = 0;

  // Bytes whose last write was a failed burst
  bit poisoned[longint unsigned];

  // Statistics
  longint unsigned cycle = 0;
  int unsigned reads_in_flight = 0;
  int unsigned max_reads_in_flight = 0;
  int unsigned errors = 0;
  longint unsigned rd_beats = 0;
  longint unsigned wr_beats = 0;

  burst_t read_queue[$];
  burst_t write_queue[$];
  burst_t bresp_queue[$];
  longint unsigned last_due[2**ID_W];
  burst_t read_active;
  int unsigned read_beat;
  logic read_busy;
  int unsigned write_beat;
  logic bus_taken;

  initial begin
    void'($value$plusargs("max_latency=%d", max_latency));
    void'($value$plusargs("min_latency=%d", min_latency));
    void'($value$plusargs("withhold_pct=%d", withhold_pct));
    void'($value$plusargs("backpressure_pct=%d", backpressure_pct));
    void'($value$plusargs("err_rd_lo=%h", err_rd_lo));
    void'($value$plusargs("err_rd_hi=%h", err_rd_hi));
    void'($value$plusargs("err_wr_lo=%h", err_wr_lo));
    void'($value$plusargs("err_wr_hi=%h", err_wr_hi));
    void'($value$plusargs("err_resp=%d", err_resp));
    void'($value$plusargs("err_rd_count=%d", err_rd_count));
    void'($value$plusargs("err_wr_count=%d", err_wr_count));
    void'($value$plusargs("late_rd_lo=%h", late_rd_lo));
    void'($value$plusargs("late_rd_hi=%h", late_rd_hi));
    void'($value$plusargs("late_cycles=%d", late_cycles));
    void'($value$plusargs("late_count=%d", late_count));
    void'($value$plusargs("err_rd_id=%d", err_rd_id));
    void'($value$plusargs("late_rd_id=%d", late_rd_id));
    void'($value$plusargs("trace_axi=%d", trace));
    foreach (last_due[i]) last_due[i] = 0;
    read_busy = 1'b0;
    write_beat = 0;
  end

  // Clamp every address before the access, because Verilator may read the array before it
  // applies a guard around the read
  function automatic int unsigned mem_index(longint unsigned address);
    return address < longint'(MEM_BYTES) ? 32'(address) : 0;
  endfunction

  function automatic logic chance(int unsigned pct);
    return ($urandom_range(99, 0) < pct);
  endfunction

  function automatic logic crosses_4k(logic [ADDR_W-1:0] addr, int unsigned beats);
    return ((addr & 32'hFFF) + beats * BEAT_BYTES) > 32'h1000;
  endfunction

  // Injected response, in every burst of the range when the count is 0
  function automatic logic [1:0] inject(longint unsigned addr, longint unsigned lo, longint unsigned hi,
                                        int unsigned limit, ref int unsigned used, input string what);
    if (addr < lo || addr >= hi || (limit != 0 && used >= limit)) return 2'b00;
    used++;
    $display("mem: cycle %0d %s error %0d injected at %h", cycle, what, err_resp, addr);
    return 2'(err_resp);
  endfunction

  task automatic fail(string what);
    $display("AXI MODEL ERROR at cycle %0d: %s", cycle, what);
    errors++;
  endtask

  // Drive ready and valid for this cycle; a taken bus withholds every channel
  always @(negedge clk) begin
    bus_taken = chance(withhold_pct);
    arready <= rst_n && !bus_taken && !chance(backpressure_pct);
    awready <= rst_n && !bus_taken && !chance(backpressure_pct);
    wready <= rst_n && !bus_taken && !chance(backpressure_pct) && (write_queue.size() != 0);
  end

  // Print requests when asked
  always @(posedge clk) begin
    if (trace != 0 && arvalid) $display("axi: cycle %0d AR id %0d addr %h len %0d", cycle, arid, araddr, arlen);
    if (trace != 0 && rvalid && rready) $display("axi: cycle %0d R id %0d last %0d", cycle, rid, rlast);
    if (trace != 0 && awvalid && awready) $display("axi: cycle %0d AW id %0d addr %h len %0d", cycle, awid, awaddr, awlen);
  end

  // Read address
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      read_queue.delete();
      reads_in_flight = 0;
    end else if (arvalid && arready) begin
      burst_t burst;
      burst.id = arid;
      burst.addr = araddr;
      burst.beats = int'(arlen) + 1;
      burst.due = cycle + longint'($urandom_range(max_latency, min_latency));
      // Hold back one burst. Later bursts of its ID wait behind it, as AXI ordering requires
      if (longint'(araddr) >= late_rd_lo && longint'(araddr) < late_rd_hi && rd_delayed < late_count &&
          (late_rd_id < 0 || int'(arid) == late_rd_id)) begin
        burst.due = cycle + longint'(late_cycles);
        rd_delayed++;
        $display("mem: cycle %0d read at %h held for %0d cycles", cycle, araddr, late_cycles);
      end
      if (burst.due <= last_due[arid]) burst.due = last_due[arid] + 1;
      last_due[arid] = burst.due;
      burst.resp = (err_rd_id < 0 || int'(arid) == err_rd_id) ?
          inject(longint'(araddr), err_rd_lo, err_rd_hi, err_rd_count, rd_failed, "read") : 2'b00;
      if (arsize != 3'd4) fail("ARSIZE not 16 bytes");
      if (arburst != 2'b01) fail("ARBURST not INCR");
      if (araddr[3:0] != 4'h0) fail("ARADDR not beat aligned");
      if (crosses_4k(araddr, burst.beats)) fail($sformatf("read burst at %h crosses 4 KB", araddr));
      if (longint'(araddr) + burst.beats * BEAT_BYTES > MEM_BYTES) fail("read outside model memory");
      read_queue.push_back(burst);
      reads_in_flight++;
      if (reads_in_flight > max_reads_in_flight) max_reads_in_flight = reads_in_flight;
    end
  end

  // Read data, bursts returned whole in due order
  always @(posedge clk) begin
    if (!rst_n) begin
      rvalid <= 1'b0;
      read_busy = 1'b0;
    end else begin
      if (rvalid && rready) begin
        rd_beats++;
        read_beat++;
        if (read_beat == read_active.beats) begin
          read_busy = 1'b0;
          reads_in_flight--;
        end
      end
      if (!read_busy) begin
        int pick;
        pick = -1;
        foreach (read_queue[i]) begin
          if (read_queue[i].due <= cycle && (pick < 0 || read_queue[i].due < read_queue[pick].due)) pick = i;
        end
        if (pick >= 0) begin
          read_active = read_queue[pick];
          read_queue.delete(pick);
          read_beat = 0;
          read_busy = 1'b1;
        end
      end
      if (read_busy && !chance(withhold_pct)) begin
        logic [ADDR_W-1:0] addr;
        addr = read_active.addr + ADDR_W'(read_beat * BEAT_BYTES);
        for (int b = 0; b < BEAT_BYTES; b++) begin
          logic [ADDR_W-1:0] byte_addr;
          byte_addr = addr + ADDR_W'(b);
          rdata[8*b+:8] <= byte_addr < MEM_BYTES ? mem[mem_index(longint'(byte_addr))] : 8'h00;
        end
        rid <= read_active.id;
        rresp <= read_active.resp;
        rlast <= (read_beat == read_active.beats - 1);
        rvalid <= 1'b1;
      end else begin
        rvalid <= 1'b0;
      end
    end
  end

  // Write address and data; the write port resets with the block, the read side does not
  always @(posedge clk) begin
    if (!rst_n || !port_rst_n) begin
      write_queue.delete();
      write_beat = 0;
    end else begin
      if (awvalid && awready) begin
        burst_t burst;
        burst.id = awid;
        burst.addr = awaddr;
        burst.beats = int'(awlen) + 1;
        burst.due = 0;
        burst.resp = inject(longint'(awaddr), err_wr_lo, err_wr_hi, err_wr_count, wr_failed, "write");
        if (awsize != 3'd4) fail("AWSIZE not 16 bytes");
        if (awburst != 2'b01) fail("AWBURST not INCR");
        if (awaddr[3:0] != 4'h0) fail("AWADDR not beat aligned");
        if (crosses_4k(awaddr, burst.beats)) fail($sformatf("write burst at %h crosses 4 KB", awaddr));
        if (longint'(awaddr) + burst.beats * BEAT_BYTES > MEM_BYTES) fail("write outside model memory");
        write_queue.push_back(burst);
      end
      if (wvalid && wready) begin
        if (write_queue.size() == 0) begin
          fail("W beat without a write address");
        end else begin
          logic [ADDR_W-1:0] addr;
          addr = write_queue[0].addr + ADDR_W'(write_beat * BEAT_BYTES);
          for (int b = 0; b < BEAT_BYTES; b++) begin
            logic [ADDR_W-1:0] byte_addr;
            byte_addr = addr + ADDR_W'(b);
            if (wstrb[b] && write_queue[0].resp == 2'b00) begin
              if (byte_addr < MEM_BYTES) mem[mem_index(longint'(byte_addr))] = wdata[8*b+:8];
              if (poisoned.exists(longint'(addr) + b)) poisoned.delete(longint'(addr) + b);
            end else if (wstrb[b]) begin
              poisoned[longint'(addr) + b] = 1'b1;
            end
          end
          wr_beats++;
          write_beat++;
          if (wlast != (write_beat == write_queue[0].beats)) fail("WLAST does not match AWLEN");
          if (write_beat == write_queue[0].beats) begin
            burst_t done;
            done = write_queue.pop_front();
            done.due = cycle + longint'($urandom_range(40, 1));
            bresp_queue.push_back(done);
            write_beat = 0;
          end
        end
      end
    end
  end

  // Write response in order
  always @(posedge clk) begin
    if (!rst_n || !port_rst_n) begin
      bvalid <= 1'b0;
      bresp_queue.delete();
    end else begin
      if (bvalid && bready) begin
        void'(bresp_queue.pop_front());
        bvalid <= 1'b0;
      end else if (!bvalid && bresp_queue.size() != 0 && bresp_queue[0].due <= cycle && !chance(withhold_pct)) begin
        bid <= bresp_queue[0].id;
        bresp <= bresp_queue[0].resp;
        bvalid <= 1'b1;
      end
    end
  end

endmodule
