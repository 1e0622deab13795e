// Deblocking filter and reconstruction writes
module pv_dbf
  import pv_pkg::*;
  import pv_dbf_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    // Only a few fields of the shared frame types are needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  pv_cfg_t      i_cfg,
    input  pv_frame_t    i_frame,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         i_frame_start,
    input  logic         i_frame_end,
    /* verilator lint_off UNUSEDSIGNAL */
    input  pv_strobe_t   i_s4,
    /* verilator lint_on UNUSEDSIGNAL */
    input  slot_cycle_t  i_slot_cycle,
    input  logic         i_bank,
    input  pv_mb_rec_t   i_rec,
    input  pv_recon_wr_t i_recon_wr,
    output pv_wr_req_t   o_rec_req,
    input  logic         i_rec_ready,
    output pv_wr_beat_t  o_rec_beat,
    input  logic         i_rec_beat_ready,
    input  pv_wr_rsp_t   i_rec_rsp,
    output logic         o_rec_overflow,
    output logic         o_rec_idle,
    output logic         o_done
);

  // Slot schedule, in steps from the cycle after the S4 start
  localparam int unsigned STEP_W = 9;
  localparam int unsigned LOAD_ROWS = 24;
  localparam int unsigned TOP_ROWS = 6;
  localparam int unsigned FILTER_STEP = 8;
  localparam int unsigned FILTER_LINES = 192;
  localparam int unsigned CHECK_STEP = 207;
  localparam int unsigned RETIRE_STEP = 208;
  localparam int unsigned UPPER_STEP = RETIRE_STEP + LOAD_ROWS;
  localparam int unsigned SHIFT_STEP = UPPER_STEP + TOP_ROWS;
  localparam int unsigned ROW_END_STEP = SHIFT_STEP + 1;
  localparam int unsigned DONE_STEP = ROW_END_STEP + LOAD_ROWS + 1;
  localparam int unsigned DONE_CYCLE = DONE_STEP + 2;

  // Write buffer sizes and the largest demand of one macroblock
  localparam int unsigned BEAT_DEPTH = 128;
  localparam int unsigned REQ_DEPTH = 32;
  localparam int unsigned BEAT_COUNT_W = $clog2(BEAT_DEPTH + 1);
  localparam int unsigned REQ_COUNT_W = $clog2(REQ_DEPTH + 1);
  localparam int unsigned RETIRE_BEATS = 20;
  localparam int unsigned UPPER_BEATS = 4;

  localparam int unsigned RECON_DEPTH = 2 * LOAD_ROWS;
  localparam int unsigned RECON_ADDR_W = $clog2(RECON_DEPTH);
  localparam int unsigned TOP_DEPTH = MAX_MB_COLS * TOP_ROWS;
  localparam int unsigned TOP_ADDR_W = $clog2(TOP_DEPTH);
  localparam int unsigned SIDE_W = $bits(dbf_side_t);
  localparam int unsigned COL_ADDR_W = $clog2(MAX_MB_COLS);
  localparam int unsigned TILE_W = MB_IDX_W;

  typedef enum logic [1:0] {
    OUT_NONE   = 2'd0,
    OUT_RETIRE = 2'd1,
    OUT_UPPER  = 2'd2,
    OUT_FLUSH  = 2'd3
  } out_kind_e;

  typedef enum logic [2:0] {
    FL_IDLE        = 3'd0,
    FL_RETIRE_WAIT = 3'd1,
    FL_RETIRE      = 3'd2,
    FL_COL_WAIT    = 3'd3,
    FL_COL_READ    = 3'd4,
    FL_COL_NEXT    = 3'd5
  } flush_state_e;

  // Chroma QP from the luma QP of one macroblock
  function automatic qp_t chroma_qp(qp_t qp, logic signed [4:0] offset);
    logic signed [7:0] sum;
    logic [5:0] qpi;
    sum = $signed({2'b0, qp}) + 8'(offset);
    if (sum < 0) qpi = '0;
    else if (sum > 51) qpi = 6'd51;
    else qpi = sum[5:0];
    case (qpi)
      6'd30: return 6'd29;
      6'd31: return 6'd30;
      6'd32: return 6'd31;
      6'd33, 6'd34: return 6'd32;
      6'd35: return 6'd33;
      6'd36, 6'd37: return 6'd34;
      6'd38, 6'd39: return 6'd35;
      6'd40, 6'd41: return 6'd36;
      6'd42, 6'd43, 6'd44: return 6'd37;
      6'd45, 6'd46, 6'd47: return 6'd38;
      6'd48, 6'd49, 6'd50, 6'd51: return 6'd39;
      default: return qpi;
    endcase
  endfunction

  // Average two QPs and apply a filter offset
  function automatic dbf_index_t filter_index(qp_t qp_p, qp_t qp_q, logic signed [3:0] div2);
    logic signed [7:0] sum;
    sum = $signed({2'b0, 6'((7'(qp_p) + 7'(qp_q) + 7'd1) >> 1)}) + 8'(div2) * 8'sd2;
    if (sum < 0) return '0;
    if (sum > 51) return 6'd51;
    return sum[5:0];
  endfunction

  // Slot state
  logic                                        active_r;
  logic           [                STEP_W-1:0] step_r;
  mb_col_t                                     mb_col_r;
  mb_row_t                                     mb_row_r;
  mb_idx_t                                     mb_idx_r;
  logic                                        slice_top_r;
  logic                                        last_col_r;
  logic           [            TOP_ADDR_W-1:0] col6_r;
  dbf_mb_t                                     rec_next_r;
  mb_idx_t                                     rec_next_idx_r;
  logic                                        rec_next_valid_r;
  dbf_mb_t                                     cur_r;
  dbf_side_t                                   left_r;
  dbf_side_t                                   top_r;
  logic                                        left_on_r;
  logic                                        top_on_r;
  logic                                        inner_on_r;
  qp_t                                         qpc_cur_r;
  qp_t                                         qpc_left_r;
  qp_t                                         qpc_top_r;
  dbf_index_t     [                       5:0] index_a_r;
  dbf_index_t     [                       5:0] index_b_r;
  logic                                        drop_r;
  logic                                        overflow_r;
  logic                                        done_r;

  // Left neighbour and frame state
  logic                                        prev_valid_r;
  mb_idx_t                                     prev_idx_r;
  logic           [            TOP_ADDR_W-1:0] prev_col6_r;
  logic                                        any_mb_r;
  mb_col_t                                     last_mb_col_r;
  mb_row_t                                     last_mb_row_r;
  mb_idx_t                                     last_mb_idx_r;
  logic           [            AXI_ADDR_W-1:0] luma_base_r;
  logic           [            AXI_ADDR_W-1:0] chroma_base_r;

  // Frame-end flush state
  flush_state_e                                flush_state_r;
  logic                                        flush_pending_r;
  logic           [                       4:0] flush_count_r;
  mb_col_t                                     flush_col_r;
  logic           [            TOP_ADDR_W-1:0] flush_col6_r;
  mb_idx_t                                     flush_tile_r;
  logic                                        flush_rd_valid_r;
  logic           [                       2:0] flush_rd_row_r;

  // Storage ports
  logic                                        recon_rd_en;
  logic           [          RECON_ADDR_W-1:0] recon_rd_addr;
  dbf_row_t                                    recon_rd_data;
  logic                                        top_rd_en;
  logic           [            TOP_ADDR_W-1:0] top_rd_addr;
  dbf_row_t                                    top_rd_data;
  logic                                        top_wr_en;
  logic           [            TOP_ADDR_W-1:0] top_wr_addr;
  logic                                        side_wr_en;
  logic           [                SIDE_W-1:0] side_rd_data;
  dbf_line_addr_t                              rd_addr;
  dbf_line_t                                   rd_line;
  logic           [                       2:0] line_bs;
  logic                                        stage_valid_r;
  dbf_line_addr_t                              stage_addr_r;
  dbf_line_t                                   stage_line_r;
  logic           [                       2:0] stage_bs_r;
  dbf_index_t                                  stage_index_a_r;
  dbf_index_t                                  stage_index_b_r;
  logic                                        filt_valid;
  dbf_line_t                                   filt_line;
  logic           [$bits(dbf_line_addr_t)-1:0] filt_tag;

  // Output path
  out_kind_e                                   out_kind;
  logic           [             ROW_SEL_W-1:0] out_row;
  dbf_row_t                                    store_row;
  logic                                        push;
  logic                                        push_first;
  logic                                        push_last;
  logic           [           BURST_LEN_W-1:0] push_len;
  logic           [            AXI_ADDR_W-1:0] push_addr;
  logic           [            AXI_DATA_W-1:0] push_data;
  logic           [             ROW_SEL_W-1:0] tile_row;
  mb_idx_t                                     tile;
  logic           [          BEAT_COUNT_W-1:0] free_beats;
  logic           [           REQ_COUNT_W-1:0] free_reqs;
  logic                                        wbuf_idle;
  logic           [          BEAT_COUNT_W-1:0] need_beats;
  logic           [           REQ_COUNT_W-1:0] need_reqs;
  logic                                        slot_start;

  assign slot_start = i_s4.start && !i_s4.bubble;

  function automatic logic step_in(logic [STEP_W-1:0] step, int unsigned first, int unsigned count);
    return (32'(step) >= first) && (32'(step) < first + count);
  endfunction

  // Capture the final record for the next slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_next_valid_r <= 1'b0;
    end else if (i_rec.valid) begin
      rec_next_valid_r <= 1'b1;
    end else if (slot_start) begin
      rec_next_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rec.valid) begin
      rec_next_r     <= mb_from_rec(i_rec);
      rec_next_idx_r <= i_rec.mb_idx;
    end
  end

  // Step through the slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      step_r   <= '0;
      done_r   <= 1'b0;
    end else begin
      done_r <= active_r && (32'(step_r) == DONE_STEP);
      if (slot_start) begin
        active_r <= 1'b1;
        step_r   <= '0;
      end else if (active_r) begin
        step_r <= step_r + 1'b1;
        if (32'(step_r) == DONE_STEP) active_r <= 1'b0;
      end
    end
  end

  // Register the macroblock of the slot
  always_ff @(posedge i_clk) begin
    if (slot_start) begin
      mb_col_r    <= i_s4.mb_col;
      mb_row_r    <= i_s4.mb_row;
      mb_idx_r    <= i_s4.mb_idx;
      slice_top_r <= i_s4.slice_top;
      last_col_r  <= (i_s4.mb_col == i_cfg.mb_cols - 1'b1);
      col6_r      <= TOP_ADDR_W'(i_s4.mb_col) * TOP_ADDR_W'(TOP_ROWS);
      cur_r       <= rec_next_r;
    end
  end

  // Decide which edges are filtered
  always_ff @(posedge i_clk) begin
    left_on_r <= (mb_col_r != '0) && (i_cfg.deblock_idc != 2'd1);
    top_on_r   <= (mb_row_r != '0) && (i_cfg.deblock_idc != 2'd1) &&
        !((i_cfg.deblock_idc == 2'd2) && slice_top_r);
    inner_on_r <= (i_cfg.deblock_idc != 2'd1);
  end

  // Form indexA and indexB for each edge class, luma left, top, inner, then chroma
  always_ff @(posedge i_clk) begin
    qpc_cur_r    <= chroma_qp(cur_r.qp, i_cfg.chroma_qp_offset);
    qpc_left_r   <= chroma_qp(left_r.qp, i_cfg.chroma_qp_offset);
    qpc_top_r    <= chroma_qp(top_r.qp, i_cfg.chroma_qp_offset);
    index_a_r[0] <= filter_index(left_r.qp, cur_r.qp, i_cfg.alpha_offset_div2);
    index_a_r[1] <= filter_index(top_r.qp, cur_r.qp, i_cfg.alpha_offset_div2);
    index_a_r[2] <= filter_index(cur_r.qp, cur_r.qp, i_cfg.alpha_offset_div2);
    index_a_r[3] <= filter_index(qpc_left_r, qpc_cur_r, i_cfg.alpha_offset_div2);
    index_a_r[4] <= filter_index(qpc_top_r, qpc_cur_r, i_cfg.alpha_offset_div2);
    index_a_r[5] <= filter_index(qpc_cur_r, qpc_cur_r, i_cfg.alpha_offset_div2);
    index_b_r[0] <= filter_index(left_r.qp, cur_r.qp, i_cfg.beta_offset_div2);
    index_b_r[1] <= filter_index(top_r.qp, cur_r.qp, i_cfg.beta_offset_div2);
    index_b_r[2] <= filter_index(cur_r.qp, cur_r.qp, i_cfg.beta_offset_div2);
    index_b_r[3] <= filter_index(qpc_left_r, qpc_cur_r, i_cfg.beta_offset_div2);
    index_b_r[4] <= filter_index(qpc_top_r, qpc_cur_r, i_cfg.beta_offset_div2);
    index_b_r[5] <= filter_index(qpc_cur_r, qpc_cur_r, i_cfg.beta_offset_div2);
  end

  // Unfiltered reconstruction, bank i_bank written by S3 and the other read here
  assign recon_rd_en = active_r && step_in(step_r, 0, LOAD_ROWS);
  assign recon_rd_addr = RECON_ADDR_W'(step_r) + (i_bank ? RECON_ADDR_W'(0) : RECON_ADDR_W'(LOAD_ROWS));

  pv_ram_1r1w #(
      .WIDTH($bits(dbf_row_t)),
      .DEPTH(RECON_DEPTH)
  ) u_recon_ram (
      .i_clk(i_clk),
      .i_wr_en(i_recon_wr.valid),
      .i_wr_addr(RECON_ADDR_W'(i_recon_wr.row) + (i_bank ? RECON_ADDR_W'(LOAD_ROWS) : RECON_ADDR_W'(0))),
      .i_wr_data(i_recon_wr.pix),
      .i_rd_en(recon_rd_en),
      .i_rd_addr(recon_rd_addr),
      .o_rd_data(recon_rd_data)
  );

  // Upper rows, luma rows 12 to 15 then chroma rows 6 and 7 of each column
  always_comb begin
    top_rd_en   = 1'b0;
    top_rd_addr = '0;
    if (active_r && step_in(step_r, 0, TOP_ROWS)) begin
      top_rd_en   = 1'b1;
      top_rd_addr = col6_r + TOP_ADDR_W'(step_r);
    end else if (flush_state_r == FL_COL_READ) begin
      top_rd_en   = 1'b1;
      top_rd_addr = flush_col6_r + TOP_ADDR_W'(flush_count_r);
    end
  end

  pv_ram_1r1w #(
      .WIDTH($bits(dbf_row_t)),
      .DEPTH(TOP_DEPTH)
  ) u_top_ram (
      .i_clk    (i_clk),
      .i_wr_en  (top_wr_en),
      .i_wr_addr(top_wr_addr),
      .i_wr_data(store_row),
      .i_rd_en  (top_rd_en),
      .i_rd_addr(top_rd_addr),
      .o_rd_data(top_rd_data)
  );

  // Strength facts of the bottom blocks of each column
  assign side_wr_en = active_r && (32'(step_r) == SHIFT_STEP);

  pv_ram_1r1w #(
      .WIDTH(SIDE_W),
      .DEPTH(MAX_MB_COLS)
  ) u_side_ram (
      .i_clk    (i_clk),
      .i_wr_en  (side_wr_en),
      .i_wr_addr(COL_ADDR_W'(mb_col_r)),
      .i_wr_data(bottom_side(cur_r)),
      .i_rd_en  (active_r && (step_r == '0)),
      .i_rd_addr(COL_ADDR_W'(mb_col_r)),
      .o_rd_data(side_rd_data)
  );

  always_ff @(posedge i_clk) begin
    if (active_r && (32'(step_r) == 1)) top_r <= dbf_side_t'(side_rd_data);
  end

  // Filter line of each step, luma vertical then horizontal, then Cb and Cr
  always_comb begin
    logic [7:0] line;
    line = 8'(step_r - STEP_W'(FILTER_STEP));
    rd_addr = '0;
    if (!line[7]) begin
      rd_addr.plane    = PLANE_LUMA;
      rd_addr.vertical = !line[6];
      rd_addr.edge_num = line[5:4];
      rd_addr.pos      = line[3:0];
    end else begin
      rd_addr.plane    = line[5] ? PLANE_CR : PLANE_CB;
      rd_addr.vertical = !line[4];
      rd_addr.edge_num = {1'b0, line[3]};
      rd_addr.pos      = {1'b0, line[2:0]};
    end
  end

  pv_dbf_store u_store (
      .i_clk       (i_clk),
      .i_load_valid(active_r && step_in(step_r, 1, LOAD_ROWS)),
      .i_load_row  (ROW_SEL_W'(step_r - 1'b1)),
      .i_load_data (recon_rd_data),
      .i_top_valid (active_r && step_in(step_r, 1, TOP_ROWS)),
      .i_top_row   (3'(step_r - 1'b1)),
      .i_top_data  (top_rd_data),
      .i_shift     (active_r && (32'(step_r) == SHIFT_STEP)),
      .i_rd_addr   (rd_addr),
      .o_rd_line   (rd_line),
      .i_wr_valid  (filt_valid),
      .i_wr_addr   (dbf_line_addr_t'(filt_tag)),
      .i_wr_line   (filt_line),
      .i_out_top   (out_kind == OUT_UPPER),
      .i_out_row   (out_row),
      .o_out_data  (store_row)
  );

  // Chroma edges take the strength of the luma edge at twice their position
  pv_dbf_bs u_bs (
      .i_cur     (cur_r),
      .i_left    (left_r),
      .i_top     (top_r),
      .i_left_on (left_on_r),
      .i_top_on  (top_on_r),
      .i_inner_on(inner_on_r),
      .i_vertical(rd_addr.vertical),
      .i_edge_num((rd_addr.plane == PLANE_LUMA) ? rd_addr.edge_num : {rd_addr.edge_num[0], 1'b0}),
      .i_segment ((rd_addr.plane == PLANE_LUMA) ? rd_addr.pos[3:2] : rd_addr.pos[2:1]),
      .o_bs      (line_bs)
  );

  // Register the line with its strength and thresholds
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) stage_valid_r <= 1'b0;
    else stage_valid_r <= active_r && step_in(step_r, FILTER_STEP, FILTER_LINES);
  end

  always_ff @(posedge i_clk) begin
    int edge_class;
    edge_class = (rd_addr.edge_num != '0) ? 2 : (rd_addr.vertical ? 0 : 1);
    if (rd_addr.plane != PLANE_LUMA) edge_class = edge_class + 3;
    stage_addr_r    <= rd_addr;
    stage_line_r    <= rd_line;
    stage_bs_r      <= line_bs;
    stage_index_a_r <= index_a_r[edge_class];
    stage_index_b_r <= index_b_r[edge_class];
  end

  // Writes land five steps after the read, and lines that share samples are at least
  // eight steps apart in the order above, so no bypass is needed.
  pv_dbf_filter #(
      .TAG_W($bits(dbf_line_addr_t))
  ) u_filter (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (stage_valid_r),
      .i_chroma (stage_addr_r.plane != PLANE_LUMA),
      .i_bs     (stage_bs_r),
      .i_index_a(stage_index_a_r),
      .i_index_b(stage_index_b_r),
      .i_line   (stage_line_r),
      .i_tag    (stage_addr_r),
      .o_valid  (filt_valid),
      .o_line   (filt_line),
      .o_tag    (filt_tag)
  );

  // Check room for every write of the macroblock before the first push
  always_comb begin
    need_beats = BEAT_COUNT_W'(UPPER_BEATS) * BEAT_COUNT_W'(mb_row_r != '0);
    need_reqs  = REQ_COUNT_W'(2) * REQ_COUNT_W'(mb_row_r != '0);
    if (prev_valid_r) begin
      need_beats = need_beats + BEAT_COUNT_W'(RETIRE_BEATS);
      need_reqs  = need_reqs + REQ_COUNT_W'(2);
    end
    if (last_col_r) begin
      need_beats = need_beats + BEAT_COUNT_W'(RETIRE_BEATS);
      need_reqs  = need_reqs + REQ_COUNT_W'(2);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_r     <= 1'b0;
      overflow_r <= 1'b0;
    end else begin
      overflow_r <= 1'b0;
      if (active_r && (32'(step_r) == CHECK_STEP)) begin
        drop_r     <= (free_beats < need_beats) || (free_reqs < need_reqs);
        overflow_r <= (free_beats < need_beats) || (free_reqs < need_reqs);
      end else if (!active_r) begin
        drop_r <= 1'b0;
      end
    end
  end

  // Select the output operation of this cycle
  always_comb begin
    out_kind = OUT_NONE;
    out_row  = '0;
    tile     = prev_idx_r;
    if (active_r && step_in(step_r, RETIRE_STEP, LOAD_ROWS) && prev_valid_r) begin
      out_kind = OUT_RETIRE;
      out_row  = ROW_SEL_W'(step_r - STEP_W'(RETIRE_STEP));
    end else if (active_r && step_in(step_r, UPPER_STEP, TOP_ROWS) && (mb_row_r != '0)) begin
      out_kind = OUT_UPPER;
      out_row  = ROW_SEL_W'(step_r - STEP_W'(UPPER_STEP));
      tile     = mb_idx_r - TILE_W'(i_cfg.mb_cols);
    end else if (active_r && step_in(step_r, ROW_END_STEP, LOAD_ROWS) && last_col_r) begin
      out_kind = OUT_RETIRE;
      out_row  = ROW_SEL_W'(step_r - STEP_W'(ROW_END_STEP));
    end else if (flush_state_r == FL_RETIRE) begin
      out_kind = OUT_RETIRE;
      out_row  = flush_count_r;
    end else if (flush_rd_valid_r) begin
      out_kind = OUT_FLUSH;
      out_row  = ROW_SEL_W'(flush_rd_row_r);
      tile     = flush_tile_r;
    end
  end

  // Form the beat, its burst and the upper-row write
  always_comb begin
    push = 1'b0;
    push_first = 1'b0;
    push_last = 1'b0;
    push_len = '0;
    tile_row = out_row;
    top_wr_en = 1'b0;
    top_wr_addr = prev_col6_r + ((out_row < ROW_SEL_W'(16)) ? TOP_ADDR_W'(out_row - ROW_SEL_W'(12)) :
                                 TOP_ADDR_W'(out_row - ROW_SEL_W'(18)));
    push_data = (out_kind == OUT_FLUSH) ? top_rd_data : store_row;
    case (out_kind)
      OUT_RETIRE: begin
        push       = (out_row <= ROW_SEL_W'(12)) || ((out_row >= ROW_SEL_W'(16)) && (out_row <= ROW_SEL_W'(22)));
        push_first = (out_row == ROW_SEL_W'(0)) || (out_row == ROW_SEL_W'(16));
        push_last = (out_row == ROW_SEL_W'(12)) || (out_row == ROW_SEL_W'(22));
        push_len = (out_row < ROW_SEL_W'(16)) ? BURST_LEN_W'(12) : BURST_LEN_W'(6);
        top_wr_en  = ((out_row >= ROW_SEL_W'(12)) && (out_row <= ROW_SEL_W'(15))) || (out_row >= ROW_SEL_W'(22));
      end
      OUT_UPPER, OUT_FLUSH: begin
        push = (out_row != ROW_SEL_W'(0)) && (out_row != ROW_SEL_W'(4));
        push_first = (out_row == ROW_SEL_W'(1)) || (out_row == ROW_SEL_W'(5));
        push_last = (out_row == ROW_SEL_W'(3)) || (out_row == ROW_SEL_W'(5));
        push_len = (out_row < ROW_SEL_W'(4)) ? BURST_LEN_W'(2) : BURST_LEN_W'(0);
        tile_row = (out_row < ROW_SEL_W'(4)) ? out_row + ROW_SEL_W'(12) : out_row + ROW_SEL_W'(18);
      end
      default: ;
    endcase
    if (drop_r) push = 1'b0;
  end

  // Tiles are 256 bytes of luma and 128 bytes of chroma, so the offsets are concatenations
  always_comb begin
    if (tile_row < ROW_SEL_W'(16)) begin
      push_addr = luma_base_r + AXI_ADDR_W'({tile, tile_row[3:0], 4'b0});
    end else begin
      push_addr = chroma_base_r + AXI_ADDR_W'({tile, tile_row[2:0], 4'b0});
    end
  end

  pv_dbf_wbuf #(
      .BEAT_DEPTH(BEAT_DEPTH),
      .REQ_DEPTH (REQ_DEPTH)
  ) u_wbuf (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (push),
      .i_push_first(push_first),
      .i_push_last (push_last),
      .i_push_addr (push_addr),
      .i_push_len  (push_len),
      .i_push_data (push_data),
      .o_free_beats(free_beats),
      .o_free_reqs (free_reqs),
      .o_req       (o_rec_req),
      .i_req_ready (i_rec_ready),
      .o_beat      (o_rec_beat),
      .i_beat_ready(i_rec_beat_ready),
      .i_rsp       (i_rec_rsp),
      .o_idle      (wbuf_idle)
  );

  // Reconstruction buffer of the frame
  always_ff @(posedge i_clk) begin
    case (i_frame.rec_buf)
      2'd1: luma_base_r <= i_cfg.rec_base1;
      2'd2: luma_base_r <= i_cfg.rec_base2;
      default: luma_base_r <= i_cfg.rec_base0;
    endcase
    chroma_base_r <= luma_base_r + AXI_ADDR_W'({TILE_W'(i_cfg.mb_cols) * TILE_W'(i_cfg.mb_rows), 8'b0});
  end

  // Left neighbour and frame progress
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_valid_r <= 1'b0;
      any_mb_r     <= 1'b0;
    end else if (i_frame_start) begin
      prev_valid_r <= 1'b0;
      any_mb_r     <= 1'b0;
    end else begin
      if (slot_start) any_mb_r <= 1'b1;
      if (active_r && (32'(step_r) == SHIFT_STEP)) prev_valid_r <= 1'b1;
      if (active_r && (32'(step_r) == DONE_STEP) && last_col_r) prev_valid_r <= 1'b0;
      if ((flush_state_r == FL_RETIRE) && (flush_count_r == 5'(LOAD_ROWS - 1)))
        prev_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (slot_start) begin
      last_mb_col_r <= i_s4.mb_col;
      last_mb_row_r <= i_s4.mb_row;
      last_mb_idx_r <= i_s4.mb_idx;
    end
    if (active_r && (32'(step_r) == SHIFT_STEP)) begin
      prev_idx_r  <= mb_idx_r;
      prev_col6_r <= col6_r;
      left_r      <= right_side(cur_r);
    end
  end

  // Flush the rows still held at frame end
  logic flush_room;
  logic flush_skip;

  assign flush_room = (free_beats >= BEAT_COUNT_W'(UPPER_BEATS)) && (free_reqs >= REQ_COUNT_W'(2));
  assign flush_skip = (flush_col_r > last_mb_col_r) && (last_mb_row_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_state_r    <= FL_IDLE;
      flush_pending_r  <= 1'b0;
      flush_count_r    <= '0;
      flush_rd_valid_r <= 1'b0;
    end else begin
      flush_rd_valid_r <= (flush_state_r == FL_COL_READ);
      if (i_frame_end) flush_pending_r <= 1'b1;
      case (flush_state_r)
        FL_IDLE: begin
          if (flush_pending_r && !active_r) begin
            flush_pending_r <= 1'b0;
            flush_col_r     <= '0;
            flush_col6_r    <= '0;
            flush_tile_r    <= last_mb_idx_r - TILE_W'(last_mb_col_r);
            if (!any_mb_r) flush_state_r <= FL_IDLE;
            else if (prev_valid_r) flush_state_r <= FL_RETIRE_WAIT;
            else flush_state_r <= FL_COL_WAIT;
          end
        end
        FL_RETIRE_WAIT: begin
          flush_count_r <= '0;
          if ((free_beats >= BEAT_COUNT_W'(RETIRE_BEATS)) && (free_reqs >= REQ_COUNT_W'(2))) begin
            flush_state_r <= FL_RETIRE;
          end
        end
        FL_RETIRE: begin
          flush_count_r <= flush_count_r + 1'b1;
          if (flush_count_r == 5'(LOAD_ROWS - 1)) flush_state_r <= FL_COL_WAIT;
        end
        FL_COL_WAIT: begin
          flush_count_r <= '0;
          if (flush_col_r == i_cfg.mb_cols) flush_state_r <= FL_IDLE;
          else if (flush_skip) flush_state_r <= FL_COL_NEXT;
          else if (flush_room) flush_state_r <= FL_COL_READ;
        end
        FL_COL_READ: begin
          flush_count_r  <= flush_count_r + 1'b1;
          flush_rd_row_r <= 3'(flush_count_r);
          if (flush_count_r == 5'(TOP_ROWS - 1)) flush_state_r <= FL_COL_NEXT;
        end
        FL_COL_NEXT: begin
          flush_col_r <= flush_col_r + 1'b1;
          flush_col6_r <= flush_col6_r + TOP_ADDR_W'(TOP_ROWS);
          flush_tile_r  <= flush_tile_r + 1'b1 -
              ((flush_col_r == last_mb_col_r) ? TILE_W'(i_cfg.mb_cols) : '0);
          flush_state_r <= FL_COL_WAIT;
        end
        default: flush_state_r <= FL_IDLE;
      endcase
    end
  end

  assign o_rec_overflow = overflow_r;
  assign o_rec_idle = wbuf_idle && !active_r && !flush_pending_r && !i_frame_end &&
      (flush_state_r == FL_IDLE);
  assign o_done = done_r;

`ifndef SYNTHESIS
  property p_done_in_time;
    @(posedge i_clk) disable iff (!i_rst_n) o_done |-> 32'(i_slot_cycle) == DONE_CYCLE;
  endproperty
  assert property (p_done_in_time);

  property p_done_budget;
    @(posedge i_clk) disable iff (!i_rst_n) o_done |-> 32'(i_slot_cycle) < STAGE_DONE_CYCLE;
  endproperty
  assert property (p_done_budget);

  property p_finished_before_start;
    @(posedge i_clk) disable iff (!i_rst_n) i_s4.start |-> !active_r;
  endproperty
  assert property (p_finished_before_start);

  property p_record_matches;
    @(posedge i_clk) disable iff (!i_rst_n)
      slot_start |-> rec_next_valid_r && (rec_next_idx_r == i_s4.mb_idx);
  endproperty
  assert property (p_record_matches);

  property p_frame_end_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_frame_end |-> !active_r;
  endproperty
  assert property (p_frame_end_idle);

  property p_frame_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_frame_start |-> o_rec_idle;
  endproperty
  assert property (p_frame_start_idle);

  property p_flush_not_in_slot;
    @(posedge i_clk) disable iff (!i_rst_n) active_r |-> (flush_state_r == FL_IDLE) || (flush_state_r == FL_RETIRE_WAIT) || (flush_state_r == FL_COL_WAIT);
  endproperty
  assert property (p_flush_not_in_slot);
`endif

endmodule
