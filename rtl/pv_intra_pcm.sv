// Source samples of an escaped macroblock
module pv_intra_pcm
  import pv_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_start,
    output pv_src_req_t  o_src_req,
    // Responses come at a fixed latency, so their valid flag is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  pv_src_rsp_t  i_src_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output pv_coef_wr_t  o_coef_wr,
    output pv_recon_wr_t o_recon_wr,
    output logic         o_busy
);

  localparam int unsigned ENTRIES = 32;
  localparam int unsigned RECON_ROWS = 24;

  // Walk the coefficient buffer entries, Cr entries read the chroma rows again
  logic                        running_r;
  logic [            4:0]      entry_r;
  logic [SRC_LATENCY-1:0]      pending_r;
  logic [SRC_LATENCY-1:0][4:0] pending_entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      entry_r   <= '0;
    end else if (i_start) begin
      running_r <= 1'b1;
      entry_r   <= '0;
    end else if (running_r) begin
      entry_r <= entry_r + 5'd1;
      if (entry_r == 5'(ENTRIES - 1)) running_r <= 1'b0;
    end
  end

  always_comb begin
    o_src_req       = '0;
    o_src_req.valid = running_r;
    if (entry_r < 5'd16) begin
      o_src_req.row = entry_r[3:0];
    end else begin
      o_src_req.chroma = 1'b1;
      o_src_req.row    = {1'b0, entry_r[2:0]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pending_r <= '0;
    else pending_r <= {pending_r[SRC_LATENCY-2:0], running_r};
    pending_entry_r <= {pending_entry_r[SRC_LATENCY-2:0], entry_r};
  end

  // Write each row as samples and as reconstruction
  logic [4:0] rsp_entry;

  assign rsp_entry = pending_entry_r[SRC_LATENCY-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_coef_wr  <= '0;
      o_recon_wr <= '0;
    end else begin
      o_coef_wr  <= '0;
      o_recon_wr <= '0;
      if (pending_r[SRC_LATENCY-1]) begin
        o_coef_wr.valid <= 1'b1;
        o_coef_wr.blk   <= rsp_entry;
        for (int k = 0; k < 16; k++) begin
          if (rsp_entry < 5'd16) o_coef_wr.level[k] <= 16'(i_src_rsp.pix[k]);
          else if (k < 8) o_coef_wr.level[k] <= 16'(i_src_rsp.pix[2*k+32'(rsp_entry>=5'd24)]);
        end
        if (rsp_entry < 5'(RECON_ROWS)) begin
          o_recon_wr.valid <= 1'b1;
          o_recon_wr.row   <= rsp_entry;
          o_recon_wr.pix   <= i_src_rsp.pix;
        end
      end
    end
  end

  assign o_busy = running_r || pending_r != '0;

`ifndef SYNTHESIS
  // A new walk never starts over a running one
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);
`endif

endmodule
