// AXI4 manager for window, source, reconstruction and bitstream traffic
module pv_mem
  import pv_pkg::*;
#(
    parameter int unsigned QUIET_CYCLES = 512
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  slot_num_t                        i_slot_num,
    input  logic                             i_slot_start,
    // Read clients
    input  pv_rd_req_t  [NUM_RD_CLIENTS-1:0] i_rd_req,
    output logic        [NUM_RD_CLIENTS-1:0] o_rd_ready,
    output pv_rd_beat_t [NUM_RD_CLIENTS-1:0] o_rd_beat,
    output pv_rd_err_t                       o_rd_err,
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
    output logic        [               2:0] o_axi_awsize,
    output logic        [               1:0] o_axi_awburst,
    output logic                             o_axi_awlock,
    output logic        [               3:0] o_axi_awcache,
    output logic        [               2:0] o_axi_awprot,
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
    output logic                             o_axi_bready,
    // AXI4 read address
    output logic        [      AXI_ID_W-1:0] o_axi_arid,
    output logic        [    AXI_ADDR_W-1:0] o_axi_araddr,
    output logic        [     AXI_LEN_W-1:0] o_axi_arlen,
    output logic        [               2:0] o_axi_arsize,
    output logic        [               1:0] o_axi_arburst,
    output logic                             o_axi_arlock,
    output logic        [               3:0] o_axi_arcache,
    output logic        [               2:0] o_axi_arprot,
    output logic                             o_axi_arvalid,
    input  logic                             i_axi_arready,
    // AXI4 read data
    input  logic        [      AXI_ID_W-1:0] i_axi_rid,
    input  logic        [    AXI_DATA_W-1:0] i_axi_rdata,
    input  logic        [               1:0] i_axi_rresp,
    input  logic                             i_axi_rlast,
    input  logic                             i_axi_rvalid,
    output logic                             o_axi_rready
);


  localparam int unsigned QUIET_W = $clog2(QUIET_CYCLES + 1);
  localparam logic [2:0] AXI_SIZE_16B = 3'd4;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_MODIFIABLE = 4'b0011;

  if (QUIET_CYCLES < 1) begin : g_quiet_check
    $error("QUIET_CYCLES must be at least 1");
  end

  // Find a read beat to any client, for the quiet period checks
  function automatic logic any_rd_beat(input pv_rd_beat_t [NUM_RD_CLIENTS-1:0] beats);
    logic found;
    found = 1'b0;
    for (int c = 0; c < NUM_RD_CLIENTS; c++) found = found || beats[c].valid;
    return found;
  endfunction

  logic [QUIET_W-1:0] quiet_count_r;
  logic               awake_r;
  logic               run_r;
  logic               rready;
  logic               bready;

  // Count out the quiet period after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_count_r <= QUIET_W'(QUIET_CYCLES);
      awake_r       <= 1'b0;
      run_r         <= 1'b0;
    end else begin
      awake_r <= 1'b1;
      if (quiet_count_r != '0) quiet_count_r <= quiet_count_r - 1'b1;
      if (quiet_count_r == QUIET_W'(1)) run_r <= 1'b1;
    end
  end

  // Accept responses whenever out of reset
  // Stale beats and responses from before the reset are taken and dropped while run_r is low.
  assign rready        = awake_r && i_rst_n;
  assign bready        = awake_r && i_rst_n;
  assign o_axi_rready  = rready;
  assign o_axi_bready  = bready;

  // Fixed burst attributes
  assign o_axi_arsize  = AXI_SIZE_16B;
  assign o_axi_arburst = AXI_BURST_INCR;
  assign o_axi_arlock  = 1'b0;
  assign o_axi_arcache = AXI_CACHE_MODIFIABLE;
  assign o_axi_arprot  = 3'b000;
  assign o_axi_awsize  = AXI_SIZE_16B;
  assign o_axi_awburst = AXI_BURST_INCR;
  assign o_axi_awlock  = 1'b0;
  assign o_axi_awcache = AXI_CACHE_MODIFIABLE;
  assign o_axi_awprot  = 3'b000;

  pv_mem_rd u_rd (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_run        (run_r),
      .i_slot_num   (i_slot_num),
      .i_slot_start (i_slot_start),
      .i_rd_req     (i_rd_req),
      .o_rd_ready   (o_rd_ready),
      .o_rd_beat    (o_rd_beat),
      .o_rd_err     (o_rd_err),
      .o_axi_arid   (o_axi_arid),
      .o_axi_araddr (o_axi_araddr),
      .o_axi_arlen  (o_axi_arlen),
      .o_axi_arvalid(o_axi_arvalid),
      .i_axi_arready(i_axi_arready),
      .i_axi_rid    (i_axi_rid),
      .i_axi_rdata  (i_axi_rdata),
      .i_axi_rresp  (i_axi_rresp),
      .i_axi_rlast  (i_axi_rlast),
      .i_axi_rvalid (i_axi_rvalid),
      .i_axi_rready (rready)
  );

  pv_mem_wr u_wr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_run          (run_r),
      .i_wr_req       (i_wr_req),
      .o_wr_ready     (o_wr_ready),
      .i_wr_beat      (i_wr_beat),
      .o_wr_beat_ready(o_wr_beat_ready),
      .o_wr_rsp       (o_wr_rsp),
      .o_axi_awid     (o_axi_awid),
      .o_axi_awaddr   (o_axi_awaddr),
      .o_axi_awlen    (o_axi_awlen),
      .o_axi_awvalid  (o_axi_awvalid),
      .i_axi_awready  (i_axi_awready),
      .o_axi_wdata    (o_axi_wdata),
      .o_axi_wstrb    (o_axi_wstrb),
      .o_axi_wlast    (o_axi_wlast),
      .o_axi_wvalid   (o_axi_wvalid),
      .i_axi_wready   (i_axi_wready),
      .i_axi_bid      (i_axi_bid),
      .i_axi_bresp    (i_axi_bresp),
      .i_axi_bvalid   (i_axi_bvalid),
      .i_axi_bready   (bready)
  );

`ifdef FORMAL
  // Quiet period checks
  always_ff @(posedge i_clk) begin
    if (i_rst_n && !run_r) begin
      assert (!o_axi_arvalid && !o_axi_awvalid);
      assert ((o_rd_ready == '0) && (o_wr_ready == '0) && !o_rd_err.valid);
      assert (!o_wr_rsp[0].valid && !o_wr_rsp[1].valid);
      assert (!any_rd_beat(o_rd_beat));
      assert (u_rd.chk_idle && u_wr.chk_idle);
    end
  end
`endif

`ifndef SYNTHESIS
  // Nothing leaves or enters in the quiet period
  property p_quiet_no_valid;
    @(posedge i_clk) disable iff (!i_rst_n) !run_r |-> !o_axi_arvalid && !o_axi_awvalid;
  endproperty
  assert property (p_quiet_no_valid);

  property p_quiet_no_client;
    @(posedge i_clk) disable iff (!i_rst_n)
      !run_r |-> (o_rd_ready == '0) && (o_wr_ready == '0) && !o_rd_err.valid;
  endproperty
  assert property (p_quiet_no_client);

  property p_quiet_no_delivery;
    @(posedge i_clk) disable iff (!i_rst_n)
      !run_r |-> (o_wr_rsp[0].valid == 1'b0) && (o_wr_rsp[1].valid == 1'b0);
  endproperty
  assert property (p_quiet_no_delivery);

  property p_quiet_no_beat;
    @(posedge i_clk) disable iff (!i_rst_n) !run_r |-> !any_rd_beat(
        o_rd_beat
    );
  endproperty
  assert property (p_quiet_no_beat);

  // Both paths stay empty from reset to the end of the quiet period
  property p_quiet_idle;
    @(posedge i_clk) disable iff (!i_rst_n) !run_r |-> u_rd.chk_idle && u_wr.chk_idle;
  endproperty
  assert property (p_quiet_idle);
`endif

endmodule
