// CABAC coder testbench
`timescale 1ns / 1ps
module tb_cabac;
  import pv_pkg::*;
  import pv_cabac_pkg::*;

  localparam int unsigned RING_BASE = 32'h0002_0000;
  localparam int unsigned RING_SIZE = 16384;
  localparam int unsigned MAX_TOKENS = 131072;
  localparam int unsigned MAX_NALS = 256;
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
    if (nal_len[exp_idx] != len) begin
      $display("tb_cabac: cycle %0d NAL %0d has %0d bytes, model %0d", cycle, exp_idx, len,
               nal_len[exp_idx]);
      errors++;
    end else begin
      for (int i = 0; i < len; i++) begin
        if (mem[(start+i)%RING_SIZE] != nal_data[exp_idx][i]) begin
          $display("tb_cabac: cycle %0d NAL %0d byte %0d is %h, model %h", cycle, exp_idx, i,
                   mem[(start+i)%RING_SIZE], nal_data[exp_idx][i]);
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
  assign burst_mode = (next_token >= num_tokens / 2);

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      tok <= '0;
      next_token <= 0;
    end else begin
      tok <= '0;
      if (next_token < num_tokens && u_dut.fifo_count < FIFO_LIMIT && (burst_mode || $urandom_range(
              99
          ) >= GAP_PERCENT)) begin
        tok.valid <= 1'b1;
        tok.kind <= tok_kind_e'(tok_kind[next_token]);
        tok.nbits <= tok_nbits[next_token];
        tok.value <= tok_value[next_token];
        tok.aux <= tok_aux[next_token];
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

  // Finish when every NAL unit is in, or on the watchdog
  initial begin
    wait (rst_n === 1'b1);
    wait (exp_idx == num_nals || cycle >= WATCHDOG || errors > 20 || aborts != 0);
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
    end else begin
      $display("TEST PASSED: %0d NAL units matched the model, %0d bins", num_nals, bin_count);
    end
    $finish;
  end

  // Stop at the first error on +stop_on_error
  tb_stop_on_error u_stop_on_error (.i_failed(errors != 0));

endmodule
