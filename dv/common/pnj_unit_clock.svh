  // Include this in the testbench module itself. Started from a submodule, the fall of the clock
  // at time 0 came after some benches had begun to wait for a falling edge in Verilator, and seeds
  // 4 and 5 of the trie root testbench failed in their first cycle.
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end
