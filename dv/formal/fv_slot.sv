// Slot schedule proof harness
module fv_slot
  import pv_pkg::*;
#(
    parameter bit ERRORS = 1'b1
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input pv_cfg_t                  i_cfg,
    input pv_frame_t                i_frame,
    input logic                     i_frame_go,
    input logic        [MB_ROW_W:0] i_rows_ready,
    input logic        [       3:0] i_done_early,
    input pv_rd_err_t               i_rd_err,
    input logic                     i_map_ready,
    input pv_rd_beat_t              i_map_beat,
    input logic                     i_rec_wr_err,
    input logic                     i_rec_overflow,
    input logic                     i_rec_idle,
    input logic                     i_bs_abort,
    input logic                     i_bs_wr_err,
    input logic                     i_bs_row_done,
    input logic                     i_bs_frame_done,
    input logic                     i_mb_bits_valid,
    input logic        [      15:0] i_mb_bits
);

  localparam int unsigned COLS = 4;
  localparam int unsigned ROWS = 2;
  localparam int unsigned MBS = COLS * ROWS;
  localparam int unsigned NUM_STAGES = 4;
  localparam int unsigned SLOT = 2;

  logic                              frame_req;
  logic                              frame_end;
  logic                              force_idr;
  logic                              frame_start;
  pv_strobe_t                        pre;
  pv_strobe_t                        s1;
  pv_strobe_t                        s2;
  pv_strobe_t                        s3;
  pv_strobe_t                        s4;
  slot_cycle_t                       slot_cycle;
  slot_num_t                         slot_num;
  logic                              bank;
  pv_events_t                        events;
  pv_rd_req_t                        map_req;
  logic        [           4:0]      map_flight_r;

  logic                              init_r = 1'b1;
  mb_row_t                           slice_rows_r;
  logic                              frame_go_r;
  pv_strobe_t  [  NUM_STAGES:1]      stage;
  logic        [  NUM_STAGES:1]      busy_r;
  logic        [  NUM_STAGES:1]      done;
  logic                              slot_end;
  logic                              active_r;
  logic                              error_r;
  logic        [  NUM_STAGES:1][3:0] count_r;
  logic        [NUM_STAGES-1:1]      buf_valid_r   [2];
  mb_idx_t     [NUM_STAGES-1:1]      buf_idx_r     [2];

  assign stage    = {s4, s3, s2, s1};
  assign slot_end = slot_cycle >= i_cfg.slot_cycles - slot_cycle_t'(1);

  // Hold the configuration between frames, as the shadow copy does
  always @(posedge i_clk) begin
    init_r       <= 1'b0;
    slice_rows_r <= i_cfg.slice_rows;
    frame_go_r   <= i_frame_go;
  end

  // Constrain the picture, the slot length and frame issue
  always @(*) begin
    if (init_r) assume (!i_rst_n);
    if (!init_r && !frame_go_r) begin
      assume (i_cfg.slice_rows == slice_rows_r);
    end
    assume (i_cfg.mb_cols == mb_col_t'(COLS));
    assume (i_cfg.mb_rows == mb_row_t'(ROWS));
    assume (i_cfg.slice_rows <= mb_row_t'(ROWS));
    assume (i_cfg.slot_cycles == slot_cycle_t'(SLOT));
    assume (!i_cfg.rc_cbr);
    assume (i_rows_ready <= (MB_ROW_W + 1)'(ROWS));
    if (i_frame_go) assume (frame_req && !frame_go_r);
    if (i_rd_err.valid) assume (i_rd_err.mb_idx < mb_idx_t'(MBS));
    if (!ERRORS) assume (!i_rd_err.valid && !i_rec_wr_err && !i_rec_overflow);
  end

  // Answer map reads in one beat each, since a row of four macroblocks fits one beat. Without
  // errors no map is read, because a slot of two cycles leaves no time for a row to land.
  always @(posedge i_clk) begin
    if (!i_rst_n) map_flight_r <= '0;
    else map_flight_r <= map_flight_r + 5'(map_req.valid && i_map_ready) - 5'(i_map_beat.valid);
  end

  always @(*) begin
    if (!ERRORS) assume (!i_frame.map_en);
    if (i_frame.map_en) assume (i_frame.map_addr[6:0] == '0);
    if (i_map_beat.valid) assume (map_flight_r != '0 && i_map_beat.last);
    if (map_flight_r >= 5'(MAX_READS_IN_FLIGHT)) assume (!i_map_ready);
  end

  // Finish every started stage by the end of its slot, earlier when the choice says so
  always_comb begin
    for (int k = 1; k <= NUM_STAGES; k++) begin
      done[k] = busy_r[k] && (i_done_early[k-1] || slot_end);
    end
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      for (int k = 1; k <= NUM_STAGES; k++) begin
        if (stage[k].start) busy_r[k] <= !stage[k].bubble;
        else if (done[k]) busy_r[k] <= 1'b0;
      end
    end
  end

  // Track the frame, its errors and the macroblocks each stage took
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      error_r  <= 1'b0;
      count_r  <= '0;
    end else begin
      if (i_frame_go) begin
        active_r <= 1'b1;
        error_r  <= 1'b0;
      end else if (frame_end) begin
        active_r <= 1'b0;
      end
      if (active_r && (i_rd_err.valid || u_slot.map_late.valid || i_rec_wr_err || i_rec_overflow)) begin
        error_r <= 1'b1;
      end
      for (int k = 1; k <= NUM_STAGES; k++) begin
        if (frame_start) count_r[k] <= '0;
        else if (stage[k].start && !stage[k].bubble) count_r[k] <= count_r[k] + 4'd1;
      end
    end
  end

  // Record which macroblock each writer left in each bank
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < 2; b++) buf_valid_r[b] <= '0;
    end else begin
      for (int k = 1; k < NUM_STAGES; k++) begin
        if (stage[k].start) begin
          buf_valid_r[bank][k] <= !stage[k].bubble;
          buf_idx_r[bank][k]   <= stage[k].mb_idx;
        end
      end
    end
  end

  // Check completion, placement, bank hand-over and slot overruns
  always @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      for (int k = 1; k <= NUM_STAGES; k++) begin
        if (frame_end && !error_r) assert (count_r[k] == 4'(MBS));
        if (stage[k].start && !stage[k].bubble) begin
          assert (stage[k].mb_idx < mb_idx_t'(MBS));
          assert (stage[k].mb_idx == mb_idx_t'(stage[k].mb_row) * mb_idx_t'(COLS) +
                  mb_idx_t'(stage[k].mb_col));
          assert (stage[k].frame_last == (stage[k].mb_idx == mb_idx_t'(MBS - 1)));
        end
        if (k > 1 && stage[k].start && !stage[k].bubble) begin
          assert (buf_valid_r[!bank][k-1] && buf_idx_r[!bank][k-1] == stage[k].mb_idx);
        end
      end
      assert (!events.slot_overrun);
    end
  end

  // Hold the invariants that carry the checks over any number of frames
  always @(posedge i_clk) begin
    if (i_rst_n && !init_r && u_slot.chk_past_r) begin
      assert (u_slot.slot_last_r == slot_cycle_t'(SLOT - 1));
      assert (u_slot.cycle_r < slot_cycle_t'(SLOT));
      assert (u_slot.next_idx_r <= mb_idx_t'(MBS));
      assert (u_slot.next_col_r < mb_col_t'(COLS));
      assert (u_slot.next_idx_r == mb_idx_t'(u_slot.next_row_r) * mb_idx_t'(COLS) +
              mb_idx_t'(u_slot.next_col_r));
      assert (u_slot.issued_all_r == (u_slot.next_idx_r == mb_idx_t'(MBS)));
      if (!ERRORS) assert (!error_r && !u_slot.u_map.enable_r);
      if (u_slot.discard_r || u_slot.stop_r) assert (error_r);
      assert (active_r == (u_slot.active_r || frame_end));
      assert (map_flight_r == u_slot.u_map.outstanding_r);
      for (int p = 0; p < 6; p++) begin
        if (u_slot.pos_r[p].valid) begin
          assert (u_slot.pos_r[p].mb_idx < mb_idx_t'(MBS));
          assert (u_slot.pos_r[p].mb_col < mb_col_t'(COLS));
          assert (u_slot.pos_r[p].mb_idx == mb_idx_t'(u_slot.pos_r[p].mb_row) * mb_idx_t'(COLS) +
                  mb_idx_t'(u_slot.pos_r[p].mb_col));
          assert (u_slot.pos_r[p].frame_last == (u_slot.pos_r[p].mb_idx == mb_idx_t'(MBS - 1)));
        end
      end
      for (int k = 1; k <= NUM_STAGES; k++) begin
        assert (u_slot.chk_next_idx_r[k] <= mb_idx_t'(MBS));
        assert (count_r[k] == 4'(u_slot.chk_next_idx_r[k]));
        if (busy_r[k]) assert (slot_cycle != '0 && !stage[k].bubble);
        if (slot_cycle != '0 && u_slot.expect_r[k-1]) assert (busy_r[k]);
        if (u_slot.chk_pending_r[k]) assert (busy_r[k]);
        if (k < NUM_STAGES && !stage[k].start) begin
          assert (buf_valid_r[bank][k] == !stage[k].bubble);
          if (!stage[k].bubble) assert (buf_idx_r[bank][k] == stage[k].mb_idx);
        end
      end
    end
  end

  // Reach the end of a whole frame
  always @(posedge i_clk) begin
    if (i_rst_n && !init_r) cover (frame_end && !error_r);
  end

  pv_slot u_slot (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (i_cfg),
      .i_frame          (i_frame),
      .o_frame_req      (frame_req),
      .i_frame_go       (i_frame_go),
      .i_rows_ready     (i_rows_ready),
      .o_frame_end      (frame_end),
      .o_force_idr      (force_idr),
      .o_frame_start    (frame_start),
      .o_pre            (pre),
      .o_s1             (s1),
      .o_s2             (s2),
      .o_s3             (s3),
      .o_s4             (s4),
      .o_slot_cycle     (slot_cycle),
      .o_slot_num       (slot_num),
      .o_bank           (bank),
      .i_s1_done        (done[1]),
      .i_s2_done        (done[2]),
      .i_s3_done        (done[3]),
      .i_s4_done        (done[4]),
      .i_rd_err         (i_rd_err),
      .o_map_req        (map_req),
      .i_map_ready      (i_map_ready),
      .i_map_beat       (i_map_beat),
      .i_rec_wr_err     (i_rec_wr_err),
      .i_rec_overflow   (i_rec_overflow),
      .i_rec_idle       (i_rec_idle),
      .i_bs_abort       (i_bs_abort),
      .i_bs_wr_err      (i_bs_wr_err),
      .i_bs_row_done    (i_bs_row_done),
      .i_bs_frame_done  (i_bs_frame_done),
      .i_mb_bits_valid  (i_mb_bits_valid),
      .i_mb_bits        (i_mb_bits),
      .i_coder_cost     ('0),
      .o_escape         (),
      .i_coder_final    ('0),
      .i_ring_wrptr     ('0),
      .i_ring_restart   (1'b0),
      .o_s2_force_skip  (),
      .o_filler_bytes   (),
      .o_last_frame_bits(),
      .i_rec            ('0),
      .o_rec            (),
      .o_events         (events)
  );

endmodule
