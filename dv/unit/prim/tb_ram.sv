module tb_ram #(
    parameter int unsigned Depth = 16,
    parameter int unsigned Width = 8,
    // 0 flops, 1 narrow macros, 2 wide macros, 3 register files
    parameter int unsigned Kind = 0,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output int unsigned errors_o,
    output int unsigned reads_o,
    output int unsigned flips_o
);

  localparam int unsigned StoredWidth = Width + 1;
  localparam int unsigned PoolSize = 24;

  logic                   req;
  logic                   we;
  logic [  AddrWidth-1:0] addr;
  logic [      Width-1:0] wdata;
  logic                   wpoison;
  logic [      Width-1:0] rdata;
  logic                   rperr;
  logic [StoredWidth-1:0] stored       [logic      [AddrWidth-1:0]];
  logic [  AddrWidth-1:0] pool         [PoolSize];
  logic                   read_pending;
  logic [  AddrWidth-1:0] read_addr;

  pnj_ram_sp #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req),
      .we_i     (we),
      .addr_i   (addr),
      .wdata_i  (wdata),
      .wpoison_i(wpoison),
      .rdata_o  (rdata),
      .rperr_o  (rperr)
  );

  task automatic fail(input string message);
    if (errors_o < 10) $display("ram %0dx%0d at %0t: %s", Depth, Width, $time, message);
    errors_o++;
  endtask

  // a stored bit is flipped inside the array, in column 0 of row 0 where macros are used
  localparam int unsigned FlipDepth = (Kind == 0) ? Depth : (Kind == 1) ? 2048 : (Kind == 2) ? 256 : 128;
  localparam int unsigned FlipWidth = (Kind == 0) ? StoredWidth : (Kind == 1) ? 39 : (Kind == 2) ? 256 : 64;

  if (Kind == 0) begin : gen_flip
    function automatic void flip_array(input int unsigned address, input int unsigned position);
      u_ram.gen_flops.mem_q[address][position] = !u_ram.gen_flops.mem_q[address][position];
    endfunction
  end else if (Kind == 1) begin : gen_flip
    function automatic void flip_array(input int unsigned address, input int unsigned position);
      u_ram.gen_macro.u_array.gen_tile[0].u_tile.gen_row[0].gen_column[0].gen_narrow.u_macro
          .flip_bit(
          address, position);
    endfunction
  end else if (Kind == 2) begin : gen_flip
    function automatic void flip_array(input int unsigned address, input int unsigned position);
      u_ram.gen_macro.u_array.gen_tile[0].u_tile.gen_row[0].gen_column[0].gen_wide.u_macro.flip_bit(
          address, position);
    endfunction
  end else begin : gen_flip
    function automatic void flip_array(input int unsigned address, input int unsigned position);
      u_ram.gen_macro.u_array.gen_tile[0].u_tile.gen_row[0].gen_column[0].gen_regfile.u_macro
          .flip_bit(
          address, position);
    endfunction
  end

  task automatic flip(input logic [AddrWidth-1:0] address);
    int unsigned position;
    position = $urandom_range(0, FlipWidth - 1);
    if (32'(address) >= FlipDepth || !stored.exists(address) || position >= StoredWidth) return;
    gen_flip.flip_array(32'(address), position);
    stored[address][position] = !stored[address][position];
    flips_o++;
  endtask

  // addresses cover both ends and every macro row
  initial begin
    errors_o = 0;
    reads_o = 0;
    flips_o = 0;
    read_pending = 1'b0;
    req = 1'b0;
    for (int i = 0; i < PoolSize; i++) begin
      pool[i] = AddrWidth'((i == 0) ? 0 : (i == 1) ? Depth - 1 : $urandom_range(0, Depth - 1));
    end
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      read_pending <= 1'b0;
      req <= 1'b0;
    end else begin
      if (read_pending) begin
        if (stored.exists(read_addr)) begin
          if (rdata !== stored[read_addr][Width-1:0] || rperr !== ^stored[read_addr]) begin
            fail($sformatf(
                 "read %h: %h perr %b, model %h perr %b",
                 read_addr,
                 rdata,
                 rperr,
                 stored[read_addr][Width-1:0],
                 ^stored[read_addr]
                 ));
          end
          reads_o++;
        end
      end

      read_pending <= req && !we;
      read_addr <= addr;
      if (req && we) stored[addr] = {(^wdata) ^ wpoison, wdata};
      if (!req && $urandom_range(0, 99) < 2) flip(pool[$urandom_range(0, PoolSize-1)]);

      req <= ($urandom_range(0, 99) < 70);
      we <= ($urandom_range(0, 99) < 40);
      addr <= pool[$urandom_range(0, PoolSize-1)];
      wdata <= Width'({$urandom, $urandom, $urandom, $urandom, $urandom});
      wpoison <= ($urandom_range(0, 99) < 10);
    end
  end

endmodule
