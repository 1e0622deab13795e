// Parameter sets, slice headers and slice ends
module pv_syn_hdr
  import pv_pkg::*;
  import pv_syn_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_start,
    input  syn_job_e         i_job,
    // Only the picture, slice and header fields of the shared structs are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  pv_cfg_t          i_cfg,
    input  pv_frame_t        i_frame,
    /* verilator lint_on UNUSEDSIGNAL */
    input  mb_idx_t          i_first_mb,
    input  qp_t              i_slice_qp,
    input  logic      [12:0] i_skip_run,
    input  logic      [ 2:0] i_end_flags,
    output syn_code_t        o_code,
    input  logic             i_code_ready,
    output logic             o_done,
    output logic             o_idle
);

  typedef enum logic [5:0] {
    ST_IDLE,
    ST_SPS_NAL,
    ST_SPS_FIXED,
    ST_SPS_IDS,
    ST_SPS_WIDTH,
    ST_SPS_HEIGHT,
    ST_SPS_FLAGS,
    ST_SPS_CROP_RIGHT,
    ST_SPS_CROP_TOP,
    ST_SPS_CROP_BOTTOM,
    ST_SPS_VUI,
    ST_SPS_END,
    ST_PPS_NAL,
    ST_PPS_FIXED,
    ST_PPS_CHROMA_QP,
    ST_PPS_TAIL,
    ST_PPS_END,
    ST_CLOSE_RUN,
    ST_CLOSE_TERM,
    ST_CLOSE_END,
    ST_FRAME_END,
    ST_SH_NAL,
    ST_SH_FIRST_MB,
    ST_SH_TYPE,
    ST_SH_FRAME_NUM,
    ST_SH_IDR_ID,
    ST_SH_REFS,
    ST_SH_MARKING,
    ST_SH_QP,
    ST_SH_DEBLOCK,
    ST_SH_ALPHA,
    ST_SH_BETA,
    ST_SH_CABAC_INIT
  } state_e;

  state_e state_r;
  state_e state_nxt;
  logic   cropped;
  logic   two_refs;
  logic   main;
  logic   advance;

  assign main = (i_cfg.profile == PROFILE_MAIN);
  assign cropped = (i_cfg.crop_right != '0) || (i_cfg.crop_bottom != '0);
  assign two_refs = (i_frame.num_refs_active == 2'd2);

  // Code of the current state
  always_comb begin
    o_code = '0;
    o_code.valid = 1'b1;
    case (state_r)
      ST_SPS_NAL: begin
        o_code.ctrl       = 1'b1;
        o_code.kind       = TOK_NAL_START;
        o_code.ctrl_value = CTRL_VALUE_W'('h67);
      end
      ST_SPS_FIXED: begin
        o_code.len = 6'd24;
        o_code.value = main ? {9'd0, 8'd77, 8'h4C, i_cfg.level_idc} : {9'd0, 8'd66, 8'hC0, i_cfg.level_idc};
      end
      ST_SPS_IDS: begin
        o_code.len   = 6'd9;
        o_code.value = 33'b1_1_011_011_0;
      end
      ST_SPS_WIDTH: begin
        o_code.exp_golomb = 1'b1;
        o_code.value = 33'(i_cfg.mb_cols) - 33'd1;
      end
      ST_SPS_HEIGHT: begin
        o_code.exp_golomb = 1'b1;
        o_code.value = 33'(i_cfg.mb_rows) - 33'd1;
      end
      ST_SPS_FLAGS: begin
        o_code.len   = cropped ? 6'd4 : 6'd3;
        o_code.value = cropped ? 33'b1111 : 33'b110;
      end
      ST_SPS_CROP_RIGHT: begin
        o_code.exp_golomb = 1'b1;
        o_code.value = 33'(i_cfg.crop_right);
      end
      ST_SPS_CROP_TOP: begin
        o_code.len   = 6'd1;
        o_code.value = 33'd1;
      end
      ST_SPS_CROP_BOTTOM: begin
        o_code.exp_golomb = 1'b1;
        o_code.value = 33'(i_cfg.crop_bottom);
      end
      ST_SPS_VUI: begin
        o_code.len = 6'd1;
      end
      ST_SPS_END, ST_PPS_END: begin
        o_code.ctrl       = 1'b1;
        o_code.kind       = TOK_NAL_END;
        o_code.ctrl_value = CTRL_VALUE_W'(1 << NAL_END_TRAILING);
      end
      ST_PPS_NAL: begin
        o_code.ctrl       = 1'b1;
        o_code.kind       = TOK_NAL_START;
        o_code.ctrl_value = CTRL_VALUE_W'('h68);
      end
      ST_PPS_FIXED: begin
        o_code.len   = 6'd12;
        o_code.value = {21'd0, 2'b11, main, 9'b0_1_1_1_0_00_1_1};
      end
      ST_PPS_CHROMA_QP: begin
        o_code.exp_golomb = 1'b1;
        o_code.value = 33'(se_map(16'(i_cfg.chroma_qp_offset)));
      end
      ST_PPS_TAIL: begin
        o_code.len   = 6'd3;
        o_code.value = {30'd0, 1'b1, i_cfg.refresh_en, 1'b0};
      end
      ST_CLOSE_RUN: begin
        o_code.exp_golomb = 1'b1;
        o_code.value = 33'(i_skip_run);
      end
      ST_CLOSE_TERM: begin
        o_code.ctrl       = 1'b1;
        o_code.kind       = TOK_CABAC_TERM;
        o_code.ctrl_value = CTRL_VALUE_W'(1);
      end
      ST_CLOSE_END: begin
        o_code.ctrl       = 1'b1;
        o_code.kind       = TOK_NAL_END;
        o_code.ctrl_value = CTRL_VALUE_W'(i_end_flags);
      end
      ST_FRAME_END: begin
        o_code.ctrl = 1'b1;
        o_code.kind = TOK_FRAME_END;
      end
      ST_SH_NAL: begin
        o_code.ctrl       = 1'b1;
        o_code.kind       = TOK_NAL_START;
        o_code.ctrl_value = i_frame.idr ? CTRL_VALUE_W'('h65) : CTRL_VALUE_W'('h61);
      end
      ST_SH_FIRST_MB: begin
        o_code.exp_golomb = 1'b1;
        o_code.value = 33'(i_first_mb);
      end
      ST_SH_TYPE: begin
        o_code.len   = i_frame.idr ? 6'd8 : 6'd6;
        o_code.value = i_frame.idr ? 33'b0001000_1 : 33'b00110_1;
      end
      ST_SH_FRAME_NUM: begin
        o_code.len   = 6'd4;
        o_code.value = 33'(i_frame.frame_num);
      end
      ST_SH_IDR_ID: begin
        o_code.exp_golomb = 1'b1;
        o_code.value = 33'(i_frame.idr_pic_id);
      end
      ST_SH_REFS: begin
        o_code.len   = two_refs ? 6'd5 : 6'd2;
        o_code.value = two_refs ? 33'b1010_0 : 33'b0_0;
      end
      ST_SH_MARKING: begin
        // cabac_init_idc 0 of a Main P slice is the single bit after the marking flag
        o_code.len   = (i_frame.idr || main) ? 6'd2 : 6'd1;
        o_code.value = 33'(main && !i_frame.idr);
      end
      ST_SH_QP: begin
        o_code.exp_golomb = 1'b1;
        o_code.value = 33'(se_map(16'(i_slice_qp) - 16'sd26));
      end
      ST_SH_DEBLOCK: begin
        o_code.exp_golomb = 1'b1;
        o_code.value = 33'(i_cfg.deblock_idc);
      end
      ST_SH_ALPHA: begin
        o_code.exp_golomb = 1'b1;
        o_code.value = 33'(se_map(16'(i_cfg.alpha_offset_div2)));
      end
      ST_SH_BETA: begin
        o_code.exp_golomb = 1'b1;
        o_code.value = 33'(se_map(16'(i_cfg.beta_offset_div2)));
      end
      ST_SH_CABAC_INIT: begin
        o_code.ctrl = 1'b1;
        o_code.kind = TOK_CABAC_INIT;
        o_code.ctrl_value = {1'b0, i_frame.idr, 2'd0, i_slice_qp[5:0]};
      end
      default: o_code.valid = 1'b0;
    endcase
  end

  // Next state
  assign advance = o_code.valid && i_code_ready;

  always_comb begin
    state_nxt = state_r;
    if (state_r == ST_IDLE) begin
      if (i_start) begin
        case (i_job)
          JOB_PARAM_SETS: state_nxt = ST_SPS_NAL;
          JOB_CLOSE: begin
            if (main) state_nxt = ST_CLOSE_TERM;
            else state_nxt = (i_skip_run != '0) ? ST_CLOSE_RUN : ST_CLOSE_END;
          end
          JOB_SLICE: state_nxt = ST_SH_NAL;
          default: state_nxt = ST_FRAME_END;
        endcase
      end
    end else if (advance) begin
      case (state_r)
        ST_SPS_NAL: state_nxt = ST_SPS_FIXED;
        ST_SPS_FIXED: state_nxt = ST_SPS_IDS;
        ST_SPS_IDS: state_nxt = ST_SPS_WIDTH;
        ST_SPS_WIDTH: state_nxt = ST_SPS_HEIGHT;
        ST_SPS_HEIGHT: state_nxt = ST_SPS_FLAGS;
        ST_SPS_FLAGS: state_nxt = cropped ? ST_SPS_CROP_RIGHT : ST_SPS_VUI;
        ST_SPS_CROP_RIGHT: state_nxt = ST_SPS_CROP_TOP;
        ST_SPS_CROP_TOP: state_nxt = ST_SPS_CROP_BOTTOM;
        ST_SPS_CROP_BOTTOM: state_nxt = ST_SPS_VUI;
        ST_SPS_VUI: state_nxt = ST_SPS_END;
        ST_SPS_END: state_nxt = ST_PPS_NAL;
        ST_PPS_NAL: state_nxt = ST_PPS_FIXED;
        ST_PPS_FIXED: state_nxt = ST_PPS_CHROMA_QP;
        ST_PPS_CHROMA_QP: state_nxt = ST_PPS_TAIL;
        ST_PPS_TAIL: state_nxt = ST_PPS_END;
        ST_CLOSE_RUN, ST_CLOSE_TERM: state_nxt = ST_CLOSE_END;
        ST_SH_NAL: state_nxt = ST_SH_FIRST_MB;
        ST_SH_FIRST_MB: state_nxt = ST_SH_TYPE;
        ST_SH_TYPE: state_nxt = ST_SH_FRAME_NUM;
        ST_SH_FRAME_NUM: state_nxt = i_frame.idr ? ST_SH_IDR_ID : ST_SH_REFS;
        ST_SH_IDR_ID: state_nxt = ST_SH_MARKING;
        ST_SH_REFS: state_nxt = ST_SH_MARKING;
        ST_SH_MARKING: state_nxt = ST_SH_QP;
        ST_SH_QP: state_nxt = ST_SH_DEBLOCK;
        ST_SH_DEBLOCK: begin
          if (i_cfg.deblock_idc != 2'd1) state_nxt = ST_SH_ALPHA;
          else state_nxt = main ? ST_SH_CABAC_INIT : ST_IDLE;
        end
        ST_SH_ALPHA: state_nxt = ST_SH_BETA;
        ST_SH_BETA: state_nxt = main ? ST_SH_CABAC_INIT : ST_IDLE;
        default: state_nxt = ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) state_r <= ST_IDLE;
    else state_r <= state_nxt;
  end

  assign o_done = (state_r != ST_IDLE) && (state_nxt == ST_IDLE);
  assign o_idle = (state_r == ST_IDLE);

`ifndef SYNTHESIS
  // Job checks
  property p_start_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_idle;
  endproperty
  assert property (p_start_when_idle);
`endif

endmodule
