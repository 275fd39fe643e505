module tb;

  localparam int unsigned NumBenches = 3;
  localparam int unsigned CycleLimit = 3_000_000;

  logic                         clk;
  logic        [NumBenches-1:0] done;
  int unsigned                  errors       [NumBenches];
  int unsigned                  cycles;
  int unsigned                  total_errors;

  stage_bench #(
      .Stage    (1),
      .AllCopies(1'b1)
  ) u_stage1 (
      .clk_i   (clk),
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  stage_bench #(
      .Stage    (5),
      .AllCopies(1'b0)
  ) u_stage5 (
      .clk_i   (clk),
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  stage_bench #(
      .Stage    (10),
      .AllCopies(1'b0)
  ) u_stage10 (
      .clk_i   (clk),
      .done_o  (done[2]),
      .errors_o(errors[2])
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
    end while (done !== '1 && cycles < CycleLimit);
    if (done !== '1) begin
      finish_test($sformatf("watchdog after %0d cycles", cycles));
    end else begin
      total_errors = 0;
      foreach (errors[i]) total_errors += errors[i];
      finish_test((total_errors == 0) ? "" : $sformatf("%0d mismatches", total_errors));
    end
  end

endmodule
