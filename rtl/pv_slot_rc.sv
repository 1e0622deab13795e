// Rate control
module pv_slot_rc
  import pv_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Only the QP and rate-control fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  pv_cfg_t                    i_cfg,
    input  pv_frame_t                  i_frame,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       i_frame_start,
    input  logic                       i_frame_end,
    // Macroblocks at the slot boundary
    input  logic                       i_cand_valid,
    input  mb_idx_t                    i_cand_idx,
    input  map_offset_t                i_cand_offset,
    input  logic                       i_issue,
    input  mb_idx_t                    i_s1_idx,
    input  map_offset_t                i_s1_offset,
    input  mb_idx_t                    i_s2_idx,
    output qp_t                        o_qp_s3,
    output qp_t                        o_qp_s1,
    output logic                       o_force_skip,
    // Macroblock counts, CAVLC bits from S4 and CABAC bins from S3
    input  logic                       i_bits_valid,
    input  logic        [        15:0] i_bits,
    input  mb_idx_t                    i_bits_idx,
    input  logic                       i_bins_valid,
    input  logic        [        15:0] i_bins,
    input  logic                       i_bins_pcm,
    input  mb_idx_t                    i_bins_idx,
    // Picture sizes from the ring
    input  logic        [        31:0] i_ring_wrptr,
    input  logic                       i_ring_restart,
    input  logic                       i_bs_frame_done,
    output logic        [FILLER_W-1:0] o_filler_bytes,
    output logic                       o_hold_start,
    output logic        [        31:0] o_last_frame_bits
);

  localparam int unsigned SW = 37;
  localparam int unsigned OUTSTANDING_W = 3;
  localparam int unsigned FRAME_STEPS = 6;
  localparam logic signed [SW-1:0] LEVEL_MAX = SW'(64'hFFFF_FFFF);
  localparam int unsigned PCM_SAMPLE_BITS = 3072;
  localparam int unsigned NEAR_SHIFT = 2;
  localparam int unsigned FILL_SHIFT = 1;
  localparam int unsigned QP_TOP = 51;

  typedef logic signed [SW-1:0] wide_t;

  function automatic logic [31:0] clip_level(input wide_t value);
    if (value < 0) return '0;
    if (value > LEVEL_MAX) return '1;
    return value[31:0];
  endfunction

  function automatic qp_t clip_qp(input logic signed [7:0] value, input qp_t low, input qp_t high);
    if (value < $signed({2'b00, low})) return low;
    if (value > $signed({2'b00, high})) return high;
    return value[QP_W-1:0];
  endfunction

  wide_t cpb;
  wide_t target;
  wide_t mark_mid;
  wide_t mark_eighth;
  wide_t mark_high;
  wide_t mark_low;
  wide_t near;
  wide_t far;

  assign cpb         = wide_t'(i_cfg.rc_cpb_bits);
  assign target      = wide_t'(i_cfg.rc_target_bits);
  assign mark_mid    = wide_t'({1'b0, i_cfg.rc_cpb_bits[31:1]});
  assign mark_eighth = wide_t'({3'b000, i_cfg.rc_cpb_bits[31:3]});
  assign mark_high   = cpb - mark_eighth;
  assign mark_low    = mark_eighth;
  assign near        = target >>> NEAR_SHIFT;
  assign far         = target <<< 1;

  // Top of the working level, two cycles behind the configuration
  logic [32:0] top_reach_r;
  logic [31:0] top_half_r;
  logic [31:0] mark_top_r;

  always_ff @(posedge i_clk) begin
    top_reach_r <= 33'(mark_mid + target);
    top_half_r  <= 32'((mark_mid + mark_high) >>> 1);
    mark_top_r  <= (top_reach_r < {1'b0, top_half_r}) ? top_reach_r[31:0] : top_half_r;
  end

  // Picture bookkeeping
  logic                        cbr_r;
  logic                        run_r;
  logic                        restart;
  logic                        restart_r;
  logic                        idr_r;
  logic                        refresh_idr_r;
  logic    [              1:0] pics_r;
  logic    [  FRAME_STEPS-1:0] step_r;
  logic    [             31:0] level_exact_r;
  logic    [             32:0] estimate_prev_r;
  logic    [             31:0] level_start_r;
  logic    [             31:0] aim_r;
  qp_t                         qp_floor_r;
  qp_t                         qp_base_r;
  qp_t                         qp_pic_r;
  qp_t                         qp_idr_r;
  logic                        idr_seen_r;

  // Committed picture sizes
  logic    [             31:0] prev_wrptr_r;
  logic    [             31:0] frame_bytes_r;
  logic    [             31:0] frame_bytes;
  logic    [             31:0] wrptr_step;
  logic    [             31:0] last_frame_bits_r;
  logic    [             31:0] sizes_r           [2];
  logic    [              1:0] sizes_count_r;
  logic    [OUTSTANDING_W-1:0] outstanding_r;
  logic    [OUTSTANDING_W-1:0] skip_commits_r;
  logic                        commit_taken;
  logic                        size_push;
  logic                        size_pop;
  logic    [             31:0] size_bits;

  // Macroblock counts of the picture
  logic    [             31:0] sum_r;
  logic    [             15:0] count_last_r;
  mb_idx_t                     count_idx_r;
  logic                        count_any_r;
  logic                        count_valid;
  logic    [             15:0] count;
  mb_idx_t                     count_idx;

  // Find the committed bytes since the last pointer
  assign wrptr_step = (i_ring_wrptr >= prev_wrptr_r) ? i_ring_wrptr - prev_wrptr_r :
                      i_ring_wrptr + i_cfg.ring_size - prev_wrptr_r;
  assign frame_bytes = frame_bytes_r + wrptr_step;
  assign commit_taken = i_bs_frame_done && skip_commits_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_wrptr_r      <= '0;
      frame_bytes_r     <= '0;
      last_frame_bits_r <= '0;
    end else begin
      // The ring writer clears its pointer after a restart, which is no wrap
      prev_wrptr_r  <= i_ring_restart ? '0 : i_ring_wrptr;
      frame_bytes_r <= i_bs_frame_done ? '0 : frame_bytes;
      if (i_bs_frame_done) begin
        last_frame_bits_r <= size_bits;
      end
    end
  end

  // Count pictures in flight and queue the sizes of this run
  assign size_bits = (frame_bytes[31:29] != '0) ? '1 : {frame_bytes[28:0], 3'b000};
  assign size_push = commit_taken && run_r;
  assign size_pop  = step_r[0] && cbr_r && !restart_r && pics_r == 2'd2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r  <= '0;
      skip_commits_r <= '0;
      sizes_count_r  <= '0;
    end else begin
      outstanding_r <= outstanding_r + OUTSTANDING_W'(i_frame_start) -
                       OUTSTANDING_W'(i_bs_frame_done);
      if (i_bs_frame_done && skip_commits_r != '0) skip_commits_r <= skip_commits_r - 1'b1;

      // Ignore the commits of pictures coded before the run
      if (i_frame_start && restart) begin
        skip_commits_r <= outstanding_r - OUTSTANDING_W'(i_bs_frame_done);
      end

      if (step_r[0] && restart_r) begin
        sizes_count_r <= '0;
      end else if (size_push && size_pop) begin
        if (sizes_count_r == 2'd2) begin
          sizes_r[0] <= sizes_r[1];
          sizes_r[1] <= size_bits;
        end else begin
          sizes_r[0] <= size_bits;
        end
      end else if (size_push) begin
        sizes_r[sizes_count_r[0]] <= size_bits;
        sizes_count_r <= sizes_count_r + 2'd1;
      end else if (size_pop) begin
        sizes_r[0] <= sizes_r[1];
        sizes_count_r <= sizes_count_r - 2'd1;
      end
    end
  end

  // Start a picture in six steps
  assign restart = i_cfg.rc_cbr && (!run_r || i_frame.rc_restart);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r        <= '0;
      cbr_r         <= 1'b0;
      run_r         <= 1'b0;
      restart_r     <= 1'b0;
      idr_r         <= 1'b0;
      refresh_idr_r <= 1'b0;
      pics_r        <= '0;
    end else begin
      step_r <= {step_r[FRAME_STEPS-2:0], i_frame_start};
      if (i_frame_start) begin
        cbr_r         <= i_cfg.rc_cbr;
        run_r         <= i_cfg.rc_cbr;
        restart_r     <= restart;
        idr_r         <= i_frame.idr;
        refresh_idr_r <= i_frame.idr && i_cfg.refresh_en;
      end
      if (step_r[0] && cbr_r) pics_r <= restart_r ? 2'd1 : (pics_r == 2'd2 ? 2'd2 : pics_r + 2'd1);
    end
  end

  // Take the exact size of the picture before the previous one
  always_ff @(posedge i_clk) begin
    if (step_r[0]) begin
      if (restart_r) level_exact_r <= i_cfg.rc_init_bits;
      else if (pics_r == 2'd2) begin
        level_exact_r <= clip_level(wide_t'(level_exact_r) + wide_t'(sizes_r[0]) - target);
      end
    end
  end

  // Form the level at picture start
  always_ff @(posedge i_clk) begin
    if (step_r[1]) begin
      level_start_r <= restart_r ? i_cfg.rc_init_bits :
          clip_level(wide_t'(level_exact_r) + wide_t'(estimate_prev_r) - target);
    end
  end

  // Follow the refresh run
  logic        refresh_open;
  logic        refresh_open_r;
  logic        refresh_run_r;
  logic        refresh_first_r;
  logic [31:0] anchor_r;

  assign refresh_open = i_cfg.rc_cbr && i_cfg.refresh_en &&
                        (i_frame.idr || (refresh_open_r && !restart));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refresh_open_r  <= 1'b0;
      refresh_run_r   <= 1'b0;
      refresh_first_r <= 1'b0;
    end else if (i_frame_start) begin
      refresh_open_r  <= refresh_open;
      refresh_run_r   <= refresh_open && !i_frame.idr;
      refresh_first_r <= refresh_open && !i_frame.idr && idr_r;
    end
  end

  // Clamp the working level between Mid and Top
  always_ff @(posedge i_clk) begin
    logic [31:0] anchor;
    if (step_r[2]) begin
      // Keep the start level of the first P picture for the rest of the run
      anchor = refresh_first_r ? level_start_r : anchor_r;
      anchor_r <= anchor;
      if (!refresh_run_r || wide_t'(anchor) < mark_mid) aim_r <= mark_mid[31:0];
      else if (anchor > mark_top_r) aim_r <= mark_top_r;
      else aim_r <= anchor;
    end
  end

  // Move the base QP and set the picture QP
  logic signed [7:0] qp_step_r;

  always_ff @(posedge i_clk) begin
    logic signed [7:0] step;
    logic signed [7:0] qp_idr;
    qp_t               qp_stepped;
    if (!i_rst_n) begin
      qp_base_r  <= '0;
      qp_pic_r   <= '0;
      qp_idr_r   <= '0;
      idr_seen_r <= 1'b0;
    end else begin
      step = '0;
      if (wide_t'(level_start_r) > wide_t'(aim_r) + far) step = 8'sd2;
      else if (wide_t'(level_start_r) > wide_t'(aim_r) + near) step = 8'sd1;
      else if (wide_t'(level_start_r) < wide_t'(aim_r) - far) step = -8'sd2;
      else if (wide_t'(level_start_r) < wide_t'(aim_r) - near) step = -8'sd1;
      if (step_r[3]) qp_step_r <= step;

      qp_stepped = restart_r ? clip_qp(8'(i_cfg.qp_p), i_cfg.qp_min, i_cfg.qp_max) :
          clip_qp($signed({2'b00, qp_base_r}) + qp_step_r, i_cfg.qp_min, i_cfg.qp_max);

      // Start the first P picture of a refresh run no lower than the floor
      if (step_r[4] && cbr_r) begin
        qp_base_r <= (refresh_first_r && qp_floor_r > qp_stepped) ? qp_floor_r : qp_stepped;
      end

      // Hold a later IDR picture of the run no more than one below the previous one
      qp_idr = $signed({2'b00, qp_base_r}) + $signed({2'b00, i_cfg.qp_i}) -
          $signed({2'b00, i_cfg.qp_p});
      if (idr_seen_r && !restart_r && qp_idr < $signed({2'b00, qp_idr_r}) - 8'sd1) begin
        qp_idr = $signed({2'b00, qp_idr_r}) - 8'sd1;
      end

      if (step_r[5]) begin
        if (!cbr_r) qp_pic_r <= idr_r ? i_cfg.qp_i : i_cfg.qp_p;
        else if (idr_r) begin
          qp_pic_r   <= clip_qp(qp_idr, i_cfg.qp_min, i_cfg.qp_max);
          qp_idr_r   <= clip_qp(qp_idr, i_cfg.qp_min, i_cfg.qp_max);
          idr_seen_r <= 1'b1;
        end else begin
          qp_pic_r <= qp_base_r;
          if (restart_r) idr_seen_r <= 1'b0;
        end
      end
    end
  end

  // Select the count of the profile
  always_comb begin
    if (i_cfg.profile != PROFILE_BASELINE) begin
      count_valid = i_bins_valid;
      count = 16'((19'(i_bins) * 19'd7) >> 3) + (i_bins_pcm ? 16'(PCM_SAMPLE_BITS) : 16'd0);
      count_idx = i_bins_idx;
    end else begin
      count_valid = i_bits_valid;
      count = i_bits;
      count_idx = i_bits_idx;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_frame_start) begin
      sum_r        <= '0;
      count_any_r  <= 1'b0;
      count_last_r <= '0;
      count_idx_r  <= '0;
    end else if (count_valid) begin
      sum_r        <= sum_r + 32'(count);
      count_any_r  <= 1'b1;
      count_last_r <= count;
      count_idx_r  <= count_idx;
    end
  end

  // Keep the estimate of the picture and its filler at the end
  wide_t                level_end_r;
  wide_t                mark_fill_r;
  logic  [FILLER_W-1:0] filler_r;

  always_ff @(posedge i_clk) begin
    wide_t shortfall;
    mark_fill_r <= (wide_t'(aim_r) - (target >>> FILL_SHIFT) > mark_low) ?
        wide_t'(aim_r) - (target >>> FILL_SHIFT) : mark_low;
    level_end_r <= wide_t'(level_start_r) + wide_t'(sum_r) - target;
    shortfall = mark_fill_r - level_end_r + wide_t'(7);
    if (level_end_r >= mark_fill_r || !cbr_r) filler_r <= '0;
    else if (shortfall > wide_t'(FILLER_MAX_BYTES * 8 + 7)) filler_r <= FILLER_W'(FILLER_MAX_BYTES);
    else filler_r <= FILLER_W'(shortfall >>> 3);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      estimate_prev_r <= '0;
    end else if (i_frame_end) begin
      estimate_prev_r <= 33'(sum_r) + 33'({filler_r, 3'b000});
    end
  end

  // Level of the macroblock about to enter S3
  logic        [MB_IDX_W-1:0] before_r;
  logic        [        31:0] sum_sel_r;
  logic        [        25:0] plan_high_r;
  logic        [        26:0] plan_low_r;
  // The fraction bits of the plan are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [        32:0] plan_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [        31:0] sum_hold_r;
  wide_t                      partial_r;
  wide_t                      level_r;
  wide_t                      excess_r;
  logic                       high_r;
  logic                       over_top_r;
  logic signed [         7:0] offset_r;
  qp_t                        qp_mb_r;
  logic                       forced_r;
  logic                       guard_r;

  always_ff @(posedge i_clk) begin
    logic  exclude;
    wide_t shifted;
    exclude = count_any_r && i_cand_idx != '0 && count_idx_r == i_cand_idx - mb_idx_t'(1);
    before_r <= (i_cand_idx == '0) ? '0 : i_cand_idx - mb_idx_t'(1);
    sum_sel_r <= sum_r - (exclude ? 32'(count_last_r) : 32'd0);

    plan_high_r <= 26'(i_cfg.rc_mb_target) * 26'(before_r[MB_IDX_W-1:7]);
    plan_low_r <= 27'(i_cfg.rc_mb_target) * 27'(before_r[6:0]);
    sum_hold_r <= sum_sel_r;

    plan_r <= {plan_high_r[25:0], 7'd0} + 33'(plan_low_r);
    partial_r <= wide_t'(level_start_r) + wide_t'(sum_hold_r);

    level_r <= partial_r - wide_t'(plan_r[32:4]);

    excess_r <= level_r - wide_t'(aim_r);
    high_r <= level_r >= mark_high;
    over_top_r <= level_r >= wide_t'(mark_top_r);

    shifted = excess_r >>> i_cfg.rc_gain_shift;
    if (shifted > wide_t'(RC_OFFSET_MAX)) offset_r <= 8'(RC_OFFSET_MAX);
    else if (shifted < -wide_t'(RC_OFFSET_MAX)) offset_r <= -8'(RC_OFFSET_MAX);
    else offset_r <= 8'(shifted);

    if ((idr_r && high_r) || (refresh_idr_r && over_top_r)) qp_mb_r <= i_cfg.qp_max;
    else qp_mb_r <= clip_qp($signed({2'b00, qp_pic_r}) + offset_r, i_cfg.qp_min, i_cfg.qp_max);
    forced_r <= (idr_r && high_r) || (refresh_idr_r && over_top_r);
    guard_r  <= high_r;
  end

  // Issue the QP and keep the last two for S1 and S2
  logic    [1:0] hist_valid_r;
  mb_idx_t       hist_idx_r   [2];
  qp_t           hist_qp_r    [2];
  logic          high_last_r;
  qp_t           qp_s3;

  assign qp_s3 = cbr_r ? qp_mb_r : qp_pic_r;

  // Add the map offsets inside the limits of the mode
  // The rate controller keeps the QP before the offset for its S1 history and mean QP.
  qp_t               qp_low;
  qp_t               qp_high;
  map_offset_t       cand_offset;
  qp_t               qp_final;
  logic              guard_held;
  logic signed [7:0] final_sum;

  assign qp_low  = cbr_r ? i_cfg.qp_min : '0;
  assign qp_high = cbr_r ? i_cfg.qp_max : qp_t'(QP_TOP);

  always_comb begin
    guard_held  = cbr_r && guard_r && i_cand_offset < 0;
    cand_offset = guard_held ? '0 : i_cand_offset;
    final_sum   = $signed({2'b00, qp_s3}) + 8'(cand_offset);
    if (cbr_r && forced_r) qp_final = i_cfg.qp_max;
    else qp_final = clip_qp(final_sum, qp_low, qp_high);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_frame_start) begin
      hist_valid_r <= '0;
      high_last_r  <= 1'b0;
    end else if (i_issue) begin
      hist_valid_r  <= {hist_valid_r[0], 1'b1};
      hist_idx_r[1] <= hist_idx_r[0];
      hist_qp_r[1]  <= hist_qp_r[0];
      hist_idx_r[0] <= i_cand_idx;
      hist_qp_r[0]  <= qp_s3;
      high_last_r   <= high_r;
    end
  end

  // Offset each S1 choice before the choice, so the late issue only drives the last select
  function automatic qp_t offset_qp(input qp_t base, input map_offset_t offset, input qp_t low,
                                    input qp_t high);
    return clip_qp($signed({2'b00, base}) + 8'(offset), low, high);
  endfunction

  always_comb begin
    mb_idx_t wanted;
    wanted  = i_s1_idx - mb_idx_t'(2);
    o_qp_s1 = offset_qp(qp_pic_r, i_s1_offset, qp_low, qp_high);
    if (i_s1_idx >= mb_idx_t'(2)) begin
      if (i_issue && i_cand_idx == wanted) o_qp_s1 = offset_qp(qp_s3, i_s1_offset, qp_low, qp_high);
      else if (hist_valid_r[0] && hist_idx_r[0] == wanted) begin
        o_qp_s1 = offset_qp(hist_qp_r[0], i_s1_offset, qp_low, qp_high);
      end else if (hist_valid_r[1] && hist_idx_r[1] == wanted) begin
        o_qp_s1 = offset_qp(hist_qp_r[1], i_s1_offset, qp_low, qp_high);
      end
    end
  end

  // Find the mean QP of the picture
  // The divide restores one quotient bit per cycle after the picture ends, which is in time
  // because the mean is taken only at the start of the next picture.
  localparam int unsigned QP_SUM_W = MB_IDX_W + QP_W;

  logic    [QP_SUM_W-1:0] qp_sum_r;
  mb_idx_t                qp_count_r;
  logic    [QP_SUM_W-1:0] mean_rest_r;
  logic    [QP_SUM_W-1:0] mean_divisor_r;
  logic    [    QP_W-1:0] mean_busy_r;
  qp_t                    mean_qp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_frame_start) begin
      qp_sum_r   <= '0;
      qp_count_r <= '0;
    end else if (i_issue) begin
      qp_sum_r   <= qp_sum_r + QP_SUM_W'(qp_s3);
      qp_count_r <= qp_count_r + mb_idx_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mean_busy_r <= '0;
    end else if (i_frame_end) begin
      mean_busy_r <= '1;
      mean_rest_r <= qp_sum_r + QP_SUM_W'(qp_count_r >> 1);
      mean_divisor_r <= QP_SUM_W'({qp_count_r, (QP_W - 1)'(0)});
    end else if (mean_busy_r[0]) begin
      mean_busy_r <= mean_busy_r >> 1;
      mean_divisor_r <= mean_divisor_r >> 1;
      mean_qp_r <= {mean_qp_r[QP_W-2:0], mean_rest_r >= mean_divisor_r};
      if (mean_rest_r >= mean_divisor_r) mean_rest_r <= mean_rest_r - mean_divisor_r;
    end
  end

  // Lower the mean QP of the IDR picture by QP_I - QP_P
  always_ff @(posedge i_clk) begin
    logic signed [7:0] qp_floor;
    qp_floor = $signed({2'b00, mean_qp_r}) - $signed({2'b00, i_cfg.qp_i}) +
        $signed({2'b00, i_cfg.qp_p});
    if (step_r[2]) qp_floor_r <= clip_qp(qp_floor, i_cfg.qp_min, i_cfg.qp_max);
  end

  // Force P_Skip on a high level
  always_comb begin
    logic high;
    if (i_s2_idx == '0) high = wide_t'(level_start_r) >= mark_high;
    else if (i_issue) high = high_r;
    else high = high_last_r;
    o_force_skip = cbr_r && !idr_r && high;
  end

  assign o_qp_s3 = qp_final;
  assign o_filler_bytes = filler_r;
  assign o_hold_start = cbr_r && outstanding_r > OUTSTANDING_W'(1);
  assign o_last_frame_bits = last_frame_bits_r;

`ifndef SYNTHESIS
  // QP inside the limits on every issue
  property p_qp_in_limits;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_issue && cbr_r) |-> (qp_s3 >= i_cfg.qp_min && qp_s3 <= i_cfg.qp_max);
  endproperty
  assert property (p_qp_in_limits);

  // Final QP inside the limits of the mode, QP_MAX when forced, and the guard only in CBR
  property p_final_in_limits;
    @(posedge i_clk) disable iff (!i_rst_n) i_issue |-> (qp_final >= qp_low && qp_final <= qp_high);
  endproperty
  assert property (p_final_in_limits);

  property p_final_forced;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_issue && cbr_r && forced_r) |-> qp_final == i_cfg.qp_max;
  endproperty
  assert property (p_final_forced);

  property p_final_without_offset;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_issue && (i_cand_offset == '0 || guard_held) && qp_s3 >= qp_low && qp_s3 <= qp_high) |->
      qp_final == qp_s3;
  endproperty
  assert property (p_final_without_offset);

  property p_offset_in_range;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_issue |-> (i_cand_offset <= map_offset_t'(MAP_OFFSET_MAX) &&
                   i_cand_offset >= -map_offset_t'(MAP_OFFSET_MAX) &&
                   i_s1_offset <= map_offset_t'(MAP_OFFSET_MAX) &&
                   i_s1_offset >= -map_offset_t'(MAP_OFFSET_MAX));
  endproperty
  assert property (p_offset_in_range);

  property p_s1_in_limits;
    @(posedge i_clk) disable iff (!i_rst_n) i_issue |-> (o_qp_s1 >= qp_low && o_qp_s1 <= qp_high);
  endproperty
  assert property (p_s1_in_limits);

  // One QP per macroblock that enters S3
  property p_issue_has_macroblock;
    @(posedge i_clk) disable iff (!i_rst_n) i_issue |-> i_cand_valid;
  endproperty
  assert property (p_issue_has_macroblock);

  property p_issue_in_order;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_issue && hist_valid_r[0]) |-> i_cand_idx == hist_idx_r[0] + mb_idx_t'(1);
  endproperty
  assert property (p_issue_in_order);

  // S1 finds the QP of two macroblocks back
  property p_s1_qp_found;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_issue && cbr_r && i_s1_idx >= mb_idx_t'(2) && i_s1_idx > i_cand_idx) |->
      ((i_cand_idx == i_s1_idx - mb_idx_t'(2)) ||
       (hist_valid_r[0] && hist_idx_r[0] == i_s1_idx - mb_idx_t'(2)) ||
       (hist_valid_r[1] && hist_idx_r[1] == i_s1_idx - mb_idx_t'(2)));
  endproperty
  assert property (p_s1_qp_found);

  // Counts arrive in order and only for the macroblocks behind the S3 entrant
  property p_count_in_order;
    @(posedge i_clk) disable iff (!i_rst_n)
      (cbr_r && count_valid && count_any_r) |-> count_idx == count_idx_r + mb_idx_t'(1);
  endproperty
  assert property (p_count_in_order);

  // The size of two pictures back is there when the picture starts
  property p_size_known;
    @(posedge i_clk) disable iff (!i_rst_n) size_pop |-> sizes_count_r != '0;
  endproperty
  assert property (p_size_known);

  // Bucket sums stay inside the wide type
  property p_no_wrap;
    @(posedge i_clk) disable iff (!i_rst_n)
      cbr_r |-> (partial_r >= 0 && !sum_r[31] && sizes_count_r <= 2'd2 && outstanding_r != '1);
  endproperty
  assert property (p_no_wrap);

  // Working level between Mid and Top, and at Mid outside a refresh run
  property p_aim_in_range;
    @(posedge i_clk) disable iff (!i_rst_n)
      (cbr_r && (i_issue || i_frame_end)) |->
      (wide_t'(aim_r) >= mark_mid && aim_r <= mark_top_r);
  endproperty
  assert property (p_aim_in_range);

  property p_aim_mid_outside_run;
    @(posedge i_clk) disable iff (!i_rst_n)
      (cbr_r && !refresh_run_r && (i_issue || i_frame_end)) |-> wide_t'(aim_r) == mark_mid;
  endproperty
  assert property (p_aim_mid_outside_run);

  // Top lies between Mid and High
  property p_top_in_marks;
    @(posedge i_clk) disable iff (!i_rst_n)
      (cbr_r && i_issue) |-> (wide_t'(mark_top_r) >= mark_mid && wide_t'(mark_top_r) <= mark_high);
  endproperty
  assert property (p_top_in_marks);

  // A refresh run opens at an IDR picture and holds only P pictures of the same run after it
  property p_refresh_idr;
    @(posedge i_clk) disable iff (!i_rst_n) refresh_idr_r |-> idr_r;
  endproperty
  assert property (p_refresh_idr);

  property p_run_opened;
    @(posedge i_clk) disable iff (!i_rst_n)
      refresh_open_r |-> (cbr_r && (refresh_idr_r || refresh_run_r));
  endproperty
  assert property (p_run_opened);

  property p_run_of_p_pictures;
    @(posedge i_clk) disable iff (!i_rst_n)
      refresh_run_r |-> (refresh_open_r && !idr_r && !restart_r);
  endproperty
  assert property (p_run_of_p_pictures);

  property p_first_in_run;
    @(posedge i_clk) disable iff (!i_rst_n) refresh_first_r |-> refresh_run_r;
  endproperty
  assert property (p_first_in_run);

  // The mean QP is settled before the floor takes it
  property p_mean_settled;
    @(posedge i_clk) disable iff (!i_rst_n) step_r[2] |-> !mean_busy_r[0];
  endproperty
  assert property (p_mean_settled);
`endif

endmodule
