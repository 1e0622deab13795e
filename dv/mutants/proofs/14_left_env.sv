// Left column check around pv_intra
module pv_intra_left_env
  import pv_pkg::*;
  import pv_s3_pkg::*;
(
    input logic           i_clk,
    input slot_cycle_t    i_slot_len,
    input pv_cfg_t        i_cfg,
    input pv_frame_t      i_frame,
    input logic           i_frame_start,
    input pv_strobe_t     i_s3_fields,
    input logic           i_bank,
    input pv_inter_t      i_inter,
    input pv_src_rsp_t    i_src_rsp,
    input pv_s3_rsp_t     i_s3_rsp_free,
    input pv_coef_wr_t    i_coef_wr,
    input pv_escape_t     i_escape
);

  localparam int unsigned RECON_FIRST = INTRA_CODE_CYCLE + 1;
  localparam int unsigned RECON_LAST = INTRA_RECORD_CYCLE - 2;
  localparam int unsigned PCM_FIRST = INTRA_CODE_CYCLE + 68;

  // Reset in the first cycle only
  logic rst_n_r = 1'b0;

  always_ff @(posedge i_clk) rst_n_r <= 1'b1;

  // Slot counter with a start pulse at cycle 0, any slot length from the minimum up
  slot_cycle_t slot_len;
  slot_cycle_t cycle_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) assume (i_slot_len >= slot_cycle_t'(MIN_SLOT_CYCLES));
    if (!rst_n_r) slot_len <= i_slot_len;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) cycle_r <= '0;
    else if (cycle_r == slot_len - 1'b1) cycle_r <= '0;
    else cycle_r <= cycle_r + 1'b1;
  end

  pv_strobe_t s3;
  pv_s3_rsp_t s3_rsp;

  always_comb begin
    s3           = i_s3_fields;
    s3.start     = rst_n_r && cycle_r == '0;
    s3_rsp       = i_s3_rsp_free;
    s3_rsp.recon_valid = i_s3_rsp_free.recon_valid && cycle_r >= slot_cycle_t'(RECON_FIRST)
                         && cycle_r <= slot_cycle_t'(RECON_LAST);
  end

  // Unit under check, outputs left open
  /* verilator lint_off PINCONNECTEMPTY */
  pv_intra u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n_r),
      .i_cfg         (i_cfg),
      .i_frame       (i_frame),
      .i_frame_start (i_frame_start),
      .i_s3          (s3),
      .i_bank        (i_bank),
      .i_slot_cycle  (cycle_r),
      .i_inter       (i_inter),
      .o_src_req     (),
      .i_src_rsp     (i_src_rsp),
      .o_s3_req      (),
      .i_s3_rsp      (s3_rsp),
      .o_rec         (),
      .o_done        (),
      .i_coef_wr     (i_coef_wr),
      .o_coder_cost  (),
      .i_escape      (i_escape),
      .o_coder_final (),
      .o_pcm_coef_wr (),
      .o_pcm_recon_wr()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Left column registers as the mutant keeps them
  logic [15:0][PIX_W-1:0] luma_mut_r;
  logic [ 7:0][PIX_W-1:0] cb_mut_r;
  logic [ 7:0][PIX_W-1:0] cr_mut_r;
  logic                   recorded_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!u_dut.record_write) begin
      luma_mut_r <= u_dut.u_nbr.left_luma_next_r;
      cb_mut_r   <= u_dut.u_nbr.left_cb_next_r;
      cr_mut_r   <= u_dut.u_nbr.left_cr_next_r;
    end
    if (rst_n_r && u_dut.record_write) recorded_r <= 1'b1;
  end

  // Outside the rows of the slot, from the second cycle after the record up to the first row
  logic quiet;

  assign quiet = recorded_r && (!u_dut.active_r || cycle_r <= slot_cycle_t'(RECON_FIRST)
                                || cycle_r >= slot_cycle_t'(INTRA_RECORD_CYCLE + 1));

  always_ff @(posedge i_clk) begin
    if (rst_n_r) begin
      assert (slot_len >= slot_cycle_t'(MIN_SLOT_CYCLES));
      assert (cycle_r < slot_len);

      // Escape source rows between the escape cycle and the record
      assert (!u_dut.u_rec.u_pcm.running_r || (cycle_r > slot_cycle_t'(PCM_FIRST)
              && cycle_r <= slot_cycle_t'(PCM_FIRST + 32)
              && u_dut.u_rec.u_pcm.entry_r == 5'(cycle_r - slot_cycle_t'(PCM_FIRST + 1))));
      assert (!u_dut.u_rec.u_pcm.pending_r[0] || (cycle_r > slot_cycle_t'(PCM_FIRST + 1)
              && cycle_r <= slot_cycle_t'(PCM_FIRST + 33)));
      assert (!u_dut.u_rec.u_pcm.pending_r[1] || (cycle_r > slot_cycle_t'(PCM_FIRST + 2)
              && cycle_r <= slot_cycle_t'(PCM_FIRST + 34)));
      assert (!u_dut.o_pcm_recon_wr.valid || (cycle_r > slot_cycle_t'(PCM_FIRST + 3)
              && cycle_r <= slot_cycle_t'(RECON_LAST + 1)));

      // The record and the next stored column agree while no rows arrive
      if (quiet) begin
        assert (u_dut.u_nbr.left_luma_next_r == u_dut.u_nbr.left_luma_r);
        assert (u_dut.u_nbr.left_cb_next_r == u_dut.u_nbr.left_cb_r);
        assert (u_dut.u_nbr.left_cr_next_r == u_dut.u_nbr.left_cr_r);
      end
      if (quiet && (!u_dut.active_r || cycle_r != slot_cycle_t'(INTRA_RECORD_CYCLE + 1))) begin
        assert (luma_mut_r == u_dut.u_nbr.left_luma_r);
        assert (cb_mut_r == u_dut.u_nbr.left_cb_r);
        assert (cr_mut_r == u_dut.u_nbr.left_cr_r);
      end
    end
  end

endmodule
