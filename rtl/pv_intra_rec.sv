// Final macroblock record, bin count and I_PCM escape
module pv_intra_rec
  import pv_pkg::*;
  import pv_s3_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  pv_cfg_t                    i_cfg,
    input  pv_frame_t                  i_frame,
    input  pv_strobe_t                 i_s3,
    input  slot_cycle_t                i_slot_cycle,
    input  logic                       i_cycle_active,
    input  logic                       i_record_write,
    input  mb_idx_t                    i_mb_idx,
    input  mb_col_t                    i_mb_col,
    input  mb_row_t                    i_mb_row,
    input  qp_t                        i_qp,
    input  logic                       i_idr,
    input  logic                       i_intra,
    input  logic                       i_i4,
    input  logic                       i_i8,
    input  logic                       i_no_residual,
    input  logic                       i_skip_kept,
    input  logic                       i_promotable,
    // The macroblock address of the captured decision is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  pv_inter_t                  i_inter,
    /* verilator lint_on UNUSEDSIGNAL */
    input  mv_t                        i_skip_mv,
    input  logic           [ 1:0]      i_luma_mode,
    input  logic           [ 1:0]      i_chroma_mode,
    input  logic           [15:0][3:0] i_i4_modes,
    input  logic           [15:0]      i_i4_hits,
    input  logic           [ 3:0][3:0] i_i8_modes,
    input  logic           [ 3:0]      i_i8_hits,
    input  pv_s3_rsp_t                 i_s3_rsp,
    input  pv_coef_wr_t                i_coef_wr,
    input  pv_escape_t                 i_escape,
    input  pv_src_rsp_t                i_src_rsp,
    output pv_src_req_t                o_src_req,
    output pv_mb_rec_t                 o_record,
    output pv_mb_rec_t                 o_rec,
    output logic                       o_done,
    output pv_coder_cost_t             o_coder_cost,
    output pv_mb_bins_t                o_coder_final,
    output pv_coef_wr_t                o_pcm_coef_wr,
    output pv_recon_wr_t               o_pcm_recon_wr
);

  localparam int unsigned PCM_ESCAPE_CYCLE = INTRA_CODE_CYCLE + 68;

  // Stop elaboration if the escape no longer fits
  if (ESCAPE_COST_CYCLE <= INTRA_CODE_CYCLE || PCM_ESCAPE_CYCLE <= ESCAPE_DECIDE_CYCLE
      || PCM_ESCAPE_CYCLE + 32 + SRC_LATENCY + 2 > INTRA_RECORD_CYCLE
      || INTRA_RECORD_CYCLE + 2 >= STAGE_DONE_CYCLE) begin : g_escape_check
    $error("escape exchange does not fit between the code request and the record");
  end

  // Residual summary
  // The reconstruction fields of the captured summary are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  pv_s3_rsp_t summary_r;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (i_s3_rsp.sum_valid) summary_r <= i_s3_rsp;
  end

  // Spread the Intra 8x8 modes and hits over the four 4x4 blocks of each 8x8 block
  logic [15:0][3:0] i8_modes_wide;
  logic [15:0]      i8_hits_wide;

  always_comb begin
    for (int b = 0; b < 16; b++) begin
      i8_modes_wide[b] = i_i8_modes[{b[3], b[1]}];
      i8_hits_wide[b]  = i_i8_hits[{b[3], b[1]}];
    end
  end

  // Count the bins of the macroblock as chosen and apply the escape
  logic          escaped_r;
  logic          coded_pcm;
  logic          bins_fallback;
  coder_cycles_t bins_count;
  coder_cycles_t bins_cycles;
  coder_cycles_t pcm_bins_count;
  coder_cycles_t pcm_bins_cycles;
  mb_kind_e      chosen_kind;

  always_comb begin
    if (i_intra && i_i8) chosen_kind = MB_I8;
    else if (i_intra) chosen_kind = i_i4 ? MB_I4 : MB_I16;
    else if (i_no_residual) chosen_kind = i_skip_kept ? MB_P_SKIP : MB_P_16X16;
    else chosen_kind = i_inter.kind;
  end

  pv_intra_bins u_bins (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_frame      (i_frame),
      .i_s3         (i_s3),
      .i_slot_cycle (i_slot_cycle),
      .i_kind       (chosen_kind),
      .i_sub_kind   (chosen_kind == MB_P_8X8 ? i_inter.sub_kind : '0),
      .i_ref_idx    (i_intra || i_no_residual ? '0 : i_inter.ref_idx),
      .i_mv         (i_no_residual ? {16{i_inter.skip_mv}} : i_inter.mv),
      .i_chroma_mode(i_chroma_mode),
      .i_promotable (i_promotable && !i_intra && !i_no_residual),
      .i_i4_hits    (i_i8 ? i8_hits_wide : i_i4_hits),
      .i_coef_wr    (i_coef_wr),
      .i_rec        (o_rec),
      .o_cost       (o_coder_cost),
      .o_fallback   (bins_fallback),
      .o_bins       (bins_count),
      .o_cycles     (bins_cycles),
      .o_pcm_bins   (pcm_bins_count),
      .o_pcm_cycles (pcm_bins_cycles)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) escaped_r <= 1'b0;
    else if (i_s3.start) escaped_r <= 1'b0;
    else if (i_escape.valid && i_cycle_active) escaped_r <= i_escape.escape && !bins_fallback;
  end

  // Write the source of an escaped macroblock after pv_xfm has finished its rows
  logic pcm_busy;

  pv_intra_pcm u_pcm (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (escaped_r && i_cycle_active && i_slot_cycle == slot_cycle_t'(PCM_ESCAPE_CYCLE)),
      .o_src_req (o_src_req),
      .i_src_rsp (i_src_rsp),
      .o_coef_wr (o_pcm_coef_wr),
      .o_recon_wr(o_pcm_recon_wr),
      .o_busy    (pcm_busy)
  );

  assign coded_pcm = summary_r.pcm || escaped_r;

  // Final record
  pv_mb_rec_t record;

  always_comb begin
    record             = '0;
    record.valid       = 1'b1;
    record.mb_idx      = i_mb_idx;
    record.mb_col      = i_mb_col;
    record.mb_row      = i_mb_row;
    record.qp          = i_qp;
    record.i16_mode    = i_luma_mode;
    record.chroma_mode = i_chroma_mode;
    if (coded_pcm) begin
      record.kind      = MB_PCM;
      record.qp        = '0;
      record.luma_nz   = {16{5'd16}};
      record.chroma_nz = {8{5'd16}};
    end else if (i_intra && i_i8) begin
      record.kind          = MB_I8;
      record.transform_8x8 = 1'b1;
      record.i4_modes      = i8_modes_wide;
      record.cbp           = summary_r.cbp;
      record.luma_nz       = summary_r.luma_nz;
      record.chroma_nz     = summary_r.chroma_nz;
    end else if (i_intra && i_i4) begin
      record.kind      = MB_I4;
      record.i4_modes  = i_i4_modes;
      record.cbp       = summary_r.cbp;
      record.luma_nz   = summary_r.luma_nz;
      record.chroma_nz = summary_r.chroma_nz;
    end else if (i_intra) begin
      record.kind      = MB_I16;
      record.cbp       = summary_r.cbp;
      record.luma_nz   = summary_r.luma_nz;
      record.chroma_nz = summary_r.chroma_nz;
    end else if (i_no_residual) begin
      record.kind = i_skip_kept ? MB_P_SKIP : MB_P_16X16;
      for (int b = 0; b < 16; b++) record.mv[b] = i_inter.skip_mv;
    end else if (i_promotable && summary_r.all_zero) begin
      record.kind = MB_P_SKIP;
      for (int b = 0; b < 16; b++) record.mv[b] = i_skip_mv;
    end else begin
      record.kind          = i_inter.kind;
      record.sub_kind      = i_inter.kind == MB_P_8X8 ? i_inter.sub_kind : '0;
      record.ref_idx       = i_inter.ref_idx;
      record.mv            = i_inter.mv;
      record.transform_8x8 = summary_r.transform_8x8;
      record.cbp           = summary_r.cbp;
      record.luma_nz       = summary_r.luma_nz;
      record.chroma_nz     = summary_r.chroma_nz;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rec         <= '0;
      o_done        <= 1'b0;
      o_coder_final <= '0;
    end else begin
      o_rec.valid         <= 1'b0;
      o_done              <= i_record_write;
      o_coder_final.valid <= i_record_write;
      if (i_record_write) begin
        o_rec <= record;
        o_coder_final.mb_idx <= i_mb_idx;
        o_coder_final.bin_count <= coded_pcm ? pcm_bins_count : bins_count;
        o_coder_final.cycles <= coded_pcm ? pcm_bins_cycles : bins_cycles;
      end
    end
  end

  assign o_record = record;

`ifndef SYNTHESIS
  // Record and done come once per macroblock, inside the stage budget
  a_record_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rec.valid |-> o_done && i_slot_cycle < slot_cycle_t'(STAGE_DONE_CYCLE));

  // The summary lands before the record is built
  a_summary_before_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_s3_rsp.sum_valid |-> i_slot_cycle < slot_cycle_t'(INTRA_RECORD_CYCLE));

  // The escape decision is for this macroblock and the source walk is over before the record
  a_escape_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_escape.valid |-> i_cycle_active && i_escape.mb_idx == i_mb_idx);

  a_escape_walk_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_record_write |-> !pcm_busy);

  // pv_xfm has written its last row before the first escape write. Only the
  // I_PCM fill of a fallback macroblock, which is never escaped, runs later.
  a_xfm_before_escape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cycle_active && !bins_fallback && (i_s3_rsp.recon_valid || i_coef_wr.valid)
        |-> i_slot_cycle < slot_cycle_t'(PCM_ESCAPE_CYCLE + SRC_LATENCY + 2));

  // The escape writes never meet those of pv_xfm
  a_escape_writes_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_pcm_recon_wr.valid && i_s3_rsp.recon_valid) && !(o_pcm_coef_wr.valid && i_coef_wr.valid));

  // The bin counter sees the same levels as the fallback bound of pv_xfm
  a_fallback_agrees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_record_write |-> bins_fallback == summary_r.pcm);

  // Column macroblocks are intra, and refreshed ones keep their vectors inside the limit
  logic refresh_record_ok;

  always_comb begin
    refresh_record_ok = 1'b1;
    if (record.kind <= MB_P_8X8) begin
      if (refresh_column(i_frame.refresh, i_mb_col)) refresh_record_ok = 1'b0;
      for (int b = 0; b < 16; b++) begin
        if (refresh_done(
                i_frame.refresh, i_mb_col
            ) && refresh_xmax_t'(record.mv[b].x) > refresh_xmax(
                i_frame.refresh, i_mb_col, record.ref_idx[{b[3], b[1]}]
            ))
          refresh_record_ok = 1'b0;
      end
    end
  end

  a_refresh_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_record_write && !i_idr |-> refresh_record_ok);
`endif

endmodule
