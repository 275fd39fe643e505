module pnj_unit_watchdog
  import pnj_unit_pkg::*;
#(
    parameter int unsigned Cycles = 1
);

  localparam int unsigned Period = 10;

  initial begin
    #(longint'(Cycles) * Period);
    finish_test($sformatf("watchdog, no end after %0d cycles", Cycles));
  end

endmodule
