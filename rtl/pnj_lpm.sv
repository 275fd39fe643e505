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
  logic acl_valid;
  acl_result_t acl_result;
  logic [NumMem-1:int'(MemAclBoundBase)] acl_pop;
  logic acl_sweep_done;
  logic update_parity;
  logic nh_room;
  logic retire_valid;
  reorder_out_t retire;
  retire_t mretire;

  // update side
  logic cpl_event;
  status_e cpl_event_status;
  logic engine_busy;
  logic slots_valid;
  logic [NumAlloc-1:0][31:0] occupancy;
  logic lost_valid;
  logic [15:0] lost_words;
  logic [15:0] slots;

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
      .slots_valid_i (slots_valid),
      .slots_i       (slots),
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
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .s0_slot_i   (slot_root),
      .s1_slot_o   (slot_stage_in[1]),
      .s10_slot_i  (slot_stage_out[NumStages]),
      .done_slot_o (slot_done),
      .issue_idle_i(slot_sched.kind == SlotIdle),
      .bubble_o    (bubble),
      .recirc_o    (recirc)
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

  // command decoder, updaters, slot issuer and allocator
  pnj_update #(
      .Reduced(Reduced)
  ) u_update (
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
      .maint_valid_o     (maint_valid),
      .maint_ready_i     (maint_ready),
      .maint_op_o        (maint_op),
      .maint_key_o       (maint_key),
      .maint_admit_i     (admit.kind == SlotMaint),
      .wdata_o           (wdata),
      .wdata_pop_i       (wdata_pop),
      .ret_i             (ret),
      .mretire_i         (mretire),
      .cpl_event_o       (cpl_event),
      .cpl_event_status_o(cpl_event_status),
      .engine_busy_o     (engine_busy),
      .update_parity_o   (update_parity),
      .lost_valid_o      (lost_valid),
      .lost_words_o      (lost_words),
      .slots_valid_o     (slots_valid),
      .slots_o           (slots),
      .occupancy_o       (occupancy)
  );

  `PNJ_ASSERT(rsp_stable_a, rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(rsp_o))
  `PNJ_ASSERT(cpl_stable_a, cpl_tvalid_o && !cpl_tready_i |=> cpl_tvalid_o && $stable(cpl_tdata_o))

endmodule
