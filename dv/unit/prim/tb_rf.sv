module tb_rf #(
    parameter int unsigned Depth = 16,
    parameter int unsigned Width = 8,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output int unsigned errors_o,
    output int unsigned reads_o
);

  localparam int unsigned PoolSize = 16;

  logic                 we;
  logic [AddrWidth-1:0] waddr;
  logic [    Width-1:0] wdata;
  logic [AddrWidth-1:0] raddr;
  logic [    Width-1:0] rdata;
  logic                 rperr;
  logic [    Width-1:0] contents      [logic      [AddrWidth-1:0]];
  logic [AddrWidth-1:0] pool          [PoolSize];
  logic                 read_pending;
  logic                 read_known;
  logic [    Width-1:0] read_expected;

  pnj_rf_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_rf (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .raddr_i(raddr),
      .rdata_o(rdata),
      .rperr_o(rperr)
  );

  task automatic fail(input string message);
    if (errors_o < 10) $display("rf %0dx%0d at %0t: %s", Depth, Width, $time, message);
    errors_o++;
  endtask

  initial begin
    errors_o = 0;
    reads_o = 0;
    read_pending = 1'b0;
    we = 1'b0;
    raddr = '0;
    for (int i = 0; i < PoolSize; i++) begin
      pool[i] = AddrWidth'((i == 0) ? 0 : (i == 1) ? Depth - 1 : $urandom_range(0, Depth - 1));
    end
  end

  // a read in the cycle of a write to the same word expects the old word
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      read_pending <= 1'b0;
      we <= 1'b0;
    end else begin
      if (read_pending && read_known) begin
        if (rdata !== read_expected || rperr !== 1'b0) begin
          fail($sformatf("read %h perr %b, model %h", rdata, rperr, read_expected));
        end
        reads_o++;
      end

      read_pending <= 1'b1;
      read_known   <= contents.exists(raddr);
      if (contents.exists(raddr)) read_expected <= contents[raddr];
      if (we) contents[waddr] = wdata;

      we <= ($urandom_range(0, 99) < 50);
      waddr <= pool[$urandom_range(0, PoolSize-1)];
      wdata <= Width'({$urandom, $urandom, $urandom});
      raddr <= pool[$urandom_range(0, PoolSize-1)];
    end
  end

endmodule
