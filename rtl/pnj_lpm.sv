`include "pnj_assert.svh"

module pnj_lpm
  import pnj_pkg::*;
#(
    parameter bit Reduced = 1'b0
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        req_valid_i,
    output logic        req_ready_o,
    input  lookup_req_t req_i,
    output logic        rsp_valid_o,
    input  logic        rsp_ready_i,
    output lookup_rsp_t rsp_o,
    input  logic        cmd_tvalid_i,
    output logic        cmd_tready_o,
    input  logic [63:0] cmd_tdata_i,
    input  logic        cmd_tlast_i,
    output logic        cpl_tvalid_o,
    input  logic        cpl_tready_i,
    output logic [63:0] cpl_tdata_o,
    output logic        cpl_tlast_o,
    input  logic        apb_psel_i,
    input  logic        apb_penable_i,
    input  logic        apb_pwrite_i,
    input  logic [11:0] apb_paddr_i,
    input  logic [31:0] apb_pwdata_i,
    output logic [31:0] apb_prdata_o,
    output logic        apb_pready_o,
    output logic        apb_pslverr_o,
    output logic        irq_o
);

  // the host table reports each way on its own parity event
  localparam int unsigned NumPerr = NumRet + 1;
  localparam int unsigned PerrHostWay1 = NumRet;

  logic rst_n;

  // slots between the lookup units
  slot_t slot_sched;
  slot_t slot_vrf;
  slot_t slot_root;
  slot_t slot_stage_in[1:NumStages];
  slot_t slot_stage_out[1:NumStages];
  slot_t slot_done;
  admit_t admit;

  // maintenance plumbing
  wdata_push_t wdata;
  logic [NumMem-1:0] wdata_pop;
  mret_t [NumRet-1:0] ret;
  perr_event_t [NumPerr-1:0] perr;
  logic [NumStages-1:0][1:0] stage_pop;
  logic [1:0] nexthop_pop;
  logic vrf_pop;
  logic root_pop;
  logic result_pop;

  // scheduler side
  logic maint_valid;
  logic maint_ready;
  maint_op_t maint_op;
  key_t maint_key;
  logic bubble;
  logic credit;
  logic [7:0] maint_share;
  hash_t hash_seed;
  logic lookup_accept;
  logic stall;
  logic recirc;
  logic sweep_done;
  logic vrf_sweep_done;
  logic nexthop_sweep_done;

  // reorder and resolver
  logic entry_valid;
  seq_t entry_seq;
  trie_result_t entry;
  logic host_valid;
  host_result_t host_result;
  logic [1:0] host_pop;
  logic host_sweep_done;
  logic host_cmd_valid;
  logic host_cmd_ready;
  route_cmd_t host_cmd;
  logic host_done;
  status_e host_status;
  logic [7:0] host_detail;
  logic acl_valid;
  acl_result_t acl_result;
  logic [NumMem-1:int'(MemAclBoundBase)] acl_pop;
  logic acl_sweep_done;
  logic acl_cmd_valid;
  logic acl_cmd_ready;
  acl_cmd_t acl_cmd;
  logic acl_done;
  status_e acl_status;
  logic [7:0] acl_detail;
  logic ecmp_cmd_valid;
  logic ecmp_cmd_ready;
  ecmp_cmd_t ecmp_cmd;
  logic ecmp_done;
  status_e ecmp_status;
  logic [7:0] ecmp_detail;
  logic ecmp_stub_done_q;
  logic update_parity;
  logic unused_cmds;
  logic nh_room;
  logic retire_valid;
  reorder_out_t retire;
  retire_t mretire;

  // update engine
  logic route_valid;
  logic route_ready;
  route_cmd_t route_cmd;
  logic route_done;
  status_e route_status;
  logic [7:0] route_detail;
  logic cpl_event;
  status_e cpl_event_status;
  logic engine_busy;
  logic [NumRequesters-1:0] req_valid;
  logic [NumRequesters-1:0] req_ready;
  maint_op_t [NumRequesters-1:0] req_op;
  key_t [NumRequesters-1:0] req_key;
  logic [NumRequesters-1:0][WdataWidth-1:0] req_wdata;
  mtag_t issued_mtag;
  logic slots_valid;
  logic [15:0] slots_count;
  logic alloc_valid;
  logic alloc_ready;
  alloc_req_t alloc_req;
  logic alloc_rsp_valid;
  alloc_rsp_t alloc_rsp;
  logic free_valid;
  logic free_ready;
  free_req_t free_req;
  logic cmd_start;
  logic cmd_commit;
  mtag_t commit_mtag;
  logic cmd_abort;
  logic alloc_busy;
  logic [NumAlloc-1:0][31:0] occupancy;
  logic lost_valid;
  logic [15:0] lost_words;
  logic route_done_q;
  status_e route_status_q;
  logic [7:0] route_detail_q;
  logic host_done_q;
  status_e host_status_q;
  logic [7:0] host_detail_q;
  logic acl_done_q;
  status_e acl_status_q;
  logic [7:0] acl_detail_q;
  logic acl_accept;
  logic [3:0] maint_queued_q;
  logic slots_settled;
  logic host_accept;
  logic updater_pending_q;
  logic [2:0] zero_slots_q;

  pnj_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  assign sweep_done = vrf_sweep_done && nexthop_sweep_done && host_sweep_done && acl_sweep_done;

  // registers
  pnj_regs #(
      .NumPerr(NumPerr)
  ) u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .apb_psel_i    (apb_psel_i),
      .apb_penable_i (apb_penable_i),
      .apb_pwrite_i  (apb_pwrite_i),
      .apb_paddr_i   (apb_paddr_i),
      .apb_pwdata_i  (apb_pwdata_i),
      .apb_prdata_o  (apb_prdata_o),
      .apb_pready_o  (apb_pready_o),
      .apb_pslverr_o (apb_pslverr_o),
      .irq_o         (irq_o),
      .maint_share_o (maint_share),
      .hash_seed_o   (hash_seed),
      .sweep_done_i  (sweep_done),
      .engine_busy_i (engine_busy),
      .lookup_accept_i(lookup_accept),
      .stall_i       (stall),
      .recirc_i      (recirc),
      .perr_i        (perr),
      .cpl_valid_i   (cpl_event),
      .cpl_status_i  (cpl_event_status),
      .update_parity_i(update_parity),
      .lost_valid_i  (lost_valid),
      .lost_words_i  (lost_words),
      .slots_valid_i (slots_valid || zero_slots_q[2]),
      .slots_i       (slots_valid ? slots_count : '0),
      .occupancy_i   (occupancy)
  );

  // admission
  pnj_sched u_sched (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .sweep_done_i   (sweep_done),
      .req_valid_i    (req_valid_i),
      .req_ready_o    (req_ready_o),
      .req_i          (req_i),
      .maint_valid_i  (maint_valid),
      .maint_ready_o  (maint_ready),
      .maint_op_i     (maint_op),
      .maint_key_i    (maint_key),
      .bubble_i       (bubble),
      .credit_i       (credit),
      .maint_share_i  (maint_share),
      .hash_seed_i    (hash_seed),
      .slot_o         (slot_sched),
      .admit_o        (admit),
      .lookup_accept_o(lookup_accept),
      .stall_o        (stall)
  );

  // vrf table and root
  pnj_vrf_table #(
      .Reduced(Reduced)
  ) u_vrf_table (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .slot_i      (slot_sched),
      .slot_o      (slot_vrf),
      .wdata_i     (wdata),
      .wdata_pop_o (vrf_pop),
      .ret_o       (ret[RetVrf]),
      .perr_o      (perr[RetVrf]),
      .sweep_done_o(vrf_sweep_done)
  );

  pnj_trie_root #(
      .Reduced(Reduced)
  ) u_trie_root (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .slot_i     (slot_vrf),
      .slot_o     (slot_root),
      .wdata_i    (wdata),
      .wdata_pop_o(root_pop),
      .ret_o      (ret[RetRoot]),
      .perr_o     (perr[RetRoot])
  );

  // recirculation merge and split
  pnj_recirc u_recirc (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .s0_slot_i  (slot_root),
      .s1_slot_o  (slot_stage_in[1]),
      .s10_slot_i (slot_stage_out[NumStages]),
      .done_slot_o(slot_done),
      .bubble_o   (bubble),
      .recirc_o   (recirc)
  );

  // stride-6 stages
  for (genvar stage = 1; stage <= NumStages; stage++) begin : gen_stage
    if (stage > 1) begin : gen_chain
      assign slot_stage_in[stage] = slot_stage_out[stage-1];
    end

    pnj_trie_stage #(
        .Stage  (stage),
        .Reduced(Reduced)
    ) u_trie_stage (
        .clk_i      (clk_i),
        .rst_ni     (rst_n),
        .slot_i     (slot_stage_in[stage]),
        .slot_o     (slot_stage_out[stage]),
        .wdata_i    (wdata),
        .wdata_pop_o(stage_pop[stage-1]),
        .ret_o      (ret[RetStageBase+stage-1]),
        .perr_o     (perr[RetStageBase+stage-1])
    );
  end

  // result stage and reorder
  pnj_result_stage #(
      .Reduced(Reduced)
  ) u_result_stage (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .slot_i       (slot_done),
      .entry_valid_o(entry_valid),
      .entry_seq_o  (entry_seq),
      .entry_o      (entry),
      .wdata_i      (wdata),
      .wdata_pop_o  (result_pop),
      .ret_o        (ret[RetResult]),
      .perr_o       (perr[RetResult])
  );

  // host table
  pnj_host_table #(
      .Reduced(Reduced)
  ) u_host_table (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .admit_i     (admit),
      .host_valid_o(host_valid),
      .host_o      (host_result),
      .wdata_i     (wdata),
      .wdata_pop_o (host_pop),
      .ret_o       (ret[RetHost]),
      .perr_o      ({perr[PerrHostWay1], perr[RetHost]}),
      .sweep_done_o(host_sweep_done)
  );

  // acl classifier and matcher, one result per admitted slot in admission order
  pnj_acl #(
      .Reduced(Reduced)
  ) u_acl (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .admit_i     (admit),
      .acl_valid_o (acl_valid),
      .acl_o       (acl_result),
      .wdata_i     (wdata),
      .wdata_pop_o (acl_pop),
      .ret_o       (ret[RetAcl]),
      .perr_o      (perr[RetAcl]),
      .sweep_done_o(acl_sweep_done)
  );

  pnj_reorder u_reorder (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .admit_i       (admit),
      .entry_valid_i (entry_valid),
      .entry_seq_i   (entry_seq),
      .entry_i       (entry),
      .host_valid_i  (host_valid),
      .host_i        (host_result),
      .acl_valid_i   (acl_valid),
      .acl_i         (acl_result),
      .nh_room_i     (nh_room),
      .retire_valid_o(retire_valid),
      .retire_o      (retire),
      .credit_o      (credit)
  );

  pnj_nexthop #(
      .Reduced(Reduced)
  ) u_nexthop (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .retire_valid_i(retire_valid),
      .retire_i      (retire),
      .room_o        (nh_room),
      .rsp_valid_o   (rsp_valid_o),
      .rsp_ready_i   (rsp_ready_i),
      .rsp_o         (rsp_o),
      .mretire_o     (mretire),
      .wdata_i       (wdata),
      .wdata_pop_o   (nexthop_pop),
      .ret_o         (ret[RetNexthop]),
      .perr_o        (perr[RetNexthop]),
      .sweep_done_o  (nexthop_sweep_done)
  );

  // write-data pops by memory id
  always_comb begin
    wdata_pop = '0;
    wdata_pop[MemVrf] = vrf_pop;
    wdata_pop[MemRoot] = root_pop;
    for (int unsigned stage = 1; stage <= NumStages; stage++) begin
      wdata_pop[wide_mem(stage)] = stage_pop[stage-1][0];
      wdata_pop[compact_mem(stage)] = stage_pop[stage-1][1];
    end
    wdata_pop[MemResult] = result_pop;
    wdata_pop[MemGroup] = nexthop_pop[0];
    wdata_pop[MemMember] = nexthop_pop[1];
    wdata_pop[MemHostBase] = host_pop[0];
    wdata_pop[MemHostBase+1] = host_pop[1];
    wdata_pop[NumMem-1:int'(MemAclBoundBase)] = acl_pop;
  end

  // a command completes only once every maintenance slot issued for it has been admitted, so a
  // lookup accepted after the completion always follows the commit through the pipeline
  assign slots_settled = !maint_valid && (maint_queued_q == '0);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      maint_queued_q <= '0;
      route_done_q <= 1'b0;
      route_status_q <= StatusOk;
      route_detail_q <= '0;
      host_done_q <= 1'b0;
      host_status_q <= StatusOk;
      host_detail_q <= '0;
      acl_done_q <= 1'b0;
      acl_status_q <= StatusOk;
      acl_detail_q <= '0;
    end else begin
      maint_queued_q <= maint_queued_q + 4'(maint_valid && maint_ready) - 4'(admit.kind == SlotMaint);
      if (route_done) begin
        route_done_q <= 1'b1;
        route_status_q <= route_status;
        route_detail_q <= route_detail;
      end else if (slots_settled) begin
        route_done_q <= 1'b0;
      end
      if (host_done) begin
        host_done_q <= 1'b1;
        host_status_q <= host_status;
        host_detail_q <= host_detail;
      end else if (slots_settled) begin
        host_done_q <= 1'b0;
      end
      if (acl_done) begin
        acl_done_q <= 1'b1;
        acl_status_q <= acl_status;
        acl_detail_q <= acl_detail;
      end else if (slots_settled) begin
        acl_done_q <= 1'b0;
      end
    end
  end

  // update engine
  pnj_update_decode u_update_decode (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .sweep_done_i      (sweep_done),
      .cmd_tvalid_i      (cmd_tvalid_i),
      .cmd_tready_o      (cmd_tready_o),
      .cmd_tdata_i       (cmd_tdata_i),
      .cmd_tlast_i       (cmd_tlast_i),
      .cpl_tvalid_o      (cpl_tvalid_o),
      .cpl_tready_i      (cpl_tready_i),
      .cpl_tdata_o       (cpl_tdata_o),
      .cpl_tlast_o       (cpl_tlast_o),
      .route_valid_o     (route_valid),
      .route_ready_i     (route_ready),
      .route_o           (route_cmd),
      .route_done_i      (route_done_q && slots_settled),
      .route_status_i    (route_status_q),
      .route_detail_i    (route_detail_q),
      .host_valid_o      (host_cmd_valid),
      .host_ready_i      (host_cmd_ready),
      .host_o            (host_cmd),
      .host_done_i       (host_done_q && slots_settled),
      .host_status_i     (host_status_q),
      .host_detail_i     (host_detail_q),
      .acl_valid_o       (acl_cmd_valid),
      .acl_ready_i       (acl_cmd_ready),
      .acl_o             (acl_cmd),
      .acl_done_i        (acl_done_q && slots_settled),
      .acl_status_i      (acl_status_q),
      .acl_detail_i      (acl_detail_q),
      .ecmp_valid_o      (ecmp_cmd_valid),
      .ecmp_ready_i      (ecmp_cmd_ready),
      .ecmp_o            (ecmp_cmd),
      .ecmp_done_i       (ecmp_done),
      .ecmp_status_i     (ecmp_status),
      .ecmp_detail_i     (ecmp_detail),
      .cpl_event_o       (cpl_event),
      .cpl_event_status_o(cpl_event_status),
      .busy_o            (engine_busy)
  );

  pnj_update_trie u_update_trie (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .route_valid_i   (route_valid),
      .route_ready_o   (route_ready),
      .route_i         (route_cmd),
      .route_done_o    (route_done),
      .route_status_o  (route_status),
      .route_detail_o  (route_detail),
      .req_valid_o     (req_valid[ReqTrie]),
      .req_ready_i     (req_ready[ReqTrie]),
      .req_op_o        (req_op[ReqTrie]),
      .req_key_o       (req_key[ReqTrie]),
      .req_wdata_o     (req_wdata[ReqTrie]),
      .issued_mtag_i   (issued_mtag),
      .ret_i           (ret),
      .alloc_valid_o   (alloc_valid),
      .alloc_ready_i   (alloc_ready),
      .alloc_o         (alloc_req),
      .alloc_rsp_valid_i(alloc_rsp_valid),
      .alloc_rsp_i     (alloc_rsp),
      .free_valid_o    (free_valid),
      .free_ready_i    (free_ready),
      .free_o          (free_req),
      .cmd_start_o     (cmd_start),
      .cmd_commit_o    (cmd_commit),
      .commit_mtag_o   (commit_mtag),
      .cmd_abort_o     (cmd_abort),
      .alloc_busy_i    (alloc_busy)
  );

  pnj_update_host #(
      .Reduced       (Reduced),
      .Requester     (ReqHost)
  ) u_update_host (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .host_valid_i (host_cmd_valid),
      .host_ready_o (host_cmd_ready),
      .host_i       (host_cmd),
      .host_done_o  (host_done),
      .host_status_o(host_status),
      .host_detail_o(host_detail),
      .req_valid_o  (req_valid[ReqHost]),
      .req_ready_i  (req_ready[ReqHost]),
      .req_op_o     (req_op[ReqHost]),
      .req_key_o    (req_key[ReqHost]),
      .req_wdata_o  (req_wdata[ReqHost]),
      .issued_mtag_i(issued_mtag),
      .ret_i        (ret)
  );

  pnj_update_acl #(
      .Requester(ReqAcl)
  ) u_update_acl (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .acl_valid_i    (acl_cmd_valid),
      .acl_ready_o    (acl_cmd_ready),
      .acl_i          (acl_cmd),
      .acl_done_o     (acl_done),
      .acl_status_o   (acl_status),
      .acl_detail_o   (acl_detail),
      .update_parity_o(update_parity),
      .req_valid_o    (req_valid[ReqAcl]),
      .req_ready_i    (req_ready[ReqAcl]),
      .req_op_o       (req_op[ReqAcl]),
      .req_key_o      (req_key[ReqAcl]),
      .req_wdata_o    (req_wdata[ReqAcl]),
      .issued_mtag_i  (issued_mtag),
      .ret_i          (ret)
  );

  // stand-in until the ecmp group updater is built: each command completes UNSUPPORTED the cycle
  // after it is taken, using no slot
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      ecmp_stub_done_q <= 1'b0;
    end else begin
      ecmp_stub_done_q <= ecmp_cmd_valid && ecmp_cmd_ready;
    end
  end

  assign ecmp_cmd_ready = 1'b1;
  assign ecmp_done = ecmp_stub_done_q;
  assign ecmp_status = StatusUnsupported;
  assign ecmp_detail = '0;

  for (genvar r = 0; r < NumRequesters; r++) begin : gen_spare_req
    if (r == ReqEcmp) begin : gen_tie
      assign req_valid[r] = 1'b0;
      assign req_op[r] = '0;
      assign req_key[r] = '0;
      assign req_wdata[r] = '0;
    end
  end
  // the stand-in takes the command record whole only when its updater lands
  assign unused_cmds = ^ecmp_cmd;

  pnj_alloc #(
      .Reduced(Reduced)
  ) u_alloc (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .alloc_valid_i    (alloc_valid),
      .alloc_ready_o    (alloc_ready),
      .alloc_i          (alloc_req),
      .alloc_rsp_valid_o(alloc_rsp_valid),
      .alloc_rsp_o      (alloc_rsp),
      .free_valid_i     (free_valid),
      .free_ready_o     (free_ready),
      .free_i           (free_req),
      .cmd_start_i      (cmd_start),
      .cmd_commit_i     (cmd_commit),
      .commit_mtag_i    (commit_mtag),
      .cmd_abort_i      (cmd_abort),
      .busy_o           (alloc_busy),
      .req_valid_o      (req_valid[ReqAlloc]),
      .req_ready_i      (req_ready[ReqAlloc]),
      .req_op_o         (req_op[ReqAlloc]),
      .req_key_o        (req_key[ReqAlloc]),
      .req_wdata_o      (req_wdata[ReqAlloc]),
      .issued_mtag_i    (issued_mtag),
      .ret_i            (ret),
      .mretire_i        (mretire),
      .occupancy_o      (occupancy),
      .lost_valid_o     (lost_valid),
      .lost_words_o     (lost_words)
  );

  assign host_accept = host_cmd_valid && host_cmd_ready;
  assign acl_accept = acl_cmd_valid && acl_cmd_ready;

  // a command that reaches no updater uses no slot. its zero count is reported three cycles
  // after its completion, behind the count of the route command before it
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      updater_pending_q <= 1'b0;
      zero_slots_q <= '0;
    end else begin
      if (cpl_event) begin
        updater_pending_q <= 1'b0;
      end else if ((route_valid && route_ready) || host_accept || acl_accept) begin
        updater_pending_q <= 1'b1;
      end
      zero_slots_q <= {zero_slots_q[1:0], cpl_event && !updater_pending_q};
    end
  end

  pnj_update_slots #(
      .NumReq(NumRequesters)
  ) u_update_slots (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .req_valid_i  (req_valid),
      .req_ready_o  (req_ready),
      .req_op_i     (req_op),
      .req_key_i    (req_key),
      .req_wdata_i  (req_wdata),
      .issued_mtag_o(issued_mtag),
      .maint_valid_o(maint_valid),
      .maint_ready_i(maint_ready),
      .maint_op_o   (maint_op),
      .maint_key_o  (maint_key),
      .wdata_o      (wdata),
      .wdata_pop_i  (wdata_pop),
      .cmd_start_i  (cmd_start || host_accept || acl_accept),
      .cmd_done_i   (route_done || host_done || acl_done),
      .slots_valid_o(slots_valid),
      .slots_o      (slots_count)
  );

  `PNJ_ASSUME_NEVER(slot_counts_collide_a, slots_valid && zero_slots_q[2])
  `PNJ_ASSUME_NEVER(maint_queue_underflow_a, maint_queued_q == '0 && admit.kind == SlotMaint && !(maint_valid && maint_ready))
  `PNJ_ASSERT(rsp_stable_a, rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(rsp_o))
  `PNJ_ASSERT(cpl_stable_a, cpl_tvalid_o && !cpl_tready_i |=> cpl_tvalid_o && $stable(cpl_tdata_o))

endmodule
