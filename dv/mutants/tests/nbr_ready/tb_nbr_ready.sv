// Neighbour record timing testbench
module tb_nbr_ready;
  import pv_pkg::*;
  import pv_s3_pkg::*;

  // Short slots, because the neighbour reads take only cycles 0 to 2
  localparam int SLOT = 12;
  localparam int READY_CYCLE = 3;
  localparam int RECORD_CYCLE = SLOT - 2;
  localparam int COLUMNS = 24;
  localparam int SLOTS = 400;
  localparam int WATCHDOG = (SLOTS + COLUMNS + 4) * SLOT;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  pv_cfg_t cfg;
  pv_frame_t frame;
  pv_strobe_t s3;
  pv_s3_rsp_t s3_rsp;
  pv_mb_rec_t record;
  pv_recon_wr_t pcm_recon_wr;
  slot_cycle_t slot_cycle;
  logic record_write;
  mb_col_t mb_col;
  intra_neighbour_t above;
  intra_neighbour_t above_right;

  /* verilator lint_off PINCONNECTEMPTY */
  pv_intra_nbr u_dut (
      .i_clk               (clk),
      .i_cfg               (cfg),
      .i_frame             (frame),
      .i_s3                (s3),
      .i_s3_rsp            (s3_rsp),
      .i_record            (record),
      .i_slot_cycle        (slot_cycle),
      .i_cycle_active      (1'b1),
      .i_record_write      (record_write),
      .i_mb_col            (mb_col),
      .i_top_avail         (1'b1),
      .i_left_avail        (1'b1),
      .i_right_avail       (1'b1),
      .i_pcm_recon_wr      (pcm_recon_wr),
      .o_top_luma          (),
      .o_top_cb            (),
      .o_top_cr            (),
      .o_top_right         (),
      .o_left_luma         (),
      .o_left_cb           (),
      .o_left_cr           (),
      .o_corner            (),
      .o_corner_cb         (),
      .o_corner_cr         (),
      .o_above             (above),
      .o_above_right       (above_right),
      .o_above_left        (),
      .o_left_rec          (),
      .o_top_intra_avail   (),
      .o_left_intra_avail  (),
      .o_corner_intra_avail(),
      .o_right_intra_avail (),
      .o_column_edge       ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Records written so far, one per column
  pv_mb_rec_t written[COLUMNS];

  function automatic pv_mb_rec_t random_record();
    pv_mb_rec_t result;
    result = '0;
    result.kind = mb_kind_e'($urandom_range(8));
    result.ref_idx = 4'($urandom);
    for (int b = 0; b < 16; b++) begin
      result.i4_modes[b] = 4'($urandom_range(8));
      result.mv[b].x = MV_W'($urandom);
      result.mv[b].y = MV_W'($urandom);
    end
    return result;
  endfunction

  // Neighbour fields of a record: its lower row of 4x4 blocks
  function automatic intra_neighbour_t neighbour_of(pv_mb_rec_t rec);
    intra_neighbour_t result;
    result = '0;
    result.i4 = rec.kind inside {MB_I4, MB_I8};
    result.modes_low = rec.i4_modes[15:12];
    result.inter = rec.kind inside {MB_P_SKIP, MB_P_16X16, MB_P_16X8, MB_P_8X16, MB_P_8X8};
    result.ref_low_left = rec.ref_idx[2];
    result.ref_low_right = rec.ref_idx[3];
    result.mv_low_left = rec.mv[12];
    result.mv_low_right = rec.mv[15];
    return result;
  endfunction

  // Clamp every column before the read, because Verilator may read the array before it applies
  // the guard, and the upper-right neighbour of the last column lies past the array
  function automatic pv_mb_rec_t written_at(int column);
    logic in_range;
    int   address;
    in_range = column >= 0 && column < COLUMNS;
    address  = in_range ? column : 0;
    return in_range ? written[address] : '0;
  endfunction

  int slot_r = 0;
  int cycle_r = 0;
  int column_r = 0;
  int errors = 0;
  int checks = 0;

  // Drive the slot strobe, the column and the record write
  always_comb begin
    cfg = '0;
    frame = '0;
    s3_rsp = '0;
    pcm_recon_wr = '0;
    s3 = '0;
    s3.start = cycle_r == 0;
    s3.mb_col = mb_col_t'(column_r);
    slot_cycle = slot_cycle_t'(cycle_r);
    mb_col = mb_col_t'(column_r);
    record_write = cycle_r == RECORD_CYCLE;
  end

  always @(posedge clk) begin
    // Check both neighbours from the first cycle after the reads
    if (slot_r >= COLUMNS && cycle_r >= READY_CYCLE && cycle_r <= RECORD_CYCLE) begin
      checks++;
      if (above != neighbour_of(written_at(column_r))) begin
        errors++;
        if (errors < 6)
          $display("  slot %0d cycle %0d column %0d: upper neighbour differs", slot_r, cycle_r,
                   column_r);
      end
      if (above_right != neighbour_of(written_at(column_r + 1))) begin
        errors++;
        if (errors < 6)
          $display("  slot %0d cycle %0d column %0d: upper-right neighbour differs", slot_r,
                   cycle_r, column_r);
      end
    end
    if (cycle_r == 0) record <= random_record();
    if (record_write) written[column_r] = record;

    // Fill every column once, then visit random columns
    if (cycle_r == SLOT - 1) begin
      cycle_r  <= 0;
      slot_r   <= slot_r + 1;
      column_r <= slot_r + 1 < COLUMNS ? slot_r + 1 : int'($urandom_range(COLUMNS - 2));
      if ((slot_r + 1) % 100 == 0) $display("tb_nbr_ready: %0d slots, %0d errors", slot_r + 1, errors);
    end else begin
      cycle_r <= cycle_r + 1;
    end
  end

  initial begin
    $display("tb_nbr_ready: %0d slots of %0d cycles over %0d columns", SLOTS, SLOT, COLUMNS);
    wait (slot_r == COLUMNS + SLOTS);
    if (errors != 0) $display("TEST FAILED: %0d neighbour mismatches in %0d checks", errors, checks);
    else if (checks == 0) $display("TEST FAILED: nothing checked");
    else $display("TEST PASSED: %0d checks", checks);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED: watchdog expired at slot %0d", slot_r);
    $finish;
  end

  // Stop at the first error on +stop_on_error
  tb_stop_on_error u_stop_on_error (.i_failed(errors != 0));

endmodule
