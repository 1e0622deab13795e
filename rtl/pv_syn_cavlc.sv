// CAVLC residual coder
module pv_syn_cavlc
  import pv_pkg::*;
  import pv_syn_tables_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_start,
    input  logic                   i_intra16,
    input  logic [ 5:0]            i_cbp,
    input  logic                   i_left_avail,
    input  logic [ 3:0][ 4:0]      i_left_tc_luma,
    input  logic [ 1:0][ 1:0][4:0] i_left_tc_chroma,
    input  logic                   i_up_avail,
    input  logic [ 3:0][ 4:0]      i_up_tc_luma,
    input  logic [ 1:0][ 1:0][4:0] i_up_tc_chroma,
    output logic                   o_rd_en,
    output logic [ 4:0]            o_rd_entry,
    input  logic [15:0][15:0]      i_rd_data,
    output logic                   o_code_valid,
    output logic [ 5:0]            o_code_len,
    output logic [32:0]            o_code_value,
    input  logic                   i_code_ready,
    output logic                   o_busy,
    output logic [15:0][ 4:0]      o_tc_luma,
    output logic [ 1:0][ 3:0][4:0] o_tc_chroma
);

  localparam int unsigned NUM_JOBS = 27;
  localparam logic [4:0] JOB_LUMA_DC = 5'd0;
  localparam logic [4:0] JOB_CHROMA_DC = 5'd17;
  localparam logic [4:0] JOB_CHROMA_AC = 5'd19;

  typedef enum logic [2:0] {
    ANA_IDLE,
    ANA_READ,
    ANA_WAIT,
    ANA_SCAN,
    ANA_HOLD
  } ana_state_e;

  typedef enum logic [2:0] {
    EMI_IDLE,
    EMI_TOKEN,
    EMI_LEVEL,
    EMI_ZEROS,
    EMI_RUN
  } emi_state_e;

  // Analysis
  ana_state_e                   ana_state_r;
  logic       [ 4:0]            job_r;
  logic       [ 3:0]            pos_r;
  logic       [ 3:0]            pos_end_r;
  logic       [15:0][15:0]      levels_r;
  logic       [ 4:0]            a_total_r;
  logic       [ 1:0]            a_ones_r;
  logic                         a_ones_open_r;
  logic       [ 3:0]            a_run_r;
  logic       [ 4:0]            a_zeros_r;
  logic       [15:0][15:0]      a_level_r;
  logic       [15:0][ 3:0]      a_runs_r;
  logic       [15:0][ 4:0]      tc_luma_r;
  logic       [ 1:0][ 3:0][4:0] tc_chroma_r;

  // Emission
  emi_state_e                   emi_state_r;
  logic       [ 4:0]            e_total_r;
  logic       [ 1:0]            e_ones_r;
  logic       [ 4:0]            e_zeros_r;
  logic       [ 4:0]            e_max_r;
  logic       [ 2:0]            e_table_r;
  logic       [15:0][15:0]      e_level_r;
  logic       [15:0][ 3:0]      e_runs_r;
  logic       [ 4:0]            e_index_r;
  logic       [ 2:0]            e_suffix_r;
  logic       [ 3:0]            e_left_r;

  // Job decode
  logic                         job_coded;
  logic       [ 4:0]            job_entry;
  logic       [ 3:0]            job_first_pos;
  logic       [ 3:0]            job_last_pos;
  logic       [ 4:0]            job_max;
  logic       [ 3:0]            job_raster;
  logic                         job_is_luma;
  logic                         job_is_chroma_ac;
  logic                         job_comp;
  logic       [ 1:0]            job_blk;
  logic       [15:0]            scan_level;
  logic                         scan_nonzero;
  logic                         scan_one;
  logic                         scan_last;
  logic                         transfer;
  logic       [ 5:0]            nc;
  logic       [ 2:0]            table_sel;

  always_comb begin
    logic [3:0] blk_idx;
    blk_idx = 4'(job_r - 5'd1);
    job_is_luma = (job_r < JOB_CHROMA_DC);
    job_is_chroma_ac = (job_r >= JOB_CHROMA_AC);
    job_comp = job_is_chroma_ac ? (job_r >= 5'd23) : (job_r == 5'd18);
    job_blk = 2'(job_r - JOB_CHROMA_AC);
    job_raster = (job_r == JOB_LUMA_DC) ? 4'd0 : {blk_idx[3], blk_idx[1], blk_idx[2], blk_idx[0]};
    job_entry = (job_r == JOB_LUMA_DC) ? 5'd16 : job_is_luma ? {1'b0, job_raster} : job_r;
    job_coded = 1'b0;
    job_first_pos = 4'd0;
    job_last_pos = 4'd15;
    job_max = 5'd16;
    if (job_r == JOB_LUMA_DC) begin
      job_coded = i_intra16;
    end else if (job_is_luma) begin
      job_coded = i_cbp[{1'b0, blk_idx[3:2]}];
      if (i_intra16) begin
        job_first_pos = 4'd1;
        job_max = 5'd15;
      end
    end else if (!job_is_chroma_ac) begin
      job_coded = (i_cbp[5:4] != 2'd0);
      job_last_pos = 4'd3;
      job_max = 5'd4;
    end else begin
      job_coded = (i_cbp[5:4] == 2'd2);
      job_first_pos = 4'd1;
      job_max = 5'd15;
    end
  end

  // Neighbour counts for the coeff_token table
  always_comb begin
    logic       avail_a;
    logic       avail_b;
    logic [4:0] count_a;
    logic [4:0] count_b;
    logic [5:0] sum;
    logic [1:0] x;
    logic [1:0] y;
    x = job_raster[1:0];
    y = job_raster[3:2];
    if (job_is_chroma_ac) begin
      x = {1'b0, job_blk[0]};
      y = {1'b0, job_blk[1]};
      avail_a = x[0] || i_left_avail;
      avail_b = y[0] || i_up_avail;
      count_a = x[0] ? tc_chroma_r[job_comp][{job_blk[1], 1'b0}] : i_left_tc_chroma[job_comp][y[0]];
      count_b = y[0] ? tc_chroma_r[job_comp][{1'b0, job_blk[0]}] : i_up_tc_chroma[job_comp][x[0]];
    end else begin
      avail_a = (x != 2'd0) || i_left_avail;
      avail_b = (y != 2'd0) || i_up_avail;
      count_a = (x != 2'd0) ? tc_luma_r[job_raster-4'd1] : i_left_tc_luma[y];
      count_b = (y != 2'd0) ? tc_luma_r[job_raster-4'd4] : i_up_tc_luma[x];
    end
    sum = 6'(count_a) + 6'(count_b) + 6'd1;
    if (avail_a && avail_b) nc = sum >> 1;
    else if (avail_a) nc = 6'(count_a);
    else if (avail_b) nc = 6'(count_b);
    else nc = '0;
    if (!job_is_luma && !job_is_chroma_ac) table_sel = 3'd4;
    else if (nc < 6'd2) table_sel = 3'd0;
    else if (nc < 6'd4) table_sel = 3'd1;
    else if (nc < 6'd8) table_sel = 3'd2;
    else table_sel = 3'd3;
  end

  // Scan from the highest position down
  assign scan_level = levels_r[pos_r];
  assign scan_nonzero = (scan_level != '0);
  assign scan_one = (scan_level == 16'd1) || (scan_level == 16'hFFFF);
  assign scan_last = (pos_r == pos_end_r);
  assign transfer = (ana_state_r == ANA_HOLD) && (emi_state_r == EMI_IDLE);

  assign o_rd_en = (ana_state_r == ANA_READ);
  assign o_rd_entry = job_entry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ana_state_r <= ANA_IDLE;
      job_r <= '0;
    end else begin
      case (ana_state_r)
        ANA_IDLE: begin
          if (i_start) begin
            job_r <= '0;
            ana_state_r <= ANA_READ;
          end
        end
        ANA_READ: begin
          if (!job_coded) begin
            if (job_r == 5'(NUM_JOBS - 1)) ana_state_r <= ANA_IDLE;
            else job_r <= job_r + 5'd1;
          end else begin
            ana_state_r <= ANA_WAIT;
          end
        end
        ANA_WAIT: ana_state_r <= ANA_SCAN;
        ANA_SCAN: if (scan_last) ana_state_r <= ANA_HOLD;
        ANA_HOLD: begin
          if (transfer) begin
            if (job_r == 5'(NUM_JOBS - 1)) begin
              ana_state_r <= ANA_IDLE;
            end else begin
              job_r <= job_r + 5'd1;
              ana_state_r <= ANA_READ;
            end
          end
        end
        default:  ana_state_r <= ANA_IDLE;
      endcase
    end
  end

  // Collect levels, runs and counts
  always_ff @(posedge i_clk) begin
    if (ana_state_r == ANA_WAIT) begin
      levels_r <= i_rd_data;
      pos_r <= job_last_pos;
      pos_end_r <= job_first_pos;
      a_total_r <= '0;
      a_ones_r <= '0;
      a_ones_open_r <= 1'b1;
      a_run_r <= '0;
      a_zeros_r <= '0;
    end else if (ana_state_r == ANA_SCAN) begin
      if (!scan_last) pos_r <= pos_r - 4'd1;
      if (scan_nonzero) begin
        a_level_r[a_total_r[3:0]] <= scan_level;
        if (a_total_r != '0) a_runs_r[a_total_r[3:0]-4'd1] <= a_run_r;
        a_total_r <= a_total_r + 5'd1;
        a_run_r   <= '0;
        if (a_ones_open_r && scan_one && a_ones_r != 2'd3) a_ones_r <= a_ones_r + 2'd1;
        else a_ones_open_r <= 1'b0;
      end else if (a_total_r != '0) begin
        a_run_r   <= a_run_r + 4'd1;
        a_zeros_r <= a_zeros_r + 5'd1;
      end
    end
  end

  // Per-block coefficient counts for nC
  always_ff @(posedge i_clk) begin
    if (ana_state_r == ANA_IDLE && i_start) begin
      tc_luma_r   <= '0;
      tc_chroma_r <= '0;
    end else if (transfer) begin
      if (job_is_chroma_ac) tc_chroma_r[job_comp][job_blk] <= a_total_r;
      else if (job_is_luma && job_r != JOB_LUMA_DC) tc_luma_r[job_raster] <= a_total_r;
    end
  end

  assign o_tc_luma   = tc_luma_r;
  assign o_tc_chroma = tc_chroma_r;

  // Code of the current level
  logic [15:0] level_cur;
  logic [15:0] level_abs;
  logic [12:0] level_code;
  logic [ 4:0] prefix;
  logic [ 3:0] suffix_len;
  logic [11:0] suffix;
  logic [ 2:0] suffix_next;
  logic [12:0] escape_base;

  always_comb begin
    level_cur  = e_level_r[e_index_r[3:0]];
    level_abs  = level_cur[15] ? -level_cur : level_cur;
    level_code = level_cur[15] ? 13'(2 * level_abs - 1) : 13'(2 * level_abs - 2);
    if (e_index_r == 5'(e_ones_r) && e_ones_r != 2'd3) level_code = level_code - 13'd2;
    escape_base = 13'd15 << e_suffix_r;
    prefix = '0;
    suffix_len = '0;
    suffix = '0;
    if (e_suffix_r == '0) begin
      if (level_code < 13'd14) begin
        prefix = 5'(level_code);
      end else if (level_code < 13'd30) begin
        prefix = 5'd14;
        suffix_len = 4'd4;
        suffix = 12'(level_code - 13'd14);
      end else begin
        prefix = 5'd15;
        suffix_len = 4'd12;
        suffix = 12'(level_code - 13'd30);
      end
    end else if (level_code < escape_base) begin
      prefix = 5'(level_code >> e_suffix_r);
      suffix_len = {1'b0, e_suffix_r};
      suffix = 12'(level_code & ((13'd1 << e_suffix_r) - 13'd1));
    end else begin
      prefix = 5'd15;
      suffix_len = 4'd12;
      suffix = 12'(level_code - escape_base);
    end

    // Adapt the suffix length for the next level
    suffix_next = (e_suffix_r == '0) ? 3'd1 : e_suffix_r;
    if (level_abs > (16'd3 << (suffix_next - 3'd1)) && suffix_next < 3'd6) begin
      suffix_next = suffix_next + 3'd1;
    end
  end

  // Codes of the emission states
  vlc_t       token_vlc;
  vlc_t       zeros_vlc;
  vlc_t       run_vlc;
  vlc_t       run2_vlc;
  logic [2:0] ones_signs;
  logic [3:0] left_after;
  logic       second_run;

  always_comb begin
    token_vlc = coeff_token(e_table_r, e_total_r, e_ones_r);
    zeros_vlc = total_zeros(e_max_r == 5'd4, e_total_r[3:0], e_zeros_r[3:0]);
    ones_signs = {e_level_r[0][15], e_level_r[1][15], e_level_r[2][15]};
    run_vlc = run_before(e_left_r, e_runs_r[e_index_r[3:0]]);
    left_after = e_left_r - e_runs_r[e_index_r[3:0]];
    second_run = (e_index_r + 5'd2 < e_total_r) && (left_after != '0);
    run2_vlc = run_before(left_after, e_runs_r[e_index_r[3:0]+4'd1]);
  end

  always_comb begin
    o_code_valid = 1'b0;
    o_code_len   = '0;
    o_code_value = '0;
    case (emi_state_r)
      EMI_TOKEN: begin
        o_code_valid = 1'b1;
        o_code_len   = 6'(token_vlc.len) + 6'(e_ones_r);
        o_code_value = (33'(token_vlc.code) << e_ones_r) | 33'(ones_signs >> (3 - e_ones_r));
      end
      EMI_LEVEL: begin
        o_code_valid = 1'b1;
        o_code_len   = 6'(prefix) + 6'd1 + 6'(suffix_len);
        o_code_value = (33'd1 << suffix_len) | 33'(suffix);
      end
      EMI_ZEROS: begin
        o_code_valid = 1'b1;
        o_code_len   = 6'(zeros_vlc.len);
        o_code_value = 33'(zeros_vlc.code);
      end
      EMI_RUN: begin
        o_code_valid = 1'b1;
        if (second_run) begin
          o_code_len   = 6'(run_vlc.len) + 6'(run2_vlc.len);
          o_code_value = (33'(run_vlc.code) << run2_vlc.len) | 33'(run2_vlc.code);
        end else begin
          o_code_len   = 6'(run_vlc.len);
          o_code_value = 33'(run_vlc.code);
        end
      end
      default: ;
    endcase
  end

  // Emission sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      emi_state_r <= EMI_IDLE;
    end else begin
      case (emi_state_r)
        EMI_IDLE: if (transfer) emi_state_r <= EMI_TOKEN;
        EMI_TOKEN: begin
          if (i_code_ready) begin
            if (e_total_r == '0) emi_state_r <= EMI_IDLE;
            else if (e_ones_r != e_total_r[1:0] || e_total_r > 5'd3) emi_state_r <= EMI_LEVEL;
            else if (e_total_r != e_max_r) emi_state_r <= EMI_ZEROS;
            else emi_state_r <= EMI_IDLE;
          end
        end
        EMI_LEVEL: begin
          if (i_code_ready && e_index_r + 5'd1 == e_total_r) begin
            emi_state_r <= (e_total_r != e_max_r) ? EMI_ZEROS : EMI_IDLE;
          end
        end
        EMI_ZEROS: begin
          if (i_code_ready) begin
            emi_state_r <= (e_zeros_r != '0 && e_total_r > 5'd1) ? EMI_RUN : EMI_IDLE;
          end
        end
        EMI_RUN: begin
          if (i_code_ready) begin
            if (second_run) begin
              if (e_index_r + 5'd3 >= e_total_r || left_after == e_runs_r[e_index_r[3:0]+4'd1]) begin
                emi_state_r <= EMI_IDLE;
              end
            end else begin
              emi_state_r <= EMI_IDLE;
            end
          end
        end
        default:  emi_state_r <= EMI_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (transfer) begin
      e_total_r <= a_total_r;
      e_ones_r <= a_ones_r;
      e_zeros_r <= a_zeros_r;
      e_max_r <= job_max;
      e_table_r <= table_sel;
      e_level_r <= a_level_r;
      e_runs_r <= a_runs_r;
      e_index_r <= 5'(a_ones_r);
      e_suffix_r <= (a_total_r > 5'd10 && a_ones_r != 2'd3) ? 3'd1 : 3'd0;
    end else begin
      case (emi_state_r)
        EMI_LEVEL: begin
          if (i_code_ready) begin
            e_index_r  <= e_index_r + 5'd1;
            e_suffix_r <= suffix_next;
          end
        end
        EMI_ZEROS: begin
          e_index_r <= '0;
          e_left_r  <= e_zeros_r[3:0];
        end
        EMI_RUN: begin
          if (i_code_ready) begin
            e_index_r <= e_index_r + 5'd2;
            e_left_r  <= left_after - e_runs_r[e_index_r[3:0]+4'd1];
          end
        end
        default: ;
      endcase
    end
  end

  assign o_busy = (ana_state_r != ANA_IDLE) || (emi_state_r != EMI_IDLE);

`ifndef SYNTHESIS
  // Scan and emission checks
  property p_total_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) (emi_state_r != EMI_IDLE) |-> (e_total_r <= e_max_r);
  endproperty
  assert property (p_total_bounded);

  property p_code_fits;
    @(posedge i_clk) disable iff (!i_rst_n) o_code_valid |-> (o_code_len != '0 && o_code_len <= 6'd32);
  endproperty
  assert property (p_code_fits);
`endif

endmodule
