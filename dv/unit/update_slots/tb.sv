module tb #(
    parameter int unsigned NumReq = 2
);
  import pnj_pkg::*;
  import pnj_unit_pkg::*;

  localparam int unsigned FifoDepth = 4;
  localparam int unsigned ResultFifoDepth = 16;
  localparam int unsigned Cycles = 40000;
  localparam int unsigned WatchdogCycles = 3000;
  localparam int unsigned MaxErrorsShown = 10;
  localparam int unsigned ReqIndexWidth = (NumReq > 1) ? $clog2(NumReq) : 1;
  localparam int unsigned TagCountWidth = MtagWidth - ReqIndexWidth;
  localparam int unsigned NumHot = 3;

  typedef struct packed {
    maint_op_t op;
    key_t key;
    logic [WdataWidth-1:0] data;
  } request_t;

  logic                                            clk;
  // rst_n resets the unit and disables its assertions
  /* verilator lint_off SYNCASYNCNET */
  logic                                            rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic        [       NumReq-1:0]                 req_valid;
  logic        [       NumReq-1:0]                 req_ready;
  maint_op_t   [       NumReq-1:0]                 req_op;
  key_t        [       NumReq-1:0]                 req_key;
  logic        [       NumReq-1:0][WdataWidth-1:0] req_wdata;
  mtag_t                                           issued_mtag;
  logic                                            maint_valid;
  logic                                            maint_ready;
  maint_op_t                                       maint_op;
  key_t                                            maint_key;
  wdata_push_t                                     wdata;
  logic        [       NumMem-1:0]                 wdata_pop;
  logic                                            cmd_start;
  logic                                            cmd_done;
  logic                                            slots_valid;
  logic        [             15:0]                 slots;
  logic        [              1:0]                 rider_valid;
  mem_id_t     [              1:0]                 rider_mem;
  ptr_t        [              1:0]                 rider_addr;
  logic        [              1:0]                 rider_take;

  int unsigned                                     seed;
  int unsigned                                     cycle;
  int unsigned                                     idle_cycles;
  int unsigned                                     errors;

  // model of the issuer
  request_t                                        sent              [NumReq] [$];
  logic        [TagCountWidth-1:0]                 tag_count         [NumReq];
  int unsigned                                     last;
  int unsigned                                     credit            [NumMem];
  bit                                              out_valid;
  request_t                                        out_request;
  bit                                              out_push;
  logic        [   WdataWidth-1:0]                 fifo              [NumMem] [$];
  int unsigned                                     waited_for        [NumReq];

  // slot accounting model
  bit                                              in_cmd;
  int unsigned                                     cmd_slots;
  // the count of a command comes out two cycles after its cmd_done
  bit                                              slots_due         [     2];
  int unsigned                                     slots_expected    [     2];
  int unsigned                                     cmd_timer;

  // stimulus state
  bit                                              taken             [NumReq];
  int unsigned                                     offer_percent     [NumReq];
  int unsigned                                     fifo_percent;
  int unsigned                                     ready_percent;
  int unsigned                                     pop_percent;
  int unsigned                                     write_percent;
  int unsigned                                     rider_percent;
  mem_id_t                                         hot               [NumHot];
  int unsigned                                     frozen_mem;
  int unsigned                                     frozen_cycles;
  int unsigned                                     reset_countdown;
  int unsigned                                     reset_hold;

  // coverage
  int unsigned                                     accepted;
  int unsigned                                     pushes;
  int unsigned                                     credit_stalls;
  int unsigned                                     contended;
  int unsigned                                     full_fifos;
  int unsigned                                     full_result_fifos;
  int unsigned                                     commands;
  int unsigned                                     resets;
  int unsigned                                     carried;

  pnj_update_slots #(
      .NumReq         (NumReq),
      .FifoDepth      (FifoDepth),
      .ResultFifoDepth(ResultFifoDepth)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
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
      .maint_valid_o(maint_valid),
      .maint_ready_i(maint_ready),
      .maint_op_o   (maint_op),
      .maint_key_o  (maint_key),
      .wdata_o      (wdata),
      .wdata_pop_i  (wdata_pop),
      .cmd_start_i  (cmd_start),
      .cmd_done_i   (cmd_done),
      .slots_valid_o(slots_valid),
      .slots_o      (slots)
  );

  function automatic void fail(input string message);
    if (errors < MaxErrorsShown) $display("cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  // the result RAM's write-data fifo is deeper than the others, and so are those of ACL boundary
  // levels 7 and 8 (memories 32 + 9f + level) and of the ACL protocol and DSCP tables (68, 69)
  function automatic int unsigned depth(input int unsigned mem);
    if (mem == 32'(MemResult)) return ResultFifoDepth;
    if (mem >= 32 && mem < 68 && (mem - 32) % 9 == 8) return 12;
    if (mem >= 32 && mem < 68 && (mem - 32) % 9 == 7) return 6;
    if (mem == 68 || mem == 69) return 32;
    return FifoDepth;
  endfunction

  function automatic logic [WdataWidth-1:0] random_data();
    logic [WdataWidth-1:0] data;
    for (int unsigned word = 0; word < WdataWidth / 32; word++) data[32*word+:32] = $urandom;
    return data;
  endfunction

  function automatic mem_id_t pick_mem();
    if (urandom_chance(70)) return hot[$urandom_range(0, NumHot-1)];
    return mem_id_t'($urandom_range(0, NumMem - 1));
  endfunction

  function automatic request_t random_request();
    request_t request;
    request.op.mtag = mtag_t'($urandom);
    request.op.walk = urandom_chance(5);
    request.op.rd_en = urandom_chance(50);
    request.op.rd_copy = urandom_chance(30);
    request.op.rd_mem = pick_mem();
    request.op.rd_addr = ptr_t'($urandom);
    request.op.wr_en = urandom_chance(write_percent);
    request.op.wr_mem = pick_mem();
    request.op.wr_addr = ptr_t'($urandom);
    request.op.wr_src = urandom_chance(fifo_percent) ? WsrcFifo : wsrc_e'($urandom_range(1, 3));
    request.key.vrf = vrf_t'($urandom);
    request.key.family = family_e'($urandom_range(0, 1));
    request.key.addr = {$urandom, $urandom, $urandom, $urandom};
    request.data = random_data();
    return request;
  endfunction

  function automatic bit fifo_write(input logic wr_en, input wsrc_e wr_src);
    return wr_en && wr_src == WsrcFifo;
  endfunction

  function automatic void clear_model();
    foreach (sent[r]) sent[r].delete();
    foreach (tag_count[r]) tag_count[r] = '0;
    foreach (waited_for[r]) waited_for[r] = 0;
    foreach (credit[m]) credit[m] = depth(m);
    foreach (fifo[m]) fifo[m].delete();
    last = NumReq - 1;
    out_valid = 1'b0;
    out_push = 1'b0;
    in_cmd = 1'b0;
    cmd_slots = 0;
    slots_due = '{1'b0, 1'b0};
    cmd_timer = 0;
  endfunction

  // checks of one cycle at the falling edge, then the model steps over the coming edge
  task automatic observe();
    bit room;
    bit merge;
    int merge_pick;
    logic [1:0] expected_take;
    bit eligible[NumReq];
    int winner;
    int unsigned eligible_count;
    logic [NumReq-1:0] expected_ready;

    // arbitration the specification asks for: round robin over requesters that can go
    room = !out_valid || maint_ready;
    eligible_count = 0;
    for (int unsigned r = 0; r < NumReq; r++) begin
      eligible[r] = req_valid[r] &&
          (!fifo_write(req_op[r].wr_en, req_op[r].wr_src) || credit[req_op[r].wr_mem] != 0);
      if (req_valid[r] && !eligible[r]) credit_stalls++;
      if (eligible[r]) eligible_count++;
    end
    if (eligible_count > 1) contended++;
    winner = -1;
    for (int unsigned step = 1; step <= NumReq; step++) begin
      int unsigned r;
      r = (last + step) % NumReq;
      if (winner < 0 && eligible[r]) winner = int'(r);
    end
    expected_ready = '0;
    if (room && winner >= 0) expected_ready[winner] = 1'b1;
    if (req_ready !== expected_ready) begin
      fail($sformatf("req_ready %b, expected %b", req_ready, expected_ready));
    end

    // a write-only slot of requester 0, other than a vrf write, carries a read of the last one
    merge = 1'b0;
    merge_pick = 0;
    if (room && winner == 0 && req_op[0].wr_en && !req_op[0].rd_en && !req_op[0].walk &&
        req_op[0].wr_mem != MemVrf) begin
      for (int i = 1; i >= 0; i--) begin
        if (rider_valid[i] && rider_mem[i] != req_op[0].wr_mem) begin
          merge = 1'b1;
          merge_pick = i;
        end
      end
    end
    expected_take = '0;
    if (merge) expected_take[merge_pick] = 1'b1;
    if (rider_take !== expected_take) begin
      fail($sformatf("rider_take %b, expected %b", rider_take, expected_take));
    end

    // slot register and push bus
    if (maint_valid !== out_valid)
      fail($sformatf("maint_valid %b, expected %b", maint_valid, out_valid));
    if (out_valid && (maint_op !== out_request.op || maint_key !== out_request.key)) begin
      fail($sformatf(
           "slot %h key %h, expected %h %h", maint_op, maint_key, out_request.op, out_request.key));
    end
    if (wdata.valid !== (out_valid && out_push && maint_ready)) begin
      fail($sformatf("push valid %b unexpected", wdata.valid));
    end
    if (wdata.valid && (wdata.mem !== out_request.op.wr_mem || wdata.data !== out_request.data)) begin
      fail($sformatf(
           "push to memory %0d, expected %0d, or wrong data", wdata.mem, out_request.op.wr_mem));
    end

    // the scheduler takes the slot: order per requester
    if (maint_valid && maint_ready) begin
      int unsigned owner;
      owner = 32'(maint_op.mtag[MtagWidth-1-:ReqIndexWidth]);
      if (owner >= NumReq || sent[owner].size() == 0) begin
        fail($sformatf("slot with mtag %h from no requester", maint_op.mtag));
      end else begin
        // the write data was checked on the push bus against the slot register
        maint_op_t expected_op;
        key_t expected_key;
        expected_op  = sent[owner][0].op;
        expected_key = sent[owner][0].key;
        void'(sent[owner].pop_front());
        if (maint_op !== expected_op || maint_key !== expected_key) begin
          fail($sformatf(
               "requester %0d slot out of order: %h, expected %h", owner, maint_op, expected_op));
        end
      end
      if (wdata.valid) begin
        fifo[wdata.mem].push_back(wdata.data);
        pushes++;
        if (fifo[wdata.mem].size() > depth(32'(wdata.mem))) begin
          fail($sformatf("fifo %0d overflows", wdata.mem));
        end
        if (fifo[wdata.mem].size() == depth(32'(wdata.mem))) begin
          if (wdata.mem == MemResult) full_result_fifos++;
          else full_fifos++;
        end
      end
      out_valid = 1'b0;
    end

    // a requester that can go is passed over at most once by each of the others
    for (int unsigned r = 0; r < NumReq; r++) begin
      if (!eligible[r]) waited_for[r] = 0;
      else if (winner >= 0 && room && winner != int'(r)) waited_for[r]++;
      else if (req_ready[r]) waited_for[r] = 0;
      if (waited_for[r] > NumReq - 1) fail($sformatf("requester %0d starves", r));
    end

    // slot counts
    if (slots_valid !== slots_due[1]) fail($sformatf("slots_valid %b unexpected", slots_valid));
    if (slots_due[1] && slots_valid && 32'(slots) !== slots_expected[1]) begin
      fail($sformatf("command used %0d slots, counted %0d", slots_expected[1], slots));
    end
    slots_due[1] = slots_due[0];
    slots_expected[1] = slots_expected[0];
    slots_due[0] = 1'b0;
    if (cmd_start) begin
      in_cmd = 1'b1;
      cmd_slots = 0;
    end

    // a requester hands over a request
    for (int unsigned r = 0; r < NumReq; r++) begin
      taken[r] = req_valid[r] && req_ready[r];
      if (taken[r]) begin
        request_t request;
        if (issued_mtag !== {ReqIndexWidth'(r), tag_count[r]}) begin
          fail($sformatf(
               "requester %0d mtag %h, expected %h",
               r,
               issued_mtag,
               {
                 ReqIndexWidth'(r), tag_count[r]
               }
               ));
        end
        request.op = req_op[r];
        request.op.mtag = {ReqIndexWidth'(r), tag_count[r]};
        request.key = req_key[r];
        request.data = req_wdata[r];
        if (merge) begin
          request.op.rd_en = 1'b1;
          request.op.rd_mem = rider_mem[merge_pick];
          request.op.rd_addr = rider_addr[merge_pick];
          request.op.mtag = {ReqIndexWidth'(NumReq - 1), tag_count[NumReq-1]};
          tag_count[NumReq-1]++;
          sent[NumReq-1].push_back(request);
          carried++;
        end else begin
          sent[r].push_back(request);
        end
        out_valid = 1'b1;
        out_request = request;
        out_push = fifo_write(req_op[r].wr_en, req_op[r].wr_src);
        if (out_push) credit[req_op[r].wr_mem]--;
        tag_count[r]++;
        last = r;
        accepted++;
        idle_cycles = 0;
        if (in_cmd) cmd_slots++;
      end
    end

    // pops return their credits from the next cycle
    for (int unsigned m = 0; m < NumMem; m++) begin
      if (wdata_pop[m]) begin
        if (fifo[m].size() == 0) fail($sformatf("testbench popped empty fifo %0d", m));
        else void'(fifo[m].pop_front());
        credit[m]++;
      end
    end

    if (cmd_done) begin
      slots_due[0] = 1'b1;
      slots_expected[0] = cmd_slots;
      in_cmd = 1'b0;
      commands++;
    end
  endtask

  task automatic drive();
    logic [NumMem-1:0] pops;
    logic [NumReq-1:0] valid_next;
    maint_op_t [NumReq-1:0] op_next;
    key_t [NumReq-1:0] key_next;
    logic [NumReq-1:0][WdataWidth-1:0] data_next;

    // whole vectors are driven at once: Verilator 5.052 drops per-bit nonblocking writes in loops
    valid_next = req_valid;
    op_next = req_op;
    key_next = req_key;
    data_next = req_wdata;
    for (int unsigned r = 0; r < NumReq; r++) begin
      if (!req_valid[r] || taken[r]) begin
        request_t request;
        request = random_request();
        valid_next[r] = urandom_chance(offer_percent[r]);
        op_next[r] = request.op;
        key_next[r] = request.key;
        data_next[r] = request.data;
      end
      taken[r] = 1'b0;
    end
    for (int i = 0; i < 2; i++) begin
      rider_valid[i] <= urandom_chance(rider_percent);
      rider_mem[i] <= (i == 0) ? pick_mem() : mem_id_t'($urandom_range(0, NumMem - 1));
      rider_addr[i] <= ptr_t'($urandom);
    end
    req_valid <= valid_next;
    req_op <= op_next;
    req_key <= key_next;
    req_wdata <= data_next;
    maint_ready <= urandom_chance(ready_percent);

    // memories pop in order after a random delay; one memory now and then stops popping
    if (frozen_cycles != 0) frozen_cycles--;
    else if (urandom_chance(1)) begin
      frozen_mem = urandom_chance(50) ? 32'(MemResult) : 32'(hot[$urandom_range(0, NumHot-1)]);
      frozen_cycles = $urandom_range(10, 200);
    end
    for (int unsigned m = 0; m < NumMem; m++) begin
      pops[m] = fifo[m].size() != 0 && urandom_chance(pop_percent) &&
          !(frozen_cycles != 0 && m == frozen_mem);
    end
    wdata_pop <= pops;

    // commands of random length, sometimes back to back
    cmd_start <= 1'b0;
    cmd_done  <= 1'b0;
    if (cmd_timer != 0) begin
      cmd_timer--;
      if (cmd_timer == 0) cmd_done <= 1'b1;
    end else if (urandom_chance(5)) begin
      cmd_start <= 1'b1;
      cmd_timer = $urandom_range(1, 300);
    end
  endtask

  task automatic new_mix();
    write_percent = 60;
    foreach (offer_percent[r]) offer_percent[r] = urandom_chance(20) ? 100 : $urandom_range(5, 95);
    fifo_percent  = $urandom_range(20, 95);
    rider_percent = urandom_chance(30) ? 0 : $urandom_range(10, 90);
    ready_percent = urandom_chance(25) ? 100 : $urandom_range(5, 95);
    pop_percent   = $urandom_range(5, 90);
    foreach (hot[i]) hot[i] = mem_id_t'($urandom_range(0, NumMem - 1));
    if (urandom_chance(50)) hot[0] = MemResult;
  endtask

  // the first cycles fill the result RAM's fifo with its pops held back
  task automatic result_fill_mix();
    write_percent = 100;
    fifo_percent  = 100;
    rider_percent = 0;
    ready_percent = 100;
    foreach (offer_percent[r]) offer_percent[r] = 100;
    foreach (hot[i]) hot[i] = MemResult;
    frozen_mem = 32'(MemResult);
    frozen_cycles = 60;
  endtask

  `include "pnj_unit_clock.svh"

  initial begin
    seed = run_seed();
    void'($urandom(seed));
    cycle = 0;
    idle_cycles = 0;
    errors = 0;
    accepted = 0;
    pushes = 0;
    credit_stalls = 0;
    contended = 0;
    full_fifos = 0;
    full_result_fifos = 0;
    commands = 0;
    resets = 0;
    carried = 0;
    frozen_mem = 0;
    frozen_cycles = 0;
    clear_model();
    new_mix();
    foreach (taken[r]) taken[r] = 1'b0;

    rst_n = 1'b0;
    req_valid = '0;
    rider_valid = '0;
    rider_mem = '0;
    rider_addr = '0;
    req_op = '0;
    req_key = '0;
    req_wdata = '0;
    maint_ready = 1'b0;
    wdata_pop = '0;
    cmd_start = 1'b0;
    cmd_done = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    reset_countdown = $urandom_range(2000, 8000);
    result_fill_mix();
    drive();

    while (cycle < Cycles) begin
      @(negedge clk);
      if (rst_n) observe();
      @(posedge clk);
      #1;
      cycle++;
      idle_cycles++;
      if (idle_cycles > WatchdogCycles) begin
        fail($sformatf("watchdog: no request taken for %0d cycles", idle_cycles));
        break;
      end
      if (cycle == 100 || $urandom_range(0, 499) == 0) new_mix();

      // reset in mid-traffic, with requests waiting in the first cycle after it
      if (!rst_n) begin
        if (reset_hold != 0) reset_hold--;
        if (reset_hold == 0) begin
          rst_n <= 1'b1;
          reset_countdown = $urandom_range(2000, 8000);
          drive();
        end
        continue;
      end
      reset_countdown--;
      if (reset_countdown == 0) begin
        rst_n <= 1'b0;
        req_valid <= '0;
        wdata_pop <= '0;
        cmd_start <= 1'b0;
        cmd_done <= 1'b0;
        clear_model();
        foreach (taken[r]) taken[r] = 1'b0;
        reset_hold = $urandom_range(1, 4);
        resets++;
        continue;
      end
      drive();
    end

    $display(
        "seed %0d: %0d slots, %0d pushes, %0d credit stalls, %0d full fifos, %0d contended cycles,",
        seed, accepted, pushes, credit_stalls, full_fifos, contended);
    $display("  %0d full result fifos, %0d commands, %0d resets, %0d carried reads",
             full_result_fifos, commands, resets, carried);
    if (pushes < 1000 || credit_stalls == 0 || full_fifos == 0 || full_result_fifos == 0 ||
        (NumReq > 1 && contended == 0)) begin
      fail("traffic not covered");
    end
    if (commands < 10 || resets < 2) fail("commands or resets not covered");
    if (NumReq > 1 && carried == 0) fail("no read carried");
    finish_test((errors == 0) ? "" : $sformatf("%0d errors", errors));
  end

endmodule
