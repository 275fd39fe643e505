`include "pnj_assert.svh"

module pnj_reorder
  import pnj_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  admit_t       admit_i,
    input  logic         entry_valid_i,
    input  seq_t         entry_seq_i,
    input  trie_result_t entry_i,
    input  logic         host_valid_i,
    input  host_result_t host_i,
    input  logic         acl_valid_i,
    input  acl_result_t  acl_i,
    input  logic         nh_room_i,
    output logic         retire_valid_o,
    output reorder_out_t retire_o,
    output logic         credit_o
);

  localparam int unsigned CountWidth = $clog2(ReorderDepth + 1);

  typedef logic [CountWidth-1:0] count_t;

  typedef struct packed {
    slot_kind_e kind;
    tag_t       tag;
    family_e    family;
    hash_t      hash;
    maint_op_t  op;
  } side_t;

  logic                            admit;
  side_t                           side_wdata;
  side_t                           side_head;
  logic                            side_perr;

  seq_t                            head_q;
  seq_t                            head_d;
  count_t                          outstanding_q;
  logic         [ReorderDepth-1:0] written_q;

  trie_result_t                    trie_rdata;
  logic                            trie_perr;
  logic                            staged_valid_q;
  seq_t                            staged_seq_q;
  trie_result_t                    staged_q;
  logic                            staged_at_head;
  logic                            forward_valid_q;
  trie_result_t                    forward_q;
  logic                            entry_at_head;
  trie_result_t                    head_trie;
  logic                            head_written;

  seq_t                            host_seq_q;
  count_t                          host_count_q;
  logic                            host_lag_q;
  host_result_t                    host_head;
  logic                            host_perr;
  logic                            host_ready;

  seq_t                            acl_seq_q;
  count_t                          acl_count_q;
  logic                            acl_lag_q;
  acl_result_t                     acl_head;
  logic                            acl_perr;
  logic                            acl_ready;

  logic                            retire;
  reorder_out_t                    retire_d;
  logic                            retire_valid_q;
  reorder_out_t                    retire_q;

  // Every store is indexed by sequence number and read one cycle ahead at the next head, so the
  // head's words are on the read ports when it becomes ready.
  assign admit = admit_i.kind != SlotIdle;
  assign side_wdata = '{
          kind: admit_i.kind,
          tag: admit_i.req.tag,
          family: admit_i.req.family,
          hash: admit_i.hash,
          op: admit_i.op
      };

  pnj_rf_1r1w #(
      .Depth(ReorderDepth),
      .Width($bits(side_t))
  ) u_side (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (admit),
      .waddr_i(admit_i.seq),
      .wdata_i(side_wdata),
      .raddr_i(head_d),
      .rdata_o(side_head),
      .rperr_o(side_perr)
  );

  pnj_rf_1r1w #(
      .Depth(ReorderDepth),
      .Width($bits(trie_result_t))
  ) u_trie (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (staged_valid_q),
      .waddr_i(staged_seq_q),
      .wdata_i(staged_q),
      .raddr_i(head_d),
      .rdata_o(trie_rdata),
      .rperr_o(trie_perr)
  );

  pnj_rf_1r1w #(
      .Depth(ReorderDepth),
      .Width($bits(host_result_t))
  ) u_host (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (host_valid_i),
      .waddr_i(host_seq_q),
      .wdata_i(host_i),
      .raddr_i(head_d),
      .rdata_o(host_head),
      .rperr_o(host_perr)
  );

  pnj_rf_1r1w #(
      .Depth(ReorderDepth),
      .Width($bits(acl_result_t))
  ) u_acl (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (acl_valid_i),
      .waddr_i(acl_seq_q),
      .wdata_i(acl_i),
      .raddr_i(head_d),
      .rdata_o(acl_head),
      .rperr_o(acl_perr)
  );

  // head readiness
  // A trie entry is registered before it is written, because its parity and the write fan-out
  // to every row do not fit behind the result stage in one cycle. Until the register file
  // returns it, the head takes it from the input, the staging register or the forward register,
  // the last covering a write in the cycle its address was read. Host and acl results count one
  // cycle late for that read, which costs nothing since they arrive well ahead of the trie entry.
  assign entry_at_head  = entry_valid_i && (entry_seq_i == head_q);
  assign staged_at_head = staged_valid_q && (staged_seq_q == head_q);
  assign head_written   = written_q[head_q] || entry_at_head;
  always_comb begin
    if (entry_at_head) begin
      head_trie = entry_i;
    end else if (staged_at_head) begin
      head_trie = staged_q;
    end else if (forward_valid_q) begin
      head_trie = forward_q;
    end else begin
      head_trie = trie_rdata;
    end
  end
  assign host_ready = host_count_q > count_t'(host_lag_q);
  assign acl_ready = acl_count_q > count_t'(acl_lag_q);
  assign retire = head_written && host_ready && acl_ready && nh_room_i;
  assign head_d = head_q + SeqWidth'(retire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      outstanding_q <= '0;
      written_q <= '0;
      staged_valid_q <= 1'b0;
      forward_valid_q <= 1'b0;
      host_seq_q <= '0;
      host_count_q <= '0;
      host_lag_q <= 1'b0;
      acl_seq_q <= '0;
      acl_count_q <= '0;
      acl_lag_q <= 1'b0;
      retire_valid_q <= 1'b0;
    end else begin
      head_q <= head_d;
      outstanding_q <= outstanding_q + count_t'(admit) - count_t'(retire);
      if (entry_valid_i) begin
        written_q[entry_seq_i] <= 1'b1;
      end
      if (retire) begin
        written_q[head_q] <= 1'b0;
      end
      staged_valid_q <= entry_valid_i;
      forward_valid_q <= staged_valid_q && (staged_seq_q == head_d);
      host_seq_q <= host_seq_q + SeqWidth'(host_valid_i);
      host_count_q <= host_count_q + count_t'(host_valid_i) - count_t'(retire);
      host_lag_q <= host_valid_i;
      acl_seq_q <= acl_seq_q + SeqWidth'(acl_valid_i);
      acl_count_q <= acl_count_q + count_t'(acl_valid_i) - count_t'(retire);
      acl_lag_q <= acl_valid_i;
      retire_valid_q <= retire;
    end
  end

  always_ff @(posedge clk_i) begin
    staged_seq_q <= entry_seq_i;
    staged_q <= entry_i;
    forward_q <= staged_q;
  end

  // retirement
  // a word of the head that fails parity in these stores flags the response
  always_comb begin
    retire_d.kind = side_head.kind;
    retire_d.tag = side_head.tag;
    retire_d.family = side_head.family;
    retire_d.hash = side_head.hash;
    retire_d.trie = head_trie;
    retire_d.trie.perr = head_trie.perr || side_perr || host_perr || acl_perr
        || (trie_perr && !entry_at_head && !staged_at_head && !forward_valid_q);
    retire_d.host = host_head;
    retire_d.acl = acl_head;
    retire_d.op = side_head.op;
  end

  always_ff @(posedge clk_i) begin
    if (retire) begin
      retire_q <= retire_d;
    end
  end

  assign retire_valid_o = retire_valid_q;
  assign retire_o = retire_q;
  assign credit_o = retire_valid_q;

  // order and occupancy
  `PNJ_ASSERT(admit_in_order_a, admit |-> admit_i.seq == head_q + SeqWidth'(outstanding_q))
  `PNJ_ASSERT(admit_room_a, admit |-> outstanding_q < count_t'(ReorderDepth))
  `PNJ_ASSERT(outstanding_bound_a, outstanding_q <= count_t'(ReorderDepth))
  `PNJ_ASSERT(entry_outstanding_a,
              entry_valid_i |-> count_t'(SeqWidth'(entry_seq_i - head_q)) < outstanding_q)
  `PNJ_ASSERT(entry_once_a, entry_valid_i |-> !written_q[entry_seq_i])
  `PNJ_ASSERT(retire_outstanding_a, retire |-> outstanding_q != '0)
  `PNJ_ASSERT(retire_in_order_a, retire |-> written_q[head_q] || entry_at_head)
  `PNJ_ASSERT(head_steps_a, retire |=> head_q == $past(head_q) + 1'b1)
  `PNJ_ASSERT(retire_admitted_a, retire |-> !($past(admit) && $past(admit_i.seq) == head_q))
  `PNJ_ASSERT(host_outstanding_a, host_count_q <= outstanding_q)
  `PNJ_ASSERT(acl_outstanding_a, acl_count_q <= outstanding_q)
  `PNJ_ASSERT(host_admitted_a, host_valid_i |-> host_count_q < outstanding_q)
  `PNJ_ASSERT(acl_admitted_a, acl_valid_i |-> acl_count_q < outstanding_q)
  `PNJ_ASSERT(retire_work_a, retire |-> side_head.kind != SlotIdle)

endmodule
