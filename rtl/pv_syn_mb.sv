// Macroblock layer
module pv_syn_mb
  import pv_pkg::*;
  import pv_syn_pkg::*;
(
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  logic                                              i_start,
    // The record is kept whole, though only the fields that reach the syntax are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  pv_mb_rec_t                                        i_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                              i_p_slice,
    input  logic                                              i_two_refs,
    input  logic       [            15:0][ 3:0]               i_i4_code,
    input  logic                                              i_nb_ready,
    input  logic                                              i_mvp_done,
    input  logic       [PART_COUNT_W-1:0]                     i_part_count,
    input  logic       [   MAX_PARTS-1:0][ 1:0][EG_ARG_W-1:0] i_mvd_code,
    input  logic                                              i_slice_open,
    input  qp_t                                               i_slice_qp,
    input  logic                                              i_slice_close,
    output logic                                              o_cavlc_start,
    input  logic                                              i_cavlc_code_valid,
    input  logic       [  CODE_LEN_W-1:0]                     i_cavlc_code_len,
    input  logic       [CODE_VALUE_W-1:0]                     i_cavlc_code_value,
    input  logic                                              i_cavlc_busy,
    output logic                                              o_pcm_rd_en,
    output logic       [             4:0]                     o_pcm_rd_entry,
    input  logic       [            15:0][15:0]               i_rd_data,
    output syn_code_t                                         o_code,
    input  logic                                              i_code_ready,
    output logic                                              o_done,
    output logic       [            12:0]                     o_skip_run
);

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_WAIT,
    ST_RUN,
    ST_TYPE,
    ST_SUB_TYPE,
    ST_I4_MODE,
    ST_REF,
    ST_MVD_X,
    ST_MVD_Y,
    ST_CHROMA,
    ST_CBP,
    ST_QP,
    ST_RESIDUAL,
    ST_PCM_ALIGN,
    ST_PCM_READ,
    ST_PCM_WAIT,
    ST_PCM_DATA,
    ST_DONE
  } state_e;

  // Value of each syntax element and how CAVLC maps it
  typedef enum logic [2:0] {
    MAP_NONE,
    MAP_UE,
    MAP_TE1,
    MAP_BITS,
    MAP_RESIDUAL,
    MAP_CTRL,
    MAP_I4_MODE
  } map_e;

  state_e                  state_r;
  logic                    residual_started_r;
  logic        [12:0]      skip_run_r;
  qp_t                     qp_prev_r;
  logic        [ 3:0]      index_r;
  logic        [ 4:0]      pcm_entry_r;
  logic        [ 1:0]      pcm_part_r;
  logic        [15:0][7:0] pcm_row_r;
  logic                    intra_mb;
  logic                    i4_mb;
  logic                    pcm_mb;
  logic                    skip_mb;
  logic                    sub_mb;
  logic        [ 2:0]      ref_count;
  logic                    ref_bit;
  logic        [ 6:0]      mb_type;
  logic signed [ 6:0]      qp_delta;
  logic                    pcm_entry_last;
  logic                    advance;

  assign i4_mb = (i_rec.kind == MB_I4);
  assign intra_mb = (i_rec.kind == MB_I16) || i4_mb || (i_rec.kind == MB_PCM);
  assign pcm_mb = (i_rec.kind == MB_PCM);
  assign skip_mb = (i_rec.kind == MB_P_SKIP);
  assign sub_mb = (i_rec.kind == MB_P_8X8);
  assign pcm_entry_last = (pcm_entry_r < 5'd16) ? (pcm_part_r == 2'd3) : (pcm_part_r == 2'd1);

  // Reference index of each partition, one per quadrant for P_8x8
  always_comb begin
    case (i_rec.kind)
      MB_P_16X8: begin
        ref_count = 3'd2;
        ref_bit   = i_rec.ref_idx[{index_r[0], 1'b0}];
      end
      MB_P_8X16: begin
        ref_count = 3'd2;
        ref_bit   = i_rec.ref_idx[{1'b0, index_r[0]}];
      end
      MB_P_8X8: begin
        ref_count = 3'd4;
        ref_bit   = i_rec.ref_idx[index_r[1:0]];
      end
      default: begin
        ref_count = 3'd1;
        ref_bit   = i_rec.ref_idx[0];
      end
    endcase
  end

  // Derive mb_type and mb_qp_delta
  always_comb begin
    logic signed [7:0] diff;
    diff = 8'(i_rec.qp) - 8'(qp_prev_r);
    if (diff > 8'sd25) diff = diff - 8'sd52;
    else if (diff < -8'sd26) diff = diff + 8'sd52;
    qp_delta = 7'(diff);
    if (pcm_mb) mb_type = i_p_slice ? 7'd30 : 7'd25;
    else if (i4_mb) mb_type = i_p_slice ? 7'd5 : 7'd0;
    else if (intra_mb) begin
      mb_type = 7'd1 + 7'(i_rec.i16_mode) + 7'(4 * i_rec.cbp[5:4])
          + ((i_rec.cbp[3:0] != '0) ? 7'd12 : 7'd0);
      if (i_p_slice) mb_type = mb_type + 7'd5;
    end else mb_type = 7'(i_rec.kind) - 7'd1;
  end

  // codeNum of an Intra 4x4 coded_block_pattern (me(v), Table 9-4)
  function automatic logic [5:0] intra_cbp_code_num(input logic [5:0] cbp);
    case (cbp)
      6'd0: return 6'd3;
      6'd1: return 6'd29;
      6'd2: return 6'd30;
      6'd3: return 6'd17;
      6'd4: return 6'd31;
      6'd5: return 6'd18;
      6'd6: return 6'd37;
      6'd7: return 6'd8;
      6'd8: return 6'd32;
      6'd9: return 6'd38;
      6'd10: return 6'd19;
      6'd11: return 6'd9;
      6'd12: return 6'd20;
      6'd13: return 6'd10;
      6'd14: return 6'd11;
      6'd15: return 6'd2;
      6'd16: return 6'd16;
      6'd17: return 6'd33;
      6'd18: return 6'd34;
      6'd19: return 6'd21;
      6'd20: return 6'd35;
      6'd21: return 6'd22;
      6'd22: return 6'd39;
      6'd23: return 6'd4;
      6'd24: return 6'd36;
      6'd25: return 6'd40;
      6'd26: return 6'd23;
      6'd27: return 6'd5;
      6'd28: return 6'd24;
      6'd29: return 6'd6;
      6'd30: return 6'd7;
      6'd31: return 6'd1;
      6'd32: return 6'd41;
      6'd33: return 6'd42;
      6'd34: return 6'd43;
      6'd35: return 6'd25;
      6'd36: return 6'd44;
      6'd37: return 6'd26;
      6'd38: return 6'd46;
      6'd39: return 6'd12;
      6'd40: return 6'd45;
      6'd41: return 6'd47;
      6'd42: return 6'd27;
      6'd43: return 6'd13;
      6'd44: return 6'd28;
      6'd45: return 6'd14;
      6'd46: return 6'd15;
      6'd47: return 6'd0;
      default: return 6'd0;
    endcase
  endfunction

  // Element of the current state
  map_e                    map;
  logic [CODE_VALUE_W-1:0] element;
  logic                    element_ready;

  always_comb begin
    map = MAP_UE;
    element = '0;
    element_ready = 1'b1;
    case (state_r)
      ST_RUN: element = 33'(skip_run_r);
      ST_TYPE: element = 33'(mb_type);
      ST_SUB_TYPE: element = 33'(i_rec.sub_kind[index_r[1:0]]);
      ST_REF: begin
        map = MAP_TE1;
        element = 33'(ref_bit);
      end
      ST_MVD_X: begin
        element = 33'(i_mvd_code[index_r][0]);
        element_ready = i_mvp_done;
      end
      ST_MVD_Y: element = 33'(i_mvd_code[index_r][1]);
      ST_CHROMA: element = 33'(i_rec.chroma_mode);
      ST_I4_MODE: begin
        map = MAP_I4_MODE;
        element = 33'(i_i4_code[index_r]);
      end
      ST_CBP: begin
        if (i4_mb) element = 33'(intra_cbp_code_num(i_rec.cbp));
        else element = 33'(pv_syn_tables_pkg::inter_cbp_code_num(i_rec.cbp));
      end
      ST_QP: element = 33'(se_map(16'(qp_delta)));
      ST_RESIDUAL: map = MAP_RESIDUAL;
      ST_PCM_ALIGN: map = MAP_CTRL;
      ST_PCM_DATA: begin
        map = MAP_BITS;
        element = {
          1'b0,
          pcm_row_r[4*pcm_part_r],
          pcm_row_r[4*pcm_part_r+1],
          pcm_row_r[4*pcm_part_r+2],
          pcm_row_r[4*pcm_part_r+3]
        };
      end
      default: map = MAP_NONE;
    endcase
  end

  // CAVLC code of the element
  always_comb begin
    o_code = '0;
    o_code.counted = 1'b1;
    case (map)
      MAP_UE: begin
        o_code.valid = element_ready;
        o_code.exp_golomb = 1'b1;
        o_code.value = element;
      end
      MAP_TE1: begin
        o_code.valid = 1'b1;
        o_code.len   = 6'd1;
        o_code.value = 33'(!element[0]);
      end
      MAP_BITS: begin
        o_code.valid = 1'b1;
        o_code.len   = 6'd32;
        o_code.value = element;
      end
      MAP_RESIDUAL: begin
        o_code.valid = i_cavlc_code_valid;
        o_code.len   = i_cavlc_code_len;
        o_code.value = i_cavlc_code_value;
      end
      MAP_CTRL: begin
        o_code.valid = 1'b1;
        o_code.ctrl  = 1'b1;
        o_code.kind  = TOK_PCM_ALIGN;
      end
      MAP_I4_MODE: begin
        o_code.valid = 1'b1;
        o_code.len   = element[3] ? 6'd1 : 6'd4;
        o_code.value = element[3] ? 33'd1 : 33'(element[2:0]);
      end
      default: o_code.valid = 1'b0;
    endcase
  end

  assign advance = o_code.valid && i_code_ready;
  assign o_cavlc_start = (state_r == ST_RESIDUAL) && !residual_started_r;

  // Sequencer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      residual_started_r <= 1'b0;
      skip_run_r <= '0;
      index_r <= '0;
    end else begin
      case (state_r)
        ST_IDLE: if (i_start) state_r <= ST_WAIT;
        ST_WAIT: begin
          index_r <= '0;
          if (i_nb_ready) state_r <= i_p_slice ? (skip_mb ? ST_DONE : ST_RUN) : ST_TYPE;
        end
        ST_RESIDUAL: begin
          residual_started_r <= 1'b1;
          if (residual_started_r && !i_cavlc_busy) begin
            residual_started_r <= 1'b0;
            state_r <= ST_DONE;
          end
        end
        ST_PCM_READ: state_r <= ST_PCM_WAIT;
        ST_PCM_WAIT: state_r <= ST_PCM_DATA;
        ST_DONE: begin
          state_r <= ST_IDLE;
          if (skip_mb) skip_run_r <= skip_run_r + 13'd1;
        end
        default: begin
          if (advance) begin
            case (state_r)
              ST_RUN: begin
                state_r <= ST_TYPE;
                skip_run_r <= '0;
              end
              ST_TYPE: begin
                if (pcm_mb) state_r <= ST_PCM_ALIGN;
                else if (i4_mb) state_r <= ST_I4_MODE;
                else if (intra_mb) state_r <= ST_CHROMA;
                else if (sub_mb) state_r <= ST_SUB_TYPE;
                else state_r <= i_two_refs ? ST_REF : ST_MVD_X;
              end
              ST_I4_MODE: begin
                index_r <= index_r + 4'd1;
                if (index_r == 4'd15) state_r <= ST_CHROMA;
              end
              ST_SUB_TYPE: begin
                index_r <= index_r + 4'd1;
                if (index_r == 4'd3) begin
                  index_r <= '0;
                  state_r <= i_two_refs ? ST_REF : ST_MVD_X;
                end
              end
              ST_REF: begin
                index_r <= index_r + 4'd1;
                if (index_r == 4'(ref_count - 3'd1)) begin
                  index_r <= '0;
                  state_r <= ST_MVD_X;
                end
              end
              ST_MVD_X: state_r <= ST_MVD_Y;
              ST_MVD_Y: begin
                index_r <= index_r + 4'd1;
                state_r <= ST_MVD_X;
                if (5'(index_r) == i_part_count - 5'd1) state_r <= ST_CBP;
              end
              ST_CHROMA: state_r <= i4_mb ? ST_CBP : ST_QP;
              ST_CBP: state_r <= (i_rec.cbp != '0) ? ST_QP : ST_DONE;
              ST_QP: state_r <= ST_RESIDUAL;
              ST_PCM_ALIGN: state_r <= ST_PCM_READ;
              ST_PCM_DATA: begin
                if (pcm_entry_last) state_r <= (pcm_entry_r == 5'd31) ? ST_DONE : ST_PCM_READ;
              end
              default: state_r <= ST_IDLE;
            endcase
          end
        end
      endcase
      if (i_slice_open || i_slice_close) skip_run_r <= '0;
    end
  end

  assign o_done = (state_r == ST_DONE);
  assign o_skip_run = skip_run_r;

  // Track the QP of the slice for mb_qp_delta
  always_ff @(posedge i_clk) begin
    if (i_slice_open) qp_prev_r <= i_slice_qp;
    if (state_r == ST_QP && advance) qp_prev_r <= i_rec.qp;
  end

  // Read I_PCM sample rows
  assign o_pcm_rd_en = (state_r == ST_PCM_READ);
  assign o_pcm_rd_entry = pcm_entry_r;

  always_ff @(posedge i_clk) begin
    if (state_r == ST_TYPE) begin
      pcm_entry_r <= '0;
      pcm_part_r  <= '0;
    end
    if (state_r == ST_PCM_WAIT) begin
      for (int i = 0; i < 16; i++) pcm_row_r[i] <= i_rd_data[i][7:0];
      pcm_part_r <= '0;
    end
    if (state_r == ST_PCM_DATA && advance) begin
      pcm_part_r <= pcm_part_r + 2'd1;
      if (pcm_entry_last) pcm_entry_r <= pcm_entry_r + 5'd1;
    end
  end

`ifndef SYNTHESIS
  // Sequence checks
  property p_start_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> (state_r == ST_IDLE);
  endproperty
  assert property (p_start_when_idle);

  property p_mvd_after_predictor;
    @(posedge i_clk) disable iff (!i_rst_n) (state_r == ST_MVD_Y) |-> i_mvp_done;
  endproperty
  assert property (p_mvd_after_predictor);

  property p_partitions_coded;
    @(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_MVD_X && i_mvp_done) |-> (5'(index_r) < i_part_count);
  endproperty
  assert property (p_partitions_coded);

  property p_inter_in_p_slice;
    @(posedge i_clk) disable iff (!i_rst_n) (state_r == ST_TYPE && !intra_mb) |-> i_p_slice;
  endproperty
  assert property (p_inter_in_p_slice);
`endif

endmodule
