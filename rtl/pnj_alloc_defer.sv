`include "pnj_assert.svh"

module pnj_alloc_defer
  import pnj_pkg::*;
#(
    parameter int unsigned Depth  = 64,
    parameter int unsigned Groups = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic      push_valid_i,
    output logic      push_ready_o,
    input  free_req_t push_i,

    input logic    commit_i,
    input mtag_t   commit_mtag_i,
    input logic    abort_i,
    input retire_t retire_i,

    output logic      head_valid_o,
    output free_req_t head_o,
    input  logic      pop_i,
    output logic      empty_o
);

  localparam int unsigned IndexWidth = $clog2(Depth);
  localparam int unsigned PointerWidth = IndexWidth + 1;
  localparam int unsigned GroupIndexWidth = (Groups > 1) ? $clog2(Groups) : 1;
  localparam int unsigned GroupCountWidth = $clog2(Groups + 1);

  typedef logic [PointerWidth-1:0] pointer_t;

  typedef struct packed {
    mtag_t    mtag;
    pointer_t last;
  } group_t;

  free_req_t                       entries_q     [ Depth];
  pointer_t                        write_q;
  pointer_t                        read_q;
  pointer_t                        command_q;
  pointer_t                        released_q;
  group_t                          groups_q      [Groups];
  logic      [GroupIndexWidth-1:0] group_read_q;
  logic      [GroupIndexWidth-1:0] group_write_q;
  logic      [GroupCountWidth-1:0] group_count_q;
  logic                            push;
  logic                            group_push;
  logic                            group_pop;
  logic                            head_valid_q;
  free_req_t                       head_q;

  function automatic logic [GroupIndexWidth-1:0] next_group(
      input logic [GroupIndexWidth-1:0] index);
    return (index == GroupIndexWidth'(Groups - 1)) ? '0 : index + 1'b1;
  endfunction

  // frees wait while every group is taken, so the command's commit always finds one
  assign push_ready_o = ((write_q - read_q) != pointer_t'(Depth)) &&
                        (group_count_q != GroupCountWidth'(Groups));
  assign push = push_valid_i && push_ready_o;

  // a commit with no frees opens no group
  assign group_push = commit_i && (write_q != command_q);
  assign group_pop = (group_count_q != '0) && retire_i.valid &&
                     (retire_i.mtag == groups_q[group_read_q].mtag);

  // the head is registered; it is not offered again in the cycle after a pop
  assign head_valid_o = head_valid_q;
  assign head_o = head_q;
  assign empty_o = read_q == write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      read_q <= '0;
      command_q <= '0;
      released_q <= '0;
      group_read_q <= '0;
      group_write_q <= '0;
      group_count_q <= '0;
      head_valid_q <= 1'b0;
    end else begin
      head_valid_q <= !pop_i && (read_q != released_q);
      if (push) begin
        write_q <= write_q + 1'b1;
      end
      if (pop_i) begin
        read_q <= read_q + 1'b1;
      end
      if (commit_i) begin
        command_q <= write_q;
      end
      if (abort_i) begin
        write_q <= command_q;
      end
      if (group_pop) begin
        released_q   <= groups_q[group_read_q].last;
        group_read_q <= next_group(group_read_q);
      end
      if (group_push) begin
        group_write_q <= next_group(group_write_q);
      end
      group_count_q <= group_count_q + GroupCountWidth'(group_push) - GroupCountWidth'(group_pop);
    end
  end

  // storage needs no reset: an entry is read only after it was written
  always_ff @(posedge clk_i) begin
    head_q <= entries_q[read_q[IndexWidth-1:0]];
    if (push) begin
      entries_q[write_q[IndexWidth-1:0]] <= push_i;
    end
    if (group_push) begin
      groups_q[group_write_q].mtag <= commit_mtag_i;
      groups_q[group_write_q].last <= write_q;
    end
  end

  `PNJ_ASSERT(group_room_a, group_push |-> (group_count_q != GroupCountWidth'(Groups)))
  `PNJ_ASSERT(pop_released_a, pop_i |-> head_valid_o)
  `PNJ_ASSERT(no_push_at_commit_a, !(push && (commit_i || abort_i)))
  `PNJ_ASSERT(
      order_a,
      ((released_q - read_q) <= (command_q - read_q)) && ((command_q - read_q) <= (write_q - read_q)))

endmodule
