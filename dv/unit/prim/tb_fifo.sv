module tb_fifo #(
    parameter int unsigned Depth = 4
) (
    input  logic        clk_i,
    output int unsigned errors_o,
    output int unsigned transfers_o
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  logic                         rst_n;
  logic                         push_valid;
  logic                         push_ready;
  logic        [          15:0] push_data;
  logic                         pop_valid;
  logic                         pop_ready;
  logic        [          15:0] pop_data;
  logic        [CountWidth-1:0] count;
  logic        [          15:0] queue        [$];
  int unsigned                  push_percent;
  int unsigned                  pop_percent;

  pnj_fifo #(
      .Depth(Depth),
      .T    (logic [15:0])
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_data),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  task automatic fail(input string message);
    if (errors_o < 10) $display("fifo depth %0d at %0t: %s", Depth, $time, message);
    errors_o++;
  endtask

  initial begin
    errors_o = 0;
    transfers_o = 0;
    push_percent = 50;
    pop_percent = 50;
    rst_n = 1'b0;
    push_valid = 1'b0;
    pop_ready = 1'b0;
    repeat (3) @(posedge clk_i);
    #2 rst_n = 1'b1;
  end

  // reset in mid-traffic, released between edges, with a push waiting for the first edge after it
  initial begin
    #100;
    forever begin
      repeat ($urandom_range(200, 1500)) @(posedge clk_i);
      #3 rst_n = 1'b0;
      repeat ($urandom_range(1, 3)) @(posedge clk_i);
      #2 rst_n = 1'b1;
    end
  end

  // traffic mix changes every few hundred cycles so the fifo runs full and empty
  always @(posedge clk_i) begin
    if ($urandom_range(0, 299) == 0) begin
      push_percent <= $urandom_range(10, 95);
      pop_percent  <= $urandom_range(10, 95);
    end
  end

  always @(posedge clk_i) begin
    if (!rst_n) begin
      queue.delete();
      if ($time > 100 && (count != 0 || pop_valid || !push_ready)) fail("not empty in reset");
      push_valid <= 1'b1;
      push_data  <= 16'($urandom);
      pop_ready  <= 1'b1;
    end else begin
      if (32'(count) != queue.size()) fail($sformatf("count %0d, model %0d", count, queue.size()));
      if (push_ready != (queue.size() < Depth)) fail("push_ready wrong");
      if (pop_valid != (queue.size() > 0)) fail("pop_valid wrong");
      if (pop_valid && queue.size() > 0 && pop_data !== queue[0]) begin
        fail($sformatf("popped %h, model %h", pop_data, queue[0]));
      end

      if (pop_valid && pop_ready && queue.size() > 0) begin
        void'(queue.pop_front());
        transfers_o++;
      end
      if (push_valid && push_ready) queue.push_back(push_data);

      push_valid <= ($urandom_range(0, 99) < push_percent);
      push_data  <= 16'($urandom);
      pop_ready  <= ($urandom_range(0, 99) < pop_percent);
    end
  end

endmodule
