// the models take whole records and read only some of their fields
/* verilator lint_off UNUSEDSIGNAL */
// the reset drives both the flops and the disable of the assertions
/* verilator lint_off SYNCASYNCNET */
module tb;
  import pnj_pkg::*;
  import pnj_unit_pkg::*;

  localparam int unsigned InputDepth = 16;
  localparam int unsigned MaintDepth = 2;
  localparam int unsigned MergeDepth = 8;
  localparam int unsigned FrontLatency = 5;
  localparam int unsigned StageLatency = 20;
  localparam int unsigned PassLatency = 7;
  localparam int unsigned ResultLatency = 2;
  localparam int unsigned HistorySize = 32;
  localparam int unsigned WatchdogCycles = 1000000;
  localparam int unsigned NoTime = 32'hFFFF_FFFF;
  localparam int unsigned EnvelopeWindow = 16;
  localparam int unsigned EnvelopeBurst = 4;
  localparam int unsigned QueueingBudget = 8;
  localparam int unsigned RecircWindow = 7;

  typedef enum int unsigned {
    ArriveBernoulli,
    ArriveBucket
  } arrival_e;

  typedef enum int unsigned {
    RecircShare,
    RecircBursts
  } recirc_e;

  typedef enum int unsigned {
    MaintNone,
    MaintRandom,
    MaintAlways
  } maint_mode_e;

  typedef enum int unsigned {
    RoomAlways,
    RoomRandom,
    RoomBlocked
  } room_e;

  typedef struct {
    string       name;
    int unsigned cycles;
    arrival_e    arrival;
    int unsigned load_permille;
    int unsigned bucket;
    recirc_e     recirc;
    int unsigned recirc_percent;
    int unsigned burst_requests;
    bit          capped;
    bit          walk_recirc;
    maint_mode_e maint;
    int unsigned maint_percent;
    int unsigned share;
    room_e       room;
    bit          reset_inside;
    bit          no_stall;
    int unsigned queueing_limit;
    int unsigned merge_limit;
  } phase_t;

  typedef struct {
    lookup_req_t req;
    bit          recirc;
    int unsigned accepted;
  } request_t;

  typedef struct {
    maint_op_t op;
    key_t      key;
    bit        recirc;
  } maint_t;

  typedef struct {
    bit          busy;
    bit          done;
    bit          recirc;
    longint      order;
    int unsigned accepted;
    slot_t       slot;
  } issued_t;

  logic              clk;
  logic              rst_n;
  logic              sweep_done;
  logic              req_valid;
  logic              req_ready;
  lookup_req_t       req;
  logic              maint_valid;
  logic              maint_ready;
  maint_op_t         maint_op;
  key_t              maint_key;
  logic              bubble;
  logic              credit;
  logic        [7:0] maint_share;
  hash_t             hash_seed;
  slot_t             sched_slot;
  admit_t            admit;
  logic              lookup_accept;
  logic              stall;
  slot_t             s0_slot;
  slot_t             s1_slot;
  slot_t             s10_slot;
  slot_t             done_slot;
  logic              recirc;

  pnj_sched #(
      .InputDepth(InputDepth)
  ) u_sched (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .sweep_done_i   (sweep_done),
      .req_valid_i    (req_valid),
      .req_ready_o    (req_ready),
      .req_i          (req),
      .maint_valid_i  (maint_valid),
      .maint_ready_o  (maint_ready),
      .maint_op_i     (maint_op),
      .maint_key_i    (maint_key),
      .bubble_i       (bubble),
      .credit_i       (credit),
      .maint_share_i  (maint_share),
      .hash_seed_i    (hash_seed),
      .slot_o         (sched_slot),
      .admit_o        (admit),
      .lookup_accept_o(lookup_accept),
      .stall_o        (stall)
  );

  pnj_recirc #(
      .MergeDepth(MergeDepth)
  ) u_recirc (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .s0_slot_i   (s0_slot),
      .s1_slot_o   (s1_slot),
      .s10_slot_i  (s10_slot),
      .done_slot_o (done_slot),
      .issue_idle_i(sched_slot.kind == SlotIdle),
      .bubble_o    (bubble),
      .recirc_o    (recirc)
  );

  // known answer of the hash module: crc-16/ccitt-false of "123456789"
  localparam int unsigned CheckWidth = 72;
  logic [15:0] check_crc;

  pnj_crc16 #(
      .DataWidth(CheckWidth)
  ) u_check_crc (
      .seed_i(16'hFFFF),
      .data_i(72'h31_3233_3435_3637_3839),
      .crc_o (check_crc)
  );

  `include "pnj_unit_clock.svh"

  pnj_unit_watchdog #(.Cycles(WatchdogCycles)) u_watchdog ();

  initial rst_n = 1'b0;

  random_stream rng = new();

  // bit-serial reference of the ecmp hash
  function automatic hash_t crc_step(hash_t crc, logic [7:0] data);
    for (int b = 7; b >= 0; b--) begin
      if (crc[15] ^ data[b]) begin
        crc = {crc[14:0], 1'b0} ^ 16'h1021;
      end else begin
        crc = {crc[14:0], 1'b0};
      end
    end
    return crc;
  endfunction

  function automatic hash_t hash_ref(hash_t seed, lookup_req_t request);
    addr_t dst = request.dst_addr;
    addr_t src = request.src_addr;
    hash_t crc = seed;
    if (request.family == FamIpv4) begin
      dst[127:32] = '0;
      src[127:32] = '0;
    end
    for (int i = 15; i >= 0; i--) crc = crc_step(crc, dst[8*i+:8]);
    for (int i = 15; i >= 0; i--) crc = crc_step(crc, src[8*i+:8]);
    crc = crc_step(crc, request.protocol);
    crc = crc_step(crc, request.src_port[15:8]);
    crc = crc_step(crc, request.src_port[7:0]);
    crc = crc_step(crc, request.dst_port[15:8]);
    crc = crc_step(crc, request.dst_port[7:0]);
    return crc;
  endfunction

  // test state
  int unsigned cycle;
  int unsigned errors;
  phase_t phase;

  // requesters
  request_t pending_req;
  bit pending_req_valid;
  maint_t pending_maint;
  bit pending_maint_valid;
  int unsigned bucket_milli;
  int unsigned spell_left;
  bit greedy;
  bit recirc_history[$];
  int unsigned burst_position;
  int unsigned reset_at;
  int unsigned sweep_delay;

  // scheduler model
  request_t lookup_queue[$];
  maint_t maint_queue[$];
  bit model_owed;
  int unsigned model_credits;
  seq_t model_seq;
  int unsigned model_since;
  slot_kind_e model_kind;
  slot_t model_slot;
  admit_t model_admit;
  longint issue_order;
  issued_t issued[ReorderDepth];

  // pipeline between the units
  slot_t front_history[HistorySize];
  slot_t stage_history[HistorySize];

  // merge model
  slot_t merge_queue[$];
  slot_t recirc_queue[$];
  slot_t model_s1;
  bit model_recirc;
  longint last_pass1_order;
  longint last_done_order;

  // reorder model
  int unsigned done_time[ReorderDepth];
  seq_t retire_head;
  int unsigned outstanding;
  bit credit_next;
  int unsigned blocked_left;

  // measurements of one phase
  int unsigned max_lookups_waiting;
  int unsigned max_merge;
  int unsigned max_queueing;
  int unsigned max_window_recircs;
  int unsigned stall_cycles;
  int unsigned lookups;
  int unsigned recircs;
  int unsigned bubbles;
  int unsigned maint_slots;
  int unsigned forced_slots;
  int unsigned offered;
  int unsigned grant_times[$];


  function automatic void fail(string what);
    errors++;
    $display("TEST FAILED: %s", what);
    $error("cycle %0d (%s): %s", cycle, phase.name, what);
  endfunction

  function automatic void clear_models();
    lookup_queue.delete();
    maint_queue.delete();
    merge_queue.delete();
    recirc_queue.delete();
    grant_times.delete();
    model_owed = 1'b0;
    model_credits = ReorderDepth;
    model_seq = '0;
    model_since = 0;
    model_kind = SlotIdle;
    model_s1 = idle_slot();
    model_recirc = 1'b0;
    retire_head = '0;
    outstanding = 0;
    credit_next = 1'b0;
    last_pass1_order = -1;
    last_done_order = -1;
    for (int i = 0; i < HistorySize; i++) begin
      front_history[i] = idle_slot();
      stage_history[i] = idle_slot();
    end
    for (int i = 0; i < ReorderDepth; i++) begin
      issued[i].busy = 1'b0;
      done_time[i]   = NoTime;
    end
  endfunction

  function automatic void clear_measurements();
    max_lookups_waiting = 0;
    max_merge = 0;
    max_queueing = 0;
    max_window_recircs = 0;
    stall_cycles = 0;
    lookups = 0;
    recircs = 0;
    bubbles = 0;
    maint_slots = 0;
    forced_slots = 0;
    offered = 0;
  endfunction

  // request stream: which requests recirculate
  function automatic bit plan_recirc();
    int unsigned recent = 0;
    bit choice;
    foreach (recirc_history[i]) recent += recirc_history[i];
    if (phase.recirc == RecircBursts) begin
      // bursts of the densest pattern, then a rest that brings the share back to 14%
      choice = burst_position < phase.burst_requests
          && burst_position % EnvelopeWindow < EnvelopeBurst;
      burst_position = (burst_position + 1) % (phase.burst_requests * 25 / 14);
    end else begin
      choice = rng.chance(phase.recirc_percent);
    end
    if (phase.capped && recent >= EnvelopeBurst) begin
      choice = 1'b0;
    end
    recirc_history.push_back(choice);
    if (recirc_history.size() >= EnvelopeWindow) begin
      void'(recirc_history.pop_front());
    end
    return choice;
  endfunction

  function automatic request_t new_request();
    request_t request;
    request.req = '0;
    request.recirc = plan_recirc();
    request.req.tag = tag_t'(rng.rand32());
    request.req.vrf = vrf_t'(rng.rand32());
    request.req.family = (request.recirc || rng.chance(50)) ? FamIpv6 : FamIpv4;
    request.req.dst_addr = rng.rand128();
    request.req.src_addr = rng.rand128();
    if (request.req.family == FamIpv4 && rng.chance(50)) begin
      request.req.dst_addr[127:32] = '0;
      request.req.src_addr[127:32] = '0;
    end
    request.req.protocol = 8'(rng.rand32());
    request.req.src_port = 16'(rng.rand32());
    request.req.dst_port = 16'(rng.rand32());
    request.req.dscp = 6'(rng.rand32());
    request.accepted = NoTime;
    return request;
  endfunction

  function automatic maint_t new_maint();
    maint_t maint;
    maint.op = maint_op_t'({rng.rand32(), rng.rand32(), rng.rand32()});
    maint.key.vrf = vrf_t'(rng.rand32());
    maint.key.family = family_e'(rng.rand32() % 2);
    maint.key.addr = rng.rand128();
    maint.recirc = 1'b0;
    if (rng.chance(15)) begin
      maint.op.walk  = 1'b1;
      maint.op.rd_en = 1'b0;
      maint.op.wr_en = 1'b0;
      maint.recirc   = phase.walk_recirc && rng.chance(50);
      if (maint.recirc) begin
        maint.key.family = FamIpv6;
      end
    end else begin
      maint.op.walk = 1'b0;
    end
    return maint;
  endfunction

  // arrivals: bernoulli, or a source that alternates quiet and greedy spells under a token
  // bucket, so every window of w cycles holds at most rate * w + bucket requests
  function automatic bit arrival();
    if (phase.arrival == ArriveBernoulli) begin
      return (rng.rand32() % 1000) < phase.load_permille;
    end
    bucket_milli += phase.load_permille;
    if (bucket_milli > 1000 * phase.bucket) begin
      bucket_milli = 1000 * phase.bucket;
    end
    if (spell_left == 0) begin
      greedy = !greedy;
      spell_left = greedy ? rng.pick(20, 400) : rng.pick(1, 60);
    end
    spell_left--;
    if (greedy && bucket_milli >= 1000) begin
      bucket_milli -= 1000;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // the slot at the exit of s10 as the trie would leave it
  function automatic slot_t trie_exit(slot_t slot);
    issued_t record;
    if (slot.kind == SlotIdle) begin
      return slot;
    end
    record = issued[slot.seq];
    if (slot.pass2) begin
      slot.next.fmt = rng.chance(50) ? FmtWide : FmtCompact;
    end else if (record.recirc) begin
      slot.next.fmt = rng.chance(50) ? FmtWide : FmtCompact;
    end else if (slot.key.family == FamIpv6 && (slot.kind == SlotLookup || slot.op.walk)) begin
      slot.next.fmt = FmtNone;
    end else begin
      slot.next.fmt = node_fmt_e'(rng.rand32() % 3);
    end
    slot.next.ptr = ptr_t'(rng.rand32());
    return slot;
  endfunction

  // scheduler decision for this cycle, from the state before it
  function automatic void model_schedule();
    bit forced;
    forced = phase.share != 0 && model_since + 1 >= phase.share;
    model_kind = SlotIdle;
    if (!model_owed && model_credits != 0) begin
      if (maint_queue.size() != 0 && (forced || lookup_queue.size() == 0)) begin
        model_kind = SlotMaint;
        if (lookup_queue.size() != 0) begin
          forced_slots++;
        end
      end else if (lookup_queue.size() != 0) begin
        model_kind = SlotLookup;
      end
    end

    model_slot = '0;
    model_slot.kind = model_kind;
    model_slot.seq = model_seq;
    model_admit = '0;
    model_admit.kind = model_kind;
    model_admit.seq = model_seq;
    if (model_kind == SlotLookup) begin
      model_slot.key.vrf = lookup_queue[0].req.vrf;
      model_slot.key.family = lookup_queue[0].req.family;
      model_slot.key.addr = lookup_queue[0].req.dst_addr;
      model_admit.req = lookup_queue[0].req;
      model_admit.hash = hash_ref(hash_seed, lookup_queue[0].req);
    end else if (model_kind == SlotMaint) begin
      model_slot.key = maint_queue[0].key;
      model_slot.op = maint_queue[0].op;
      model_admit.req.vrf = maint_queue[0].key.vrf;
      model_admit.req.family = maint_queue[0].key.family;
      model_admit.req.dst_addr = maint_queue[0].key.addr;
      model_admit.op = maint_queue[0].op;
    end

    if (model_kind != SlotIdle) begin
      if (issued[model_seq].busy) begin
        fail($sformatf("sequence %0d issued again before it retired", model_seq));
      end
      issued[model_seq].busy  = 1'b1;
      issued[model_seq].done  = 1'b0;
      issued[model_seq].order = issue_order++;
      issued[model_seq].slot  = model_slot;
      if (model_kind == SlotLookup) begin
        issued[model_seq].recirc   = lookup_queue[0].recirc;
        issued[model_seq].accepted = lookup_queue[0].accepted;
        void'(lookup_queue.pop_front());
        lookups++;
      end else begin
        issued[model_seq].recirc   = maint_queue[0].recirc;
        issued[model_seq].accepted = NoTime;
        void'(maint_queue.pop_front());
        maint_slots++;
      end
      model_seq++;
      model_credits--;
      outstanding++;
    end

    if (model_kind == SlotMaint) begin
      model_since = 0;
    end else if (model_since < 255) begin
      model_since++;
    end
  endfunction

  // merge and split for this cycle
  function automatic void model_merge(slot_t s0, slot_t s10, output bit bubble_due,
                                      output slot_t done);
    bit walks;
    int idle_coming;
    walks = s10.kind == SlotLookup || (s10.kind == SlotMaint && s10.op.walk);
    done = s10;
    model_recirc = 1'b0;
    if (walks && !s10.pass2 && s10.key.family == FamIpv6 && s10.next.fmt != FmtNone) begin
      done.kind = SlotIdle;
      s10.pass2 = 1'b1;
      recirc_queue.push_back(s10);
      model_recirc = s10.kind == SlotLookup;
    end

    // a recirculation takes s1 in the cycle it leaves s10, and owes an idle slot only when the idle
    // slots on their way from the scheduler cannot empty the merge fifo
    idle_coming = int'(model_owed);
    for (int unsigned k = 0; k < FrontLatency; k++) begin
      idle_coming += int'(front_history[(cycle-k)%HistorySize].kind == SlotIdle);
    end
    bubble_due = recirc_queue.size() != 0
        && merge_queue.size() + int'(s0.kind != SlotIdle) > idle_coming;
    if (recirc_queue.size() != 0) begin
      model_s1 = recirc_queue.pop_front();
      if (s0.kind != SlotIdle) merge_queue.push_back(s0);
      grant_times.push_back(cycle);
    end else if (merge_queue.size() != 0) begin
      model_s1 = merge_queue.pop_front();
      if (s0.kind != SlotIdle) merge_queue.push_back(s0);
    end else begin
      model_s1 = s0;
    end

    while (grant_times.size() != 0 && grant_times[0] + RecircWindow <= cycle) begin
      void'(grant_times.pop_front());
    end
    if (grant_times.size() > max_window_recircs) max_window_recircs = grant_times.size();
    if (merge_queue.size() > grant_times.size()) begin
      fail($sformatf(
           "merge fifo holds %0d after %0d recent grants", merge_queue.size(), grant_times.size()));
    end
    if (merge_queue.size() > max_merge) max_merge = merge_queue.size();
  endfunction

  // end of the pipeline: order, content and exactly one arrival per issued slot
  task automatic finish_slot(slot_t slot);
    issued_t record;
    slot_t   want;
    if (slot.kind == SlotIdle) return;
    record = issued[slot.seq];
    if (!record.busy || record.done) begin
      fail($sformatf("slot %0d reached the result stage without being issued", slot.seq));
      return;
    end
    want = record.slot;
    if (slot.kind != want.kind || slot.key != want.key || slot.op != want.op) begin
      fail($sformatf("slot %0d changed on its way: %h, issued %h", slot.seq, slot, want));
    end
    if (slot.pass2 != record.recirc) begin
      fail($sformatf(
           "slot %0d pass2 %b, planned recirculation %b", slot.seq, slot.pass2, record.recirc));
    end
    if (!record.recirc) begin
      if (record.order <= last_done_order) begin
        fail($sformatf("slot %0d overtook an older slot that did not recirculate", slot.seq));
      end
      last_done_order = record.order;
    end
    issued[slot.seq].done = 1'b1;
    done_time[slot.seq]   = cycle;
  endtask

  // first pass into s1: in issue order, never before the fixed latency
  task automatic enter_stages(slot_t slot);
    issued_t record;
    int unsigned queueing;
    if (slot.kind == SlotIdle || slot.pass2) return;
    record = issued[slot.seq];
    if (record.order <= last_pass1_order) begin
      fail($sformatf("slot %0d entered s1 out of order", slot.seq));
    end
    last_pass1_order = record.order;
    if (slot.kind == SlotLookup) begin
      if (cycle < record.accepted + PassLatency) begin
        fail($sformatf("lookup %0d reached s1 in %0d cycles", slot.seq, cycle - record.accepted));
      end else begin
        queueing = cycle - record.accepted - PassLatency;
        if (queueing > max_queueing) max_queueing = queueing;
      end
    end
  endtask

  // reorder buffer: retires in sequence order and returns one credit per entry
  function automatic bit room();
    unique case (phase.room)
      RoomAlways: return 1'b1;
      RoomRandom: return rng.chance(70);
      default: begin
        if (blocked_left == 0) begin
          blocked_left = rng.pick(100, 400);
        end
        blocked_left--;
        return blocked_left > 150;
      end
    endcase
  endfunction

  function automatic void model_retire();
    bit retire = 1'b0;
    bit has_room = room();
    if (outstanding != 0 && done_time[retire_head] != NoTime
        && done_time[retire_head] + ResultLatency <= cycle && has_room) begin
      retire = 1'b1;
      done_time[retire_head] = NoTime;
      issued[retire_head].busy = 1'b0;
      retire_head++;
      outstanding--;
    end
    credit_next = retire;
  endfunction

  // one clock cycle of both units and the models around them
  task automatic step();
    slot_t s0;
    slot_t s10;
    slot_t done;
    bit bubble_due;
    bit ready_want;
    bit maint_ready_want;

    // registered outputs of the last cycle
    if (sched_slot.kind !== model_kind) begin
      fail($sformatf("slot kind %s, model %s", sched_slot.kind.name(), model_kind.name()));
    end else if (model_kind != SlotIdle) begin
      if (sched_slot !== model_slot) begin
        fail($sformatf("slot %h, model %h", sched_slot, model_slot));
      end
      if (admit !== model_admit) begin
        fail($sformatf("admit %h, model %h", admit, model_admit));
      end
    end else if (admit.kind !== SlotIdle) begin
      fail("admission record without a slot");
    end
    if (s1_slot.kind !== model_s1.kind || (model_s1.kind != SlotIdle && s1_slot !== model_s1)) begin
      fail($sformatf("s1 slot %h, model %h", s1_slot, model_s1));
    end
    if (recirc !== model_recirc) begin
      fail($sformatf("recirc_o %b, model %b", recirc, model_recirc));
    end
    enter_stages(s1_slot);
    if (s1_slot.kind == SlotLookup && s1_slot.pass2) recircs++;

    front_history[cycle%HistorySize] = sched_slot;
    stage_history[cycle%HistorySize] = s1_slot;
    s0 = front_history[(cycle-FrontLatency)%HistorySize];
    s10 = trie_exit(stage_history[(cycle-StageLatency)%HistorySize]);

    // inputs of this cycle
    if (!pending_req_valid && arrival()) begin
      pending_req = new_request();
      pending_req_valid = 1'b1;
      offered++;
    end
    if (!pending_maint_valid && (phase.maint == MaintAlways
        || (phase.maint == MaintRandom && rng.chance(
            phase.maint_percent
        )))) begin
      pending_maint = new_maint();
      pending_maint_valid = 1'b1;
    end
    req_valid = pending_req_valid;
    req = pending_req_valid ? pending_req.req : lookup_req_t'(rng.rand32());
    maint_valid = pending_maint_valid;
    maint_op = pending_maint.op;
    maint_key = pending_maint.key;
    credit = credit_next;
    maint_share = 8'(phase.share);
    s0_slot = s0;
    s10_slot = s10;
    #1;

    // handshakes and combinational outputs
    ready_want = sweep_done && lookup_queue.size() < InputDepth;
    maint_ready_want = sweep_done && maint_queue.size() < MaintDepth;
    if (req_ready !== ready_want) fail($sformatf("req_ready %b, model %b", req_ready, ready_want));
    if (maint_ready !== maint_ready_want) begin
      fail($sformatf("maint_ready %b, model %b", maint_ready, maint_ready_want));
    end
    if (lookup_accept !== (req_valid && req_ready)) fail("lookup_accept_o wrong");
    if (stall !== (req_valid && !req_ready && sweep_done)) fail("stall_o wrong");
    if (stall) stall_cycles++;

    model_merge(s0, s10, bubble_due, done);
    if (bubble !== bubble_due) fail($sformatf("bubble_o %b, model %b", bubble, bubble_due));
    if (done_slot.kind !== done.kind || (done.kind != SlotIdle && done_slot !== done)) begin
      fail($sformatf("done slot %h, model %h", done_slot, done));
    end
    finish_slot(done_slot);
    if (bubble) bubbles++;

    // a request accepted into an empty queue can take the slot of the same cycle
    if (req_valid && req_ready) begin
      pending_req.accepted = cycle;
      lookup_queue.push_back(pending_req);
      pending_req_valid = 1'b0;
    end
    model_schedule();
    if (maint_valid && maint_ready) begin
      maint_queue.push_back(pending_maint);
      pending_maint_valid = 1'b0;
    end
    if (lookup_queue.size() > max_lookups_waiting) max_lookups_waiting = lookup_queue.size();
    model_credits += credit;
    model_owed = bubble;
    model_retire();

    @(negedge clk);
    cycle++;
  endtask

  // reset of both units in mid-traffic; requesters keep what they hold
  task automatic reset_units();
    rst_n = 1'b0;
    sweep_done = 1'b0;
    credit = 1'b0;
    s0_slot = idle_slot();
    s10_slot = idle_slot();
    repeat (rng.pick(
        1, 3
    )) begin
      #1;
      if (req_ready !== 1'b0 || maint_ready !== 1'b0) fail("ready during reset");
      @(negedge clk);
      cycle++;
    end
    clear_models();
    sweep_delay = rng.pick(0, 2) == 0 ? 0 : rng.pick(1, 40);
    sweep_done = sweep_delay == 0;
    rst_n = 1'b1;
  endtask

  task automatic run_phase(phase_t next);
    phase = next;
    clear_measurements();
    bucket_milli = 1000 * phase.bucket;
    reset_at = phase.reset_inside ? rng.pick(phase.cycles / 4, 3 * phase.cycles / 4) : NoTime;
    hash_seed = hash_t'(rng.rand32());
    for (int unsigned i = 0; i < phase.cycles; i++) begin
      if (!sweep_done && sweep_delay != 0) begin
        sweep_delay--;
        sweep_done = sweep_delay == 0;
      end
      step();
      if (i == reset_at) reset_units();
    end
    $display("%-10s offered %0d lookups %0d recirc %0d bubbles %0d maint %0d forced %0d",
             phase.name, offered, lookups, recircs, bubbles, maint_slots, forced_slots);
    $display("%-10s waiting %0d merge %0d grants/7 %0d queueing %0d stall cycles %0d", phase.name,
             max_lookups_waiting, max_merge, max_window_recircs, max_queueing, stall_cycles);
    if (max_merge > RecircWindow) begin
      fail($sformatf("merge fifo held %0d slots", max_merge));
    end
    if (phase.no_stall && stall_cycles != 0) begin
      fail($sformatf("%0d stall cycles inside the envelope", stall_cycles));
    end
    if (max_merge > phase.merge_limit) fail($sformatf("merge fifo held %0d", max_merge));
    if (max_queueing > phase.queueing_limit) begin
      fail($sformatf("a lookup queued %0d cycles", max_queueing));
    end
  endtask

  task automatic drain();
    phase_t quiet;
    quiet = phase;
    quiet.name = "drain";
    quiet.cycles = 0;
    quiet.load_permille = 0;
    quiet.arrival = ArriveBernoulli;
    quiet.maint = MaintNone;
    quiet.room = RoomAlways;
    phase = quiet;
    for (
        int unsigned i = 0;
        i < 2000 && (outstanding != 0 || pending_req_valid
        || pending_maint_valid || lookup_queue.size() != 0 || maint_queue.size() != 0);
        i++
    ) begin
      step();
    end
    if (outstanding != 0 || lookup_queue.size() != 0 || maint_queue.size() != 0) begin
      fail($sformatf("%0d slots never finished", outstanding));
    end
  endtask

  function automatic phase_t make_phase(string name, int unsigned cycles, arrival_e arrive,
                                        int unsigned load_permille, recirc_e recirc_mode,
                                        int unsigned recirc_percent, bit capped, maint_mode_e maint,
                                        int unsigned share, room_e space, bit reset_inside);
    phase_t made;
    made.name = name;
    made.cycles = cycles;
    made.arrival = arrive;
    made.load_permille = load_permille;
    made.bucket = 3;
    made.recirc = recirc_mode;
    made.recirc_percent = recirc_percent;
    made.burst_requests = 64;
    made.capped = capped;
    made.walk_recirc = 1'b1;
    made.maint = maint;
    made.maint_percent = 12;
    made.share = share;
    made.room = space;
    made.reset_inside = reset_inside;
    made.no_stall = 1'b0;
    made.queueing_limit = NoTime;
    made.merge_limit = RecircWindow;
    return made;
  endfunction

  initial begin
    int unsigned seed;
    phase_t phases[$];
    phase_t envelope;
    logic [7:0] text[9];
    hash_t reference;

    seed = run_seed();

    rng.state = mixed_seed(seed);
    $display("scheduler and recirculation test, seed %0d", seed);
    cycle = 0;
    errors = 0;
    issue_order = 0;
    blocked_left = 0;
    spell_left = 0;
    greedy = 1'b0;
    burst_position = 0;
    pending_req_valid = 1'b0;
    pending_maint_valid = 1'b0;
    pending_maint = new_maint();
    sweep_done = 1'b0;
    req_valid = 1'b0;
    req = '0;
    maint_valid = 1'b0;
    maint_op = '0;
    maint_key = '0;
    credit = 1'b0;
    maint_share = 8'd16;
    hash_seed = 16'hFFFF;
    s0_slot = idle_slot();
    s10_slot = idle_slot();
    phase = make_phase("reset", 0, ArriveBernoulli, 0, RecircShare, 0, 1'b1, MaintNone, 16,
                       RoomAlways, 1'b0);
    clear_models();
    clear_measurements();

    // hash references
    text = '{8'h31, 8'h32, 8'h33, 8'h34, 8'h35, 8'h36, 8'h37, 8'h38, 8'h39};
    reference = 16'hFFFF;
    foreach (text[i]) reference = crc_step(reference, text[i]);
    if (reference != 16'h29B1) fail($sformatf("reference crc %h", reference));
    #1;
    if (check_crc !== 16'h29B1)
      fail($sformatf("hash module gives %h for the check string", check_crc));

    @(negedge clk);
    reset_units();

    phases.push_back(make_phase(
                     "sparse",
                     600,
                     ArriveBernoulli,
                     100,
                     RecircShare,
                     30,
                     1'b1,
                     MaintRandom,
                     16,
                     RoomAlways,
                     1'b0
                     ));
    phases.push_back(make_phase(
                     "load77",
                     20000,
                     ArriveBernoulli,
                     776,
                     RecircShare,
                     14,
                     1'b1,
                     MaintRandom,
                     16,
                     RoomAlways,
                     1'b0
                     ));

    // the envelope: at most 0.776 w + 3 requests in any w cycles, 14% recirculating and at
    // most 4 in any 16 requests, and maintenance always waiting at the reset share
    envelope = make_phase(
        "envelope",
        20000,
        ArriveBucket,
        776,
        RecircShare,
        14,
        1'b1,
        MaintAlways,
        16,
        RoomAlways,
        1'b0
    );
    envelope.walk_recirc = 1'b0;
    envelope.no_stall = 1'b1;
    envelope.queueing_limit = QueueingBudget;
    envelope.merge_limit = EnvelopeBurst;
    phases.push_back(envelope);

    // longer arrival bursts, and bursts of the densest recirculation, fill the fifo further
    envelope.name = "burst16";
    envelope.bucket = 16;
    envelope.queueing_limit = NoTime;
    phases.push_back(envelope);
    envelope.name   = "dense";
    envelope.bucket = 8;
    envelope.recirc = RecircBursts;
    phases.push_back(envelope);

    // beyond the envelope: stalls are allowed, losses are not
    phases.push_back(make_phase(
                     "load100",
                     20000,
                     ArriveBernoulli,
                     1000,
                     RecircShare,
                     14,
                     1'b1,
                     MaintAlways,
                     16,
                     RoomRandom,
                     1'b1
                     ));
    phases.push_back(make_phase(
                     "beyond",
                     20000,
                     ArriveBernoulli,
                     1000,
                     RecircShare,
                     60,
                     1'b0,
                     MaintAlways,
                     4,
                     RoomAlways,
                     1'b1
                     ));
    phases.push_back(make_phase(
                     "allrecirc",
                     5000,
                     ArriveBernoulli,
                     1000,
                     RecircShare,
                     100,
                     1'b0,
                     MaintRandom,
                     16,
                     RoomAlways,
                     1'b0
                     ));
    phases.push_back(make_phase(
                     "share0",
                     5000,
                     ArriveBernoulli,
                     1000,
                     RecircShare,
                     14,
                     1'b1,
                     MaintAlways,
                     0,
                     RoomAlways,
                     1'b0
                     ));
    phases.push_back(make_phase(
                     "share1",
                     5000,
                     ArriveBernoulli,
                     900,
                     RecircShare,
                     14,
                     1'b1,
                     MaintAlways,
                     1,
                     RoomAlways,
                     1'b0
                     ));
    phases.push_back(make_phase(
                     "share3",
                     5000,
                     ArriveBernoulli,
                     1000,
                     RecircShare,
                     20,
                     1'b0,
                     MaintRandom,
                     3,
                     RoomRandom,
                     1'b1
                     ));
    phases.push_back(make_phase(
                     "credits",
                     8000,
                     ArriveBernoulli,
                     900,
                     RecircShare,
                     14,
                     1'b1,
                     MaintRandom,
                     16,
                     RoomBlocked,
                     1'b1
                     ));

    foreach (phases[i]) begin
      run_phase(phases[i]);
      drain();
    end

    finish_test((errors == 0) ? "" : $sformatf("%0d mismatches", errors));
  end

endmodule
