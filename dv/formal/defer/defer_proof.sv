module defer_proof
  import pnj_pkg::*;
(
    input logic      clk_i,
    input logic      push_valid_i,
    input free_req_t push_i,
    input logic      commit_i,
    input mtag_t     commit_mtag_i,
    input logic      abort_i,
    input retire_t   retire_i,
    input logic      pop_i
);

  localparam int unsigned Depth = 4;
  localparam int unsigned Groups = 2;

  logic            rst_ni;
  logic            push_ready;
  logic            head_valid;
  free_req_t       head;
  logic            empty;

  logic      [3:0] cycle_q = '0;
  logic      [3:0] pushed_q = '0;
  logic      [3:0] command_q = '0;
  logic      [3:0] released_q = '0;
  logic      [3:0] popped_q = '0;
  logic      [3:0] waiting;
  logic      [9:0] next_mtag_q = '0;
  mtag_t           group_mtag_q       [Groups];
  logic      [3:0] group_last_q       [Groups];
  logic      [1:0] group_count_q = '0;
  logic            group_read_q = '0;
  logic            group_write_q = '0;
  logic            oldest_retires;
  logic            group_opens;

  pnj_alloc_defer #(
      .Depth (Depth),
      .Groups(Groups)
  ) dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid_i (push_valid_i),
      .push_ready_o (push_ready),
      .push_i       (push_i),
      .commit_i     (commit_i),
      .commit_mtag_i(commit_mtag_i),
      .abort_i      (abort_i),
      .retire_i     (retire_i),
      .head_valid_o (head_valid),
      .head_o       (head),
      .pop_i        (pop_i),
      .empty_o      (empty)
  );

  // reset in the first cycle only
  assign rst_ni = cycle_q != '0;
  always_ff @(posedge clk_i) begin
    if (cycle_q != '1) cycle_q <= cycle_q + 1'b1;
  end

  // the allocator and the updaters
  assign oldest_retires = retire_i.valid && group_count_q != '0
      && retire_i.mtag == group_mtag_q[group_read_q];
  assign waiting = released_q - popped_q;
  assign group_opens = commit_i && pushed_q != command_q;

  always_comb begin
    assume (!(push_valid_i && (commit_i || abort_i)));
    assume (!(commit_i && abort_i));
    assume (!pop_i || head_valid);
    assume (push_i.addr == ptr_t'(pushed_q));
    assume (commit_mtag_i == {1'b0, next_mtag_q});
    // an older commit tag or one that belongs to no group
    assume (!retire_i.valid || oldest_retires || retire_i.mtag[MtagWidth-1]);
  end

  // frees numbered in push order, and an abort drops the open command's frees
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pushed_q <= '0;
      command_q <= '0;
      released_q <= '0;
      popped_q <= '0;
      next_mtag_q <= '0;
      group_count_q <= '0;
      group_read_q <= 1'b0;
      group_write_q <= 1'b0;
    end else begin
      if (push_valid_i && push_ready) pushed_q <= pushed_q + 1'b1;
      if (abort_i) pushed_q <= command_q;
      if (commit_i) begin
        command_q   <= pushed_q;
        next_mtag_q <= next_mtag_q + 1'b1;
      end
      if (group_opens) begin
        group_mtag_q[group_write_q] <= commit_mtag_i;
        group_last_q[group_write_q] <= pushed_q;
        group_write_q <= !group_write_q;
      end
      if (oldest_retires) begin
        released_q   <= group_last_q[group_read_q];
        group_read_q <= !group_read_q;
      end
      group_count_q <= group_count_q + 2'(group_opens) - 2'(oldest_retires);
      if (pop_i) popped_q <= popped_q + 1'b1;
    end
  end

  // a free leaves only after its commit slot retired, once, in push order
  always_comb begin
    if (rst_ni && head_valid) begin
      assert (head.addr == ptr_t'(popped_q));
      assert (waiting != '0 && waiting <= 4'(Depth));
    end
    // the shadow queue and the unit agree, which lets induction close
    if (rst_ni) begin
      assert (dut.write_q == 3'(pushed_q));
      assert (dut.read_q == 3'(popped_q));
      assert (dut.command_q == 3'(command_q));
      assert (dut.released_q == 3'(released_q));
      assert (4'(pushed_q - popped_q) <= 4'(Depth));
      assert (4'(command_q - popped_q) <= 4'(pushed_q - popped_q));
      assert (4'(released_q - popped_q) <= 4'(command_q - popped_q));
      assert (dut.group_count_q == group_count_q);
      assert (dut.group_read_q == group_read_q);
      assert (dut.group_write_q == group_write_q);
      assert (group_write_q == 1'(group_read_q + group_count_q));
      assert (dut.head_valid_q == (head_valid));
      for (int g = 0; g < Groups; g++) begin
        if (2'(1'(g - group_read_q)) < group_count_q) begin
          assert (dut.groups_q[g].mtag == group_mtag_q[g]);
          assert (dut.groups_q[g].last == 3'(group_last_q[g]));
          assert (!group_mtag_q[g][MtagWidth-1]);
          assert (4'(group_last_q[g] - popped_q) <= 4'(command_q - popped_q));
          assert (4'(group_last_q[g] - popped_q) > 4'(released_q - popped_q));
        end
      end
      if (group_count_q != '0) begin
        assert (group_last_q[!group_write_q] == command_q);
      end
      if (group_count_q == 2'(Groups)) begin
        assert (4'(group_last_q[group_read_q] - popped_q)
                < 4'(group_last_q[!group_read_q] - popped_q));
        assert (pushed_q == command_q);
      end
      for (int k = 0; k < Depth; k++) begin
        if (4'(k) < 4'(pushed_q - popped_q)) begin
          assert (dut.entries_q[2'(popped_q+4'(k))].addr == ptr_t'(4'(popped_q + 4'(k))));
        end
      end
    end
    if (rst_ni) begin
      assert (group_count_q <= 2'(Groups));
      assert (!group_opens || group_count_q != 2'(Groups));
    end
  end

endmodule
