`include "pnj_assert.svh"

module pnj_update
  import pnj_pkg::*;
#(
    parameter bit Reduced = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic sweep_done_i,

    input  logic        cmd_tvalid_i,
    output logic        cmd_tready_o,
    input  logic [63:0] cmd_tdata_i,
    input  logic        cmd_tlast_i,
    output logic        cpl_tvalid_o,
    input  logic        cpl_tready_i,
    output logic [63:0] cpl_tdata_o,
    output logic        cpl_tlast_o,

    // maintenance slots and the memories' side of them
    output logic                     maint_valid_o,
    input  logic                     maint_ready_i,
    output maint_op_t                maint_op_o,
    output key_t                     maint_key_o,
    input  logic                     maint_admit_i,
    output wdata_push_t              wdata_o,
    input  logic        [NumMem-1:0] wdata_pop_i,
    input  mret_t       [NumRet-1:0] ret_i,
    input  retire_t                  mretire_i,

    // events and figures for the registers
    output logic                         cpl_event_o,
    output status_e                      cpl_event_status_o,
    output logic                         engine_busy_o,
    output logic                         update_parity_o,
    output logic                         lost_valid_o,
    output logic    [        15:0]       lost_words_o,
    output logic                         slots_valid_o,
    output logic    [        15:0]       slots_o,
    output logic    [NumAlloc-1:0][31:0] occupancy_o
);

  // commands and completions of each updater
  logic route_valid;
  logic route_ready;
  route_cmd_t route_cmd;
  logic route_done;
  status_e route_status;
  logic [7:0] route_detail;
  logic host_cmd_valid;
  logic host_cmd_ready;
  route_cmd_t host_cmd;
  logic host_done;
  status_e host_status;
  logic [7:0] host_detail;
  logic acl_cmd_valid;
  logic acl_cmd_ready;
  acl_cmd_t acl_cmd;
  logic acl_done;
  status_e acl_status;
  logic [7:0] acl_detail;
  logic ecmp_cmd_valid;
  logic cleanup_busy;
  logic trie_update_parity;
  logic acl_update_parity;
  logic ecmp_cmd_ready;
  ecmp_cmd_t ecmp_cmd;
  logic ecmp_done;
  status_e ecmp_status;
  logic [7:0] ecmp_detail;
  logic route_done_q;
  status_e route_status_q;
  logic [7:0] route_detail_q;
  logic host_done_q;
  status_e host_status_q;
  logic [7:0] host_detail_q;
  logic acl_done_q;
  status_e acl_status_q;
  logic [7:0] acl_detail_q;
  logic ecmp_done_q;
  status_e ecmp_status_q;
  logic [7:0] ecmp_detail_q;
  logic host_accept;
  logic acl_accept;
  logic ecmp_accept;
  logic [3:0] maint_queued_q;
  logic slots_settled;
  logic updater_pending_q;
  logic [2:0] zero_slots_q;
  logic slots_start;
  logic slots_done;
  logic counting_q;
  logic decode_busy;

  // slot requests
  logic [NumRequesters-1:0] req_valid;
  logic [NumRequesters-1:0] req_ready;
  maint_op_t [NumRequesters-1:0] req_op;
  key_t [NumRequesters-1:0] req_key;
  logic [NumRequesters-1:0][WdataWidth-1:0] req_wdata;
  mtag_t issued_mtag;
  logic slots_valid;
  logic [15:0] slots_count;

  // allocator and the two updaters that share it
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
  logic trie_alloc_valid;
  alloc_req_t trie_alloc_req;
  logic trie_alloc_rsp_valid;
  logic trie_free_valid;
  free_req_t trie_free_req;
  logic trie_cmd_start;
  logic trie_cmd_commit;
  mtag_t trie_commit_mtag;
  logic trie_cmd_abort;
  logic ecmp_alloc_valid;
  alloc_req_t ecmp_alloc_req;
  logic ecmp_alloc_rsp_valid;
  logic ecmp_free_valid;
  free_req_t ecmp_free_req;
  logic ecmp_cmd_start;
  logic ecmp_cmd_commit;
  mtag_t ecmp_commit_mtag;
  logic ecmp_cmd_abort;
  logic ecmp_alloc_owner_q;
  logic ride;
  logic [1:0] rider_valid;
  mem_id_t [1:0] rider_mem;
  ptr_t [1:0] rider_addr;
  logic [1:0] rider_take;

  // a command completes only once every maintenance slot issued for it has been admitted, so a
  // lookup accepted after the completion always follows the commit through the pipeline
  assign slots_settled = !maint_valid_o && (maint_queued_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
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
      ecmp_done_q <= 1'b0;
      ecmp_status_q <= StatusOk;
      ecmp_detail_q <= '0;
    end else begin
      maint_queued_q <= maint_queued_q + 4'(maint_valid_o && maint_ready_i) - 4'(maint_admit_i);
      if (route_done) begin
        route_done_q   <= 1'b1;
        route_status_q <= route_status;
        route_detail_q <= route_detail;
      end else if (slots_settled) begin
        route_done_q <= 1'b0;
      end
      if (host_done) begin
        host_done_q   <= 1'b1;
        host_status_q <= host_status;
        host_detail_q <= host_detail;
      end else if (slots_settled) begin
        host_done_q <= 1'b0;
      end
      if (acl_done) begin
        acl_done_q   <= 1'b1;
        acl_status_q <= acl_status;
        acl_detail_q <= acl_detail;
      end else if (slots_settled) begin
        acl_done_q <= 1'b0;
      end
      if (ecmp_done) begin
        ecmp_done_q   <= 1'b1;
        ecmp_status_q <= ecmp_status;
        ecmp_detail_q <= ecmp_detail;
      end else if (slots_settled) begin
        ecmp_done_q <= 1'b0;
      end
    end
  end

  // command decoder and updaters
  pnj_update_decode u_update_decode (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .sweep_done_i      (sweep_done_i),
      .hold_i            (cleanup_busy),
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
      .host_ready_i      (host_cmd_ready && !cleanup_busy),
      .host_o            (host_cmd),
      .host_done_i       (host_done_q && slots_settled),
      .host_status_i     (host_status_q),
      .host_detail_i     (host_detail_q),
      .acl_valid_o       (acl_cmd_valid),
      .acl_ready_i       (acl_cmd_ready && !cleanup_busy),
      .acl_o             (acl_cmd),
      .acl_done_i        (acl_done_q && slots_settled),
      .acl_status_i      (acl_status_q),
      .acl_detail_i      (acl_detail_q),
      .ecmp_valid_o      (ecmp_cmd_valid),
      .ecmp_ready_i      (ecmp_cmd_ready && !cleanup_busy),
      .ecmp_o            (ecmp_cmd),
      .ecmp_done_i       (ecmp_done_q && slots_settled),
      .ecmp_status_i     (ecmp_status_q),
      .ecmp_detail_i     (ecmp_detail_q),
      .cpl_event_o       (cpl_event_o),
      .cpl_event_status_o(cpl_event_status_o),
      .busy_o            (decode_busy)
  );

  assign engine_busy_o = decode_busy || cleanup_busy;

  pnj_update_trie u_update_trie (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .route_valid_i    (route_valid),
      .route_ready_o    (route_ready),
      .route_i          (route_cmd),
      .route_done_o     (route_done),
      .route_status_o   (route_status),
      .route_detail_o   (route_detail),
      .req_valid_o      (req_valid[ReqTrie]),
      .req_ready_i      (req_ready[ReqTrie]),
      .req_op_o         (req_op[ReqTrie]),
      .req_key_o        (req_key[ReqTrie]),
      .req_wdata_o      (req_wdata[ReqTrie]),
      .issued_mtag_i    (issued_mtag),
      .ret_i            (ret_i),
      .mretire_i        (mretire_i),
      .alloc_valid_o    (trie_alloc_valid),
      .alloc_ready_i    (alloc_ready),
      .alloc_o          (trie_alloc_req),
      .alloc_rsp_valid_i(trie_alloc_rsp_valid),
      .alloc_rsp_i      (alloc_rsp),
      .free_valid_o     (trie_free_valid),
      .free_ready_i     (free_ready),
      .free_o           (trie_free_req),
      .cmd_start_o      (trie_cmd_start),
      .cmd_commit_o     (trie_cmd_commit),
      .commit_mtag_o    (trie_commit_mtag),
      .cmd_abort_o      (trie_cmd_abort),
      .ride_o           (ride),
      .alloc_busy_i     (alloc_busy),
      .cleanup_allow_i  (!decode_busy),
      .cleanup_busy_o   (cleanup_busy),
      .update_parity_o  (trie_update_parity)
  );

  pnj_update_host #(
      .Reduced  (Reduced),
      .Requester(ReqHost)
  ) u_update_host (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .host_valid_i (host_cmd_valid && !cleanup_busy),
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
      .ret_i        (ret_i)
  );

  pnj_update_acl #(
      .Requester(ReqAcl)
  ) u_update_acl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .acl_valid_i    (acl_cmd_valid && !cleanup_busy),
      .acl_ready_o    (acl_cmd_ready),
      .acl_i          (acl_cmd),
      .acl_done_o     (acl_done),
      .acl_status_o   (acl_status),
      .acl_detail_o   (acl_detail),
      .update_parity_o(acl_update_parity),
      .req_valid_o    (req_valid[ReqAcl]),
      .req_ready_i    (req_ready[ReqAcl]),
      .req_op_o       (req_op[ReqAcl]),
      .req_key_o      (req_key[ReqAcl]),
      .req_wdata_o    (req_wdata[ReqAcl]),
      .issued_mtag_i  (issued_mtag),
      .ret_i          (ret_i)
  );

  pnj_update_ecmp #(
      .Requester(ReqEcmp)
  ) u_update_ecmp (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ecmp_valid_i     (ecmp_cmd_valid && !cleanup_busy),
      .ecmp_ready_o     (ecmp_cmd_ready),
      .ecmp_i           (ecmp_cmd),
      .ecmp_done_o      (ecmp_done),
      .ecmp_status_o    (ecmp_status),
      .ecmp_detail_o    (ecmp_detail),
      .req_valid_o      (req_valid[ReqEcmp]),
      .req_ready_i      (req_ready[ReqEcmp]),
      .req_op_o         (req_op[ReqEcmp]),
      .req_key_o        (req_key[ReqEcmp]),
      .req_wdata_o      (req_wdata[ReqEcmp]),
      .issued_mtag_i    (issued_mtag),
      .ret_i            (ret_i),
      .alloc_valid_o    (ecmp_alloc_valid),
      .alloc_ready_i    (alloc_ready),
      .alloc_o          (ecmp_alloc_req),
      .alloc_rsp_valid_i(ecmp_alloc_rsp_valid),
      .alloc_rsp_i      (alloc_rsp),
      .free_valid_o     (ecmp_free_valid),
      .free_ready_i     (free_ready),
      .free_o           (ecmp_free_req),
      .cmd_start_o      (ecmp_cmd_start),
      .cmd_commit_o     (ecmp_cmd_commit),
      .commit_mtag_o    (ecmp_commit_mtag),
      .cmd_abort_o      (ecmp_cmd_abort),
      .alloc_busy_i     (alloc_busy)
  );

  // the trie and ecmp updaters share the allocator. commands run one at a time, so at most one
  // of them drives it, and the response goes back to the updater that asked
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecmp_alloc_owner_q <= 1'b0;
    end else if (ecmp_alloc_valid && alloc_ready) begin
      ecmp_alloc_owner_q <= 1'b1;
    end else if (trie_alloc_valid && alloc_ready) begin
      ecmp_alloc_owner_q <= 1'b0;
    end
  end

  assign trie_alloc_rsp_valid = alloc_rsp_valid && !ecmp_alloc_owner_q;
  assign ecmp_alloc_rsp_valid = alloc_rsp_valid && ecmp_alloc_owner_q;
  assign alloc_valid = trie_alloc_valid || ecmp_alloc_valid;
  assign alloc_req = ecmp_alloc_valid ? ecmp_alloc_req : trie_alloc_req;
  assign free_valid = trie_free_valid || ecmp_free_valid;
  assign free_req = ecmp_free_valid ? ecmp_free_req : trie_free_req;
  assign cmd_start = trie_cmd_start || ecmp_cmd_start;
  assign cmd_commit = trie_cmd_commit || ecmp_cmd_commit;
  assign commit_mtag = ecmp_cmd_commit ? ecmp_commit_mtag : trie_commit_mtag;
  assign cmd_abort = trie_cmd_abort || ecmp_cmd_abort;

  pnj_alloc #(
      .Reduced(Reduced)
  ) u_alloc (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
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
      .ride_i           (ride),
      .rider_valid_o    (rider_valid),
      .rider_mem_o      (rider_mem),
      .rider_addr_o     (rider_addr),
      .rider_take_i     (rider_take),
      .ret_i            (ret_i),
      .mretire_i        (mretire_i),
      .occupancy_o      (occupancy_o),
      .lost_valid_o     (lost_valid_o),
      .lost_words_o     (lost_words_o)
  );

  assign update_parity_o = trie_update_parity || acl_update_parity;

  // A cleanup of the trie updater runs while the port holds off the next command, and commands
  // for the other updaters wait for it too, because it shares the allocator and the slot count.
  assign host_accept = host_cmd_valid && host_cmd_ready && !cleanup_busy;
  assign acl_accept  = acl_cmd_valid && acl_cmd_ready && !cleanup_busy;
  assign ecmp_accept = ecmp_cmd_valid && ecmp_cmd_ready && !cleanup_busy;

  // a command that reaches no updater uses no slot. its zero count is reported three cycles
  // after its completion, behind the count of the route command before it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      updater_pending_q <= 1'b0;
      zero_slots_q <= '0;
    end else begin
      if (cpl_event_o) begin
        updater_pending_q <= 1'b0;
      end else if ((route_valid && route_ready) || host_accept || acl_accept || ecmp_accept) begin
        updater_pending_q <= 1'b1;
      end
      zero_slots_q <= {zero_slots_q[1:0], cpl_event_o && !updater_pending_q};
    end
  end

  // the count starts with the first beat, not with the updater, which may first wait for the
  // allocator to finish a deferred release. that release belongs to the command waiting on it
  assign slots_start = cmd_tvalid_i && cmd_tready_o && !decode_busy;
  assign slots_done = route_done || host_done || acl_done || ecmp_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counting_q <= 1'b0;
    end else if (slots_done) begin
      counting_q <= 1'b0;
    end else if (slots_start) begin
      counting_q <= 1'b1;
    end
  end

  pnj_update_slots #(
      .NumReq (NumRequesters),
      .Carrier(ReqTrie),
      .Rider  (ReqAlloc)
  ) u_update_slots (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (req_valid),
      .req_ready_o  (req_ready),
      .req_op_i     (req_op),
      .req_key_i    (req_key),
      .req_wdata_i  (req_wdata),
      .issued_mtag_o(issued_mtag),
      .rider_valid_i(rider_valid),
      .rider_mem_i  (rider_mem),
      .rider_addr_i (rider_addr),
      .rider_take_o (rider_take),
      .maint_valid_o(maint_valid_o),
      .maint_ready_i(maint_ready_i),
      .maint_op_o   (maint_op_o),
      .maint_key_o  (maint_key_o),
      .wdata_o      (wdata_o),
      .wdata_pop_i  (wdata_pop_i),
      .cmd_start_i  (slots_start),
      .cmd_done_i   (slots_done),
      .slots_valid_o(slots_valid),
      .slots_o      (slots_count)
  );

  assign slots_valid_o = slots_valid || zero_slots_q[2];
  assign slots_o = slots_valid ? slots_count : '0;

  `PNJ_ASSUME_NEVER(slot_counts_collide_a, slots_valid && zero_slots_q[2])
  // a cleanup of the trie updater runs between commands, so its allocator start needs no count
  `PNJ_ASSERT(count_before_updater_a, (route_valid && route_ready) || host_accept || acl_accept
                                      || ecmp_accept || (cmd_start && !cleanup_busy) |-> counting_q)
  `PNJ_ASSUME_NEVER(maint_queue_underflow_a,
                    maint_queued_q == '0 && maint_admit_i && !(maint_valid_o && maint_ready_i))

  // the allocator takes one request at a time, from one updater, and answers the one it took
  `PNJ_ASSERT(one_allocator_user_a, !(ecmp_alloc_valid && trie_alloc_valid)
                                    && !(ecmp_free_valid && trie_free_valid)
                                    && !(ecmp_cmd_start && trie_cmd_start)
                                    && !(ecmp_cmd_commit && trie_cmd_commit)
                                    && !(ecmp_cmd_abort && trie_cmd_abort))
  `PNJ_ASSERT(trie_alloc_answered_a,
              trie_alloc_valid && alloc_ready |=> (!alloc_rsp_valid until trie_alloc_rsp_valid))
  `PNJ_ASSERT(ecmp_alloc_answered_a,
              ecmp_alloc_valid && alloc_ready |=> (!alloc_rsp_valid until ecmp_alloc_rsp_valid))

endmodule
