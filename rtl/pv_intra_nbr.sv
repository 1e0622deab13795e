// Neighbour rows, columns and records of the S3 macroblock
module pv_intra_nbr
  import pv_pkg::*;
  import pv_s3_pkg::*;
(
    input  logic                                    i_clk,
    // Only a few fields of the configuration, frame, strobe and response are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  pv_cfg_t                                 i_cfg,
    input  pv_frame_t                               i_frame,
    input  pv_strobe_t                              i_s3,
    input  pv_s3_rsp_t                              i_s3_rsp,
    input  pv_mb_rec_t                              i_record,
    /* verilator lint_on UNUSEDSIGNAL */
    input  slot_cycle_t                             i_slot_cycle,
    input  logic                                    i_cycle_active,
    input  logic                                    i_record_write,
    input  mb_col_t                                 i_mb_col,
    input  logic                                    i_top_avail,
    input  logic                                    i_left_avail,
    input  logic                                    i_right_avail,
    input  pv_recon_wr_t                            i_pcm_recon_wr,
    output logic             [     15:0][PIX_W-1:0] o_top_luma,
    output logic             [      7:0][PIX_W-1:0] o_top_cb,
    output logic             [      7:0][PIX_W-1:0] o_top_cr,
    output logic             [      7:0][PIX_W-1:0] o_top_right,
    output logic             [     15:0][PIX_W-1:0] o_left_luma,
    output logic             [      7:0][PIX_W-1:0] o_left_cb,
    output logic             [      7:0][PIX_W-1:0] o_left_cr,
    output logic             [PIX_W-1:0]            o_corner,
    output logic             [PIX_W-1:0]            o_corner_cb,
    output logic             [PIX_W-1:0]            o_corner_cr,
    output intra_neighbour_t                        o_above,
    output intra_neighbour_t                        o_above_right,
    output intra_neighbour_t                        o_above_left,
    output pv_mb_rec_t                              o_left_rec,
    output logic                                    o_top_intra_avail,
    output logic                                    o_left_intra_avail,
    output logic                                    o_corner_intra_avail,
    output logic                                    o_upper_left_intra_avail,
    output logic                                    o_right_intra_avail,
    output logic                                    o_column_edge
);

  localparam int unsigned LINE_BITS = 32 * PIX_W;
  localparam int unsigned NEIGHBOUR_BITS = $bits(intra_neighbour_t);

  typedef logic [15:0][PIX_W-1:0] row_t;

  // Unfiltered bottom row of every column, luma then Cb then Cr
  logic    [LINE_BITS-1:0]            line_rd;
  logic    [LINE_BITS-1:0]            line_wr_r;
  row_t                               top_luma;
  logic    [          7:0][PIX_W-1:0] top_cb;
  logic    [          7:0][PIX_W-1:0] top_cr;
  logic    [LINE_BITS-1:0]            top_line_r;
  logic    [          7:0][PIX_W-1:0] top_right_r;
  logic                               neighbour_rd_en;
  mb_col_t                            neighbour_rd_col;

  pv_ram_1r1w #(
      .WIDTH(LINE_BITS),
      .DEPTH(MAX_MB_COLS)
  ) u_line (
      .i_clk    (i_clk),
      .i_wr_en  (i_record_write),
      .i_wr_addr(i_mb_col),
      .i_wr_data(line_wr_r),
      .i_rd_en  (neighbour_rd_en),
      .i_rd_addr(neighbour_rd_col),
      .o_rd_data(line_rd)
  );

  // Hold the upper row, then read the upper-right column over it
  always_ff @(posedge i_clk) begin
    if (i_cycle_active && i_slot_cycle == 1) top_line_r <= line_rd;
    if (i_cycle_active && i_slot_cycle == 2) top_right_r <= line_rd[8*PIX_W-1:0];
  end

  assign top_luma = top_line_r[16*PIX_W-1:0];
  assign top_cb   = top_line_r[24*PIX_W-1:16*PIX_W];
  assign top_cr   = top_line_r[32*PIX_W-1:24*PIX_W];

  // Final motion of every column, read for the upper and upper-right neighbours
  intra_neighbour_t             neighbour_rd;
  intra_neighbour_t             neighbour_wr;
  // Each neighbour position reads only its own block of the stored pair
  /* verilator lint_off UNUSEDSIGNAL */
  intra_neighbour_t             above_r;
  intra_neighbour_t             above_right_r;
  intra_neighbour_t             above_left_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [PIX_W-1:0] corner_r;
  logic             [PIX_W-1:0] corner_cb_r;
  logic             [PIX_W-1:0] corner_cr_r;
  logic             [PIX_W-1:0] corner_next_r;
  logic             [PIX_W-1:0] corner_cb_next_r;
  logic             [PIX_W-1:0] corner_cr_next_r;
  intra_neighbour_t             above_left_next_r;

  assign neighbour_rd_en  = (i_s3.start && !i_s3.bubble)
                            || (i_cycle_active && i_slot_cycle == 1 && i_right_avail);
  assign neighbour_rd_col = i_s3.start ? i_s3.mb_col : i_mb_col + 1'b1;

  pv_ram_1r1w #(
      .WIDTH(NEIGHBOUR_BITS),
      .DEPTH(MAX_MB_COLS)
  ) u_motion (
      .i_clk    (i_clk),
      .i_wr_en  (i_record_write),
      .i_wr_addr(i_mb_col),
      .i_wr_data(neighbour_wr),
      .i_rd_en  (neighbour_rd_en),
      .i_rd_addr(neighbour_rd_col),
      .o_rd_data(neighbour_rd)
  );

  // Keep what the next column needs before this column is overwritten
  always_ff @(posedge i_clk) begin
    if (i_cycle_active && i_slot_cycle == 1) begin
      above_r           <= neighbour_rd;
      above_left_r      <= above_left_next_r;
      corner_r          <= corner_next_r;
      corner_cb_r       <= corner_cb_next_r;
      corner_cr_r       <= corner_cr_next_r;
      above_left_next_r <= neighbour_rd;
      corner_next_r     <= line_rd[16*PIX_W-1-:PIX_W];
      corner_cb_next_r  <= line_rd[24*PIX_W-1-:PIX_W];
      corner_cr_next_r  <= line_rd[32*PIX_W-1-:PIX_W];
    end
    if (i_cycle_active && i_slot_cycle == 2) above_right_r <= neighbour_rd;
  end

  // Left column from the previous macroblock
  row_t                        left_luma_r;
  logic       [7:0][PIX_W-1:0] left_cb_r;
  logic       [7:0][PIX_W-1:0] left_cr_r;
  row_t                        left_luma_next_r;
  logic       [7:0][PIX_W-1:0] left_cb_next_r;
  logic       [7:0][PIX_W-1:0] left_cr_next_r;
  // Only block 3 of the left i_record matters for the skip vector
  /* verilator lint_off UNUSEDSIGNAL */
  pv_mb_rec_t                  left_rec_r;
  /* verilator lint_on UNUSEDSIGNAL */

  // Take reconstruction rows from pv_xfm, or the source rows of an escaped macroblock
  logic                        recon_in_valid;
  logic       [4:0]            recon_in_row;
  row_t                        recon_in;

  assign recon_in_valid = i_s3_rsp.recon_valid || i_pcm_recon_wr.valid;
  assign recon_in_row   = i_pcm_recon_wr.valid ? i_pcm_recon_wr.row : i_s3_rsp.recon_row;
  assign recon_in       = i_pcm_recon_wr.valid ? i_pcm_recon_wr.pix : i_s3_rsp.recon;

  always_ff @(posedge i_clk) begin
    if (recon_in_valid && i_cycle_active) begin
      if (!recon_in_row[4]) begin
        left_luma_next_r[recon_in_row[3:0]] <= recon_in[15];
        if (recon_in_row[3:0] == 4'd15) line_wr_r[16*PIX_W-1:0] <= recon_in;
      end else begin
        left_cb_next_r[recon_in_row[2:0]] <= recon_in[14];
        left_cr_next_r[recon_in_row[2:0]] <= recon_in[15];
        if (recon_in_row[2:0] == 3'd7) begin
          for (int j = 0; j < 8; j++) begin
            line_wr_r[(16+j)*PIX_W+:PIX_W] <= recon_in[2*j];
            line_wr_r[(24+j)*PIX_W+:PIX_W] <= recon_in[2*j+1];
          end
        end
      end
    end
    if (i_record_write) begin
      left_luma_r <= left_luma_next_r;
      left_cb_r   <= left_cb_next_r;
      left_cr_r   <= left_cr_next_r;
    end
  end

  // Rolling intra refresh: inter neighbours are unavailable for intra prediction, and the
  // right macroblock of the column takes no upper-right samples from the unrefreshed area
  logic top_intra_avail;
  logic left_intra_avail;
  logic corner_intra_avail;
  logic upper_left_intra_avail;
  logic right_intra_avail;
  logic refresh_edge_r;

  always_ff @(posedge i_clk) begin
    if (i_s3.start)
      refresh_edge_r <= i_frame.refresh.stop != '0 && i_frame.refresh.stop < i_cfg.mb_cols &&
                        i_s3.mb_col == i_frame.refresh.stop - 1'b1;
  end

  assign top_intra_avail = i_top_avail && !(i_cfg.refresh_en && above_r.inter);
  assign left_intra_avail = i_left_avail && !(i_cfg.refresh_en && left_rec_r.kind <= MB_P_8X8);
  assign corner_intra_avail = top_intra_avail && left_intra_avail &&
                              !(i_cfg.refresh_en && above_left_r.inter);
  assign right_intra_avail = i_right_avail && !(i_cfg.refresh_en && above_right_r.inter);

  // Take p[-1,-1] of Intra 8x8 from the upper-left macroblock alone, because its
  // reference filter uses the corner even where the upper or left side is hidden
  assign upper_left_intra_avail = i_top_avail && i_left_avail &&
                                  !(i_cfg.refresh_en && above_left_r.inter);

  always_comb begin
    neighbour_wr               = '0;
    neighbour_wr.i4            = i_record.kind == MB_I4 || i_record.kind == MB_I8;
    neighbour_wr.modes_low     = i_record.i4_modes[15:12];
    neighbour_wr.inter         = i_record.kind <= MB_P_8X8;
    neighbour_wr.ref_low_left  = i_record.ref_idx[2];
    neighbour_wr.ref_low_right = i_record.ref_idx[3];
    neighbour_wr.mv_low_left   = i_record.mv[12];
    neighbour_wr.mv_low_right  = i_record.mv[15];
  end

  always_ff @(posedge i_clk) begin
    if (i_record_write) left_rec_r <= i_record;
  end

  assign o_top_luma               = top_luma;
  assign o_top_cb                 = top_cb;
  assign o_top_cr                 = top_cr;
  assign o_top_right              = top_right_r;
  assign o_left_luma              = left_luma_r;
  assign o_left_cb                = left_cb_r;
  assign o_left_cr                = left_cr_r;
  assign o_corner                 = corner_r;
  assign o_corner_cb              = corner_cb_r;
  assign o_corner_cr              = corner_cr_r;
  assign o_above                  = above_r;
  assign o_above_right            = above_right_r;
  assign o_above_left             = above_left_r;
  assign o_left_rec               = left_rec_r;
  assign o_top_intra_avail        = top_intra_avail;
  assign o_left_intra_avail       = left_intra_avail;
  assign o_corner_intra_avail     = corner_intra_avail;
  assign o_upper_left_intra_avail = upper_left_intra_avail;
  assign o_right_intra_avail      = right_intra_avail;
  assign o_column_edge            = refresh_edge_r;

endmodule
