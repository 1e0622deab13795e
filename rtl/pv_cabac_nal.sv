// NAL packer
module pv_cabac_nal
  import pv_pkg::*;
  import pv_cabac_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic            i_flush,
    input  logic            i_tok_valid,
    // The token valid bit travels on i_tok_valid, and aux is not used by the packer
    /* verilator lint_off UNUSEDSIGNAL */
    input  pv_token_t       i_tok,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic            o_tok_ready,
    output logic            o_byte_valid,
    input  logic            i_byte_ready,
    output logic            o_byte_en,
    output logic      [7:0] o_byte,
    output logic            o_byte_last,
    output logic            o_byte_slice,
    output logic            o_byte_frame,
    output logic            o_byte_marker
);

  localparam int unsigned BUF_W = 40;
  localparam int unsigned CNT_W = 6;
  localparam int unsigned START_CODE_BYTES = 5;
  localparam int unsigned VCL_BYTES_W = 26;
  localparam int unsigned REMAIN_W = EXCESS_W + 4;
  localparam int unsigned WORD_WEIGHT = 96;

  typedef enum logic [1:0] {
    STUFF_IDLE = 2'd0,
    STUFF_WAIT = 2'd1,
    STUFF_WORD = 2'd2,
    STUFF_END  = 2'd3
  } stuff_state_e;

  // Bit buffer, most significant bit leaves first
  logic         [      BUF_W-1:0] bit_buf_r;
  logic         [      BUF_W-1:0] bit_buf_nxt;
  logic         [      CNT_W-1:0] bit_cnt_r;
  logic         [      CNT_W-1:0] bit_cnt_nxt;
  logic         [            2:0] raw_bytes_r;
  logic         [            2:0] raw_bytes_nxt;
  logic                           end_pending_r;
  logic                           end_pending_nxt;
  logic                           end_slice_r;
  logic                           end_slice_nxt;
  logic                           end_frame_r;
  logic                           end_frame_nxt;
  logic                           marker_pending_r;
  logic                           marker_pending_nxt;

  // Slice bytes of the picture and cabac_zero_word stuffing
  logic                           nal_vcl_r;
  logic                           nal_vcl_nxt;
  logic         [VCL_BYTES_W-1:0] vcl_bytes_r;
  logic         [VCL_BYTES_W-1:0] vcl_bytes_nxt;
  logic                           vcl_reset;
  logic         [            1:0] vcl_step;
  logic         [   EXCESS_W-1:0] excess_r;
  logic         [   EXCESS_W-1:0] excess_nxt;
  stuff_state_e                   stuff_state_r;
  stuff_state_e                   stuff_state_nxt;
  logic         [            1:0] stuff_byte_r;
  logic         [            1:0] stuff_byte_nxt;
  logic signed  [   REMAIN_W-1:0] remain_r;
  logic signed  [   REMAIN_W-1:0] remain_nxt;
  logic                           stuff_emit;
  logic                           stuff_end;
  logic                           final_byte;
  logic                           last_zero;
  logic                           last_zero_r;

  // Byte from the bit buffer to the emulation stage
  logic                           mid_valid_r;
  logic                           mid_valid_nxt;
  logic                           mid_en_r;
  logic                           mid_en_nxt;
  logic         [            7:0] mid_byte_r;
  logic         [            7:0] mid_byte_nxt;
  logic                           mid_raw_r;
  logic                           mid_raw_nxt;
  logic                           mid_last_r;
  logic                           mid_last_nxt;
  logic                           mid_slice_r;
  logic                           mid_slice_nxt;
  logic                           mid_frame_r;
  logic                           mid_frame_nxt;
  logic                           mid_marker_r;
  logic                           mid_marker_nxt;
  logic                           mid_stuff_r;
  logic                           mid_stuff_nxt;
  logic                           mid_vcl_r;
  logic                           mid_vcl_nxt;
  logic                           mid_take;

  // Output stage after emulation prevention
  logic                           out_valid_r;
  logic                           out_valid_nxt;
  logic                           out_en_r;
  logic                           out_en_nxt;
  logic         [            7:0] out_byte_r;
  logic         [            7:0] out_byte_nxt;
  logic                           out_last_r;
  logic                           out_last_nxt;
  logic                           out_slice_r;
  logic                           out_slice_nxt;
  logic                           out_frame_r;
  logic                           out_frame_nxt;
  logic                           out_marker_r;
  logic                           out_marker_nxt;
  logic                           out_raw_r;
  logic                           out_raw_nxt;
  logic         [            1:0] zero_run_r;
  logic         [            1:0] zero_run_nxt;
  logic                           out_free;

  logic                           emit_byte;
  logic                           emit_end_only;
  logic         [      CNT_W-1:0] cnt_after;
  logic         [      BUF_W-1:0] buf_after;
  logic                           tok_take;
  logic         [           31:0] raw_aligned;
  logic         [      CNT_W-1:0] cnt_round;
  logic                           need_escape;

  assign out_free = !out_valid_r || i_byte_ready;
  assign mid_take = mid_valid_r && out_free && !need_escape;

  // Escape when two zero bytes are followed by a byte of 3 or less
  assign need_escape = mid_valid_r && mid_en_r && !mid_raw_r && !mid_stuff_r
                       && (zero_run_r == 2'd2) && (mid_byte_r <= 8'd3);

  // Bit buffer to bytes
  always_comb begin
    emit_byte = 1'b0;
    emit_end_only = 1'b0;
    if ((!mid_valid_r || mid_take) && stuff_state_r == STUFF_IDLE) begin
      if (bit_cnt_r >= CNT_W'(8)) begin
        emit_byte = 1'b1;
      end else if (bit_cnt_r == '0 && (end_pending_r || marker_pending_r)) begin
        emit_end_only = 1'b1;
      end
    end
    cnt_after = emit_byte ? bit_cnt_r - CNT_W'(8) : bit_cnt_r;
    buf_after = emit_byte ? {bit_buf_r[BUF_W-9:0], 8'd0} : bit_buf_r;
  end

  // A picture end with a bin excess hands its last byte on unmarked and stuffs after it.
  // A NAL unit ending in a zero byte gets no words, because they would form a start code.
  assign last_zero = emit_byte ? (bit_buf_r[BUF_W-1-:8] == '0) : last_zero_r;
  assign final_byte = end_pending_r && (excess_r != '0) && !last_zero
                      && ((emit_byte && cnt_after == '0) || (emit_end_only && !marker_pending_r));

  always_comb begin
    stuff_state_nxt = stuff_state_r;
    stuff_byte_nxt = stuff_byte_r;
    remain_nxt = remain_r;
    stuff_emit = 1'b0;
    stuff_end = 1'b0;
    case (stuff_state_r)
      STUFF_IDLE: begin
        if (final_byte) stuff_state_nxt = STUFF_WAIT;
      end

      // Wait for the last byte to pass the escape stage, so the byte count is final
      STUFF_WAIT: begin
        if (!mid_valid_r) begin
          remain_nxt = REMAIN_W'(excess_r) - REMAIN_W'({vcl_bytes_r, 5'd0});
          stuff_byte_nxt = '0;
          stuff_state_nxt = STUFF_WORD;
        end
      end

      // Write 00 00 03 while the excess is above 32 times the byte count
      STUFF_WORD: begin
        if (stuff_byte_r == '0 && remain_r <= 0) begin
          stuff_state_nxt = STUFF_END;
        end else if (!mid_valid_r || mid_take) begin
          stuff_emit = 1'b1;
          stuff_byte_nxt = stuff_byte_r + 1'b1;
          if (stuff_byte_r == 2'd2) begin
            stuff_byte_nxt = '0;
            remain_nxt = remain_r - REMAIN_W'(WORD_WEIGHT);
          end
        end
      end

      default: begin
        if (!mid_valid_r || mid_take) begin
          stuff_end = 1'b1;
          stuff_state_nxt = STUFF_IDLE;
        end
      end
    endcase
  end

  // Token intake
  always_comb begin
    raw_aligned = i_tok.value << (6'd32 - i_tok.nbits);
    cnt_round = (cnt_after == '0) ? '0 : CNT_W'(8);
    tok_take = 1'b0;
    bit_buf_nxt = buf_after;
    bit_cnt_nxt = cnt_after;
    raw_bytes_nxt = raw_bytes_r;
    end_pending_nxt = end_pending_r;
    end_slice_nxt = end_slice_r;
    end_frame_nxt = end_frame_r;
    marker_pending_nxt = marker_pending_r;
    nal_vcl_nxt = nal_vcl_r;
    excess_nxt = excess_r;
    if (emit_byte && raw_bytes_r != '0) raw_bytes_nxt = raw_bytes_r - 1'b1;
    if (emit_end_only && !final_byte) begin
      end_pending_nxt = 1'b0;
      marker_pending_nxt = 1'b0;
    end
    if (emit_byte && cnt_after == '0 && !final_byte) end_pending_nxt = 1'b0;
    if (stuff_end) begin
      end_pending_nxt = 1'b0;
      excess_nxt = '0;
    end

    if (i_tok_valid && cnt_after <= CNT_W'(8) && !end_pending_r && !marker_pending_r) begin
      case (i_tok.kind)
        TOK_RAW: begin
          tok_take = 1'b1;
          bit_buf_nxt = buf_after | ({raw_aligned, 8'd0} >> cnt_after);
          bit_cnt_nxt = cnt_after + i_tok.nbits;
        end
        TOK_PCM_ALIGN: begin
          tok_take = 1'b1;
          bit_cnt_nxt = cnt_round;
        end
        TOK_NAL_START: begin
          // Start code and header go out unescaped once the buffer is empty
          if (cnt_after == '0) begin
            tok_take = 1'b1;
            bit_buf_nxt = {24'h00_0000, 8'h01, 1'b0, i_tok.value[6:0]};
            bit_cnt_nxt = CNT_W'(BUF_W);
            raw_bytes_nxt = 3'(START_CODE_BYTES);
            nal_vcl_nxt = (i_tok.value[4:0] == 5'd1) || (i_tok.value[4:0] == 5'd5);
          end
        end
        TOK_NAL_END: begin
          tok_take = 1'b1;
          end_pending_nxt = 1'b1;
          end_slice_nxt = i_tok.value[NAL_END_SLICE];
          end_frame_nxt = i_tok.value[NAL_END_FRAME];
          excess_nxt = i_tok.value[NAL_END_FRAME] ? i_tok.value[EXCESS_LSB+:EXCESS_W] : '0;
          if (i_tok.value[NAL_END_TRAILING]) begin
            bit_buf_nxt = buf_after | ({1'b1, 39'd0} >> cnt_after);
            bit_cnt_nxt = (cnt_after == CNT_W'(8)) ? CNT_W'(16) : CNT_W'(8);
          end else begin
            bit_cnt_nxt = cnt_round;
          end
        end
        TOK_FRAME_END: begin
          tok_take = 1'b1;
          marker_pending_nxt = 1'b1;
        end
        default: begin
          // CABAC kinds belong to the arithmetic coder and are dropped here
          tok_take = 1'b1;
        end
      endcase
    end
  end

  assign o_tok_ready = tok_take;

  // Middle register
  always_comb begin
    mid_valid_nxt = mid_valid_r && !mid_take;
    mid_en_nxt = mid_en_r;
    mid_byte_nxt = mid_byte_r;
    mid_raw_nxt = mid_raw_r;
    mid_last_nxt = mid_last_r;
    mid_slice_nxt = mid_slice_r;
    mid_frame_nxt = mid_frame_r;
    mid_marker_nxt = mid_marker_r;
    mid_stuff_nxt = mid_stuff_r;
    mid_vcl_nxt = mid_vcl_r;
    if (emit_byte) begin
      mid_valid_nxt = 1'b1;
      mid_en_nxt = 1'b1;
      mid_byte_nxt = bit_buf_r[BUF_W-1-:8];
      mid_raw_nxt = (raw_bytes_r != '0);
      mid_last_nxt = end_pending_r && (cnt_after == '0) && !final_byte;
      mid_slice_nxt = end_slice_r;
      mid_frame_nxt = end_frame_r;
      mid_marker_nxt = 1'b0;
      mid_stuff_nxt = 1'b0;
      mid_vcl_nxt = nal_vcl_r;
    end else if (emit_end_only && !final_byte) begin
      mid_valid_nxt = 1'b1;
      mid_en_nxt = 1'b0;
      mid_byte_nxt = '0;
      mid_raw_nxt = 1'b0;
      mid_last_nxt = end_pending_r;
      mid_slice_nxt = end_slice_r;
      mid_frame_nxt = end_frame_r;
      mid_marker_nxt = !end_pending_r;
      mid_stuff_nxt = 1'b0;
      mid_vcl_nxt = 1'b0;
    end else if (stuff_emit) begin
      mid_valid_nxt = 1'b1;
      mid_en_nxt = 1'b1;
      mid_byte_nxt = (stuff_byte_r == 2'd2) ? 8'h03 : 8'h00;
      mid_raw_nxt = 1'b0;
      mid_last_nxt = 1'b0;
      mid_marker_nxt = 1'b0;
      mid_stuff_nxt = 1'b1;
      mid_vcl_nxt = 1'b0;
    end else if (stuff_end) begin
      mid_valid_nxt = 1'b1;
      mid_en_nxt = 1'b0;
      mid_byte_nxt = '0;
      mid_raw_nxt = 1'b0;
      mid_last_nxt = 1'b1;
      mid_slice_nxt = end_slice_r;
      mid_frame_nxt = end_frame_r;
      mid_marker_nxt = 1'b0;
      mid_stuff_nxt = 1'b0;
      mid_vcl_nxt = 1'b0;
    end
  end

  // Count the slice bytes of the picture, escapes included, until its last byte leaves
  assign vcl_reset = mid_take && (mid_marker_r || (mid_last_r && mid_frame_r));
  assign vcl_step = 2'(emit_byte && nal_vcl_r && raw_bytes_r <= 3'd1)
                    + 2'(mid_valid_r && out_free && need_escape && mid_vcl_r);

  always_comb begin
    logic [VCL_BYTES_W:0] sum;
    sum = (VCL_BYTES_W + 1)'(vcl_reset ? '0 : vcl_bytes_r) + (VCL_BYTES_W + 1)'(vcl_step);
    vcl_bytes_nxt = sum[VCL_BYTES_W] ? '1 : sum[VCL_BYTES_W-1:0];
  end

  // Emulation prevention
  always_comb begin
    out_valid_nxt = out_valid_r && !i_byte_ready;
    out_en_nxt = out_en_r;
    out_byte_nxt = out_byte_r;
    out_last_nxt = out_last_r;
    out_slice_nxt = out_slice_r;
    out_frame_nxt = out_frame_r;
    out_marker_nxt = out_marker_r;
    out_raw_nxt = out_raw_r;
    zero_run_nxt = zero_run_r;
    if (mid_valid_r && out_free) begin
      out_valid_nxt = 1'b1;
      if (need_escape) begin
        out_en_nxt = 1'b1;
        out_byte_nxt = 8'h03;
        out_last_nxt = 1'b0;
        out_marker_nxt = 1'b0;
        out_raw_nxt = 1'b0;
        zero_run_nxt = '0;
      end else begin
        out_en_nxt = mid_en_r;
        out_byte_nxt = mid_byte_r;
        out_last_nxt = mid_last_r;
        out_slice_nxt = mid_slice_r;
        out_frame_nxt = mid_frame_r;
        out_marker_nxt = mid_marker_r;
        out_raw_nxt = mid_raw_r;
        if (mid_raw_r || mid_last_r || mid_stuff_r) begin
          zero_run_nxt = '0;
        end else if (mid_en_r) begin
          zero_run_nxt = (mid_byte_r != '0) ? 2'd0 : (zero_run_r == 2'd2) ? 2'd2 : zero_run_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      bit_buf_r        <= '0;
      bit_cnt_r        <= '0;
      raw_bytes_r      <= '0;
      end_pending_r    <= 1'b0;
      end_slice_r      <= 1'b0;
      end_frame_r      <= 1'b0;
      marker_pending_r <= 1'b0;
      mid_valid_r      <= 1'b0;
      out_valid_r      <= 1'b0;
      zero_run_r       <= '0;
      nal_vcl_r        <= 1'b0;
      vcl_bytes_r      <= '0;
      excess_r         <= '0;
      stuff_state_r    <= STUFF_IDLE;
      stuff_byte_r     <= '0;
      remain_r         <= '0;
      last_zero_r      <= 1'b1;
    end else begin
      bit_buf_r        <= bit_buf_nxt;
      bit_cnt_r        <= bit_cnt_nxt;
      raw_bytes_r      <= raw_bytes_nxt;
      end_pending_r    <= end_pending_nxt;
      end_slice_r      <= end_slice_nxt;
      end_frame_r      <= end_frame_nxt;
      marker_pending_r <= marker_pending_nxt;
      mid_valid_r      <= mid_valid_nxt;
      out_valid_r      <= out_valid_nxt;
      zero_run_r       <= zero_run_nxt;
      nal_vcl_r        <= nal_vcl_nxt;
      vcl_bytes_r      <= vcl_bytes_nxt;
      excess_r         <= excess_nxt;
      stuff_state_r    <= stuff_state_nxt;
      stuff_byte_r     <= stuff_byte_nxt;
      remain_r         <= remain_nxt;
      last_zero_r      <= last_zero;
    end
  end

  always_ff @(posedge i_clk) begin
    mid_en_r     <= mid_en_nxt;
    mid_byte_r   <= mid_byte_nxt;
    mid_raw_r    <= mid_raw_nxt;
    mid_last_r   <= mid_last_nxt;
    mid_slice_r  <= mid_slice_nxt;
    mid_frame_r  <= mid_frame_nxt;
    mid_marker_r <= mid_marker_nxt;
    mid_stuff_r  <= mid_stuff_nxt;
    mid_vcl_r    <= mid_vcl_nxt;
    out_en_r     <= out_en_nxt;
    out_byte_r   <= out_byte_nxt;
    out_last_r   <= out_last_nxt;
    out_slice_r  <= out_slice_nxt;
    out_frame_r  <= out_frame_nxt;
    out_marker_r <= out_marker_nxt;
    out_raw_r    <= out_raw_nxt;
  end

  assign o_byte_valid = out_valid_r;
  assign o_byte_en = out_en_r;
  assign o_byte = out_byte_r;
  assign o_byte_last = out_last_r;
  assign o_byte_slice = out_slice_r;
  assign o_byte_frame = out_frame_r;
  assign o_byte_marker = out_marker_r;

  // Payload history for the start code checks
  logic [1:0] hist_zero_r;
  logic       hist_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      hist_zero_r <= '0;
      hist_open_r <= 1'b0;
    end else if (out_valid_r && i_byte_ready) begin
      if (out_last_r || out_en_r) hist_open_r <= !out_last_r && !out_raw_r;
      if (out_last_r || (out_en_r && (out_raw_r || (out_byte_r != '0)))) hist_zero_r <= '0;
      else if (out_en_r && hist_zero_r != 2'd2) hist_zero_r <= hist_zero_r + 1'b1;
    end
  end

`ifdef FORMAL
  // Check only after the first reset, because the checker registers start undefined
  logic       checks_on_r = 1'b0;
  logic [2:0] hist_raw_r;
  logic       hist_hold_r;
  logic [7:0] hist_byte_r;
  logic       hist_last_r;
  logic       hist_en_r;

  always @(posedge i_clk) begin
    if (!i_rst_n) checks_on_r <= 1'b1;
  end

  // Count start code bytes and hold the last byte offered
  always @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      hist_raw_r <= '0;
    end else if (out_valid_r && i_byte_ready) begin
      if (out_last_r || (out_en_r && !out_raw_r)) hist_raw_r <= '0;
      else if (out_en_r && hist_raw_r != 3'd7) hist_raw_r <= hist_raw_r + 3'd1;
    end
    if (!i_rst_n) hist_hold_r <= 1'b0;
    else hist_hold_r <= out_valid_r && !i_byte_ready && !i_flush;
    hist_byte_r <= out_byte_r;
    hist_last_r <= out_last_r;
    hist_en_r   <= out_en_r;
  end

  always @(posedge i_clk) begin
    if (checks_on_r && i_rst_n) begin
      // No 00 00 00, 00 00 01 or 00 00 02 inside a NAL unit
      if (out_valid_r && out_en_r && !out_raw_r && hist_open_r && hist_zero_r == 2'd2) begin
        assert (out_byte_r > 8'd2);
      end

      // Unescaped bytes are exactly a start code and a header byte
      if (out_valid_r && out_en_r && out_raw_r) begin
        assert (hist_raw_r <= 3'd4);
        if (hist_raw_r <= 3'd2) assert (out_byte_r == 8'h00);
        if (hist_raw_r == 3'd3) assert (out_byte_r == 8'h01);
      end

      // A byte that was not taken is held
      if (hist_hold_r) begin
        assert (out_valid_r);
        assert (out_byte_r == hist_byte_r);
        assert (out_last_r == hist_last_r);
        assert (out_en_r == hist_en_r);
      end

      assert (bit_cnt_r <= CNT_W'(BUF_W));
    end
  end
`endif

`ifndef SYNTHESIS
  // Forbidden three-byte patterns inside a NAL unit
  property p_no_start_code_emulation;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (out_valid_r && out_en_r && !out_raw_r && hist_open_r && hist_zero_r == 2'd2) |-> (out_byte_r > 8'd2);
  endproperty
  assert property (p_no_start_code_emulation);

  property p_bit_count_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) bit_cnt_r <= CNT_W'(BUF_W);
  endproperty
  assert property (p_bit_count_bounded);

  property p_output_held;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (out_valid_r && !i_byte_ready) |=> (out_valid_r && $stable(
        out_byte_r
    ) && $stable(
        out_last_r
    ));
  endproperty
  assert property (p_output_held);
`endif

endmodule
