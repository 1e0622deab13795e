// CABAC coder testbench
`timescale 1ns / 1ps
module tb_cabac;
  import pv_pkg::*;
  import pv_cabac_pkg::*;

  localparam int unsigned RING_BASE = 32'h0002_0000;
  localparam int unsigned RING_SIZE = 16384;
  localparam int unsigned MAX_TOKENS = 131072;
  localparam int unsigned MAX_NALS = 256;
  localparam int unsigned MAX_PAUSES = 64;
  localparam int unsigned WATCHDOG = 1_000_000;
  localparam int unsigned GAP_PERCENT = 40;
  localparam int unsigned SLOW_FROM = 30_000;
  localparam int unsigned SLOW_TO = 45_000;

  // Stop short of a full token FIFO, as pv_syn's schedule does, so no run ends in an overflow abandon
  localparam int unsigned FIFO_LIMIT = 30_000;

  logic               clk = 1'b0;
  logic               rst_n;
  pv_cfg_t            cfg;
  logic               enable;
  pv_token_t          tok;
  pv_wr_req_t         bs_req;
  logic               bs_ready;
  pv_wr_beat_t        bs_beat;
  logic               bs_beat_ready;
  pv_wr_rsp_t         bs_rsp;
  logic        [31:0] rdptr;
  logic        [31:0] wrptr;
  logic               row_done;
  logic               frame_done;
  logic               abort;

  always #1 clk = !clk;

  pv_cabac u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_enable       (enable),
      .i_tok          (tok),
      .o_bs_req       (bs_req),
      .i_bs_ready     (bs_ready),
      .o_bs_beat      (bs_beat),
      .i_bs_beat_ready(bs_beat_ready),
      .i_bs_rsp       (bs_rsp),
      .i_ring_rdptr   (rdptr),
      .o_ring_wrptr   (wrptr),
      .o_row_done     (row_done),
      .o_frame_done   (frame_done),
      .o_abort        (abort)
  );

  // Stimulus and expected NAL units from the model
  logic  [ 3:0] tok_kind          [MAX_TOKENS];
  logic  [ 5:0] tok_nbits         [MAX_TOKENS];
  logic  [31:0] tok_value         [MAX_TOKENS];
  logic  [ 7:0] tok_aux           [MAX_TOKENS];
  int           num_tokens;
  int           nal_len           [  MAX_NALS];
  byte          nal_data          [  MAX_NALS] [];
  int           num_nals;
  int           model_bins;

  // Directed pictures
  int           directed_start    [MAX_PAUSES];
  int           directed_paused   [MAX_PAUSES];
  int           directed_pause    [MAX_PAUSES];
  int           num_directed;
  int           plain_tokens;

  // Run state
  byte          mem               [ RING_SIZE];
  int           cycle;
  int           errors;
  int           next_token;
  int           exp_idx;
  int           bursts;
  int           aborts;
  logic  [31:0] seen_wrptr;
  string        builddir;
  int           trace_fd;
  logic         burst_mode;

  // Bin rate
  int           bin_count;
  int           work_cycles;
  int           work_bins;
  int           stall_cycles;
  int           stall_fast;
  int           folds;
  int           level_starts;
  int           same_context;
  int           init_start;
  int           init_max;
  int           held_cycles;
  int           held_slow;
  int           held_slow_element;
  int           tokens_taken;
  int           tokens_at_slow;
  logic  [31:0] aw_addr_q         [         $];
  int           aw_len_q          [         $];
  int           b_due_q           [         $];
  int           beat_idx;

  // Coder cycles without a token while the token FIFO holds some
  int           directed_idx;
  int           directed_resume;
  logic         directed_hold;
  int           starved_cycles;
  int           starved_directed;
  int           starved_picture;
  int           starved_max;
  int           starved_max_pause;
  int           directed_bins;
  int           directed_work;
  int           directed_pictures;

  // Clamp every address before the read, because the settle pass before reset runs on random
  // state and Verilator may read the array before it applies a guard around the read
  function automatic int token_address(int index);
    return index >= 0 && index < MAX_TOKENS ? index : 0;
  endfunction

  function automatic int nal_address(int index);
    return index >= 0 && index < MAX_NALS ? index : 0;
  endfunction

  function automatic int pause_address(int index);
    return index >= 0 && index < MAX_PAUSES ? index : 0;
  endfunction

  function automatic int hex_nibble(byte c);
    if (c >= "0" && c <= "9") return int'(c - "0");
    return int'(c - "a") + 10;
  endfunction

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $finish;
  endtask

  task automatic load_files();
    int fd;
    int code;
    int kind;
    int nbits;
    int value;
    int aux;
    int len;
    string hex;
    fd = $fopen({builddir, "/tokens.txt"}, "r");
    if (fd == 0) fail("cannot open tokens.txt");
    num_tokens = 0;
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%h %h %h %h\n", kind, nbits, value, aux);
      if (code != 4) break;
      if (num_tokens >= MAX_TOKENS) begin
        fail("more tokens than MAX_TOKENS");
        break;
      end
      tok_kind[num_tokens]  = 4'(kind);
      tok_nbits[num_tokens] = 6'(nbits);
      tok_value[num_tokens] = 32'(value);
      tok_aux[num_tokens]   = 8'(aux);
      num_tokens++;
    end
    $fclose(fd);
    fd = $fopen({builddir, "/nals.txt"}, "r");
    if (fd == 0) fail("cannot open nals.txt");
    num_nals = 0;
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%d %s\n", len, hex);
      if (code != 2) break;
      if (num_nals >= MAX_NALS) begin
        fail("more NAL units than MAX_NALS");
        break;
      end
      nal_len[num_nals]  = len;
      nal_data[num_nals] = new[len];
      for (int i = 0; i < len; i++) begin
        nal_data[num_nals][i] = byte'(hex_nibble(hex[2*i]) * 16 + hex_nibble(hex[2*i+1]));
      end
      num_nals++;
    end
    $fclose(fd);
    fd = $fopen({builddir, "/bins.txt"}, "r");
    if (fd == 0) fail("cannot open bins.txt");
    code = $fscanf(fd, "%d\n", model_bins);
    $fclose(fd);
    fd = $fopen({builddir, "/directed.txt"}, "r");
    if (fd == 0) fail("cannot open directed.txt");
    num_directed = 0;
    while (!$feof(
        fd
    ) && num_directed < MAX_PAUSES) begin
      code = $fscanf(
          fd,
          "%d %d %d\n",
          directed_start[num_directed],
          directed_paused[num_directed],
          directed_pause[num_directed]
      );
      if (code != 3) break;
      num_directed++;
    end
    if (!$feof(fd)) fail("more directed pictures than MAX_PAUSES");
    $fclose(fd);
    plain_tokens = (num_directed != 0) ? directed_start[0] : num_tokens;
    if (num_tokens == 0 || num_nals == 0) fail("empty stimulus");
    $display("tb_cabac: %0d tokens, %0d NAL units, %0d bins in the model", num_tokens, num_nals,
             model_bins);
  endtask

  // Compare one committed NAL unit with the next expected one
  task automatic check_commit(int start, int len);
    if (exp_idx >= num_nals) begin
      $display("tb_cabac: cycle %0d unexpected NAL unit of %0d bytes", cycle, len);
      errors++;
      return;
    end
    if (nal_len[nal_address(exp_idx)] != len) begin
      $display("tb_cabac: cycle %0d NAL %0d has %0d bytes, model %0d", cycle, exp_idx, len,
               nal_len[nal_address(exp_idx)]);
      errors++;
    end else begin
      for (int i = 0; i < len; i++) begin
        if (mem[(start+i)%RING_SIZE] != nal_data[nal_address(exp_idx)][i]) begin
          $display("tb_cabac: cycle %0d NAL %0d byte %0d is %h, model %h", cycle, exp_idx, i,
                   mem[(start+i)%RING_SIZE], nal_data[nal_address(exp_idx)][i]);
          errors++;
          break;
        end
      end
    end
    exp_idx++;
    if (exp_idx % 4 == 0) $display("tb_cabac: cycle %0d, %0d NAL units checked", cycle, exp_idx);
  endtask

  // Reset and run
  initial begin
    if (!$value$plusargs("builddir=%s", builddir)) builddir = ".";
    cycle = 0;
    errors = 0;
    exp_idx = 0;
    bursts = 0;
    aborts = 0;
    bin_count = 0;
    work_cycles = 0;
    work_bins = 0;
    stall_cycles = 0;
    stall_fast = 0;
    folds = 0;
    level_starts = 0;
    same_context = 0;
    init_max = 0;
    init_start = -1;
    held_cycles = 0;
    held_slow = 0;
    held_slow_element = 0;
    tokens_taken = 0;
    tokens_at_slow = -1;
    starved_cycles = 0;
    starved_directed = 0;
    starved_picture = 0;
    starved_max = 0;
    starved_max_pause = -1;
    directed_bins = 0;
    directed_work = 0;
    directed_pictures = 0;
    load_files();
    trace_fd = $fopen({builddir, "/coder_out.txt"}, "w");
    cfg = '0;
    cfg.ring_base = RING_BASE;
    cfg.ring_size = RING_SIZE;
    rst_n = 1'b0;
    enable = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    enable <= 1'b1;
    $display("tb_cabac: reset released, driving tokens");
  end

  // Tokens with random gaps in the first half, back to back in the second
  assign burst_mode = (next_token >= plain_tokens / 2);

  // Start each directed picture on an empty token FIFO and pause before its paused token
  always_comb begin
    directed_hold = 1'b0;
    if (directed_idx < num_directed) begin
      int index;
      index = pause_address(directed_idx);
      if (next_token == directed_start[index] && (u_dut.fifo_count != 0 || tok.valid)) begin
        directed_hold = 1'b1;
      end
      if (next_token == directed_paused[index] && cycle < directed_resume) begin
        directed_hold = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      tok <= '0;
      next_token <= 0;
      directed_idx <= 0;
      directed_resume <= 0;
    end else begin
      int pause;
      pause = pause_address(directed_idx);
      tok <= '0;
      if (next_token < num_tokens && u_dut.fifo_count < FIFO_LIMIT && !directed_hold
          && (burst_mode || $urandom_range(
              99
          ) >= GAP_PERCENT)) begin
        if (directed_idx < num_directed && next_token + 1 == directed_paused[pause]) begin
          directed_resume <= cycle + 1 + directed_pause[pause];
        end
        if (directed_idx < num_directed && next_token == directed_paused[pause]) begin
          directed_idx <= directed_idx + 1;
        end
        tok.valid <= 1'b1;
        tok.kind <= tok_kind_e'(tok_kind[token_address(next_token)]);
        tok.nbits <= tok_nbits[token_address(next_token)];
        tok.value <= tok_value[token_address(next_token)];
        tok.aux <= tok_aux[token_address(next_token)];
        next_token <= next_token + 1;
      end
    end
  end

  // Memory responder with back-pressure
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bs_ready <= 1'b0;
      bs_beat_ready <= 1'b0;
      bs_rsp <= '0;
      beat_idx <= 0;
      aw_addr_q.delete();
      aw_len_q.delete();
      b_due_q.delete();
    end else begin
      bs_ready <= ($urandom_range(99) < 80);
      // Hold the bus back for a while, so the coder waits on the packer
      if (cycle >= SLOW_FROM && cycle < SLOW_TO) bs_beat_ready <= ($urandom_range(999) < 3);
      else bs_beat_ready <= ($urandom_range(99) < 90);
      bs_rsp <= '0;
      if (bs_req.valid && bs_ready) begin
        aw_addr_q.push_back(bs_req.addr);
        aw_len_q.push_back(int'(bs_req.len));
        bursts++;
      end
      if (bs_beat.valid && bs_beat_ready) begin
        if (aw_addr_q.size() == 0) begin
          $display("tb_cabac: write beat without a burst");
          errors++;
        end else begin
          for (int lane = 0; lane < 16; lane++) begin
            if (bs_beat.strb[lane]) begin
              mem[(aw_addr_q[0]-RING_BASE+16*beat_idx+lane)%RING_SIZE] = bs_beat.data[8*lane+:8];
            end
          end
          if (beat_idx == aw_len_q[0]) begin
            void'(aw_addr_q.pop_front());
            void'(aw_len_q.pop_front());
            beat_idx <= 0;
            b_due_q.push_back(cycle + int'($urandom_range(20)));
          end else begin
            beat_idx <= beat_idx + 1;
          end
        end
      end
      if (b_due_q.size() != 0 && b_due_q[0] <= cycle) begin
        bs_rsp.valid <= 1'b1;
        void'(b_due_q.pop_front());
      end
    end
  end

  // Software reader frees the ring as soon as a NAL unit is checked
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rdptr <= '0;
      seen_wrptr <= '0;
    end else if (wrptr != seen_wrptr) begin
      check_commit(int'(seen_wrptr), int'((wrptr + RING_SIZE - seen_wrptr) % RING_SIZE));
      seen_wrptr <= wrptr;
      rdptr <= wrptr;
    end
  end

  // Record the coder's output tokens for debugging

  always_ff @(posedge clk) begin
    if (rst_n && u_dut.u_coder.o_tok.valid && u_dut.u_coder.i_tok_ready) begin
      $fwrite(trace_fd, "%0d %0d %0d %h\n", cycle, u_dut.u_coder.o_tok.kind,
              u_dut.u_coder.o_tok.nbits, u_dut.u_coder.o_tok.value);
    end
  end

  // Count bins against the cycles in which the coder held element, block or coefficient work
  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && enable) begin
      logic bin_now;
      logic element_work;
      int   picture;
      int   next_start;
      bin_now = u_dut.u_coder.u_bin.op_nxt.valid
                && u_dut.u_coder.u_bin.op_nxt.kind inside {OP_REGULAR, OP_BYPASS, OP_TERMINATE};
      element_work = u_dut.u_coder.u_bin.lvl_active_r
                     || (u_dut.u_coder.i_tok.valid && u_dut.u_coder.i_tok.kind inside
                         {TOK_CABAC_SE, TOK_CABAC_BLOCK, TOK_CABAC_COEF, TOK_CABAC_TERM});
      if (bin_now) bin_count++;
      if (bin_now && u_dut.u_coder.u_bin.block_fold) folds++;
      if (bin_now && u_dut.u_coder.u_bin.level_start) level_starts++;
      if (element_work) begin
        work_cycles++;
        if (bin_now) work_bins++;
        else if (!u_dut.u_coder.room) begin
          stall_cycles++;
          if (cycle < SLOW_FROM || cycle >= SLOW_TO) stall_fast++;
        end
      end
      if (u_dut.u_coder.u_ctx.i_op.valid && u_dut.u_coder.u_ctx.i_op.kind == OP_REGULAR
          && u_dut.u_coder.u_ctx.i_wr_en
          && u_dut.u_coder.u_ctx.i_wr_addr == u_dut.u_coder.u_ctx.i_op.ctx) begin
        same_context++;
      end
      if (u_dut.u_coder.bin_op.valid && u_dut.u_coder.bin_op.kind == OP_ALIGN) init_start <= cycle;
      if (init_start >= 0 && u_dut.u_coder.bin_op.valid
          && u_dut.u_coder.bin_op.kind == OP_ENGINE_INIT) begin
        if (cycle - init_start + 1 > init_max) init_max = cycle - init_start + 1;
        init_start <= -1;
      end
      if (abort) aborts++;

      // Count record FIFO holds at any waiting token, element or not
      if ((u_dut.u_coder.u_bin.lvl_active_r || u_dut.u_coder.i_tok.valid) && !bin_now
          && !u_dut.u_coder.room) begin
        held_cycles++;
        if (cycle >= SLOW_FROM && cycle < SLOW_TO) begin
          held_slow++;
          if (element_work) held_slow_element++;
        end
      end

      // Count cycles in which the coder could take a token, shows none, and the FIFO stores some
      if (u_dut.fifo_empty && u_dut.fifo_count != 0 && u_dut.u_coder.room
          && !u_dut.u_coder.u_bin.lvl_active_r && u_dut.u_coder.u_bin.wait_r == '0
          && !u_dut.dropping) begin
        starved_cycles++;
        if (plain_tokens < num_tokens && tokens_taken >= plain_tokens) begin
          starved_directed++;
          starved_picture++;
        end
      end
      if (tokens_taken >= plain_tokens && element_work && (bin_now || u_dut.u_coder.room)) begin
        directed_work++;
        if (bin_now) directed_bins++;
      end

      // Report each directed picture as the coder takes its last token
      picture = pause_address(directed_pictures);
      next_start = directed_pictures + 1 < num_directed ?
          directed_start[pause_address(directed_pictures+1)] : num_tokens;
      if (u_dut.fifo_pop && directed_pictures < num_directed && tokens_taken + 1 == next_start)
      begin
        $display(
            "tb_cabac: directed picture %0d, pause %0d cycles, coder without a token in %0d cycles while the FIFO stored some",
            directed_pictures, directed_pause[picture], starved_picture);
        if (starved_picture > starved_max) begin
          starved_max = starved_picture;
          starved_max_pause = directed_pause[picture];
        end
        starved_picture = 0;
        directed_pictures++;
      end

      // Note how far the coder has come when the bus is held back
      if (u_dut.fifo_pop) tokens_taken++;
      if (cycle == SLOW_FROM) tokens_at_slow = tokens_taken;

      if (cycle % 20000 == 0) begin
        $display("tb_cabac: cycle %0d, tokens %0d/%0d, bins %0d, NAL units %0d/%0d", cycle,
                 next_token, num_tokens, bin_count, exp_idx, num_nals);
      end
    end
  end

  // Banked FIFO of a small shape under random pushes and pops, against a queue
  localparam int unsigned SMALL_DEPTH = 64;
  localparam int unsigned SMALL_WIDTH = 20;
  localparam int unsigned SMALL_PHASE = 5000;

  logic                             small_push;
  logic [          SMALL_WIDTH-1:0] small_wdata;
  logic                             small_full;
  logic                             small_pop;
  logic [          SMALL_WIDTH-1:0] small_rdata;
  logic                             small_empty;
  logic [          SMALL_WIDTH-1:0] small_next_data;
  logic                             small_next_valid;
  logic [$clog2(SMALL_DEPTH+1)-1:0] small_count;
  logic [          SMALL_WIDTH-1:0] small_queue      [$];
  logic [          SMALL_WIDTH-1:0] small_serial;
  int                               small_push_pct;
  int                               small_push_roll;
  int                               small_pop_roll;
  int                               small_pop_pct;
  int                               small_pops;
  int                               small_peeks;
  int                               small_fills;

  pv_cabac_fifo #(
      .WIDTH   (SMALL_WIDTH),
      .DEPTH   (SMALL_DEPTH),
      .GROUPS  (4),
      .BRANCHES(2)
  ) u_small_fifo (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_push      (small_push),
      .i_data      (small_wdata),
      .o_full      (small_full),
      .i_pop       (small_pop),
      .o_data      (small_rdata),
      .o_empty     (small_empty),
      .o_next_data (small_next_data),
      .o_next_valid(small_next_valid),
      .o_count     (small_count)
  );

  // Change the push and pop rates every phase, so the FIFO runs empty, full and in between
  always_ff @(posedge clk) begin
    small_push_roll <= $urandom_range(99);
    small_pop_roll  <= $urandom_range(99);
  end

  always_comb begin
    small_push  = rst_n && (small_push_roll < small_push_pct);
    small_pop   = rst_n && !small_empty && (small_pop_roll < small_pop_pct);
    small_wdata = small_serial;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      small_queue.delete();
      small_serial <= '0;
      small_push_pct <= 50;
      small_pop_pct <= 50;
      small_pops <= 0;
      small_peeks <= 0;
      small_fills <= 0;
    end else begin
      if (cycle % SMALL_PHASE == 0) begin
        small_push_pct <= $urandom_range(100);
        small_pop_pct  <= $urandom_range(100);
      end
      if (32'(small_count) != small_queue.size()) begin
        $display("tb_cabac: small FIFO holds %0d entries, queue %0d", small_count,
                 small_queue.size());
        errors++;
      end
      if (small_full != (small_queue.size() == SMALL_DEPTH)) begin
        $display("tb_cabac: small FIFO full flag %0d at %0d entries", small_full,
                 small_queue.size());
        errors++;
      end
      if (!small_empty && small_rdata != small_queue[0]) begin
        $display("tb_cabac: small FIFO head %h, queue %h", small_rdata, small_queue[0]);
        errors++;
      end
      if (small_next_valid) begin
        small_peeks <= small_peeks + 1;
        if (small_queue.size() < 2 || small_next_data != small_queue[1]) begin
          $display("tb_cabac: small FIFO second entry %h is wrong", small_next_data);
          errors++;
        end
      end
      if (small_full) small_fills <= small_fills + 1;
      if (small_pop) begin
        void'(small_queue.pop_front());
        small_pops <= small_pops + 1;
      end
      if (small_push && !small_full) begin
        small_queue.push_back(small_wdata);
        small_serial <= small_serial + 1'b1;
      end
    end
  end

  // Token FIFO of the shipped shape under directed bursts
  localparam int unsigned BURST_WIDTH = $bits(pv_token_t) - 1;
  localparam int unsigned BURST_DEPTH = 32768;
  localparam int unsigned BURST_OUT = 8;
  localparam int unsigned BURST_LEVELS = 40;
  localparam int unsigned BURST_CYCLES = 64;
  localparam int unsigned BURST_STREAM = 48;
  localparam int unsigned BURST_OFFSETS = 12;
  localparam int unsigned BURST_PERIODS = 12;
  localparam int unsigned BURST_TRICKLE = 24;
  localparam int unsigned BURST_GAPS = 10;

  // Write to the macro in the third cycle, read issue in the next, pop six cycles after the issue
  localparam int unsigned RAM_LATENCY = 10;

  // Phase numbers of the monitor counts
  localparam int unsigned PHASE_LEVEL = 1;
  localparam int unsigned PHASE_FILL = 100;
  localparam int unsigned PHASE_TRICKLE = 200;
  localparam int unsigned PHASE_RESUME = 230;
  localparam int unsigned PHASES = 256;

  logic                             burst_push;
  logic                             burst_want;
  logic                             burst_pop;
  logic [          BURST_WIDTH-1:0] burst_wdata;
  logic                             burst_full;
  logic [          BURST_WIDTH-1:0] burst_rdata;
  logic                             burst_empty;
  logic [          BURST_WIDTH-1:0] burst_next_data;
  logic                             burst_next_valid;
  logic [$clog2(BURST_DEPTH+1)-1:0] burst_count;
  logic [          BURST_WIDTH-1:0] burst_queue       [     $];
  int                               burst_push_cycle  [     $];
  int                               burst_push_phase  [     $];
  logic [                     31:0] burst_serial;
  int                               burst_phase;
  int                               burst_errors;
  int                               burst_failures;
  logic                             burst_done;
  int                               phase_pops        [PHASES];
  int                               phase_stored_empty[PHASES];
  int                               phase_latency     [PHASES];

  pv_cabac_fifo #(
      .WIDTH(BURST_WIDTH),
      .DEPTH(BURST_DEPTH)
  ) u_burst_fifo (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_push      (burst_push),
      .i_data      (burst_wdata),
      .o_full      (burst_full),
      .i_pop       (burst_pop),
      .o_data      (burst_rdata),
      .o_empty     (burst_empty),
      .o_next_data (burst_next_data),
      .o_next_valid(burst_next_valid),
      .o_count     (burst_count)
  );

  assign burst_pop   = burst_want && !burst_empty;
  assign burst_wdata = BURST_WIDTH'({burst_serial * 32'h9e37_79b1, burst_serial});

  // Check the queue order, the fill level, and the reader's view of every stored entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_queue.delete();
      burst_push_cycle.delete();
      burst_push_phase.delete();
      burst_serial <= '0;
      burst_errors <= 0;
      for (int phase = 0; phase < PHASES; phase++) begin
        phase_pops[phase] <= 0;
        phase_stored_empty[phase] <= 0;
        phase_latency[phase] <= 0;
      end
    end else begin
      if (32'(burst_count) != burst_queue.size() || burst_full) begin
        $display("tb_cabac: burst FIFO holds %0d entries, queue %0d, full %0d", burst_count,
                 burst_queue.size(), burst_full);
        burst_errors <= burst_errors + 1;
      end
      if (burst_want && burst_empty && burst_queue.size() != 0) begin
        phase_stored_empty[burst_phase] <= phase_stored_empty[burst_phase] + 1;
      end
      if (burst_pop) begin
        if (burst_queue.size() == 0 || burst_rdata != burst_queue[0]) begin
          $display("tb_cabac: cycle %0d burst FIFO gave %h, queue head %h", cycle, burst_rdata,
                   (burst_queue.size() != 0) ? burst_queue[0] : '0);
          burst_errors <= burst_errors + 1;
        end else begin
          if (cycle - burst_push_cycle[0] > phase_latency[burst_push_phase[0]]) begin
            phase_latency[burst_push_phase[0]] <= cycle - burst_push_cycle[0];
          end
          void'(burst_queue.pop_front());
          void'(burst_push_cycle.pop_front());
          void'(burst_push_phase.pop_front());
        end
        phase_pops[burst_phase] <= phase_pops[burst_phase] + 1;
      end
      if (burst_push) begin
        burst_queue.push_back(burst_wdata);
        burst_push_cycle.push_back(cycle);
        burst_push_phase.push_back(burst_phase);
        burst_serial <= burst_serial + 1;
      end
    end
  end

  // Pop until nothing is stored, then leave the FIFO idle
  task automatic burst_drain();
    burst_push <= 1'b0;
    burst_want <= 1'b1;
    do @(posedge clk); while (burst_count != 0 || burst_push);
    burst_want  <= 1'b0;
    burst_phase <= 0;
    repeat (16) @(posedge clk);
  endtask

  // Push entries in consecutive cycles without a pop
  task automatic burst_fill(int entries);
    for (int index = 0; index < entries; index++) begin
      burst_push <= 1'b1;
      @(posedge clk);
    end
    burst_push <= 1'b0;
  endtask

  task automatic burst_fail(string reason);
    $display("tb_cabac: burst FIFO %s", reason);
    burst_failures++;
  endtask

  // Check that a phase popped every entry, and that no entry kept a waiting reader too long
  task automatic burst_check_phase(int phase, int entries, bit bound_latency);
    if (phase_pops[phase] != entries) begin
      burst_fail($sformatf("popped %0d of %0d entries", phase_pops[phase], entries));
    end
    if (bound_latency && phase_latency[phase] > RAM_LATENCY) begin
      burst_fail($sformatf("kept a waiting reader %0d cycles", phase_latency[phase]));
    end
  endtask

  initial begin
    int stored_empty_max;
    int stored_empty_offset;
    burst_push = 1'b0;
    burst_want = 1'b0;
    burst_phase = 0;
    burst_done = 1'b0;
    burst_failures = 0;
    wait (rst_n === 1'b1);
    repeat (4) @(posedge clk);

    // Push and pop in every cycle at each fill level
    for (int level = 0; level <= BURST_LEVELS; level++) begin
      int expected;
      int allowed;
      int phase;
      phase = PHASE_LEVEL + level;
      burst_fill(level);
      repeat (16) @(posedge clk);
      burst_phase <= phase;
      burst_push  <= 1'b1;
      burst_want  <= 1'b1;
      repeat (BURST_CYCLES) @(posedge clk);
      burst_phase <= 0;
      burst_drain();

      // Allow the documented bubble once direct pushes have filled the buffer
      // The first entry pushed in the phase takes the RAM path and is due after the level is
      // popped, so it can come up to RAM_LATENCY - level cycles late.
      allowed  = (level >= BURST_OUT && level < RAM_LATENCY) ? RAM_LATENCY - level : 0;
      expected = ((level == 0) ? BURST_CYCLES - 1 : BURST_CYCLES) - allowed;
      $display("tb_cabac: burst FIFO at level %0d gave %0d entries in %0d cycles%s", level,
               phase_pops[phase], BURST_CYCLES, (allowed != 0) ? ", documented bubble" : "");
      if (phase_pops[phase] < expected) begin
        burst_fail($sformatf(
                   "gave %0d entries at level %0d, expected %0d", phase_pops[phase], level, expected
                   ));
      end
    end

    // Fill the output buffer by direct pushes, stream behind them, pop from an offset on
    stored_empty_max = 0;
    stored_empty_offset = 0;
    for (int offset = 0; offset <= BURST_OFFSETS; offset++) begin
      int phase;
      phase = PHASE_FILL + offset;
      burst_fill(BURST_OUT);
      burst_phase <= phase;
      for (int step = 0; step < BURST_STREAM + offset; step++) begin
        burst_push <= (step < BURST_STREAM);
        burst_want <= (step >= offset);
        @(posedge clk);
      end
      burst_drain();
      $display(
          "tb_cabac: burst FIFO fill, reader from offset %0d: empty with entries stored in %0d cycles, latency up to %0d",
          offset, phase_stored_empty[phase], phase_latency[phase]);
      burst_check_phase(phase, BURST_OUT + BURST_STREAM, 1'b0);
      if (phase_stored_empty[phase] > ((offset < RAM_LATENCY - BURST_OUT) ?
          RAM_LATENCY - BURST_OUT - offset : 0)) begin
        burst_fail($sformatf(
                   "empty with entries stored in %0d cycles from offset %0d",
                   phase_stored_empty[phase],
                   offset
                   ));
      end
      if (phase_stored_empty[phase] > stored_empty_max) begin
        stored_empty_max = phase_stored_empty[phase];
        stored_empty_offset = offset;
      end
    end
    $display(
        "tb_cabac: burst FIFO fill pattern, at most %0d cycles empty with entries stored (offset %0d)",
        stored_empty_max, stored_empty_offset);

    // Fill the output buffer, then push one entry every period cycles with the reader waiting
    for (int period = 1; period <= BURST_PERIODS; period++) begin
      int phase;
      phase = PHASE_TRICKLE + period;
      burst_fill(BURST_OUT);
      burst_phase <= phase;
      burst_want  <= 1'b1;
      for (int step = 0; step < BURST_TRICKLE * period; step++) begin
        burst_push <= (step % period == 0);
        @(posedge clk);
      end
      burst_drain();
      $display(
          "tb_cabac: burst FIFO trickle every %0d cycles: empty with entries stored in %0d cycles, latency up to %0d",
          period, phase_stored_empty[phase], phase_latency[phase]);
      burst_check_phase(phase, BURST_OUT + BURST_TRICKLE, 1'b1);
    end

    // Fill the buffer and one entry behind it, start the reader, resume pushing after a gap
    stored_empty_max = 0;
    stored_empty_offset = 0;
    for (int gap = 0; gap <= BURST_GAPS; gap++) begin
      int phase;
      phase = PHASE_RESUME + gap;
      burst_fill(BURST_OUT + 1);
      repeat (16) @(posedge clk);
      burst_phase <= phase;
      burst_want  <= 1'b1;
      for (int step = 0; step < BURST_STREAM + gap; step++) begin
        burst_push <= (step >= gap);
        @(posedge clk);
      end
      burst_drain();
      $display(
          "tb_cabac: burst FIFO resume after %0d cycles: empty with entries stored in %0d cycles, latency up to %0d",
          gap, phase_stored_empty[phase], phase_latency[phase]);
      burst_check_phase(phase, BURST_OUT + 1 + BURST_STREAM, 1'b1);
      if (phase_stored_empty[phase] > stored_empty_max) begin
        stored_empty_max = phase_stored_empty[phase];
        stored_empty_offset = gap;
      end
    end
    $display(
        "tb_cabac: burst FIFO resume pattern, at most %0d cycles empty with entries stored (gap %0d)",
        stored_empty_max, stored_empty_offset);

    burst_done = 1'b1;
  end

  // Finish when every NAL unit is in, or on the watchdog
  initial begin
    wait (rst_n === 1'b1);
    wait (exp_idx == num_nals || cycle >= WATCHDOG || errors > 20 || aborts != 0);
    wait (burst_done || cycle >= WATCHDOG);
    repeat (200) @(posedge clk);
    $display(
        "tb_cabac: %0d bins in %0d cycles of element work not held by the packer, %0.3f bins per cycle",
        work_bins, work_cycles - stall_cycles,
        real'(work_bins) / real'(work_cycles - stall_cycles));
    $display("tb_cabac: %0d further cycles of element work were held by the record FIFO",
             stall_cycles);
    $display("tb_cabac: %0d of them outside the cycles in which the bus is held back", stall_fast);
    $display("tb_cabac: the coder had taken %0d tokens when the bus was held back", tokens_at_slow);
    $display("tb_cabac: the record FIFO held the coder at a waiting token in %0d cycles",
             held_cycles);
    $display(
        "tb_cabac: %0d of them while the bus is held back, %0d at element work and %0d at other tokens",
        held_slow, held_slow_element, held_slow - held_slow_element);
    $display("tb_cabac: %0d back-to-back bins on the same context", same_context);
    $display("tb_cabac: a context load holds the binarizer for %0d cycles", init_max);
    $display(
        "tb_cabac: %0d 8x8 block tokens taken with a flag, %0d levels started with their coefficient",
        folds, level_starts);
    $display("tb_cabac: small FIFO checked over %0d pops, full in %0d cycles", small_pops,
             small_fills);
    $display(
        "tb_cabac: directed pictures, %0d bins in %0d cycles of element work not held by the packer",
        directed_bins, directed_work);
    $display(
        "tb_cabac: the coder had no token while the FIFO stored some in %0d cycles, %0d of them in directed pictures",
        starved_cycles, starved_directed);
    $display("tb_cabac: at most %0d such cycles in one directed picture (pause %0d)", starved_max,
             starved_max_pause);
    if (cycle >= WATCHDOG) begin
      fail($sformatf("watchdog at cycle %0d, %0d of %0d NAL units", cycle, exp_idx, num_nals));
    end else if (errors != 0) begin
      fail($sformatf("%0d mismatches", errors));
    end else if (exp_idx != num_nals) begin
      fail($sformatf("%0d of %0d NAL units", exp_idx, num_nals));
    end else if (bin_count != model_bins) begin
      fail($sformatf("%0d bins coded, model %0d", bin_count, model_bins));
    end else if (work_bins != work_cycles - stall_cycles) begin
      fail($sformatf(
           "%0d cycles of element work without a bin", work_cycles - stall_cycles - work_bins));
    end else if (small_pops < 10000 || small_fills == 0 || small_peeks == 0) begin
      fail($sformatf("small FIFO popped %0d, full in %0d cycles", small_pops, small_fills));
    end else if (folds == 0 || level_starts == 0) begin
      fail("no 8x8 block token or flagless last coefficient met");
    end else if (same_context == 0) begin
      fail("no back-to-back bins on one context");
    end else if (aborts != 0) begin
      fail($sformatf("%0d aborts", aborts));
    end else if (directed_pictures != num_directed || num_directed == 0) begin
      fail($sformatf("%0d of %0d directed pictures coded", directed_pictures, num_directed));
    end else if (directed_bins != directed_work) begin
      fail($sformatf(
           "%0d cycles of element work without a bin in directed pictures",
           directed_work - directed_bins
           ));
    end else if (!burst_done || burst_errors != 0 || burst_failures != 0) begin
      fail($sformatf(
           "burst FIFO, %0d errors, sequence %0s",
           burst_errors + burst_failures,
           burst_done ? "complete" : "incomplete"
           ));
    end else begin
      $display("TEST PASSED: %0d NAL units matched the model, %0d bins", num_nals, bin_count);
    end
    $finish;
  end

  // Stop at the first error on +stop_on_error
  tb_stop_on_error u_stop_on_error (
      .i_failed(errors != 0 || burst_errors != 0 || burst_failures != 0)
  );

endmodule
