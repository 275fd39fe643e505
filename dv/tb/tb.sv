module tb;
  import pnj_tb_pkg::*;

  parameter bit Reduced = 1'b1;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  pnj_tb_if u_if (.clk(clk));

  // the netlist is synthesized in the test configuration and takes no parameter
`ifdef PNJ_GATE
  pnj_lpm u_dut (
`else
  pnj_lpm #(
    .Reduced(Reduced)
  ) u_dut (
`endif
    .clk_i        (clk),
    .rst_ni       (u_if.rst_n),
    .req_valid_i  (u_if.req_valid),
    .req_ready_o  (u_if.req_ready),
    .req_i        (u_if.req),
    .rsp_valid_o  (u_if.rsp_valid),
    .rsp_ready_i  (u_if.rsp_ready),
    .rsp_o        (u_if.rsp),
    .cmd_tvalid_i (u_if.cmd_tvalid),
    .cmd_tready_o (u_if.cmd_tready),
    .cmd_tdata_i  (u_if.cmd_tdata),
    .cmd_tlast_i  (u_if.cmd_tlast),
    .cpl_tvalid_o (u_if.cpl_tvalid),
    .cpl_tready_i (u_if.cpl_tready),
    .cpl_tdata_o  (u_if.cpl_tdata),
    .cpl_tlast_o  (u_if.cpl_tlast),
    .apb_psel_i   (u_if.apb_psel),
    .apb_penable_i(u_if.apb_penable),
    .apb_pwrite_i (u_if.apb_pwrite),
    .apb_paddr_i  (u_if.apb_paddr),
    .apb_pwdata_i (u_if.apb_pwdata),
    .apb_prdata_o (u_if.apb_prdata),
    .apb_pready_o (u_if.apb_pready),
    .apb_pslverr_o(u_if.apb_pslverr),
    .irq_o        (u_if.irq)
  );

`ifdef PNJ_GATE
  // no backdoor into a netlist, so a case that reads or flips a stored word stops
  class tb_backdoor extends pnj_backdoor_port;
    virtual function bit read_word(int mem_id, int addr, output logic [1023:0] word);
      word = 'x;
      $fatal(1, "backdoor read of memory %0d at gate level", mem_id);
      return 1'b0;
    endfunction

    virtual function void flip_bit(int mem_id, int addr, int bit_index);
      $fatal(1, "backdoor bit flip in memory %0d at gate level", mem_id);
    endfunction

    virtual function int alloc_value(int index, int item);
      $fatal(1, "backdoor read of the allocator of memory index %0d at gate level", index);
      return 0;
    endfunction

    virtual function int refusal_value(int item);
      $fatal(1, "backdoor read of the allocator's refusals at gate level");
      return 0;
    endfunction

    virtual function void clear_refusals();
    endfunction
  endclass
`else
  pnj_backdoor u_backdoor ();

  class tb_backdoor extends pnj_backdoor_port;
    virtual function bit read_word(int mem_id, int addr, output logic [1023:0] word);
      return u_backdoor.read_word(mem_id, addr, word);
    endfunction

    virtual function void flip_bit(int mem_id, int addr, int bit_index);
      u_backdoor.flip_bit(mem_id, addr, bit_index);
    endfunction

    virtual function int alloc_value(int index, int item);
      return u_backdoor.alloc_value(index, item);
    endfunction

    virtual function int refusal_value(int item);
      return u_backdoor.refusal_value(item);
    endfunction

    virtual function void clear_refusals();
      u_backdoor.clear_refusals();
    endfunction
  endclass
`endif

  pnj_env env;
  pnj_walker walker;
  pnj_tests tests;
  tb_backdoor port;
  string test_name;
  int seed;
  longint max_cycles;

  always @(posedge clk) begin
    if (env != null) begin
      env.tick();
      if (env.abort || (max_cycles > 0 && env.cycle > max_cycles)) begin
        if (!env.abort) env.fail($sformatf("test ran past %0d cycles", max_cycles));
        finish_test();
      end
    end
  end

  // stream rules
  a_rsp_hold :
  assert property (@(posedge clk) disable iff (u_if.rst_n !== 1'b1)
                   u_if.rsp_valid && !u_if.rsp_ready |=> u_if.rsp_valid && $stable(u_if.rsp))
  else env.fail("rsp_valid_o dropped or rsp_o changed before the transfer");

  a_cpl_hold :
  assert property (@(posedge clk) disable iff (u_if.rst_n !== 1'b1)
                   u_if.cpl_tvalid && !u_if.cpl_tready |=> u_if.cpl_tvalid && $stable(u_if.cpl_tdata)
                                                          && $stable(u_if.cpl_tlast))
  else env.fail("cpl_tvalid_o dropped or the completion changed before the transfer");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (u_if.rst_n !== 1'b1)
                   !$isunknown({u_if.req_ready, u_if.rsp_valid, u_if.cmd_tready, u_if.cpl_tvalid, u_if.irq}))
  else env.fail("a control output is unknown");

  a_apb_ready :
  assert property (@(posedge clk) disable iff (u_if.rst_n !== 1'b1) u_if.apb_psel |-> !$isunknown(u_if.apb_pready))
  else env.fail("apb_pready_o unknown during a transfer");

`ifdef PNJ_GATE
  // the netlist starts from x: every control output must be known once the reset is released
  logic [6:0] control_outputs;
  bit reset_seen = 1'b0;
  bit released = 1'b0;
  longint known_cycles = 0;

  assign control_outputs = {u_if.req_ready, u_if.rsp_valid, u_if.cmd_tready, u_if.cpl_tvalid,
                            u_if.apb_pready, u_if.apb_pslverr, u_if.irq};

  function automatic int unknown_bits(logic [63:0] value, int width);
    int count = 0;
    for (int i = 0; i < width; i++) if ($isunknown(value[i])) count++;
    return count;
  endfunction

  always @(negedge u_if.rst_n) reset_seen = 1'b1;

  always @(posedge u_if.rst_n) begin
    if (reset_seen && !released) begin
      released = 1'b1;
      $display("x start: at the first reset release %0d of 59 response bits, %0d of 64 completion bits and %0d of 32 APB read bits are unknown",
               unknown_bits(u_if.rsp, 59), unknown_bits(u_if.cpl_tdata, 64), unknown_bits(u_if.apb_prdata, 32));
    end
    if (reset_seen && $isunknown(control_outputs))
      env.fail($sformatf("control outputs %b unknown as the reset is released", control_outputs));
  end

  always @(posedge clk) if (u_if.rst_n === 1'b1 && released) known_cycles++;

  a_control_known :
  assert property (@(posedge clk) disable iff (u_if.rst_n !== 1'b1) !$isunknown(control_outputs))
  else env.fail($sformatf("control outputs %b unknown out of reset", control_outputs));
`endif

  task automatic finish_test();
    string missing[$];
    if (env.mid_reset_armed && !env.mid_reset_fired && !env.abort)
      env.fail($sformatf("the reset planned for cycle %0d never came", env.mid_reset_cycle));
    env.scenarios.report(missing);
    foreach (missing[i]) env.fail($sformatf("the case claims %s and never reached it", missing[i]));
    env.note("end of the case");
`ifdef PNJ_GATE
    if (known_cycles == 0) env.fail("no cycle out of reset was checked for unknown control outputs");
    $display("x start: control outputs checked on %0d cycles out of reset", known_cycles);
`endif
    $display("lookups %0d accepted, %0d responded, %0d at most outstanding, latency max %0d (recirculated %0d), commands %0d completed",
             env.accepted, env.responded, env.max_outstanding, env.latency_max, env.latency_max_recirc, env.cpl_checked);
    $display("leading-part rule: %0d answers judged, %0d with commands in flight, %.3f s of CPU in the check",
             env.ordered_judged, env.scenarios.count("ordered_in_flight"), env.ordered_cpu);
    if (env.cpl_delay_min >= 0)
      $display("completions: at least %0d cycles from the last beat of a command to its completion", env.cpl_delay_min);
    if (env.errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %s%s", env.first_error,
                  env.errors > 1 ? $sformatf(" (and %0d more errors)", env.errors - 1) : "");
    $finish;
  endtask

  initial begin
    // fall at time 0 rather than start low, so that every flop sees the reset edge whatever its random start
    u_if.rst_n = 1'b1;
    #0 u_if.rst_n = 1'b0;
    u_if.req_valid = 1'b0;
    u_if.rsp_ready = 1'b0;
    u_if.cmd_tvalid = 1'b0;
    u_if.cmd_tlast = 1'b0;
    u_if.cpl_tready = 1'b0;
    u_if.apb_psel = 1'b0;
    u_if.apb_penable = 1'b0;
    u_if.apb_pwrite = 1'b0;
    u_if.apb_paddr = '0;
    u_if.apb_pwdata = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "reset_sweep";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 20000000;
    env = new(u_if, seed);
    env.trace_commands = $test$plusargs("trace_commands");
    port = new();
    walker = new(env, port);
    tests = new(env, walker, port, Reduced, seed);
    pnj_model_reset();
    pnj_model_config(Reduced ? 819 : 16384, 0, -1);
    $display("test %s seed %0d", test_name, seed);
    tests.run_test(test_name);
    finish_test();
  end
endmodule
