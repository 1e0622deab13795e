// Test plan cover points
module pv_cover_top
  import pv_pkg::*;
(
  input logic       i_clk,
  input logic       i_rst_n,
  input logic       i_isp_row_toggle,
  input logic       i_apb_psel,
  input logic       i_apb_penable,
  input logic       i_apb_pwrite,
  input logic       o_apb_pready,
  input logic       o_apb_pslverr,
  input logic       o_irq,
  input pv_cfg_t    cfg,
  input pv_frame_t  frame,
  input logic       frame_start,
  input pv_strobe_t s1_strobe,
  input pv_strobe_t s4_strobe,
  input pv_mb_rec_t mb_rec,
  input pv_events_t events,
  input logic       bs_abort,
  input logic       rec_overflow,
  input logic [31:0] ring_wrptr
);

  logic   last_col;
  logic   last_row;
  logic   recorded;
  mv_t    mv;
  logic   inter;
  logic [31:0] ring_wrptr_r;
  logic [8:0] i4_mode_used;

  assign recorded = mb_rec.valid;
  assign mv = mb_rec.mv[0];
  assign inter = mb_rec.kind == MB_P_16X16 || mb_rec.kind == MB_P_SKIP;
  assign last_col = mb_rec.mb_col == cfg.mb_cols - mb_col_t'(1);
  assign last_row = mb_rec.mb_row == cfg.mb_rows - mb_row_t'(1);

  // Collect the 4x4 modes of the record
  always_comb begin
    i4_mode_used = '0;
    for (int block = 0; block < 16; block++) begin
      if (mb_rec.i4_modes[block] < 4'd9) i4_mode_used[mb_rec.i4_modes[block]] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ring_wrptr_r <= '0;
    else ring_wrptr_r <= ring_wrptr;
  end

  // Picture types and references
  c_idr_frame :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) frame_start && frame.idr);
  c_p_frame :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) frame_start && !frame.idr);
  c_p_two_refs :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_start && !frame.idr && frame.num_refs_active == 2'd2);
  c_idr_after_p :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_start && frame.idr && frame.frame_num == '0 && frame.idr_pic_id != '0);

  // Macroblock types
  c_mb_skip :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) recorded && mb_rec.kind == MB_P_SKIP);
  c_mb_p16x16 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) recorded && mb_rec.kind == MB_P_16X16);
  c_mb_p16x16_ref1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && mb_rec.kind == MB_P_16X16 && mb_rec.ref_idx[0]);
  c_mb_p16x16_no_residual :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && mb_rec.kind == MB_P_16X16 && mb_rec.cbp == '0);
  c_mb_i16_in_p :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && mb_rec.kind == MB_I16 && !frame.idr);
  c_mb_pcm :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) recorded && mb_rec.kind == MB_PCM);

  // Intra modes
  c_i16_vertical :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && mb_rec.kind == MB_I16 && mb_rec.i16_mode == 2'd0);
  c_i16_horizontal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && mb_rec.kind == MB_I16 && mb_rec.i16_mode == 2'd1);
  c_i16_dc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && mb_rec.kind == MB_I16 && mb_rec.i16_mode == 2'd2);
  c_i16_plane :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && mb_rec.kind == MB_I16 && mb_rec.i16_mode == 2'd3);
  c_chroma_dc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && mb_rec.kind == MB_I16 && mb_rec.chroma_mode == 2'd0);
  c_chroma_horizontal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && mb_rec.kind == MB_I16 && mb_rec.chroma_mode == 2'd1);
  c_chroma_vertical :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && mb_rec.kind == MB_I16 && mb_rec.chroma_mode == 2'd2);
  c_chroma_plane :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && mb_rec.kind == MB_I16 && mb_rec.chroma_mode == 2'd3);

  // Intra 4x4
  c_mb_i4_in_idr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && mb_rec.kind == MB_I4 && frame.idr);
  c_mb_i4_in_p :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && mb_rec.kind == MB_I4 && !frame.idr);
  c_i4_vertical :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && mb_rec.kind == MB_I4 && i4_mode_used[0]);
  c_i4_horizontal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && mb_rec.kind == MB_I4 && i4_mode_used[1]);
  c_i4_dc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && mb_rec.kind == MB_I4 && i4_mode_used[2]);
  c_i4_diagonal_down_left :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && mb_rec.kind == MB_I4 && i4_mode_used[3]);
  c_i4_diagonal_down_right :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && mb_rec.kind == MB_I4 && i4_mode_used[4]);
  c_i4_vertical_right :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && mb_rec.kind == MB_I4 && i4_mode_used[5]);
  c_i4_horizontal_down :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && mb_rec.kind == MB_I4 && i4_mode_used[6]);
  c_i4_vertical_left :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && mb_rec.kind == MB_I4 && i4_mode_used[7]);
  c_i4_horizontal_up :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && mb_rec.kind == MB_I4 && i4_mode_used[8]);

  // Vectors past each picture edge
  c_mv_past_left :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && inter && mb_rec.mb_col == '0 && mv.x < 0);
  c_mv_past_right :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) recorded && inter && last_col && mv.x > 0);
  c_mv_past_top :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && inter && mb_rec.mb_row == '0 && mv.y < 0);
  c_mv_past_bottom :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) recorded && inter && last_row && mv.y > 0);

  // Residual
  c_cbp_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) recorded && mb_rec.cbp == '0);
  c_cbp_chroma_ac :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) recorded && mb_rec.cbp[5:4] == 2'd2);
  c_cbp_all_luma :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) recorded && mb_rec.cbp[3:0] == 4'hf);

  // Slices, cropping and deblocking modes
  c_slice_mid_picture :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_strobe.start && !s1_strobe.bubble && s1_strobe.slice_first && s1_strobe.mb_idx != '0);
  c_close_slice :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) s4_strobe.start && s4_strobe.close_slice);
  c_crop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_start && (cfg.crop_bottom != '0 || cfg.crop_right != '0));
  c_deblock_idc0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) frame_start && cfg.deblock_idc == 2'd0);
  c_deblock_idc1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) frame_start && cfg.deblock_idc == 2'd1);
  c_deblock_idc2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) frame_start && cfg.deblock_idc == 2'd2);
  c_deblock_offsets :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_start && (cfg.alpha_offset_div2 != '0 || cfg.beta_offset_div2 != '0));
  c_wide_picture :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) frame_start && cfg.mb_cols == mb_col_t'(120));

  // Row waits and slots
  c_row_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) s1_strobe.start && s1_strobe.bubble);
  c_row_toggle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $changed(i_isp_row_toggle));
  c_slot_not_800 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_start && cfg.slot_cycles != slot_cycle_t'(800));

  // Output ring and interrupts
  c_row_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) events.row_done);
  c_frame_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) events.frame_done);
  c_ring_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ring_wrptr < ring_wrptr_r);
  c_irq :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_irq);

  // Inter partitions, sub-types and references
  logic        partitioned;
  logic        p8x8;
  logic [15:0] quarter_seen;
  logic [ 3:0] sub_seen;

  assign partitioned = mb_rec.kind inside {MB_P_16X8, MB_P_8X16, MB_P_8X8};
  assign p8x8 = mb_rec.kind == MB_P_8X8;

  // Mark the quarter-sample position of every block vector of an inter record
  always_comb begin
    quarter_seen = '0;
    if (inter || partitioned) begin
      for (int block = 0; block < 16; block++) begin
        quarter_seen[{mb_rec.mv[block].y[1:0], mb_rec.mv[block].x[1:0]}] = 1'b1;
      end
    end
  end

  // Mark the sub-types used by the quadrants of P_8x8
  always_comb begin
    sub_seen = '0;
    for (int quadrant = 0; quadrant < 4; quadrant++) begin
      if (p8x8) sub_seen[mb_rec.sub_kind[quadrant]] = 1'b1;
    end
  end

  c_mb_p16x8 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) recorded && mb_rec.kind == MB_P_16X8);
  c_mb_p8x16 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) recorded && mb_rec.kind == MB_P_8X16);
  c_mb_p8x8 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) recorded && p8x8);
  c_sub_8x8 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) recorded && sub_seen[SUB_8X8]);
  c_sub_8x4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) recorded && sub_seen[SUB_8X4]);
  c_sub_4x8 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) recorded && sub_seen[SUB_4X8]);
  c_sub_4x4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) recorded && sub_seen[SUB_4X4]);
  c_partition_ref1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && partitioned && mb_rec.ref_idx != 4'b0000);
  c_p8x8_mixed_refs :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && p8x8 && mb_rec.ref_idx != 4'b0000 && mb_rec.ref_idx != 4'b1111);

  // Quarter-sample positions, g_quarter[4 * yFrac + xFrac]
  for (genvar position = 0; position < 16; position++) begin : g_quarter
    c_quarter :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) recorded && quarter_seen[position]);
  end

  // High profile, with the 8x8 mode of an Intra 8x8 record read from its i4_modes
  logic high;
  logic inter_kind;

  assign high = cfg.profile == PROFILE_HIGH && cfg.transform_8x8;
  assign inter_kind = mb_rec.kind inside {MB_P_16X16, MB_P_16X8, MB_P_8X16, MB_P_8X8};

  c_mb_i8_in_idr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && mb_rec.kind == MB_I8 && frame.idr);
  c_mb_i8_in_p :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && mb_rec.kind == MB_I8 && !frame.idr);
  c_i8_vertical :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && mb_rec.kind == MB_I8 && i4_mode_used[0]);
  c_i8_horizontal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && mb_rec.kind == MB_I8 && i4_mode_used[1]);
  c_i8_dc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && mb_rec.kind == MB_I8 && i4_mode_used[2]);
  c_i8_diagonal_down_left :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && mb_rec.kind == MB_I8 && i4_mode_used[3]);
  c_i8_diagonal_down_right :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && mb_rec.kind == MB_I8 && i4_mode_used[4]);
  c_i8_vertical_right :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && mb_rec.kind == MB_I8 && i4_mode_used[5]);
  c_i8_horizontal_down :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && mb_rec.kind == MB_I8 && i4_mode_used[6]);
  c_i8_vertical_left :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && mb_rec.kind == MB_I8 && i4_mode_used[7]);
  c_i8_horizontal_up :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && mb_rec.kind == MB_I8 && i4_mode_used[8]);
  c_transform_8x8_p16x16 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && mb_rec.kind == MB_P_16X16 && mb_rec.transform_8x8);
  c_transform_8x8_partitioned :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && partitioned && mb_rec.transform_8x8);
  c_transform_8x8_ref1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && inter_kind && mb_rec.transform_8x8 && mb_rec.ref_idx != 4'b0000);
  c_transform_4x4_in_high :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && high && inter_kind && !mb_rec.transform_8x8 && mb_rec.cbp[3:0] != '0);
  c_transform_8x8_no_luma :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && high && mb_rec.kind == MB_P_16X16 && mb_rec.cbp[3:0] == '0 && mb_rec.cbp != '0);
  c_high_escape :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && cfg.profile == PROFILE_HIGH && mb_rec.kind == MB_PCM && !frame.idr);

  // Rate control with the High profile and with intra refresh
  c_cbr_high :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_start && cfg.rc_cbr && cfg.profile == PROFILE_HIGH);
  c_cbr_refresh :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_start && cfg.rc_cbr && cfg.refresh_en && !frame.idr);

  // P_16X16 without residual right of an intra macroblock, as a skip repair codes it
  mb_kind_e left_kind_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) left_kind_r <= MB_P_SKIP;
    else if (recorded) left_kind_r <= mb_rec.kind;
  end

  c_empty_p16x16_after_intra :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recorded && mb_rec.kind == MB_P_16X16 && mb_rec.cbp == '0 && mb_rec.mb_col != '0
    && left_kind_r inside {MB_I16, MB_I4, MB_I8, MB_PCM});

  // Errors and resets
  c_read_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    events.rd_err.valid && events.rd_err.kind == ERR_SLVERR);
  c_read_decerr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    events.rd_err.valid && events.rd_err.kind == ERR_DECERR);
  c_read_late :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    events.rd_err.valid && events.rd_err.kind == ERR_LATE);
  c_bus_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) events.bus_error);
  c_config_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) events.config_error);
  c_frame_abandoned :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) events.frame_abandoned || bs_abort);
  c_rec_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rec_overflow);
  c_apb_pslverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_apb_pready && o_apb_pslverr);
  c_reset_in_frame :
  cover property (@(posedge i_clk) $fell(i_rst_n) && frame.src_luma != '0);

  // Run-time mode changes, comparing each frame's configuration with the previous frame's as
  // its macroblock 0 enters S1
  logic    frame_first_mb;
  logic    previous_valid_r;
  pv_cfg_t previous_cfg_r;

  assign frame_first_mb = s1_strobe.start && !s1_strobe.bubble && s1_strobe.mb_idx == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) previous_valid_r <= 1'b0;
    else if (frame_first_mb) previous_valid_r <= 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (frame_first_mb) previous_cfg_r <= cfg;
  end

  c_slot_above_800 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_first_mb && cfg.slot_cycles > slot_cycle_t'(800));
  c_slot_change_up :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_first_mb && previous_valid_r && cfg.slot_cycles > previous_cfg_r.slot_cycles);
  c_slot_change_down :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_first_mb && previous_valid_r && cfg.slot_cycles < previous_cfg_r.slot_cycles);
  c_search_smallest :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_first_mb && !frame.idr && cfg.search_x == 7'd4 && cfg.search_y == 6'd4);
  c_search_largest :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_first_mb && !frame.idr && cfg.search_x == 7'd93 && cfg.search_y == 6'd45);
  c_search_x_change :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_first_mb && previous_valid_r && !frame.idr && cfg.search_x != previous_cfg_r.search_x);
  c_search_y_change :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_first_mb && previous_valid_r && !frame.idr && cfg.search_y != previous_cfg_r.search_y);
  c_refs_two_to_one :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_first_mb && previous_valid_r && !frame.idr && previous_cfg_r.num_refs_minus1
    && !cfg.num_refs_minus1);
  c_refs_one_to_two :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_first_mb && previous_valid_r && frame.num_refs_active == 2'd2
    && !previous_cfg_r.num_refs_minus1 && cfg.num_refs_minus1);
  c_slice_rows_change :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_first_mb && previous_valid_r && cfg.slice_rows != previous_cfg_r.slice_rows);
  c_deblock_idc_change :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_first_mb && previous_valid_r && cfg.deblock_idc != previous_cfg_r.deblock_idc);
  c_deblock_offsets_change :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_first_mb && previous_valid_r && (cfg.alpha_offset_div2 != previous_cfg_r.alpha_offset_div2
    || cfg.beta_offset_div2 != previous_cfg_r.beta_offset_div2));
  c_cqp_to_cbr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_first_mb && previous_valid_r && !previous_cfg_r.rc_cbr && cfg.rc_cbr);
  c_cbr_to_cqp :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_first_mb && previous_valid_r && previous_cfg_r.rc_cbr && !cfg.rc_cbr);
  c_qp_limits_change :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_first_mb && previous_valid_r && cfg.rc_cbr && previous_cfg_r.rc_cbr
    && (cfg.qp_min != previous_cfg_r.qp_min || cfg.qp_max != previous_cfg_r.qp_max));
  c_deadzone_change :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_first_mb && previous_valid_r && (cfg.deadzone_intra != previous_cfg_r.deadzone_intra
    || cfg.deadzone_inter != previous_cfg_r.deadzone_inter));
  c_escape_change :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_first_mb && previous_valid_r && cfg.profile != PROFILE_BASELINE
    && cfg.escape_watermark != previous_cfg_r.escape_watermark);
  c_high_slot_search_change :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_first_mb && previous_valid_r && cfg.profile == PROFILE_HIGH
    && previous_cfg_r.profile == PROFILE_HIGH && (cfg.slot_cycles != previous_cfg_r.slot_cycles
    || cfg.search_x != previous_cfg_r.search_x || cfg.search_y != previous_cfg_r.search_y));
  c_transform_8x8_change :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_first_mb && previous_valid_r && cfg.transform_8x8 != previous_cfg_r.transform_8x8);

  // QP map offsets at the limits, held by the guard, and map read errors
  // The offset sums are inside pv_slot_rc, so they are taken from its instance by name.
  c_map_qp_clip_low :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    u_slot.u_rc.i_issue && !(u_slot.u_rc.cbr_r && u_slot.u_rc.forced_r)
    && u_slot.u_rc.final_sum < $signed({2'b00, u_slot.u_rc.qp_low}));
  c_map_qp_clip_high :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    u_slot.u_rc.i_issue && !(u_slot.u_rc.cbr_r && u_slot.u_rc.forced_r)
    && u_slot.u_rc.final_sum > $signed({2'b00, u_slot.u_rc.qp_high}));
  c_map_guard_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    u_slot.u_rc.i_issue && u_slot.u_rc.guard_held && !u_slot.u_rc.forced_r);
  c_map_read_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    events.rd_err.valid && events.rd_err.client == 2'(RD_MAP));

  // APB write taken at the edge where a frame is accepted, which opens the start pulse
  c_write_at_frame_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_start && $past(i_apb_psel && i_apb_penable && i_apb_pwrite));

endmodule

bind pv_top pv_cover_top u_cover (.*);
