// Token FIFO proof harness
module fv_cabac_fifo (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_push,
    input logic i_pop,
    input logic i_mark
);

  localparam int unsigned DEPTH = 16;
  localparam int unsigned GROUPS = 4;
  localparam int unsigned BRANCHES = 2;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic               init_r = 1'b1;
  logic               full;
  logic               empty;
  logic               head;
  logic               next;
  logic               next_valid;
  logic [COUNT_W-1:0] count;
  logic               mark;
  logic [COUNT_W-1:0] held_r;
  logic               marked_r;
  logic [COUNT_W-1:0] ahead_r;
  logic               through_ram_r;

  always @(posedge i_clk) init_r <= 1'b0;

  // Keep to legal transfers from reset
  always @(*) begin
    if (init_r) assume (!i_rst_n);
    if (i_push) assume (!full);
    if (i_pop) assume (!empty);
  end

  // Count the entries and those ahead of the mark
  fv_mark_count #(
      .COUNT_W(COUNT_W)
  ) u_count (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_push  (i_push),
      .i_pop   (i_pop),
      .i_mark  (i_mark),
      .o_mark  (mark),
      .o_held  (held_r),
      .o_marked(marked_r),
      .o_ahead (ahead_r)
  );

  // Check count, flags, head and look-ahead entry against the mark
  always @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      assert (count == held_r);
      if (held_r == '0) assert (empty);
      if (!empty) assert (held_r != '0);
      assert (full == (32'(held_r) == DEPTH));
      if (!empty) assert (head == (marked_r && ahead_r == '0));
      if (next_valid) assert (next == (marked_r && ahead_r == COUNT_W'(1)));
      if (next_valid) assert (held_r >= COUNT_W'(2));
    end
  end

  // Carry the mark through the stages by its place in the queue
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned GROUP_DEPTH = DEPTH / GROUPS;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned OUT_W = $clog2(OUT_DEPTH);

  logic [  COUNT_W-1:0] out_count;
  logic [  COUNT_W-1:0] select_place;
  logic [  COUNT_W-1:0] ram_place;
  logic [  COUNT_W-1:0] write_place;
  logic [   ADDR_W-1:0] oldest_addr;
  logic [  COUNT_W-1:0] ram_live;
  logic [    DEPTH-1:0] ram_live_addr;
  logic [OUT_DEPTH-1:0] out_live;
  logic                 mark_in_out;
  logic [    OUT_W-1:0] mark_slot;
  logic [  COUNT_W-1:0] mark_offset;
  logic                 mark_in_ram;
  logic [   ADDR_W-1:0] mark_addr;

  function automatic logic marked_at(logic [COUNT_W-1:0] place);
    return marked_r && ahead_r == place;
  endfunction

  assign out_count = COUNT_W'(u_fifo.out_count_r);
  assign select_place = out_count + COUNT_W'(u_fifo.return_valid_r);
  assign ram_place = select_place + COUNT_W'(u_fifo.read_select_r != '0);
  assign write_place = out_count + COUNT_W'(u_fifo.in_flight_r) + u_fifo.ram_count_r;
  assign oldest_addr = u_fifo.rd_ptr_r - ADDR_W'(u_fifo.chk_reads_ahead);
  assign ram_live = u_fifo.chk_reads_ahead + u_fifo.ram_count_r;
  assign mark_offset = ahead_r - ram_place;
  assign mark_in_ram = marked_r && ahead_r >= ram_place && mark_offset < ram_live;
  assign mark_addr = oldest_addr + ADDR_W'(mark_offset);

  assign mark_in_out = marked_r && ahead_r < out_count;
  assign mark_slot = u_fifo.out_head_r + OUT_W'(ahead_r);

  always_comb begin
    for (int slot = 0; slot < OUT_DEPTH; slot++) begin
      logic [OUT_W-1:0] offset;
      offset = OUT_W'(slot) - u_fifo.out_head_r;
      out_live[slot] = COUNT_W'(offset) < out_count;
    end
    for (int a = 0; a < DEPTH; a++) begin
      logic [ADDR_W-1:0] offset;
      offset = ADDR_W'(a) - oldest_addr;
      ram_live_addr[a] = COUNT_W'(offset) < ram_live;
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      if (marked_r) assert (ahead_r < held_r);
      for (int slot = 0; slot < OUT_DEPTH; slot++) begin
        if (out_live[slot]) begin
          assert (u_fifo.out_buf_r[slot] == (mark_in_out && mark_slot == OUT_W'(slot)));
        end
      end
      if (u_fifo.return_valid_r) assert (u_fifo.return_data_r == marked_at(out_count));
      if (u_fifo.write_r.valid) begin
        assert (u_fifo.write_r.data == marked_at(
                write_place + COUNT_W'(u_fifo.ram_written) + COUNT_W'(u_fifo.write_branch_any)));
      end
    end
  end

  for (genvar branch = 0; branch < BRANCHES; branch++) begin : g_branch_inv
    always @(posedge i_clk) begin
      if (i_rst_n && !init_r && u_fifo.write_branch_r[branch].valid) begin
        assert (u_fifo.write_branch_r[branch].data ==
                marked_at(write_place + COUNT_W'(u_fifo.ram_written)));
      end
    end
  end

  for (genvar group = 0; group < GROUPS; group++) begin : g_group_inv
    always @(posedge i_clk) begin
      if (i_rst_n && !init_r) begin
        if (u_fifo.write_group_r[group].en) begin
          assert (u_fifo.write_group_r[group].data == marked_at(write_place));
        end
        if (u_fifo.read_select_r[group]) begin
          assert (u_fifo.g_read_group[group].u_ram.g_flops.rd_data_r == marked_at(select_place));
        end
        for (int row = 0; row < GROUP_DEPTH; row++) begin
          if (ram_live_addr[group*GROUP_DEPTH+row]) begin
            assert (u_fifo.g_read_group[group].u_ram.g_flops.mem[row] ==
                    (mark_in_ram && mark_addr == ADDR_W'(group * GROUP_DEPTH + row)));
          end
        end
      end
    end
  end

  // Note a mark that is written to the RAM
  always @(posedge i_clk) begin
    if (!i_rst_n) through_ram_r <= 1'b0;
    else if (mark) through_ram_r <= !u_fifo.bypass;
  end

  // Reach a pop of the mark from a full FIFO or after the RAM, and an empty output with entries
  // on their way
  always @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      cover (full && head && i_pop);
      cover (empty && held_r != '0);
      cover (head && i_pop && through_ram_r);
    end
  end

  pv_cabac_fifo #(
      .WIDTH   (1),
      .DEPTH   (DEPTH),
      .GROUPS  (GROUPS),
      .BRANCHES(BRANCHES)
  ) u_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (i_push),
      .i_data      (mark),
      .o_full      (full),
      .i_pop       (i_pop),
      .o_data      (head),
      .o_empty     (empty),
      .o_next_data (next),
      .o_next_valid(next_valid),
      .o_count     (count)
  );

endmodule
