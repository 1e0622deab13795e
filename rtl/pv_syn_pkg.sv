// Syntax unit types
package pv_syn_pkg;
  import pv_pkg::*;

  localparam int unsigned CODE_LEN_W = 6;
  localparam int unsigned CODE_VALUE_W = 33;
  localparam int unsigned EG_ARG_W = 17;
  localparam int unsigned TC_W = 5;
  localparam int unsigned MAX_PARTS = 16;
  localparam int unsigned PART_IDX_W = 4;
  localparam int unsigned PART_COUNT_W = 5;
  localparam int unsigned CTRL_VALUE_W = 10;
  localparam int unsigned ABS_MVD_W = 6;

  // One code for the packer, either fixed bits, ue(v) of a code number, or a control token
  typedef struct packed {
    logic                    valid;
    logic                    ctrl;
    logic                    exp_golomb;
    logic                    counted;
    tok_kind_e               kind;
    logic [CTRL_VALUE_W-1:0] ctrl_value;
    logic [CODE_LEN_W-1:0]   len;
    logic [CODE_VALUE_W-1:0] value;
  } syn_code_t;

  // Header jobs
  typedef enum logic [1:0] {
    JOB_PARAM_SETS,
    JOB_CLOSE,
    JOB_SLICE,
    JOB_FRAME_END
  } syn_job_e;

  // Edge of a coded macroblock, bottom row for the row above and right column for the left
  typedef struct packed {
    logic                      intra;
    logic [3:0]                ref_idx;
    mv_t [3:0]                 mv;
    logic [3:0][TC_W-1:0]      tc_luma;
    logic [1:0][1:0][TC_W-1:0] tc_chroma;
  } syn_edge_t;

  // CABAC state of a coded macroblock along its bottom row or right column. The coded block
  // flags are stored as seen by a neighbour, so an I_PCM macroblock stores ones.
  typedef struct packed {
    logic                           transform_8x8;
    logic                           skip;
    logic                           pcm;
    logic                           chroma_pred;
    logic [5:0]                     cbp;
    logic                           luma_dc_cbf;
    logic [3:0]                     luma_cbf;
    logic [1:0]                     chroma_dc_cbf;
    logic [1:0][1:0]                chroma_ac_cbf;
    logic [1:0]                     ref_above_zero;
    logic [3:0][1:0][ABS_MVD_W-1:0] abs_mvd;
  } syn_cabac_edge_t;

  // Motion of one neighbouring 4x4 block
  typedef struct packed {
    logic avail;
    logic [1:0] ref_idx;
    mv_t mv;
  } syn_motion_t;

  // Reference index of an unavailable or intra neighbour
  localparam logic [1:0] REF_NONE = 2'b11;

  typedef enum logic [1:0] {
    DIR_MEDIAN,
    DIR_A,
    DIR_B,
    DIR_C
  } syn_dir_e;

  // Partition in 4x4 block units
  typedef struct packed {
    logic valid;
    logic [1:0] x;
    logic [1:0] y;
    logic [2:0] width;
    syn_dir_e dir;
  } syn_part_t;

  // Where a neighbouring 4x4 block is read from
  typedef enum logic [2:0] {
    SRC_NONE,
    SRC_CURRENT,
    SRC_LEFT,
    SRC_UP,
    SRC_UP_RIGHT,
    SRC_UP_LEFT
  } syn_src_e;

  typedef struct packed {
    syn_src_e   src;
    logic [3:0] index;
  } syn_pick_t;

  // Exp-Golomb codes
  function automatic logic [38:0] ue_code(input logic [16:0] value);
    logic [17:0] code_num;
    logic [ 5:0] len;
    code_num = 18'(value) + 18'd1;
    len = 6'd1;
    for (int i = 1; i < 18; i++) begin
      if (code_num[i]) len = 6'(2 * i + 1);
    end
    return {len, 15'd0, code_num};
  endfunction

  function automatic logic [16:0] se_map(input logic signed [15:0] value);
    if (value > 0) return 17'(2 * value - 1);
    else return 17'(-2 * value);
  endfunction

  // Partition of coding step 4 q + j, quadrant q and partition j inside it
  function automatic syn_part_t part_of(input mb_kind_e kind, input sub_kind_e [3:0] sub_kind,
                                        input logic [PART_IDX_W-1:0] step);
    syn_part_t part;
    logic [1:0] quadrant;
    logic [1:0] inner;
    logic [1:0] qx;
    logic [1:0] qy;
    part = '0;
    quadrant = step[3:2];
    inner = step[1:0];
    qx = {quadrant[0], 1'b0};
    qy = {quadrant[1], 1'b0};
    case (kind)
      MB_P_16X16: begin
        part.valid = (step == '0);
        part.width = 3'd4;
      end
      MB_P_16X8: begin
        part.valid = (step < 4'd2);
        part.y = {step[0], 1'b0};
        part.width = 3'd4;
        part.dir = step[0] ? DIR_A : DIR_B;
      end
      MB_P_8X16: begin
        part.valid = (step < 4'd2);
        part.x = {step[0], 1'b0};
        part.width = 3'd2;
        part.dir = step[0] ? DIR_C : DIR_A;
      end
      MB_P_8X8: begin
        part.x = qx;
        part.y = qy;
        case (sub_kind[quadrant])
          SUB_8X8: begin
            part.valid = (inner == 2'd0);
            part.width = 3'd2;
          end
          SUB_8X4: begin
            part.valid = (inner < 2'd2);
            part.y = qy + 2'(inner[0]);
            part.width = 3'd2;
          end
          SUB_4X8: begin
            part.valid = (inner < 2'd2);
            part.x = qx + 2'(inner[0]);
            part.width = 3'd1;
          end
          default: begin
            part.valid = 1'b1;
            part.x = qx + 2'(inner[0]);
            part.y = qy + 2'(inner[1]);
            part.width = 3'd1;
          end
        endcase
      end
      default: part = '0;
    endcase
    return part;
  endfunction

  // Position of a 4x4 block in decoding order
  function automatic logic [3:0] decode_order(input logic [1:0] x, input logic [1:0] y);
    return {y[1], x[1], y[0], x[0]};
  endfunction

  // High profile

  // Coefficient entry 4*b8+k holds positions 16k to 16k+15 of the 8x8 block luma8x8BlkIdx b8
  function automatic logic [3:0] luma8x8_entry(input logic [1:0] b8, input logic [1:0] k);
    return {b8, k};
  endfunction

endpackage
