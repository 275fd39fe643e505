module tb_rst_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic        clk_i,
    output int unsigned errors_o,
    output int unsigned resets_o
);

  logic rst_n;
  logic rst_sync_n;

  pnj_rst_sync #(
      .Stages(Stages)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  task automatic fail(input string message);
    if (errors_o < 10) $display("rst_sync %0d stages at %0t: %s", Stages, $time, message);
    errors_o++;
  endtask

  // assertion is asynchronous, release takes exactly Stages rising edges
  initial begin
    errors_o = 0;
    resets_o = 0;
    rst_n = 1'b0;
    forever begin
      repeat ($urandom_range(1, 3)) @(posedge clk_i);
      #2 rst_n = 1'b1;
      for (int edges = 1; edges <= Stages; edges++) begin
        @(posedge clk_i);
        #1;
        if (rst_sync_n !== (edges == Stages))
          fail($sformatf("output %b after %0d edges", rst_sync_n, edges));
      end
      repeat ($urandom_range(0, 20)) @(posedge clk_i);
      #($urandom_range(1, 9)) rst_n = 1'b0;
      #1;
      if (rst_sync_n !== 1'b0) fail("output not asserted with the input");
      resets_o++;
    end
  end

endmodule
