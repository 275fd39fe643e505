module tb_tiles #(
    parameter int unsigned Depth = 2560,
    parameter int unsigned Width = 130,
    // 1 narrow macros, 2 wide macros
    parameter int unsigned Kind = 2,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output int unsigned errors_o,
    output int unsigned reads_o,
    output int unsigned sweeps_o,
    output int unsigned between_o
);

  localparam int unsigned StoredWidth = Width + 1;
  localparam int unsigned MacroDepth = (Kind == 1) ? 2048 : 256;
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned TileRows = 4;
  localparam int unsigned Tiles = (Rows + TileRows - 1) / TileRows;
  localparam int unsigned PerRow = 6;
  localparam int unsigned RandomPct = 70;

  typedef struct {
    bit                   req;
    bit                   we;
    logic [AddrWidth-1:0] addr;
    logic [Width-1:0]     wdata;
    bit                   poison;
  } op_t;

  logic                   req;
  logic                   we;
  logic [  AddrWidth-1:0] addr;
  logic [      Width-1:0] wdata;
  logic                   wpoison;
  logic [      Width-1:0] rdata;
  logic                   rperr;
  logic [      Tiles-1:0] hits;
  logic [            1:0] selects      [Tiles];
  logic [StoredWidth-1:0] stored       [logic   [AddrWidth-1:0]];
  logic [  AddrWidth-1:0] pool         [    $];
  op_t                    ops          [    $];
  logic [            1:0] want_select  [Tiles];
  bit                     select_known [Tiles];
  logic [      Tiles-1:0] want_hits;
  bit                     taken;
  bit                     taken_read;
  bit                     taken_known;
  logic [  AddrWidth-1:0] taken_addr;
  logic [StoredWidth-1:0] taken_word;
  bit                     random_phase;
  op_t                    last_op;
  op_t                    before_op;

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

  // hit and row-select copy of every tile
  for (genvar t = 0; t < Tiles; t++) begin : gen_probe
    assign hits[t] = u_ram.gen_macro.u_array.gen_tile[t].u_tile.hit_q;
    assign selects[t] = u_ram.gen_macro.u_array.gen_tile[t].u_tile.select_q;
  end

  task automatic fail(input string message);
    if (errors_o < 10) $display("tiles %0dx%0d at %0t: %s", Depth, Width, $time, message);
    errors_o++;
  endtask

  function automatic int unsigned row_of(input logic [AddrWidth-1:0] address);
    return int'(address) / MacroDepth;
  endfunction

  function automatic int unsigned tile_of(input logic [AddrWidth-1:0] address);
    return row_of(address) / TileRows;
  endfunction

  // an address of the pool in the given tile
  function automatic logic [AddrWidth-1:0] pick_in_tile(input int unsigned tile);
    logic [AddrWidth-1:0] picks[$];
    foreach (pool[i]) if (tile_of(pool[i]) == tile) picks.push_back(pool[i]);
    return picks[$urandom_range(0, picks.size()-1)];
  endfunction

  function automatic op_t read_op(input logic [AddrWidth-1:0] address);
    return '{req: 1'b1, we: 1'b0, addr: address, wdata: '0, poison: 1'b0};
  endfunction

  function automatic op_t write_op(input logic [AddrWidth-1:0] address);
    return
    '{
        req: 1'b1,
        we: 1'b1,
        addr: address,
        wdata: Width'({$urandom, $urandom, $urandom, $urandom, $urandom}),
        poison: ($urandom_range(0, 99) < 10)
    }
    ;
  endfunction

  function automatic op_t idle_op();
    return '{req: 1'b0, we: 1'b0, addr: '0, wdata: '0, poison: 1'b0};
  endfunction

  function automatic op_t random_op();
    op_t op;
    op = ($urandom_range(0, 99) < 40) ? write_op(pool[$urandom_range(0, pool.size()-1)]) :
        read_op(pool[$urandom_range(0, pool.size()-1)]);
    op.req = ($urandom_range(0, 99) < RandomPct);
    return op;
  endfunction

  // both ends of every macro row and a few addresses between
  initial begin
    errors_o = 0;
    reads_o = 0;
    sweeps_o = 0;
    between_o = 0;
    random_phase = 1'b0;
    last_op = idle_op();
    before_op = idle_op();
    foreach (select_known[t]) select_known[t] = 1'b0;
    for (int unsigned row = 0; row < Rows; row++) begin
      int unsigned first;
      int unsigned last;
      first = row * MacroDepth;
      last  = (row + 1 < Rows) ? first + MacroDepth - 1 : Depth - 1;
      pool.push_back(AddrWidth'(first));
      pool.push_back(AddrWidth'(last));
      for (int i = 2; i < PerRow; i++) pool.push_back(AddrWidth'($urandom_range(first, last)));
    end
    foreach (pool[i]) ops.push_back(write_op(pool[i]));
    ops.push_back(idle_op());

    // every tile read back to back, up, down, and two tiles in turn
    for (int round = 0; round < 8; round++) begin
      for (int unsigned tile = 0; tile < Tiles; tile++) begin
        ops.push_back(read_op(pick_in_tile((round % 2 == 0) ? tile : Tiles - 1 - tile)));
      end
      ops.push_back(idle_op());
    end
    for (int round = 0; round < 16; round++) begin
      int unsigned first_tile;
      int unsigned second_tile;
      first_tile  = $urandom_range(0, Tiles - 1);
      second_tile = $urandom_range(0, Tiles - 1);
      for (int i = 0; i < 4; i++) begin
        ops.push_back(read_op(pick_in_tile((i % 2 == 0) ? first_tile : second_tile)));
      end
    end

    // a read, a write to any tile, then a read of another tile, and an idle cycle between some
    for (int round = 0; round < 48; round++) begin
      logic [AddrWidth-1:0] first;
      logic [AddrWidth-1:0] second;
      first  = pool[$urandom_range(0, pool.size()-1)];
      second = pick_in_tile((tile_of(first) + $urandom_range(1, Tiles - 1)) % Tiles);
      ops.push_back(read_op(first));
      ops.push_back(write_op(
                    ($urandom_range(0, 3) == 0) ? first : pool[$urandom_range(0, pool.size()-1)]));
      if (round % 3 == 2) ops.push_back(idle_op());
      ops.push_back(read_op(second));
      ops.push_back(read_op(first));
    end
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      req   <= 1'b0;
      taken <= 1'b0;
    end else begin
      // outputs of the slot the array took at the last edge
      if (taken) begin
        if (hits !== want_hits) fail($sformatf("tile hits %b, want %b", hits, want_hits));
        foreach (selects[t]) begin
          if (select_known[t] && selects[t] !== want_select[t]) begin
            fail($sformatf("tile %0d row select %0d, want %0d", t, selects[t], want_select[t]));
          end
        end
        if (taken_read && taken_known) begin
          if (rdata !== taken_word[Width-1:0] || rperr !== ^taken_word) begin
            fail($sformatf(
                 "read %h: %h perr %b, model %h perr %b",
                 taken_addr,
                 rdata,
                 rperr,
                 taken_word[Width-1:0],
                 ^taken_word
                 ));
          end
          reads_o++;
        end
        if (!taken_read && (rdata !== '0 || rperr !== 1'b0)) begin
          fail($sformatf("%h perr %b after a cycle without a read", rdata, rperr));
        end
      end

      // the slot the array takes at this edge
      taken <= 1'b1;
      taken_read <= req && !we;
      taken_addr <= addr;
      taken_known <= stored.exists(addr);
      if (stored.exists(addr)) taken_word <= stored[addr];
      want_hits <= '0;
      if (req && !we) begin
        want_hits <= Tiles'(1) << tile_of(addr);
        want_select[tile_of(addr)]  = 2'(row_of(addr) % TileRows);
        select_known[tile_of(addr)] = 1'b1;
      end
      if (req && we) stored[addr] = {(^wdata) ^ wpoison, wdata};

      // next slot
      if (ops.size() != 0) begin
        op_t op;
        op = ops.pop_front();
        req <= op.req;
        we <= op.we;
        addr <= op.addr;
        wdata <= op.wdata;
        wpoison <= op.poison;
        if (ops.size() == 0) random_phase = 1'b1;
      end else begin
        op_t op;
        op = random_op();
        req <= op.req;
        we <= op.we;
        addr <= op.addr;
        wdata <= op.wdata;
        wpoison <= op.poison;
      end
    end
  end

  // scenarios that the directed slots reach, counted as the array takes them
  always @(posedge clk_i) begin
    if (rst_ni && !random_phase) begin
      op_t now;
      now = '{req: req, we: we, addr: addr, wdata: wdata, poison: wpoison};
      if (now.req && !now.we && last_op.req && !last_op.we && tile_of(
              now.addr
          ) != tile_of(
              last_op.addr
          )) begin
        sweeps_o++;
      end
      if (now.req && !now.we && last_op.req && last_op.we && before_op.req && !before_op.we &&
          tile_of(
              now.addr
          ) != tile_of(
              before_op.addr
          )) begin
        between_o++;
      end
      before_op <= last_op;
      last_op   <= now;
    end
  end

  // the array's own choice of macro, by area
  localparam int unsigned NarrowCount = ((StoredWidth + 38) / 39) * ((Depth + 2047) / 2048);
  localparam int unsigned WideCount = ((StoredWidth + 255) / 256) * ((Depth + 255) / 256);
  localparam int unsigned ArrayKind = (WideCount * 2752 < NarrowCount * 3354) ? 2 : 1;

  if (Tiles < 2 || ArrayKind != Kind) begin : gen_tiles_check
    $error("tb_tiles takes an array of two or more tiles of its own kind of macro");
  end

endmodule
