// Gate-level reset testbench
`timescale 1ns / 1ps
module tb_gate;

  localparam int RESET_CYCLES = 10;
  localparam int IDLE_CYCLES = 200;
  localparam logic [31:0] BLOCK_ID = 32'h5056_4E43;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;
  int failures = 0;

  always #1.25 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Inputs held idle
  logic         psel = 1'b0;
  logic         penable = 1'b0;
  logic [11:0]  paddr = '0;
  logic [31:0]  prdata;
  logic         pready;
  logic         pslverr;
  logic         awvalid;
  logic         wvalid;
  logic         bready;
  logic         arvalid;
  logic         rready;
  logic         irq;
  logic [3:0]   awid;
  logic [31:0]  awaddr;
  logic [7:0]   awlen;
  logic [2:0]   awsize;
  logic [1:0]   awburst;
  logic         awlock;
  logic [3:0]   awcache;
  logic [2:0]   awprot;
  logic [127:0] wdata;
  logic [15:0]  wstrb;
  logic         wlast;
  logic [3:0]   arid;
  logic [31:0]  araddr;
  logic [7:0]   arlen;
  logic [2:0]   arsize;
  logic [1:0]   arburst;
  logic         arlock;
  logic [3:0]   arcache;
  logic [2:0]   arprot;

  pv_top dut (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_apb_psel      (psel),
    .i_apb_penable   (penable),
    .i_apb_pwrite    (1'b0),
    .i_apb_paddr     (paddr),
    .i_apb_pwdata    (32'd0),
    .i_apb_pstrb     (4'd0),
    .i_apb_pprot     (3'd0),
    .o_apb_prdata    (prdata),
    .o_apb_pready    (pready),
    .o_apb_pslverr   (pslverr),
    .o_axi_awid      (awid),
    .o_axi_awaddr    (awaddr),
    .o_axi_awlen     (awlen),
    .o_axi_awsize    (awsize),
    .o_axi_awburst   (awburst),
    .o_axi_awlock    (awlock),
    .o_axi_awcache   (awcache),
    .o_axi_awprot    (awprot),
    .o_axi_awvalid   (awvalid),
    .i_axi_awready   (1'b0),
    .o_axi_wdata     (wdata),
    .o_axi_wstrb     (wstrb),
    .o_axi_wlast     (wlast),
    .o_axi_wvalid    (wvalid),
    .i_axi_wready    (1'b0),
    .i_axi_bid       (4'd0),
    .i_axi_bresp     (2'd0),
    .i_axi_bvalid    (1'b0),
    .o_axi_bready    (bready),
    .o_axi_arid      (arid),
    .o_axi_araddr    (araddr),
    .o_axi_arlen     (arlen),
    .o_axi_arsize    (arsize),
    .o_axi_arburst   (arburst),
    .o_axi_arlock    (arlock),
    .o_axi_arcache   (arcache),
    .o_axi_arprot    (arprot),
    .o_axi_arvalid   (arvalid),
    .i_axi_arready   (1'b0),
    .i_axi_rid       (4'd0),
    .i_axi_rdata     (128'd0),
    .i_axi_rresp     (2'd0),
    .i_axi_rlast     (1'b0),
    .i_axi_rvalid    (1'b0),
    .o_axi_rready    (rready),
    .i_isp_row_toggle(1'b0),
    .o_irq           (irq)
  );

  // Check that every control output is 0 or 1
  task automatic check_known(input string when);
    logic [7:0] control;
    control = {awvalid, wvalid, bready, arvalid, rready, pready, pslverr, irq};
    if ($isunknown(control)) begin
      failures++;
      if (failures <= 10) begin
        $display("gate: cycle %0d %s, unknown control output (awvalid %b wvalid %b bready %b arvalid %b rready %b pready %b pslverr %b irq %b)",
                 cycle, when, awvalid, wvalid, bready, arvalid, rready, pready, pslverr, irq);
      end
    end
  endtask

  initial begin
    $display("gate: holding reset for %0d cycles from an unknown state", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    check_known("at the end of reset");
    rst_n = 1'b1;

    // Check the outputs while the block stays idle
    $display("gate: reset released, checking %0d idle cycles", IDLE_CYCLES);
    repeat (IDLE_CYCLES) begin
      @(negedge clk);
      check_known("after reset");
    end

    // Read the ID register
    $display("gate: reading the ID register");
    psel  = 1'b1;
    paddr = 12'h000;
    @(negedge clk);
    penable = 1'b1;
    #0.1;
    while (pready !== 1'b1 && cycle < RESET_CYCLES + IDLE_CYCLES + 20) begin
      @(negedge clk);
      #0.1;
    end
    if (pready !== 1'b1 || pslverr !== 1'b0 || prdata !== BLOCK_ID) begin
      failures++;
      $display("gate: ID read gave pready %b pslverr %b prdata %h, expected 1, 0 and %h", pready,
               pslverr, prdata, BLOCK_ID);
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    repeat (4) begin
      @(negedge clk);
      check_known("after the ID read");
    end

    $display("gate: %0d cycles simulated", cycle);
    if (failures == 0) $display("gate: passed");
    else $display("gate: FAILED with %0d failures", failures);
    $finish;
  end

endmodule
