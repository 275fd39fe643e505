module tb;
  import pnj_unit_pkg::*;

  localparam int unsigned CycleLimit = 1_000_000;

  logic        clk;
  logic        done;
  int unsigned errors;

  `include "pnj_unit_clock.svh"

  pnj_unit_watchdog #(.Cycles(CycleLimit)) u_watchdog ();

  root_bench u_root (
      .clk_i   (clk),
      .done_o  (done),
      .errors_o(errors)
  );

  // done is sampled only after the first edge, when every bench has cleared it
  initial begin
    @(posedge clk);
    while (done !== 1'b1) @(posedge clk);
    finish_test((errors == 0) ? "" : $sformatf("%0d mismatches", errors));
  end

endmodule
