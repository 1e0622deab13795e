// Coarse search with its difference units
module pv_ime_coarse_diff
  import pv_pkg::*;
#(
    parameter int unsigned LANES = 16
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_start,
    input  logic                                        i_fine_start,
    input  logic                                        i_two_refs,
    input  logic         [         5:0]                 i_range_x,
    input  logic         [         4:0]                 i_range_y,
    input  mb_col_t                                     i_mb_col,
    input  mb_row_t                                     i_mb_row,
    input  logic         [         7:0][7:0][PIX_W-1:0] i_src_dec,
    output pv_win_req_t                                 o_dwin_req,
    input  pv_dwin_rsp_t                                i_dwin_rsp,
    output imv_t         [NUM_REFS-1:0][1:0]            o_center,
    output logic                                        o_done
);

  localparam int unsigned UNITS = LANES * 64;

  logic [UNITS-1:0][PIX_W-1:0] coarse_ref;
  (* keep *)
  logic [UNITS-1:0][PIX_W-1:0] diff;

  pv_ime_coarse #(
      .LANES(LANES)
  ) u_coarse (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (i_start),
      .i_two_refs(i_two_refs),
      .i_range_x (i_range_x),
      .i_range_y (i_range_y),
      .i_mb_col  (i_mb_col),
      .i_mb_row  (i_mb_row),
      .o_dwin_req(o_dwin_req),
      .i_dwin_rsp(i_dwin_rsp),
      .o_ref     (coarse_ref),
      .i_diff    (diff),
      .o_center  (o_center),
      .o_done    (o_done)
  );

  // Hand the units over at the fine start as pv_ime does
  logic fine_phase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fine_phase_r <= 1'b0;
    end else if (i_fine_start) begin
      fine_phase_r <= 1'b1;
    end else if (i_start) begin
      fine_phase_r <= 1'b0;
    end
  end

  // Compute the differences of the coarse operands. The path from the engine group to
  // the row sums runs through these units, which pv_ime shares with the fine search.
  for (genvar u = 0; u < UNITS; u++) begin : g_diff
    pv_ime_absdiff u_absdiff (
        .i_a   (fine_phase_r ? '0 : i_src_dec[(u/8)%8][u%8]),
        .i_b   (fine_phase_r ? '0 : coarse_ref[u]),
        .o_diff(diff[u])
    );
  end

endmodule
