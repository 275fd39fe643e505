module tb;

  localparam int unsigned CycleLimit = 1_000_000;

  logic        clk;
  logic        done;
  int unsigned errors;
  int unsigned cycles;

  root_bench u_root (
      .clk_i   (clk),
      .done_o  (done),
      .errors_o(errors)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic finish_test(input string reason);
    if (reason == "") begin
      $display("TEST PASSED");
    end else begin
`ifdef VERILATOR
      // the verdict goes out first because this simulator ends the run at the first $error
      $display("TEST FAILED: %s", reason);
      $error("%s", reason);
`else
      $error("%s", reason);
      $display("TEST FAILED: %s", reason);
`endif
    end
    $finish;
  endtask

  initial begin
    // done is sampled only after the first edge, when every bench has cleared it
    cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
    end while (done !== 1'b1 && cycles < CycleLimit);
    if (done !== 1'b1) begin
      finish_test($sformatf("watchdog after %0d cycles", cycles));
    end else begin
      finish_test((errors == 0) ? "" : $sformatf("%0d mismatches", errors));
    end
  end

endmodule
