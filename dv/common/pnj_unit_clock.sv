module pnj_unit_clock
  import pnj_unit_pkg::*;
#(
    // 0 leaves the time limit to the bench
    parameter int unsigned WatchdogCycles = 0
) (
    output logic clk_o
);

  localparam int unsigned Period = 10;

  initial begin
    clk_o = 1'b0;
    forever #(Period / 2) clk_o = ~clk_o;
  end

  if (WatchdogCycles != 0) begin : gen_watchdog
    initial begin
      #(longint'(WatchdogCycles) * Period);
      finish_test($sformatf("watchdog, no end after %0d cycles", WatchdogCycles));
    end
  end

endmodule
