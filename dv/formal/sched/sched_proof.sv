module sched_proof
  import pnj_pkg::*;
(
    input logic            clk_i,
    input logic            req_valid_i,
    input logic            maint_valid_i,
    input maint_op_t       maint_op_i,
    input logic            bubble_i,
    input logic      [7:0] maint_share_i,
    input logic            credit_i,
    input logic            watch_i
);

  localparam int unsigned InputDepth = 2;
  localparam int unsigned CreditLatency = 4;
  localparam int unsigned Bound = 16;

  typedef logic [7:0] count_t;

  logic              rst_ni;
  lookup_req_t       req;
  logic              req_ready;
  logic              maint_ready;
  slot_t             slot;
  admit_t            admit;
  logic              lookup_accept;
  logic              stall;

  logic        [3:0] cycle_q = '0;
  logic              req_stalled_q;
  logic              maint_stalled_q;
  maint_op_t         maint_op_q;
  logic              bubble_q;
  logic        [7:0] maint_share_q;
  count_t            accepted_q;
  count_t            lookups_admitted_q;
  count_t            admitted_q;
  count_t            credited_q;
  count_t            flight;
  logic        [3:0] credit_age_q;
  logic              lookup_admit;
  logic              admit_any;
  logic              watching_q;
  logic              watched_q;
  count_t            watch_tag_q;
  logic        [5:0] watch_age_q;

  pnj_sched #(
      .InputDepth(InputDepth)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .sweep_done_i   (1'b1),
      .req_valid_i    (req_valid_i),
      .req_ready_o    (req_ready),
      .req_i          (req),
      .maint_valid_i  (maint_valid_i),
      .maint_ready_o  (maint_ready),
      .maint_op_i     (maint_op_i),
      .maint_key_i    ('0),
      .bubble_i       (bubble_i),
      .credit_i       (credit_i),
      .maint_share_i  (maint_share_i),
      .hash_seed_i    ('0),
      .slot_o         (slot),
      .admit_o        (admit),
      .lookup_accept_o(lookup_accept),
      .stall_o        (stall)
  );

  // reset in the first cycle only
  assign rst_ni = cycle_q != '0;
  always_ff @(posedge clk_i) begin
    if (cycle_q != '1) cycle_q <= cycle_q + 1'b1;
  end

  // requests numbered in acceptance order
  always_comb begin
    req = '0;
    req.tag = tag_t'(accepted_q);
  end

  assign lookup_admit = admit.kind == SlotLookup;
  assign admit_any = admit.kind != SlotIdle;
  assign flight = admitted_q - credited_q;

  // the reorder buffer returns one credit per admitted slot, a cycle or more after admission
  always_comb begin
    assume (!(req_stalled_q && !req_valid_i));
    assume (!(maint_stalled_q && !(maint_valid_i && maint_op_i == maint_op_q)));
    assume (!credit_i || flight != '0);
`ifdef BOUND
    // fairness, with credits within CreditLatency cycles, the maintenance share of the rate
    // envelope and no bubble in two cycles running. A share of 2 with a bubble every other
    // cycle gives every slot to maintenance.
    assume (flight == '0 || credit_i || credit_age_q < 4'(CreditLatency));
    assume (!(bubble_i && bubble_q));
    assume (maint_share_i == '0 || maint_share_i >= 8'd16);
    assume (cycle_q < 4'd2 || maint_share_i == maint_share_q);
`endif
  end

  always_ff @(posedge clk_i) begin
    req_stalled_q <= rst_ni && req_valid_i && !req_ready;
    maint_stalled_q <= rst_ni && maint_valid_i && !maint_ready;
    maint_op_q <= maint_op_i;
    bubble_q <= bubble_i;
    maint_share_q <= maint_share_i;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      accepted_q <= '0;
      lookups_admitted_q <= '0;
      admitted_q <= '0;
      credited_q <= '0;
      credit_age_q <= '0;
      watching_q <= 1'b0;
      watched_q <= 1'b0;
    end else begin
      if (lookup_accept) accepted_q <= accepted_q + 1'b1;
      if (lookup_admit) lookups_admitted_q <= lookups_admitted_q + 1'b1;
      if (admit_any) admitted_q <= admitted_q + 1'b1;
      if (credit_i) credited_q <= credited_q + 1'b1;
      credit_age_q <= (credit_i || flight == '0) ? '0 : credit_age_q + 1'b1;
      if (lookup_accept && watch_i && !watched_q) begin
        watching_q  <= 1'b1;
        watched_q   <= 1'b1;
        watch_tag_q <= accepted_q;
        watch_age_q <= '0;
      end else if (watching_q) begin
        watch_age_q <= watch_age_q + 1'b1;
        if (lookup_admit && admit.req.tag == tag_t'(watch_tag_q)) watching_q <= 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      // lookups admitted in acceptance order, each once, none held past the input queue
      if (lookup_admit) begin
`ifdef ORDER
        assert (admit.req.tag == tag_t'(lookups_admitted_q));
`endif
        assert (lookups_admitted_q != accepted_q);
      end
      assert (count_t'(accepted_q - lookups_admitted_q) <= count_t'(InputDepth + 1));
      // sequence numbers in issue order, and never more slots out than reorder entries
      if (admit_any) assert (admit.seq == seq_t'(admitted_q));
      assert (flight <= count_t'(ReorderDepth));
`ifdef BOUND
      assert (!watching_q || watch_age_q < 6'(Bound));
`endif
      // invariants that let induction close
      assert (dut.seq_q == seq_t'(admitted_q + count_t'(admit_any)));
      assert (32'(dut.credits_q) + 32'(flight) + 32'(admit_any) == ReorderDepth);
      assert (count_t'(dut.lookup_count) + lookups_admitted_q + count_t'(lookup_admit)
              == accepted_q);
      assert (dut.flow_count == dut.lookup_count);
      assert (dut.lookup_count <= 2'(InputDepth));
      assert (dut.u_route_fifo.count_q == dut.lookup_count);
      assert (dut.u_flow_fifo.count_q == dut.flow_count);
      assert (dut.u_flow_fifo.read_ptr_q == dut.u_route_fifo.read_ptr_q);
      assert (dut.u_flow_fifo.write_ptr_q == dut.u_route_fifo.write_ptr_q);
      assert (1'(dut.u_route_fifo.write_ptr_q - dut.u_route_fifo.read_ptr_q)
              == 1'(dut.lookup_count));
    end
  end

endmodule
