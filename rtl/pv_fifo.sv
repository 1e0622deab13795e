// Synchronous FIFO
module pv_fifo #(
    parameter  int unsigned WIDTH     = 32,
    parameter  int unsigned DEPTH     = 16,
    parameter  bit          USE_RAM   = (DEPTH * WIDTH > 4096),
    parameter  bit          POP_FREES = 1'b0,
    localparam int unsigned ADDR_W    = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W   = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_data,
    output logic               o_full,
    input  logic               i_pop,
    output logic [  WIDTH-1:0] o_data,
    output logic               o_empty,
    output logic [COUNT_W-1:0] o_count
);

  logic [COUNT_W-1:0] count_r;
  logic [ ADDR_W-1:0] wr_ptr_r;
  logic [ ADDR_W-1:0] rd_ptr_r;
  logic               push;
  logic               pop;

  // Accept only legal transfers
  // With POP_FREES a full queue takes a push in the cycle of a pop.
  assign push = i_push && (!o_full || (POP_FREES && i_pop));
  assign pop  = i_pop && !o_empty;

  // Count every entry from its push to its pop
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  assign o_count = count_r;
  assign o_full  = (32'(count_r) == DEPTH);

  function automatic logic [ADDR_W-1:0] ptr_step(logic [ADDR_W-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  if (!USE_RAM) begin : g_flops
    logic [ WIDTH-1:0] mem_r     [DEPTH];
    logic [ WIDTH-1:0] head_r;
    logic [ADDR_W-1:0] rd_next_r;

    // Advance the pointers
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_ptr_r  <= '0;
        rd_ptr_r  <= '0;
        rd_next_r <= ptr_step('0);
      end else begin
        if (push) wr_ptr_r <= ptr_step(wr_ptr_r);
        if (pop) begin
          rd_ptr_r  <= rd_next_r;
          rd_next_r <= ptr_step(rd_next_r);
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (push) mem_r[wr_ptr_r] <= i_data;
    end

    // Keep a copy of the head in a register, so o_data leaves a flop
    always_ff @(posedge i_clk) begin
      if (pop && count_r > COUNT_W'(1)) head_r <= mem_r[rd_next_r];
      else if (push && count_r == COUNT_W'(pop)) head_r <= i_data;
    end

    assign o_data  = head_r;
    assign o_empty = (count_r == '0);

`ifdef FORMAL
    // Head copy and read pointers
    always_ff @(posedge i_clk) begin
      if (i_rst_n) begin
        assert (rd_next_r == ptr_step(rd_ptr_r));
        if (count_r != '0) assert (head_r == mem_r[rd_ptr_r]);
      end
    end
`endif

`ifndef SYNTHESIS
    // Head copy and read pointers
    property p_head_copy;
      @(posedge i_clk) disable iff (!i_rst_n) rd_next_r == ptr_step(
          rd_ptr_r
      ) && (count_r == '0 || head_r == mem_r[rd_ptr_r]);
    endproperty
    assert property (p_head_copy);
`endif

  end else begin : g_ram
    // The skid entries count on a free RAM entry for every push
    if (POP_FREES) begin : g_pop_frees_flops_only
      $error("pv_fifo: POP_FREES needs the flop queue");
    end

    // The RAM read takes a cycle, so up to SKID entries wait in registers in front of it.
    // Reads are issued from registered state only, which keeps i_pop off the macro pins and
    // needs three entries to hide the latency.
    localparam int unsigned SKID = 3;

    logic [  WIDTH-1:0] skid_r         [SKID];
    logic [        1:0] skid_head_r;
    logic [        1:0] skid_tail_r;
    logic [        1:0] skid_tail_next;
    logic [        1:0] skid_count_r;
    logic [COUNT_W-1:0] ram_count_r;
    logic               ram_rd_valid_r;
    logic [  WIDTH-1:0] ram_rd_data;
    logic               ram_empty;
    logic               skid_room;
    logic               bypass;
    logic               ram_wr_en;
    logic               ram_rd_en;

    function automatic logic [1:0] skid_step(logic [1:0] index, logic [1:0] amount);
      logic [2:0] sum;
      sum = 3'(index) + 3'(amount);
      return (32'(sum) >= SKID) ? 2'(32'(sum) - SKID) : sum[1:0];
    endfunction

    // Steer a push past the RAM while the RAM holds nothing
    assign ram_empty = (ram_count_r == '0);
    assign skid_room = (3'(skid_count_r) + 3'(ram_rd_valid_r)) < 3'(SKID);
    assign bypass    = push && ram_empty && skid_room;
    assign ram_wr_en = push && !bypass;
    assign ram_rd_en = !ram_empty && skid_room;

    pv_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (ram_wr_en),
        .i_wr_addr(wr_ptr_r),
        .i_wr_data(i_data),
        .i_rd_en  (ram_rd_en),
        .i_rd_addr(rd_ptr_r),
        .o_rd_data(ram_rd_data)
    );

    // Advance the RAM pointers and counts
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_ptr_r       <= '0;
        rd_ptr_r       <= '0;
        ram_count_r    <= '0;
        ram_rd_valid_r <= 1'b0;
        skid_head_r    <= '0;
        skid_tail_r    <= '0;
        skid_count_r   <= '0;
      end else begin
        if (ram_wr_en) wr_ptr_r <= ptr_step(wr_ptr_r);
        if (ram_rd_en) rd_ptr_r <= ptr_step(rd_ptr_r);
        ram_count_r    <= ram_count_r + COUNT_W'(ram_wr_en) - COUNT_W'(ram_rd_en);
        ram_rd_valid_r <= ram_rd_en;
        skid_head_r    <= skid_step(skid_head_r, 2'(pop));
        skid_tail_r    <= skid_step(skid_tail_r, 2'(ram_rd_valid_r) + 2'(bypass));
        skid_count_r   <= skid_count_r + 2'(ram_rd_valid_r) + 2'(bypass) - 2'(pop);
      end
    end

    // Fill the skid entries, the RAM word ahead of a bypassed push
    assign skid_tail_next = skid_step(skid_tail_r, 2'(ram_rd_valid_r));

    always_ff @(posedge i_clk) begin
      if (ram_rd_valid_r) skid_r[skid_tail_r] <= ram_rd_data;
      if (bypass) skid_r[skid_tail_next] <= i_data;
    end

    assign o_data  = skid_r[skid_head_r];
    assign o_empty = (skid_count_r == '0);

`ifdef FORMAL
    // Skid entries, the read in flight and the RAM add up to the count
    always_ff @(posedge i_clk) begin
      if (i_rst_n) begin
        assert (32'(skid_count_r) + 32'(ram_rd_valid_r) + 32'(ram_count_r) == 32'(count_r));
        assert (32'(skid_count_r) + 32'(ram_rd_valid_r) <= SKID);
        assert (32'(skid_head_r) < SKID && 32'(skid_tail_r) < SKID);
        assert (skid_step(skid_head_r, skid_count_r) == skid_tail_r);
        if (!ram_empty) assert (32'(skid_count_r) + 32'(ram_rd_valid_r) >= 2);
        if (ram_rd_valid_r) assert (skid_count_r != '0);
      end
    end
`endif

`ifndef SYNTHESIS
    // Skid bookkeeping
    property p_skid_sum;
      @(posedge i_clk) disable iff (!i_rst_n)
        32'(skid_count_r) + 32'(ram_rd_valid_r) + 32'(ram_count_r) == 32'(count_r);
    endproperty
    assert property (p_skid_sum);

    property p_skid_bounded;
      @(posedge i_clk) disable iff (!i_rst_n)
        32'(skid_count_r) + 32'(ram_rd_valid_r) <= SKID
        && 32'(skid_head_r) < SKID && 32'(skid_tail_r) < SKID;
    endproperty
    assert property (p_skid_bounded);

    property p_skid_pointers;
      @(posedge i_clk) disable iff (!i_rst_n) skid_step(
          skid_head_r, skid_count_r
      ) == skid_tail_r;
    endproperty
    assert property (p_skid_pointers);

    // The skid entries run two ahead of the RAM, so a pop never waits for a read
    property p_skid_ahead;
      @(posedge i_clk) disable iff (!i_rst_n)
        !ram_empty |-> 32'(skid_count_r) + 32'(ram_rd_valid_r) >= 2;
    endproperty
    assert property (p_skid_ahead);

    property p_read_lands;
      @(posedge i_clk) disable iff (!i_rst_n) ram_rd_valid_r |-> skid_count_r != '0;
    endproperty
    assert property (p_read_lands);
`endif
  end

`ifdef FORMAL
  // Pointers in range, the count between them
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (32'(count_r) <= DEPTH);
      assert (32'(wr_ptr_r) < DEPTH && 32'(rd_ptr_r) < DEPTH);
      if (!USE_RAM) begin
        assert ((32'(rd_ptr_r) + 32'(count_r)) % DEPTH == 32'(wr_ptr_r));
      end
      assert (o_empty == (count_r == '0));
    end
  end
`endif

`ifndef SYNTHESIS
  // Overflow and underflow
  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full || (POP_FREES && i_pop);
  endproperty
  assert property (p_no_overflow);

  property p_no_underflow;
    @(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty;
  endproperty
  assert property (p_no_underflow);

  // Count, full and empty
  property p_count_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(o_count) <= DEPTH;
  endproperty
  assert property (p_count_bounded);

  property p_count_step;
    @(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> 32'(o_count) == 32'($past(
        o_count
    )) + 32'($past(
        push
    )) - 32'($past(
        pop
    ));
  endproperty
  assert property (p_count_step);

  property p_flags;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_full == (32'(o_count) == DEPTH) && o_empty == (o_count == '0);
  endproperty
  assert property (p_flags);

  property p_pointers;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(wr_ptr_r) < DEPTH && 32'(rd_ptr_r) < DEPTH;
  endproperty
  assert property (p_pointers);

  // A flop FIFO holds exactly the entries between its pointers
  if (!USE_RAM) begin : g_flop_checks
    property p_count_pointers;
      @(posedge i_clk) disable iff (!i_rst_n)
        (32'(rd_ptr_r) + 32'(o_count)) % DEPTH == 32'(wr_ptr_r);
    endproperty
    assert property (p_count_pointers);
  end
`endif

endmodule
