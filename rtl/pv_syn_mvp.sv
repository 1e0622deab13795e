// Motion vector differences of every partition
module pv_syn_mvp
  import pv_pkg::*;
  import pv_syn_pkg::*;
(
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_start,
    input  mb_kind_e                                        i_kind,
    input  sub_kind_e [             3:0]                    i_sub_kind,
    input  logic      [             3:0]                    i_ref_idx,
    input  mv_t       [            15:0]                    i_mv,
    input  logic                                            i_avail_left,
    input  logic                                            i_avail_up,
    input  logic                                            i_avail_up_right,
    input  logic                                            i_avail_up_left,
    // Only the motion fields of the edges are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  syn_edge_t                                       i_left,
    input  syn_edge_t                                       i_up,
    input  syn_edge_t                                       i_up_right,
    input  syn_edge_t                                       i_up_left,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                            o_done,
    output logic      [PART_COUNT_W-1:0]                    o_part_count,
    output logic      [   MAX_PARTS-1:0][1:0][EG_ARG_W-1:0] o_mvd_code
);

  localparam int unsigned PIPE_DEPTH = 4;
  localparam int unsigned SEQ_LEN = MAX_PARTS + PIPE_DEPTH;
  localparam int unsigned SEQ_W = $clog2(SEQ_LEN + 1);

  typedef enum logic [1:0] {
    PICK_MEDIAN,
    PICK_A,
    PICK_B,
    PICK_C
  } pick_e;

  function automatic logic signed [MV_W-1:0] median3(input logic signed [MV_W-1:0] a,
                                                     input logic signed [MV_W-1:0] b,
                                                     input logic signed [MV_W-1:0] c);
    logic signed [MV_W-1:0] low;
    logic signed [MV_W-1:0] high;
    low  = (a < b) ? a : b;
    high = (a < b) ? b : a;
    if (c < low) return low;
    else if (c > high) return high;
    else return c;
  endfunction

  // Step sequence
  // All 16 steps run for every macroblock, so the differences are ready at the same cycle
  // whatever the partitioning. Steps without a partition leave the table alone.
  logic      [       SEQ_W-1:0] seq_r;
  logic                         running_r;
  logic      [PART_COUNT_W-1:0] count_r;
  logic                         issue;
  syn_part_t                    step_part;
  syn_pick_t                    pick_a;
  syn_pick_t                    pick_b;
  syn_pick_t                    pick_c;

  assign issue = running_r && (seq_r < SEQ_W'(MAX_PARTS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r <= '0;
      running_r <= 1'b0;
      o_done <= 1'b0;
      count_r <= '0;
    end else if (i_start) begin
      seq_r <= '0;
      running_r <= 1'b1;
      o_done <= 1'b0;
      count_r <= '0;
    end else if (running_r) begin
      seq_r <= seq_r + SEQ_W'(1);
      if (seq_r == SEQ_W'(SEQ_LEN - 1)) begin
        running_r <= 1'b0;
        o_done <= 1'b1;
      end
      if (issue && step_part.valid) count_r <= count_r + PART_COUNT_W'(1);
    end
  end

  assign o_part_count = count_r;

  // Locate the neighbours A, B and C of the partition, with D standing in for an unavailable C
  always_comb begin
    logic [2:0] cx;
    logic [1:0] x;
    logic [1:0] y;
    syn_pick_t pick_d;
    step_part = part_of(i_kind, i_sub_kind, seq_r[PART_IDX_W-1:0]);
    x = step_part.x;
    y = step_part.y;
    cx = {1'b0, x} + step_part.width;
    pick_a = '{src: SRC_NONE, index: '0};
    pick_b = '{src: SRC_NONE, index: '0};
    pick_c = '{src: SRC_NONE, index: '0};
    pick_d = '{src: SRC_NONE, index: '0};

    if (x != '0) pick_a = '{src: SRC_CURRENT, index: {y, x - 2'd1}};
    else if (i_avail_left) pick_a = '{src: SRC_LEFT, index: {2'd0, y}};

    if (y != '0) pick_b = '{src: SRC_CURRENT, index: {y - 2'd1, x}};
    else if (i_avail_up) pick_b = '{src: SRC_UP, index: {2'd0, x}};

    // A block above-right inside the macroblock counts only once it is decoded
    if (y == '0) begin
      if (cx < 3'd4) begin
        if (i_avail_up) pick_c = '{src: SRC_UP, index: {2'd0, cx[1:0]}};
      end else if (i_avail_up_right) begin
        pick_c = '{src: SRC_UP_RIGHT, index: '0};
      end
    end else if (cx < 3'd4 && decode_order(cx[1:0], y - 2'd1) < decode_order(x, y)) begin
      pick_c = '{src: SRC_CURRENT, index: {y - 2'd1, cx[1:0]}};
    end

    if (x != '0 && y != '0) pick_d = '{src: SRC_CURRENT, index: {y - 2'd1, x - 2'd1}};
    else if (y != '0) begin
      if (i_avail_left) pick_d = '{src: SRC_LEFT, index: {2'd0, y - 2'd1}};
    end else if (x != '0) begin
      if (i_avail_up) pick_d = '{src: SRC_UP, index: {2'd0, x - 2'd1}};
    end else if (i_avail_up_left) begin
      pick_d = '{src: SRC_UP_LEFT, index: '0};
    end

    if (pick_c.src == SRC_NONE) pick_c = pick_d;
  end

  // Partition and neighbour positions
  logic                       s1_valid_r;
  syn_dir_e                   s1_dir_r;
  logic                       s1_ref_r;
  logic      [           3:0] s1_block_r;
  logic      [PART_IDX_W-1:0] s1_slot_r;
  syn_pick_t [           2:0] s1_pick_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s1_valid_r <= 1'b0;
    else s1_valid_r <= issue && step_part.valid;
    s1_dir_r   <= step_part.dir;
    s1_ref_r   <= i_ref_idx[{step_part.y[1], step_part.x[1]}];
    s1_block_r <= {step_part.y, step_part.x};
    s1_slot_r  <= count_r[PART_IDX_W-1:0];
    s1_pick_r  <= {pick_c, pick_b, pick_a};
  end

  // Read the motion of each neighbour
  syn_motion_t [2:0] fetched;

  always_comb begin
    for (int n = 0; n < 3; n++) begin
      logic [3:0] index;
      index = s1_pick_r[n].index;
      fetched[n] = '{avail: 1'b0, ref_idx: REF_NONE, mv: '0};
      case (s1_pick_r[n].src)
        SRC_CURRENT: begin
          fetched[n].avail = 1'b1;
          fetched[n].ref_idx = {1'b0, i_ref_idx[{index[3], index[1]}]};
          fetched[n].mv = i_mv[index];
        end
        SRC_LEFT: begin
          fetched[n].avail = 1'b1;
          if (!i_left.intra) begin
            fetched[n].ref_idx = {1'b0, i_left.ref_idx[index[1:0]]};
            fetched[n].mv = i_left.mv[index[1:0]];
          end
        end
        SRC_UP: begin
          fetched[n].avail = 1'b1;
          if (!i_up.intra) begin
            fetched[n].ref_idx = {1'b0, i_up.ref_idx[index[1:0]]};
            fetched[n].mv = i_up.mv[index[1:0]];
          end
        end
        SRC_UP_RIGHT: begin
          fetched[n].avail = 1'b1;
          if (!i_up_right.intra) begin
            fetched[n].ref_idx = {1'b0, i_up_right.ref_idx[0]};
            fetched[n].mv = i_up_right.mv[0];
          end
        end
        SRC_UP_LEFT: begin
          fetched[n].avail = 1'b1;
          if (!i_up_left.intra) begin
            fetched[n].ref_idx = {1'b0, i_up_left.ref_idx[3]};
            fetched[n].mv = i_up_left.mv[3];
          end
        end
        default: fetched[n] = '{avail: 1'b0, ref_idx: REF_NONE, mv: '0};
      endcase
    end
  end

  // Neighbour motion
  logic                         s2_valid_r;
  syn_dir_e                     s2_dir_r;
  logic                         s2_ref_r;
  mv_t                          s2_mv_r;
  logic        [PART_IDX_W-1:0] s2_slot_r;
  syn_motion_t [           2:0] s2_cand_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s2_valid_r <= 1'b0;
    else s2_valid_r <= s1_valid_r;
    s2_dir_r  <= s1_dir_r;
    s2_ref_r  <= s1_ref_r;
    s2_mv_r   <= i_mv[s1_block_r];
    s2_slot_r <= s1_slot_r;
    s2_cand_r <= fetched;
  end

  // Choose between the directional, single-match and median predictors
  syn_motion_t [2:0] cand;
  pick_e             pick;

  always_comb begin
    logic [2:0] match;
    cand = s2_cand_r;
    if (!cand[1].avail && !cand[2].avail && cand[0].avail) begin
      cand[1] = cand[0];
      cand[2] = cand[0];
    end
    for (int n = 0; n < 3; n++) match[n] = (cand[n].ref_idx == {1'b0, s2_ref_r});
    if (s2_dir_r == DIR_A && match[0]) pick = PICK_A;
    else if (s2_dir_r == DIR_B && match[1]) pick = PICK_B;
    else if (s2_dir_r == DIR_C && match[2]) pick = PICK_C;
    else if (match == 3'b001) pick = PICK_A;
    else if (match == 3'b010) pick = PICK_B;
    else if (match == 3'b100) pick = PICK_C;
    else pick = PICK_MEDIAN;
  end

  // Predictor choice
  logic                   s3_valid_r;
  mv_t                    s3_mv_r;
  logic  [PART_IDX_W-1:0] s3_slot_r;
  mv_t   [           2:0] s3_cand_r;
  pick_e                  s3_pick_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s3_valid_r <= 1'b0;
    else s3_valid_r <= s2_valid_r;
    s3_mv_r   <= s2_mv_r;
    s3_slot_r <= s2_slot_r;
    s3_pick_r <= pick;
    for (int n = 0; n < 3; n++) s3_cand_r[n] <= cand[n].mv;
  end

  // Predictor
  logic                  s4_valid_r;
  mv_t                   s4_mv_r;
  mv_t                   s4_mvp_r;
  logic [PART_IDX_W-1:0] s4_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s4_valid_r <= 1'b0;
    else s4_valid_r <= s3_valid_r;
    s4_mv_r   <= s3_mv_r;
    s4_slot_r <= s3_slot_r;
    case (s3_pick_r)
      PICK_A: s4_mvp_r <= s3_cand_r[0];
      PICK_B: s4_mvp_r <= s3_cand_r[1];
      PICK_C: s4_mvp_r <= s3_cand_r[2];
      default: begin
        s4_mvp_r.x <= median3(s3_cand_r[0].x, s3_cand_r[1].x, s3_cand_r[2].x);
        s4_mvp_r.y <= median3(s3_cand_r[0].y, s3_cand_r[1].y, s3_cand_r[2].y);
      end
    endcase
  end

  // Map the differences to code numbers
  always_ff @(posedge i_clk) begin
    if (s4_valid_r) begin
      o_mvd_code[s4_slot_r][0] <= se_map(16'(s4_mv_r.x) - 16'(s4_mvp_r.x));
      o_mvd_code[s4_slot_r][1] <= se_map(16'(s4_mv_r.y) - 16'(s4_mvp_r.y));
    end
  end

`ifndef SYNTHESIS
  // Sequence checks
  property p_done_after_pipe;
    @(posedge i_clk) disable iff (!i_rst_n) $rose(
        o_done
    ) |-> !s4_valid_r && !s3_valid_r;
  endproperty
  assert property (p_done_after_pipe);

  property p_count_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) count_r <= PART_COUNT_W'(MAX_PARTS);
  endproperty
  assert property (p_count_bounded);

  property p_single_partition;
    @(posedge i_clk) disable iff (!i_rst_n) ($rose(
        o_done
    ) && i_kind == MB_P_16X16) |-> (count_r == PART_COUNT_W'(1));
  endproperty
  assert property (p_single_partition);
`endif

endmodule
