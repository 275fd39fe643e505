module tb;
  import pnj_unit_pkg::*;

  localparam int unsigned NumBenches = 3;
  localparam int unsigned CycleLimit = 3_000_000;

  logic                         clk;
  logic        [NumBenches-1:0] done;
  int unsigned                  errors       [NumBenches];

  `include "pnj_unit_clock.svh"

  pnj_unit_watchdog #(.Cycles(CycleLimit)) u_watchdog ();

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

  // done is sampled only after the first edge, when every bench has cleared it
  initial begin
    int unsigned total_errors;
    @(posedge clk);
    while (done !== '1) @(posedge clk);
    total_errors = 0;
    foreach (errors[i]) total_errors += errors[i];
    finish_test((total_errors == 0) ? "" : $sformatf("%0d mismatches", total_errors));
  end

endmodule
