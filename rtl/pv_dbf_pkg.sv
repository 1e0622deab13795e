// Deblocking types
package pv_dbf_pkg;

  import pv_pkg::*;

  localparam int unsigned LINE_W = 8;
  localparam int unsigned EDGE_W = 2;
  localparam int unsigned ROW_SEL_W = 5;

  typedef logic [LINE_W-1:0][PIX_W-1:0] dbf_line_t;
  typedef logic [15:0][PIX_W-1:0] dbf_row_t;
  typedef logic [5:0] dbf_index_t;

  typedef enum logic [1:0] {
    PLANE_LUMA = 2'd0,
    PLANE_CB   = 2'd1,
    PLANE_CR   = 2'd2
  } dbf_plane_e;

  // One filter line: plane, direction, edge and position along the edge
  typedef struct packed {
    dbf_plane_e plane;
    logic vertical;
    logic [EDGE_W-1:0] edge_num;
    logic [3:0] pos;
  } dbf_line_addr_t;

  // Strength inputs of one macroblock
  typedef struct packed {
    logic intra;
    logic transform_8x8;
    logic [15:0] coded;
    logic [15:0] ref_idx;
    mv_t [15:0] mv;
    qp_t qp;
  } dbf_mb_t;

  // Strength inputs of the four blocks along one side of a neighbour
  typedef struct packed {
    logic intra;
    logic [3:0] coded;
    logic [3:0] ref_idx;
    mv_t [3:0] mv;
    qp_t qp;
  } dbf_side_t;

  // The functions below read only the fields that strength needs from wider types
  /* verilator lint_off UNUSEDSIGNAL */

  // Reduce a final record to what boundary strength needs
  function automatic dbf_mb_t mb_from_rec(pv_mb_rec_t rec);
    dbf_mb_t mb;
    logic [3:0] coded_8x8;
    mb = '0;
    mb.intra = (rec.kind == MB_I4) || (rec.kind == MB_I8) || (rec.kind == MB_I16) ||
        (rec.kind == MB_PCM);
    mb.transform_8x8 = rec.transform_8x8;
    mb.qp = rec.qp;
    for (int q = 0; q < 4; q++) begin
      coded_8x8[q] = 1'b0;
      for (int b = 0; b < 16; b++) begin
        if ((b[3] == q[1]) && (b[1] == q[0]) && (rec.luma_nz[b] != '0)) coded_8x8[q] = 1'b1;
      end
    end
    for (int b = 0; b < 16; b++) begin
      mb.coded[b] = rec.transform_8x8 ? coded_8x8[{b[3], b[1]}] : (rec.luma_nz[b] != '0);
      mb.ref_idx[b] = rec.ref_idx[{b[3], b[1]}];
      mb.mv[b] = rec.mv[b];
    end
    return mb;
  endfunction

  // Blocks 3, 7, 11 and 15 face the next macroblock to the right
  function automatic dbf_side_t right_side(dbf_mb_t mb);
    dbf_side_t side;
    side = '0;
    side.intra = mb.intra;
    side.qp = mb.qp;
    for (int k = 0; k < 4; k++) begin
      side.coded[k] = mb.coded[4*k+3];
      side.ref_idx[k] = mb.ref_idx[4*k+3];
      side.mv[k] = mb.mv[4*k+3];
    end
    return side;
  endfunction

  // Blocks 12 to 15 face the macroblock below
  function automatic dbf_side_t bottom_side(dbf_mb_t mb);
    dbf_side_t side;
    side = '0;
    side.intra = mb.intra;
    side.qp = mb.qp;
    for (int k = 0; k < 4; k++) begin
      side.coded[k] = mb.coded[12+k];
      side.ref_idx[k] = mb.ref_idx[12+k];
      side.mv[k] = mb.mv[12+k];
    end
    return side;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
