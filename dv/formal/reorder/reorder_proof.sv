module reorder_proof
  import pnj_pkg::*;
(
    input logic       clk_i,
    input slot_kind_e admit_kind_i,
    input logic       entry_valid_i,
    input seq_t       entry_seq_i,
    input logic       entry_hit_i,
    input logic       host_valid_i,
    input logic       acl_valid_i,
    input logic       nh_room_i
);

  localparam int unsigned Delay = 2;
  localparam int unsigned Bound = 3;

  typedef logic [7:0] count_t;

  logic                            rst_ni;
  admit_t                          admit;
  trie_result_t                    entry;
  host_result_t                    host;
  acl_result_t                     acl;
  logic                            retire_valid;
  reorder_out_t                    retire;
  logic                            credit;

  logic         [             3:0] cycle_q = '0;
  count_t                          admitted_q;
  count_t                          retired_q;
  count_t                          credited_q;
  count_t                          host_seen_q;
  count_t                          acl_seen_q;
  count_t                          ready_q;
  logic         [ReorderDepth-1:0] pending_q;
  logic         [ReorderDepth-1:0] returned_q;
  logic         [       Delay-1:0] delay_valid_q;
  seq_t                            delay_seq_q   [Delay];
  count_t                          entry_ident;
  logic                            admit_any;
  logic                            head_complete;
  logic         [             2:0] wait_q;

  pnj_reorder dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .admit_i       (admit),
      .entry_valid_i (entry_valid_i),
      .entry_seq_i   (entry_seq_i),
      .entry_i       (entry),
      .host_valid_i  (host_valid_i),
      .host_i        (host),
      .acl_valid_i   (acl_valid_i),
      .acl_i         (acl),
      .nh_room_i     (nh_room_i),
      .retire_valid_o(retire_valid),
      .retire_o      (retire),
      .credit_o      (credit)
  );

  // reset in the first cycle only
  assign rst_ni = cycle_q != '0;
  always_ff @(posedge clk_i) begin
    if (cycle_q != '1) cycle_q <= cycle_q + 1'b1;
  end

  // slots admitted in sequence order while a credit is free, each carrying its admission number
  // in the tag and in every result
  assign admit_any = admit_kind_i != SlotIdle && rst_ni;
  always_comb begin
    admit = '0;
    admit.kind = admit_any ? admit_kind_i : SlotIdle;
    admit.seq = seq_t'(admitted_q);
    admit.req.tag = tag_t'(admitted_q);
    entry_ident = retired_q + count_t'(seq_t'(entry_seq_i - seq_t'(retired_q)));
    entry = '0;
    entry.hit = entry_hit_i;
    entry.len = entry_ident;
    host = '0;
    host.result.value = NextHopWidth'(host_seen_q);
    acl = '0;
    acl.action = acl_seen_q;
  end

  // a trie result once per admitted slot in any order, host and acl results in admission
  // order, each at least Delay cycles after admission
  always_comb begin
    assume (!admit_any || count_t'(admitted_q - credited_q) < count_t'(ReorderDepth));
    assume (!entry_valid_i || pending_q[entry_seq_i]);
    assume (!host_valid_i || host_seen_q != ready_q);
    assume (!acl_valid_i || acl_seen_q != ready_q);
  end

  assign head_complete = retired_q != admitted_q && returned_q[seq_t'(retired_q)]
      && host_seen_q != retired_q && acl_seen_q != retired_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      admitted_q <= '0;
      retired_q <= '0;
      credited_q <= '0;
      host_seen_q <= '0;
      acl_seen_q <= '0;
      ready_q <= '0;
      pending_q <= '0;
      returned_q <= '0;
      delay_valid_q <= '0;
      wait_q <= '0;
    end else begin
      if (admit_any) admitted_q <= admitted_q + 1'b1;
      if (credit) credited_q <= credited_q + 1'b1;
      if (retire_valid) begin
        retired_q <= retired_q + 1'b1;
        returned_q[seq_t'(retired_q)] <= 1'b0;
      end
      delay_valid_q  <= {delay_valid_q[Delay-2:0], admit_any};
      delay_seq_q[0] <= admit.seq;
      for (int d = 1; d < Delay; d++) delay_seq_q[d] <= delay_seq_q[d-1];
      if (delay_valid_q[Delay-1]) begin
        pending_q[delay_seq_q[Delay-1]] <= 1'b1;
        ready_q <= ready_q + 1'b1;
      end
      if (entry_valid_i) begin
        pending_q[entry_seq_i]  <= 1'b0;
        returned_q[entry_seq_i] <= 1'b1;
      end
      if (host_valid_i) host_seen_q <= host_seen_q + 1'b1;
      if (acl_valid_i) acl_seen_q <= acl_seen_q + 1'b1;
      wait_q <= (head_complete && nh_room_i && !retire_valid) ? wait_q + 1'b1 : '0;
    end
  end

  always_comb begin
    if (rst_ni) begin
      // retirement in admission order, each slot once, with its own results
      if (retire_valid) begin
        assert (retire.kind != SlotIdle);
        assert (retired_q != admitted_q);
        assert (returned_q[seq_t'(retired_q)]);
        assert (retire.tag == tag_t'(retired_q));
        assert (retire.trie.len == retired_q);
        assert (retire.host.result.value == NextHopWidth'(retired_q));
        assert (retire.acl.action == retired_q);
      end
      // one credit per retirement
      assert (credit == retire_valid);
      // a head with every result in and room downstream leaves within Bound cycles
      assert (wait_q < 3'(Bound));
    end
  end

endmodule
