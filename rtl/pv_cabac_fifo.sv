// Banked token FIFO
module pv_cabac_fifo #(
    parameter  int unsigned WIDTH     = 49,
    parameter  int unsigned DEPTH     = 32768,
    parameter  int unsigned GROUPS    = 16,
    parameter  int unsigned BRANCHES  = 4,
    parameter  int unsigned OUT_DEPTH = 8,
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
    output logic [  WIDTH-1:0] o_next_data,
    output logic               o_next_valid,
    output logic [COUNT_W-1:0] o_count
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned ROW_W = ADDR_W - $clog2(GROUPS);
  localparam int unsigned GROUP_DEPTH = DEPTH / GROUPS;
  localparam int unsigned PER_BRANCH = GROUPS / BRANCHES;
  localparam int unsigned BRANCH_W = (BRANCHES > 1) ? $clog2(BRANCHES) : 1;
  localparam int unsigned OUT_W = $clog2(OUT_DEPTH);
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // Read issue to output buffer: request, branch, group, select and return registers
  localparam int unsigned READ_STAGES = 5;

  typedef struct packed {
    logic              valid;
    logic [ADDR_W-1:0] addr;
    logic [WIDTH-1:0]  data;
  } write_t;

  typedef struct packed {
    logic              valid;
    logic [ADDR_W-1:0] addr;
  } read_t;

  typedef struct packed {
    logic             en;
    logic [ROW_W-1:0] row;
    logic [WIDTH-1:0] data;
  } group_write_t;

  typedef struct packed {
    logic             en;
    logic [ROW_W-1:0] row;
  } group_read_t;

  // Occupancy
  logic         [    COUNT_W-1:0] count_r;
  logic         [    COUNT_W-1:0] ram_count_r;
  logic         [OUT_COUNT_W-1:0] out_count_r;
  logic         [OUT_COUNT_W-1:0] in_flight_r;
  logic                           push;
  logic                           pop;
  logic                           bypass;
  logic                           pipe_empty;
  logic                           read_issue;
  logic                           ram_written;
  logic                           write_branch_any;

  // Pointers
  logic         [     ADDR_W-1:0] wr_ptr_r;
  logic         [     ADDR_W-1:0] rd_ptr_r;

  // Write fan-out
  write_t                         write_r;
  write_t                         write_branch_r   [ BRANCHES];
  group_write_t                   write_group_r    [   GROUPS];

  // Read fan-out and return
  read_t                          read_r;
  read_t                          read_branch_r    [ BRANCHES];
  group_read_t                    read_group_r     [   GROUPS];
  logic         [     GROUPS-1:0] read_select_r;
  logic         [      WIDTH-1:0] group_data       [   GROUPS];
  logic         [      WIDTH-1:0] ram_word;
  logic                           return_valid_r;
  logic         [      WIDTH-1:0] return_data_r;

  // Output buffer
  logic         [      WIDTH-1:0] out_buf_r        [OUT_DEPTH];
  logic         [      OUT_W-1:0] out_head_r;
  logic         [      OUT_W-1:0] out_tail_r;
  logic                           out_write;
  logic         [      WIDTH-1:0] out_write_data;

  assign push = i_push && !o_full;
  assign pop = i_pop && !o_empty;

  // Send a token straight to the output buffer when nothing is queued ahead of it
  assign pipe_empty = !write_r.valid && !write_branch_any && !ram_written
                      && (ram_count_r == '0) && (in_flight_r == '0);
  assign bypass = push && pipe_empty && (32'(out_count_r) < OUT_DEPTH);

  // Count entries
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) count_r <= '0;
    else count_r <= count_r + COUNT_W'(push) - COUNT_W'(pop);
  end

  assign o_full  = (32'(count_r) >= DEPTH);
  assign o_count = count_r;

  // Register the write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r.valid <= 1'b0;
      wr_ptr_r      <= '0;
    end else begin
      write_r.valid <= push && !bypass;
      if (push && !bypass) wr_ptr_r <= wr_ptr_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    write_r.addr <= wr_ptr_r;
    write_r.data <= i_data;
  end

  // Copy the write to each branch, then to each group
  // A copy loads only for its own groups, which also keeps synthesis from merging the copies
  for (genvar branch = 0; branch < BRANCHES; branch++) begin : g_write_branch
    logic hit;

    if (BRANCHES > 1) begin : g_select
      assign hit = (write_r.addr[ADDR_W-1-:BRANCH_W] == BRANCH_W'(branch));
    end else begin : g_single
      assign hit = 1'b1;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) write_branch_r[branch].valid <= 1'b0;
      else write_branch_r[branch].valid <= write_r.valid && hit;
      if (write_r.valid && hit) begin
        write_branch_r[branch].addr <= write_r.addr;
        write_branch_r[branch].data <= write_r.data;
      end
    end
  end

  for (genvar group = 0; group < GROUPS; group++) begin : g_write_group
    localparam int unsigned BRANCH = group / PER_BRANCH;
    logic hit;

    if (GROUPS > 1) begin : g_select
      assign hit = (write_branch_r[BRANCH].addr[ADDR_W-1-:GROUP_W] == GROUP_W'(group));
    end else begin : g_single
      assign hit = 1'b1;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) write_group_r[group].en <= 1'b0;
      else write_group_r[group].en <= write_branch_r[BRANCH].valid && hit;
      if (write_branch_r[BRANCH].valid && hit) begin
        write_group_r[group].row  <= write_branch_r[BRANCH].addr[ROW_W-1:0];
        write_group_r[group].data <= write_branch_r[BRANCH].data;
      end
    end
  end

  // Mark the entry readable once its group has written it
  always_comb begin
    write_branch_any = 1'b0;
    for (int branch = 0; branch < BRANCHES; branch++) begin
      write_branch_any |= write_branch_r[branch].valid;
    end
    ram_written = 1'b0;
    for (int group = 0; group < GROUPS; group++) begin
      ram_written |= write_group_r[group].en;
    end
  end

  // Issue reads while the output buffer has room for every read in flight
  assign read_issue = (ram_count_r != '0) && (32'(out_count_r) + 32'(in_flight_r) < OUT_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_count_r <= '0;
      rd_ptr_r    <= '0;
      read_r.valid <= 1'b0;
    end else begin
      ram_count_r <= ram_count_r + COUNT_W'(ram_written) - COUNT_W'(read_issue);
      if (read_issue) rd_ptr_r <= rd_ptr_r + 1'b1;
      read_r.valid <= read_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    read_r.addr <= rd_ptr_r;
  end

  // Copy the read to each branch, then to each group
  for (genvar branch = 0; branch < BRANCHES; branch++) begin : g_read_branch
    logic hit;

    if (BRANCHES > 1) begin : g_select
      assign hit = (read_r.addr[ADDR_W-1-:BRANCH_W] == BRANCH_W'(branch));
    end else begin : g_single
      assign hit = 1'b1;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) read_branch_r[branch].valid <= 1'b0;
      else read_branch_r[branch].valid <= read_r.valid && hit;
      if (read_r.valid && hit) read_branch_r[branch].addr <= read_r.addr;
    end
  end

  for (genvar group = 0; group < GROUPS; group++) begin : g_read_group
    localparam int unsigned BRANCH = group / PER_BRANCH;
    logic hit;

    if (GROUPS > 1) begin : g_select
      assign hit = (read_branch_r[BRANCH].addr[ADDR_W-1-:GROUP_W] == GROUP_W'(group));
    end else begin : g_single
      assign hit = 1'b1;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        read_group_r[group].en <= 1'b0;
        read_select_r[group]   <= 1'b0;
      end else begin
        read_group_r[group].en <= read_branch_r[BRANCH].valid && hit;
        read_select_r[group]   <= read_group_r[group].en;
      end
      if (read_branch_r[BRANCH].valid && hit) begin
        read_group_r[group].row <= read_branch_r[BRANCH].addr[ROW_W-1:0];
      end
    end

    pv_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(GROUP_DEPTH)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (write_group_r[group].en),
        .i_wr_addr(write_group_r[group].row),
        .i_wr_data(write_group_r[group].data),
        .i_rd_en  (read_group_r[group].en),
        .i_rd_addr(read_group_r[group].row),
        .o_rd_data(group_data[group])
    );
  end

  // Select the group read in the last cycle
  always_comb begin
    ram_word = '0;
    for (int group = 0; group < GROUPS; group++) begin
      ram_word |= group_data[group] & {WIDTH{read_select_r[group]}};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) return_valid_r <= 1'b0;
    else return_valid_r <= (read_select_r != '0);
    return_data_r <= ram_word;
  end

  // Count reads from issue to the output buffer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) in_flight_r <= '0;
    else in_flight_r <= in_flight_r + OUT_COUNT_W'(read_issue) - OUT_COUNT_W'(return_valid_r);
  end

  // Output buffer
  assign out_write = bypass || return_valid_r;
  assign out_write_data = bypass ? i_data : return_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_head_r  <= '0;
      out_tail_r  <= '0;
      out_count_r <= '0;
    end else begin
      if (out_write) out_tail_r <= out_tail_r + 1'b1;
      if (pop) out_head_r <= out_head_r + 1'b1;
      out_count_r <= out_count_r + OUT_COUNT_W'(out_write) - OUT_COUNT_W'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_write) out_buf_r[out_tail_r] <= out_write_data;
  end

  assign o_data = out_buf_r[out_head_r];
  assign o_empty = (out_count_r == '0);

  // Entry behind the head, for the binarizer to look ahead
  assign o_next_data = out_buf_r[out_head_r+1'b1];
  assign o_next_valid = (out_count_r >= OUT_COUNT_W'(2));

`ifdef FORMAL
  `define PV_CABAC_FIFO_CHECK
`elsif SYNTHESIS
`else
  `define PV_CABAC_FIFO_CHECK
`endif

`ifdef PV_CABAC_FIFO_CHECK
  // Derive the invariants behind the order
  // Every write and read in the trees carries the address that follows from the pointers and
  // the stages ahead of it, which pins each entry to one place.
  localparam int unsigned BRANCH_SHIFT = ADDR_W - $clog2(BRANCHES);

  logic [BRANCHES-1:0] chk_write_branches;
  logic [BRANCHES-1:0] chk_read_branches;
  logic [  GROUPS-1:0] chk_write_groups;
  logic [  GROUPS-1:0] chk_read_groups;
  logic [  ADDR_W-1:0] chk_write_branch_addr;
  logic [  ADDR_W-1:0] chk_write_group_addr;
  logic [  ADDR_W-1:0] chk_read_branch_addr;
  logic [  ADDR_W-1:0] chk_read_group_addr;
  logic [ COUNT_W-1:0] chk_write_stages;
  logic [ COUNT_W-1:0] chk_reads_ahead;
  logic                chk_counts_ok;
  logic                chk_one_hot_ok;
  logic                chk_addr_ok;

  always_comb begin
    for (int branch = 0; branch < BRANCHES; branch++) begin
      chk_write_branches[branch] = write_branch_r[branch].valid;
      chk_read_branches[branch]  = read_branch_r[branch].valid;
    end
    for (int group = 0; group < GROUPS; group++) begin
      chk_write_groups[group] = write_group_r[group].en;
      chk_read_groups[group]  = read_group_r[group].en;
    end
    chk_write_stages = COUNT_W'(write_r.valid) + COUNT_W'(write_branch_any) + COUNT_W'(ram_written);
    chk_reads_ahead = COUNT_W'(read_r.valid) + COUNT_W'(chk_read_branches != '0) +
                      COUNT_W'(chk_read_groups != '0);
    chk_write_branch_addr = wr_ptr_r - ADDR_W'(1) - ADDR_W'(write_r.valid);
    chk_write_group_addr = chk_write_branch_addr - ADDR_W'(write_branch_any);
    chk_read_branch_addr = rd_ptr_r - ADDR_W'(1) - ADDR_W'(read_r.valid);
    chk_read_group_addr = chk_read_branch_addr - ADDR_W'(chk_read_branches != '0);

    chk_counts_ok = 32'(count_r) <= DEPTH && 32'(out_count_r) + 32'(in_flight_r) <= OUT_DEPTH &&
        32'(count_r) == 32'(chk_write_stages) + 32'(ram_count_r) + 32'(in_flight_r) +
                        32'(out_count_r) &&
        32'(in_flight_r) == 32'(chk_reads_ahead) + 32'(read_select_r != '0) +
                            32'(return_valid_r) &&
        wr_ptr_r == rd_ptr_r + ADDR_W'(ram_count_r) + ADDR_W'(chk_write_stages) &&
        out_tail_r == out_head_r + OUT_W'(out_count_r);
    chk_one_hot_ok = (chk_write_branches & (chk_write_branches - 1'b1)) == '0 &&
                     (chk_read_branches & (chk_read_branches - 1'b1)) == '0 &&
                     (chk_write_groups & (chk_write_groups - 1'b1)) == '0 &&
                     (chk_read_groups & (chk_read_groups - 1'b1)) == '0 &&
                     (read_select_r & (read_select_r - 1'b1)) == '0;

    chk_addr_ok = !write_r.valid || write_r.addr == wr_ptr_r - ADDR_W'(1);
    if (read_r.valid && read_r.addr != rd_ptr_r - ADDR_W'(1)) chk_addr_ok = 1'b0;
    for (int branch = 0; branch < BRANCHES; branch++) begin
      if (write_branch_r[branch].valid && (write_branch_r[branch].addr != chk_write_branch_addr ||
          32'(chk_write_branch_addr >> BRANCH_SHIFT) != branch)) begin
        chk_addr_ok = 1'b0;
      end
      if (read_branch_r[branch].valid && (read_branch_r[branch].addr != chk_read_branch_addr ||
          32'(chk_read_branch_addr >> BRANCH_SHIFT) != branch)) begin
        chk_addr_ok = 1'b0;
      end
    end
    for (int group = 0; group < GROUPS; group++) begin
      if (write_group_r[group].en && (32'(chk_write_group_addr >> ROW_W) != group ||
                                       write_group_r[group].row != ROW_W'(chk_write_group_addr))) begin
        chk_addr_ok = 1'b0;
      end
      if (read_group_r[group].en && (32'(chk_read_group_addr >> ROW_W) != group ||
                                       read_group_r[group].row != ROW_W'(chk_read_group_addr))) begin
        chk_addr_ok = 1'b0;
      end
    end
  end
`endif

`ifdef FORMAL
  // Counts, one-hot stages and tree addresses
  always_ff @(posedge i_clk) begin
    if (i_rst_n) assert (chk_counts_ok && chk_one_hot_ok && chk_addr_ok);
  end
`endif

`ifndef SYNTHESIS
  // Stage counts and tree addresses follow the pointers
  property p_stage_addresses;
    @(posedge i_clk) disable iff (!i_rst_n) chk_counts_ok && chk_one_hot_ok && chk_addr_ok;
  endproperty
  assert property (p_stage_addresses);

  // Shapes the banking relies on
  initial begin
    if ((1 << ADDR_W) != DEPTH || (GROUPS & (GROUPS - 1)) != 0 || GROUPS % BRANCHES != 0
        || (1 << OUT_W) != OUT_DEPTH || OUT_DEPTH < READ_STAGES + 2 || GROUPS > DEPTH)
      $fatal(1, "pv_cabac_fifo: unsupported shape");
  end

  // Every entry is in exactly one place
  logic [COUNT_W-1:0] write_stages;

  assign write_stages = COUNT_W'(write_r.valid) + COUNT_W'(write_branch_any)
                        + COUNT_W'(ram_written);

  property p_count_conserved;
    @(posedge i_clk) disable iff (!i_rst_n)
      32'(count_r) == 32'(write_stages) + 32'(ram_count_r) + 32'(in_flight_r) + 32'(out_count_r);
  endproperty
  assert property (p_count_conserved);

  property p_one_branch;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        branch_valids(1'b1)
    ) && $onehot0(
        branch_valids(1'b0)
    );
  endproperty
  assert property (p_one_branch);

  property p_one_group_written;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        write_group_enables()
    );
  endproperty
  assert property (p_one_group_written);

  property p_one_group_read;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        read_select_r
    );
  endproperty
  assert property (p_one_group_read);

  property p_read_bounded;
    @(posedge i_clk) disable iff (!i_rst_n)
      32'(out_count_r) + 32'(in_flight_r) <= OUT_DEPTH && 32'(count_r) <= DEPTH;
  endproperty
  assert property (p_read_bounded);

  property p_no_pop_when_empty;
    @(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty;
  endproperty
  assert property (p_no_pop_when_empty);

  property p_output_held;
    @(posedge i_clk) disable iff (!i_rst_n) (!o_empty && !i_pop) |=> (!o_empty && $stable(
        o_data
    ));
  endproperty
  assert property (p_output_held);

  // Tokens leave in the order they came, none lost
  logic [WIDTH-1:0] shadow_q[$];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_q.delete();
    end else begin
      if (pop) begin
        assert (shadow_q.size() != 0 && o_data == shadow_q[0])
        else $error("pv_cabac_fifo: token %h popped out of order", o_data);
        if (shadow_q.size() != 0) void'(shadow_q.pop_front());
      end
      if (push) shadow_q.push_back(i_data);
    end
  end

  function automatic logic [BRANCHES-1:0] branch_valids(input logic write);
    logic [BRANCHES-1:0] valids;
    for (int branch = 0; branch < BRANCHES; branch++) begin
      valids[branch] = write ? write_branch_r[branch].valid : read_branch_r[branch].valid;
    end
    return valids;
  endfunction

  function automatic logic [GROUPS-1:0] write_group_enables();
    logic [GROUPS-1:0] enables;
    for (int group = 0; group < GROUPS; group++) enables[group] = write_group_r[group].en;
    return enables;
  endfunction
`endif

`ifdef PV_CABAC_FIFO_CHECK
  `undef PV_CABAC_FIFO_CHECK
`endif

endmodule
