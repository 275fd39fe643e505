// the reset drives both the flops and the disable of the assertions
/* verilator lint_off SYNCASYNCNET */
module tb;
  import pnj_pkg::*;
  import pnj_unit_pkg::*;

  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned HostLimit = 24;
  localparam int unsigned NoTime = 32'hFFFF_FFFF;
  localparam int unsigned CalendarSize = 1024;

  typedef enum int unsigned {
    RoomAlways,
    RoomRandom,
    RoomBursts
  } room_mode_e;

  typedef struct {
    int unsigned cycles;
    int unsigned admit_percent;
    int unsigned early_percent;
    int unsigned late_percent;
    int unsigned side_percent;
    room_mode_e  room;
    bit          reset_inside;
  } phase_t;

  logic         clk;
  logic         rst_n;
  admit_t       admit;
  logic         entry_valid;
  seq_t         entry_seq;
  trie_result_t entry;
  logic         host_valid;
  host_result_t host;
  logic         acl_valid;
  acl_result_t  acl;
  logic         nh_room;
  logic         retire_valid;
  reorder_out_t retire;
  logic         credit;

  pnj_reorder dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .admit_i       (admit),
      .entry_valid_i (entry_valid),
      .entry_seq_i   (entry_seq),
      .entry_i       (entry),
      .host_valid_i  (host_valid),
      .host_i        (host),
      .acl_valid_i   (acl_valid),
      .acl_i         (acl),
      .nh_room_i     (nh_room),
      .retire_valid_o(retire_valid),
      .retire_o      (retire),
      .credit_o      (credit)
  );

  `include "pnj_unit_clock.svh"

  pnj_unit_watchdog #(.Cycles(WatchdogCycles)) u_watchdog ();

  initial rst_n = 1'b0;

  random_stream rng = new();

  // reference model, one record per sequence number
  reorder_out_t expected[ReorderDepth];
  int unsigned admit_time[ReorderDepth];
  int unsigned entry_time[ReorderDepth];
  int unsigned host_time[ReorderDepth];
  int unsigned acl_time[ReorderDepth];
  seq_t calendar_seq[CalendarSize];
  bit calendar_used[CalendarSize];
  seq_t model_head;
  seq_t model_tail;
  int unsigned model_outstanding;
  int unsigned model_credits;
  seq_t host_next;
  seq_t acl_next;
  bit predicted_retire;
  reorder_out_t predicted;

  int unsigned cycle;
  int unsigned errors;
  int unsigned retired;
  int unsigned admitted;
  int unsigned early_retires;
  int unsigned max_outstanding;
  room_mode_e room_mode;
  int unsigned room_burst;

  task automatic fail(string what);
    errors++;
    $display("TEST FAILED: %s", what);
    $error("cycle %0d: %s", cycle, what);
  endtask

  function automatic void model_reset();
    model_head = '0;
    model_tail = '0;
    model_outstanding = 0;
    model_credits = ReorderDepth;
    host_next = '0;
    acl_next = '0;
    predicted_retire = 1'b0;
    for (int i = 0; i < CalendarSize; i++) begin
      calendar_used[i] = 1'b0;
    end
    for (int i = 0; i < ReorderDepth; i++) begin
      entry_time[i] = NoTime;
      host_time[i]  = NoTime;
      acl_time[i]   = NoTime;
    end
  endfunction

  function automatic void quiet_inputs();
    admit = '0;
    admit.kind = SlotIdle;
    entry_valid = 1'b0;
    entry_seq = '0;
    entry = '0;
    host_valid = 1'b0;
    host = '0;
    acl_valid = 1'b0;
    acl = '0;
    nh_room = 1'b0;
  endfunction

  // trie entries arrive in any order, one per cycle, at least two cycles after admission
  function automatic void book_entry(seq_t seq, int unsigned at);
    int unsigned when = at;
    while (calendar_used[when%CalendarSize]) begin
      when++;
    end
    calendar_used[when%CalendarSize] = 1'b1;
    calendar_seq[when%CalendarSize]  = seq;
  endfunction

  function automatic int unsigned entry_delay(int unsigned early, int unsigned late);
    if (rng.chance(early)) begin
      return rng.chance(50) ? 2 : rng.pick(3, 8);
    end else if (rng.chance(late)) begin
      return rng.pick(40, 120);
    end
    return rng.pick(20, 36);
  endfunction

  // inputs for the next cycle and the retirement they must cause
  function automatic void drive(phase_t phase, bit admit_allowed);
    quiet_inputs();

    if (admit_allowed && model_credits != 0 && rng.chance(phase.admit_percent)) begin
      admit.kind = rng.chance(85) ? SlotLookup : SlotMaint;
      admit.seq = model_tail;
      admit.req.tag = tag_t'(rng.rand32());
      admit.req.family = family_e'(rng.rand32() % 2);
      admit.req.dst_addr = rng.rand128();
      admit.hash = hash_t'(rng.rand32());
      if (admit.kind == SlotMaint) begin
        admit.op = maint_op_t'({rng.rand32(), rng.rand32(), rng.rand32()});
      end
      expected[model_tail] = '0;
      expected[model_tail].kind = admit.kind;
      expected[model_tail].tag = admit.req.tag;
      expected[model_tail].family = admit.req.family;
      expected[model_tail].hash = admit.hash;
      expected[model_tail].op = admit.op;
      expected[model_tail].trie = trie_result_t'(rng.rand32());
      expected[model_tail].host = host_result_t'(rng.rand32());
      expected[model_tail].acl = acl_result_t'(rng.rand32());
      admit_time[model_tail] = cycle;
      book_entry(model_tail, cycle + entry_delay(phase.early_percent, phase.late_percent));
      model_tail++;
      model_outstanding++;
      model_credits--;
      admitted++;
    end

    if (calendar_used[cycle%CalendarSize]) begin
      calendar_used[cycle%CalendarSize] = 1'b0;
      entry_valid = 1'b1;
      entry_seq = calendar_seq[cycle%CalendarSize];
      entry = expected[entry_seq].trie;
      entry_time[entry_seq] = cycle;
    end

    if (host_next != model_tail && admit_time[host_next] < cycle
        && (cycle - admit_time[host_next] >= HostLimit || rng.chance(
            phase.side_percent
        ))) begin
      host_valid = 1'b1;
      host = expected[host_next].host;
      host_time[host_next] = cycle;
      host_next++;
    end
    if (acl_next != model_tail && admit_time[acl_next] < cycle
        && (cycle - admit_time[acl_next] >= HostLimit || rng.chance(
            phase.side_percent
        ))) begin
      acl_valid = 1'b1;
      acl = expected[acl_next].acl;
      acl_time[acl_next] = cycle;
      acl_next++;
    end

    unique case (phase.room)
      RoomAlways: nh_room = 1'b1;
      RoomRandom: nh_room = rng.chance(60);
      default: begin
        if (room_burst == 0) begin
          room_burst = rng.pick(1, 40);
          room_mode  = (room_mode == RoomAlways) ? RoomRandom : RoomAlways;
        end
        room_burst--;
        nh_room = (room_mode == RoomAlways);
      end
    endcase

    // A host or acl result counts from the second cycle after it is presented, the trie entry
    // from the cycle it is presented.
    predicted_retire = model_outstanding != 0 && nh_room && entry_time[model_head] <= cycle
        && host_time[model_head] != NoTime && host_time[model_head] + 2 <= cycle
        && acl_time[model_head] != NoTime && acl_time[model_head] + 2 <= cycle;
    if (predicted_retire) begin
      predicted = expected[model_head];
      if (entry_time[model_head] - admit_time[model_head] < 10) begin
        early_retires++;
      end
      entry_time[model_head] = NoTime;
      host_time[model_head]  = NoTime;
      acl_time[model_head]   = NoTime;
      model_head++;
      model_outstanding--;
    end
    if (model_outstanding > max_outstanding) begin
      max_outstanding = model_outstanding;
    end
  endfunction

  // outputs of the cycle just clocked
  task automatic check();
    if (retire_valid !== predicted_retire) begin
      fail($sformatf("retire_valid %b, model %b", retire_valid, predicted_retire));
    end else if (retire_valid && retire !== predicted) begin
      fail($sformatf("retired %h, model %h", retire, predicted));
    end
    if (credit !== retire_valid) begin
      fail("credit does not follow retirement");
    end
    if (credit === 1'b1) begin
      model_credits++;
      retired++;
    end
  endtask

  task automatic reset_dut(int unsigned cycles);
    rst_n = 1'b0;
    quiet_inputs();
    repeat (cycles) @(negedge clk);
    model_reset();
    rst_n = 1'b1;
  endtask

  task automatic run_phase(phase_t phase);
    int unsigned reset_at;
    reset_at = phase.reset_inside ? rng.pick(phase.cycles / 4, phase.cycles / 2) : NoTime;
    for (int unsigned i = 0; i < phase.cycles; i++) begin
      drive(phase, 1'b1);
      @(negedge clk);
      cycle++;
      check();
      if (i == reset_at) begin
        reset_dut(rng.pick(1, 4));
      end
    end
  endtask

  task automatic drain();
    phase_t phase;
    phase = '{
        cycles: 0,
        admit_percent: 0,
        early_percent: 0,
        late_percent: 0,
        side_percent: 100,
        room: RoomAlways,
        reset_inside: 1'b0
    };
    for (int unsigned i = 0; i < 400 && (model_outstanding != 0 || predicted_retire); i++) begin
      drive(phase, 1'b0);
      @(negedge clk);
      cycle++;
      check();
    end
    if (model_outstanding != 0) begin
      fail($sformatf("%0d entries never retired", model_outstanding));
    end
  endtask

  initial begin
    int unsigned seed;
    phase_t phases[$];
    seed = run_seed();
    rng.state = mixed_seed(seed);
    $display("reorder test, seed %0d", seed);
    cycle = 0;
    errors = 0;
    room_burst = 0;
    room_mode = RoomAlways;
    quiet_inputs();
    model_reset();
    @(negedge clk);
    reset_dut(3);

    // directed: in-order and reversed arrival, then a full buffer held by the resolver
    phases.push_back('{cycles: 200, admit_percent: 10, early_percent: 0, late_percent: 0,
                     side_percent: 60, room: RoomAlways, reset_inside: 1'b0});
    phases.push_back('{cycles: 300, admit_percent: 100, early_percent: 50, late_percent: 50,
                     side_percent: 60, room: RoomAlways, reset_inside: 1'b0});
    phases.push_back('{cycles: 400, admit_percent: 100, early_percent: 0, late_percent: 0,
                     side_percent: 60, room: RoomBursts, reset_inside: 1'b0});
    phases.push_back('{cycles: 2000, admit_percent: 15, early_percent: 100, late_percent: 0,
                     side_percent: 30, room: RoomAlways, reset_inside: 1'b0});
    // random
    phases.push_back('{cycles: 5000, admit_percent: 78, early_percent: 5, late_percent: 14,
                     side_percent: 60, room: RoomAlways, reset_inside: 1'b0});
    phases.push_back('{cycles: 5000, admit_percent: 100, early_percent: 20, late_percent: 30,
                     side_percent: 60, room: RoomRandom, reset_inside: 1'b0});
    phases.push_back('{cycles: 5000, admit_percent: 90, early_percent: 10, late_percent: 20,
                     side_percent: 60, room: RoomBursts, reset_inside: 1'b1});
    phases.push_back('{cycles: 5000, admit_percent: 60, early_percent: 40, late_percent: 40,
                     side_percent: 60, room: RoomRandom, reset_inside: 1'b1});

    foreach (phases[i]) begin
      run_phase(phases[i]);
      drain();
    end

    $display("admitted %0d, retired %0d, most outstanding %0d, fast entries %0d", admitted,
             retired, max_outstanding, early_retires);
    if (max_outstanding != ReorderDepth) begin
      fail("the buffer never filled");
    end
    finish_test((errors == 0) ? "" : $sformatf("%0d mismatches", errors));
  end

endmodule
