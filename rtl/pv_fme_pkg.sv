// Fractional refinement types
package pv_fme_pkg;
  import pv_pkg::*;

  localparam int unsigned SATD_W = 15;
  localparam int unsigned JCOST_W = 20;
  localparam int unsigned PART_IDX_W = 6;
  localparam int unsigned NUM_CANDS = 9;
  localparam int unsigned PASS_BLOCKS = 112;
  localparam int unsigned BITS_W = 6;
  localparam int unsigned MVD_W = MV_W + 1;
  localparam int unsigned MVCOST_W = 13;
  localparam int unsigned INTER_COST_MAX = (1 << COST_W) - 1;

  typedef logic [JCOST_W-1:0] jcost_t;
  typedef logic [PART_IDX_W-1:0] part_idx_t;
  typedef logic [3:0] cand_t;
  typedef logic signed [1:0] step_offset_t;

  // Work carried by one block through the pipeline
  typedef enum logic [1:0] {
    WORK_SKIP    = 2'd0,
    WORK_HALF    = 2'd1,
    WORK_QUARTER = 2'd2,
    WORK_COMP    = 2'd3
  } work_e;

  // One block of the partition walk
  typedef struct packed {
    part_idx_t part;
    logic [3:0] blk;
    logic first;
    logic last;
  } walk_t;

  typedef walk_t [PASS_BLOCKS-1:0] walk_table_t;

  // Neighbour as the P_Skip derivation sees it
  typedef struct packed {
    logic inter;
    logic ref_sel;
    mv_t  mv;
  } neighbour_t;

  // Visit every partition of the 41, each over its 4x4 blocks
  function automatic walk_table_t build_walk();
    walk_table_t table_out;
    int step;
    int blocks[16];
    int count;
    step = 0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      count = 0;
      for (int b = 0; b < 16; b++) begin
        int   bx;
        int   by;
        int   q;
        int   half;
        logic member;
        bx = b % 4;
        by = b / 4;
        member = 1'b0;
        if (p == 0) member = 1'b1;
        else if (p < 3) member = (by / 2 == p - 1);
        else if (p < 5) member = (bx / 2 == p - 3);
        else if (p < 9) member = (2 * (by / 2) + bx / 2 == p - 5);
        else if (p < 17) begin
          q = (p - 9) / 2;
          half = (p - 9) % 2;
          member = (2 * (by / 2) + bx / 2 == q) && (by % 2 == half);
        end else if (p < 25) begin
          q = (p - 17) / 2;
          half = (p - 17) % 2;
          member = (2 * (by / 2) + bx / 2 == q) && (bx % 2 == half);
        end else begin
          member = (b == p - 25);
        end
        if (member) begin
          blocks[count] = b;
          count++;
        end
      end
      for (int i = 0; i < count; i++) begin
        table_out[step].part  = part_idx_t'(p);
        table_out[step].blk   = 4'(blocks[i]);
        table_out[step].first = (i == 0);
        table_out[step].last  = (i == count - 1);
        step++;
      end
    end
    return table_out;
  endfunction

  localparam walk_table_t WALK = build_walk();

  // Offsets of candidate k, k = 3 (j + 1) + (i + 1)
  function automatic step_offset_t cand_x(input cand_t k);
    case (k)
      4'd0, 4'd3, 4'd6: return -2'sd1;
      4'd2, 4'd5, 4'd8: return 2'sd1;
      default: return 2'sd0;
    endcase
  endfunction

  function automatic step_offset_t cand_y(input cand_t k);
    case (k)
      4'd0, 4'd1, 4'd2: return -2'sd1;
      4'd6, 4'd7, 4'd8: return 2'sd1;
      default: return 2'sd0;
    endcase
  endfunction

  // Count signed Exp-Golomb bits
  function automatic logic [BITS_W-1:0] se_bits(input logic signed [MVD_W-1:0] value);
    logic [MVD_W:0] code;
    logic [BITS_W-2:0] msb;
    code = (value > 0) ? {value, 1'b0} : (MVD_W + 1)'(1) - {value, 1'b0};
    msb  = '0;
    for (int b = 0; b <= MVD_W; b++) if (code[b]) msb = (BITS_W - 1)'(b);
    return {msb, 1'b1};
  endfunction

endpackage
