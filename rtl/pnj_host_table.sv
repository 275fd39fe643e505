`include "pnj_assert.svh"

module pnj_host_table
  import pnj_pkg::*;
  import pnj_host_pkg::*;
#(
    parameter bit Reduced = 1'b0
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  admit_t                     admit_i,
    output logic                       host_valid_o,
    output host_result_t               host_o,
    input  wdata_push_t                wdata_i,
    output logic         [NumWays-1:0] wdata_pop_o,
    output mret_t                      ret_o,
    output perr_event_t  [NumWays-1:0] perr_o,
    output logic                       sweep_done_o
);

  localparam int unsigned Buckets = host_buckets(Reduced);
  localparam int unsigned IndexWidth = $clog2(Buckets);
  localparam int unsigned WdataDepth = 4;
  localparam int unsigned WdataCountWidth = $clog2(WdataDepth + 1);
  localparam int unsigned StoredWidth = HostEntryWidth + 1;
  localparam ptr_t StashBase = ptr_t'(Buckets);
  localparam ptr_t StashEnd = ptr_t'(Buckets + StashEntries);
  localparam int unsigned PerrAddrWidth = $clog2(Buckets + StashEntries);

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [StashIndexWidth-1:0] stash_index_t;
  typedef logic [StoredWidth-1:0] stored_entry_t;
  typedef logic [PerrAddrWidth-1:0] perr_addr_t;

  // what a slot does here, decided at admission and carried to the compare
  typedef struct packed {
    logic               busy;
    logic               lookup;
    logic [NumWays-1:0] read;
    logic [NumWays-1:0] write;
    logic               stash_read;
    logic               stash_write;
  } access_t;

  typedef struct packed {
    crc_t [NumWays-1:0] crc;
    key_t               key;
    mtag_t              mtag;
    ptr_t               read_addr;
    ptr_t               write_addr;
  } hash_data_t;

  typedef struct packed {
    index_t [NumWays-1:0] index;
    key_t                 key;
    mtag_t                mtag;
    ptr_t                 read_addr;
    stash_index_t         stash_write_index;
  } access_data_t;

  typedef struct packed {
    logic               busy;
    logic               lookup;
    logic [NumWays-1:0] read;
    logic               stash_read;
  } compare_t;

  typedef struct packed {
    index_t [NumWays-1:0] index;
    key_t                 key;
    mtag_t                mtag;
    ptr_t                 read_addr;
  } compare_data_t;

  // bucket compare, joined with the stash a cycle later
  typedef struct packed {
    logic [NumWays-1:0][BucketEntries-1:0]    match;
    result_t [NumWays-1:0][BucketEntries-1:0] result;
    logic [NumWays-1:0]                       rperr;
    index_t [NumWays-1:0]                     index;
    logic                                     stash_hit;
    result_t                                  stash_result;
    logic                                     stash_bad;
    stash_index_t                             stash_first_bad;
  } join_data_t;

  // Stash compare, in parallel with the ram read: the key compares and the parity checks of the
  // entries are registered apart and joined in the next stage, so that neither is in series.
  typedef struct packed {
    logic [StashEntries-1:0]    equal;
    logic [StashEntries-1:0]    bad;
    logic [StashEntries-1:0]    valid;
    result_t [StashEntries-1:0] result;
    host_entry_t                entry;
  } stash_view_t;

  // admission
  logic                             maint;
  key_t                             admit_key;
  crc_t          [     NumWays-1:0] admit_crc;
  index_t        [     NumWays-1:0] home;
  logic          [     NumWays-1:0] read_mem;
  logic          [     NumWays-1:0] write_mem;
  access_t                          hash_d;
  hash_data_t                       hash_data_d;
  logic                             unused_admit;

  // bucket stage
  access_t                          hash_q;
  hash_data_t                       hash_data_q;
  access_data_t                     access_data_d;
  host_bucket_t  [     NumWays-1:0] write_word_q;

  // access stage
  access_t                          access_q;
  access_data_t                     access_data_q;
  logic                             sweeping_q;
  logic                             sweep_armed_q;
  index_t                           sweep_index_q;
  host_bucket_t  [     NumWays-1:0] wdata_head;
  logic          [     NumWays-1:0] wdata_waiting;
  logic          [     NumWays-1:0] wdata_push;
  logic          [     NumWays-1:0] wdata_push_ready;
  logic          [     NumWays-1:0] wdata_pop;
  logic          [     NumWays-1:0] wdata_pop_q;
  logic          [     NumWays-1:0] ram_req;
  logic          [     NumWays-1:0] ram_we;
  index_t        [     NumWays-1:0] ram_addr;
  host_bucket_t  [     NumWays-1:0] ram_wdata;
  host_bucket_t  [     NumWays-1:0] ram_rdata;
  logic          [     NumWays-1:0] ram_rperr;

  // stash
  stored_entry_t                    stash_q          [StashEntries];
  host_entry_t   [StashEntries-1:0] stash_entry;
  host_entry_t                      stash_new;
  stash_view_t                      stash_d;
  logic          [StashEntries-1:0] stash_match;
  stash_status_t                    stash_status;

  // compare stage
  compare_t                         compare_q;
  compare_data_t                    compare_data_q;
  stash_view_t                      stash_view_q;
  join_data_t                       join_data_d;
  logic                             ret_valid_d;
  logic                             ret_perr_d;
  host_bucket_t                     ret_data_d;

  // join stage
  logic                             join_busy_q;
  logic                             join_lookup_q;
  join_data_t                       join_data_q;
  host_result_t                     host_d;
  perr_event_t   [     NumWays-1:0] perr_d;

  // outputs
  logic                             host_valid_q;
  host_result_t                     host_q;
  logic                             ret_valid_q;
  mtag_t                            ret_mtag_q;
  logic                             ret_way_q;
  ptr_t                             ret_addr_q;
  logic                             ret_perr_q;
  host_bucket_t                     ret_data_q;
  logic          [     NumWays-1:0] perr_valid_q;
  perr_addr_t    [     NumWays-1:0] perr_addr_q;

  // admission: hashes and the decode of the slot's operation
  assign maint = (admit_i.kind == SlotMaint) && !admit_i.op.walk;
  assign admit_key = host_key(admit_i.req.vrf, admit_i.req.family, admit_i.req.dst_addr);

  pnj_crc16 #(
      .DataWidth(HashDataWidth),
      .Poly     (Way0Poly)
  ) u_crc_way0 (
      .seed_i(HashSeed),
      .data_i(hash_data(admit_key)),
      .crc_o (admit_crc[0])
  );

  pnj_crc16 #(
      .DataWidth(HashDataWidth),
      .Poly     (Way1Poly)
  ) u_crc_way1 (
      .seed_i(HashSeed),
      .data_i(hash_data(admit_key)),
      .crc_o (admit_crc[1])
  );

  always_comb begin
    hash_d = '0;
    hash_d.busy = (admit_i.kind != SlotIdle);
    hash_d.lookup = (admit_i.kind == SlotLookup);
    for (int unsigned w = 0; w < NumWays; w++) begin
      read_mem[w]  = maint && admit_i.op.rd_en && (admit_i.op.rd_mem == way_mem(1'(w)));
      write_mem[w] = maint && admit_i.op.wr_en && (admit_i.op.wr_mem == way_mem(1'(w)));
    end

    // the stash sits at the way 0 addresses just past the buckets
    hash_d.stash_read = read_mem[0] && (admit_i.op.rd_addr >= StashBase);
    hash_d.stash_write = write_mem[0] && (admit_i.op.wr_addr >= StashBase);
    hash_d.read = read_mem & {1'b1, !hash_d.stash_read};
    hash_d.write = write_mem & {1'b1, !hash_d.stash_write};

    hash_data_d.crc = admit_crc;
    hash_data_d.key = admit_key;
    hash_data_d.mtag = admit_i.op.mtag;
    hash_data_d.read_addr = admit_i.op.rd_addr;
    hash_data_d.write_addr = admit_i.op.wr_addr;
  end

  assign unused_admit = ^{
          admit_i.seq,
          admit_i.req.tag,
          admit_i.req.src_addr,
          admit_i.req.protocol,
          admit_i.req.src_port,
          admit_i.req.dst_port,
          admit_i.req.dscp,
          admit_i.hash,
          admit_i.op.rd_copy,
          admit_i.op.wr_src
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hash_q <= '0;
    end else begin
      hash_q <= hash_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hash_d.busy) begin
      hash_data_q <= hash_data_d;
    end
  end

  // bucket indices; the multiply by the bucket count is a cycle after the crc to meet the clock
  always_comb begin
    for (int unsigned w = 0; w < NumWays; w++) begin
      home[w] = index_t'(bucket_index(hash_data_q.crc[w], Buckets));
      if (hash_q.write[w]) begin
        access_data_d.index[w] = index_t'(hash_data_q.write_addr);
      end else if (hash_q.read[w]) begin
        access_data_d.index[w] = index_t'(hash_data_q.read_addr);
      end else begin
        access_data_d.index[w] = home[w];
      end
    end
    access_data_d.key = hash_data_q.key;
    access_data_d.mtag = hash_data_q.mtag;
    access_data_d.read_addr = hash_data_q.read_addr;
    access_data_d.stash_write_index = stash_index_t'(hash_data_q.write_addr - StashBase);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_q <= '0;
    end else begin
      access_q <= hash_q;
    end
  end

  // a write takes its word from the fifo here, so that the ram's data comes from a register
  always_ff @(posedge clk_i) begin
    if (hash_q.busy) begin
      access_data_q <= access_data_d;
    end
    for (int unsigned w = 0; w < NumWays; w++) begin
      if (sweeping_q) begin
        write_word_q[w] <= '0;
      end else if (wdata_pop[w]) begin
        write_word_q[w] <= wdata_head[w];
      end
    end
  end

  // Sweep after reset. Its first cycle only clears the write word registers, which then give the
  // zero words of the sweep, so that no mux sits between those registers and the rams.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweeping_q <= 1'b1;
      sweep_armed_q <= 1'b0;
      sweep_index_q <= '0;
    end else if (sweeping_q) begin
      sweep_armed_q <= 1'b1;
      if (sweep_armed_q) begin
        sweep_index_q <= sweep_index_q + 1'b1;
        if (sweep_index_q == index_t'(Buckets - 1)) begin
          sweeping_q <= 1'b0;
        end
      end
    end
  end

  assign sweep_done_o = !sweeping_q;

  // way memories and their write-data fifos
  assign wdata_pop = {hash_q.write[1], hash_q.write[0] || hash_q.stash_write};

  for (genvar w = 0; w < NumWays; w++) begin : gen_way
    logic [WdataCountWidth-1:0] wdata_count;

    assign wdata_push[w] = wdata_i.valid && (wdata_i.mem == way_mem(1'(w)));

    pnj_fifo #(
        .Depth        (WdataDepth),
        .T            (host_bucket_t),
        .CreditChecked(1'b1)
    ) u_wdata_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(wdata_push[w]),
        .push_ready_o(wdata_push_ready[w]),
        .push_data_i (host_bucket_t'(wdata_i.data[HostBucketWidth-1:0])),
        .pop_valid_o (wdata_waiting[w]),
        .pop_ready_i (wdata_pop[w]),
        .pop_data_o  (wdata_head[w]),
        .count_o     (wdata_count)
    );

    assign ram_req[w] = sweep_armed_q && sweeping_q || access_q.lookup || access_q.read[w]
        || access_q.write[w];
    assign ram_we[w] = sweep_armed_q && sweeping_q || access_q.write[w];
    assign ram_addr[w] = sweeping_q ? sweep_index_q : access_data_q.index[w];
    assign ram_wdata[w] = write_word_q[w];

    pnj_ram_sp #(
        .Depth(Buckets),
        .Width(HostBucketWidth)
    ) u_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (ram_req[w]),
        .we_i     (ram_we[w]),
        .addr_i   (ram_addr[w]),
        .wdata_i  (ram_wdata[w]),
        .wpoison_i(1'b0),
        .rdata_o  (ram_rdata[w]),
        .rperr_o  (ram_rperr[w])
    );

    `PNJ_ASSERT(wdata_present_a, wdata_pop[w] |-> wdata_waiting[w])
    `PNJ_ASSERT(wdata_room_a, wdata_push[w] |-> wdata_push_ready[w])
    `PNJ_ASSERT(wdata_bound_a, wdata_count <= WdataCountWidth'(WdataDepth))
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdata_pop_q <= '0;
    end else begin
      wdata_pop_q <= wdata_pop;
    end
  end

  assign wdata_pop_o = wdata_pop_q;

  // stash: flops with a parity bit per entry, cleared by the sweep
  assign stash_new   = write_word_q[0][0];

  always_ff @(posedge clk_i) begin
    if (sweeping_q) begin
      for (int unsigned i = 0; i < StashEntries; i++) begin
        stash_q[i] <= '0;
      end
    end else if (access_q.stash_write) begin
      stash_q[access_data_q.stash_write_index] <= {^stash_new, stash_new};
    end
  end

  // every entry is compared with the key in parallel; a bad entry never matches
  always_comb begin
    for (int unsigned i = 0; i < StashEntries; i++) begin
      stash_entry[i] = host_entry_t'(stash_q[i][HostEntryWidth-1:0]);
      stash_d.equal[i] = entry_key(stash_entry[i]) == access_data_q.key;
      stash_d.bad[i] = ^stash_q[i];
      stash_d.valid[i] = stash_entry[i].valid;
      stash_d.result[i] = stash_entry[i].result;
    end
    stash_d.entry = stash_entry[stash_index_t'(access_data_q.read_addr-StashBase)];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_q <= '0;
    end else begin
      compare_q.busy <= access_q.busy;
      compare_q.lookup <= access_q.lookup;
      compare_q.read <= access_q.read;
      compare_q.stash_read <= access_q.stash_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (access_q.busy) begin
      compare_data_q.index <= access_data_q.index;
      compare_data_q.key <= access_data_q.key;
      compare_data_q.mtag <= access_data_q.mtag;
      compare_data_q.read_addr <= access_data_q.read_addr;
      stash_view_q <= stash_d;
    end
  end

  // bucket compare; a bucket read with bad parity holds no entry for the lookup
  always_comb begin
    stash_match = stash_view_q.valid & stash_view_q.equal & ~stash_view_q.bad;
    stash_status.bad = stash_view_q.bad;
    stash_status.match = stash_match;
    stash_status.valid = stash_view_q.valid;
    stash_status.entry = stash_view_q.entry;

    join_data_d.rperr = ram_rperr;
    join_data_d.index = compare_data_q.index;
    for (int unsigned w = 0; w < NumWays; w++) begin
      for (int unsigned s = 0; s < BucketEntries; s++) begin
        join_data_d.match[w][s] = !ram_rperr[w] && ram_rdata[w][s].valid &&
            (entry_key(ram_rdata[w][s]) == compare_data_q.key);
        join_data_d.result[w][s] = ram_rdata[w][s].result;
      end
    end
    join_data_d.stash_hit = |stash_match;
    join_data_d.stash_result = '0;
    join_data_d.stash_bad = |stash_view_q.bad;
    join_data_d.stash_first_bad = '0;
    for (int i = StashEntries - 1; i >= 0; i--) begin
      if (stash_match[i]) begin
        join_data_d.stash_result = stash_view_q.result[i];
      end
      if (stash_view_q.bad[i]) begin
        join_data_d.stash_first_bad = stash_index_t'(i);
      end
    end
  end

  // returns leave a cycle ahead of the result of their slot
  assign ret_valid_d = (|compare_q.read) || compare_q.stash_read;

  always_comb begin
    if (compare_q.stash_read) begin
      ret_perr_d = |stash_view_q.bad;
      ret_data_d = host_bucket_t'(stash_status);
    end else begin
      ret_perr_d = compare_q.read[1] ? ram_rperr[1] : ram_rperr[0];
      ret_data_d = compare_q.read[1] ? ram_rdata[1] : ram_rdata[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      join_busy_q   <= 1'b0;
      join_lookup_q <= 1'b0;
      ret_valid_q   <= 1'b0;
    end else begin
      join_busy_q   <= compare_q.busy;
      join_lookup_q <= compare_q.lookup;
      ret_valid_q   <= ret_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (compare_q.lookup) begin
      join_data_q <= join_data_d;
    end
    if (ret_valid_d) begin
      ret_mtag_q <= compare_data_q.mtag;
      ret_way_q  <= compare_q.read[1];
      ret_addr_q <= compare_data_q.read_addr;
      ret_perr_q <= ret_perr_d;
      ret_data_q <= ret_data_d;
    end
  end

  // join: way 0 ahead of way 1 ahead of the stash, and parity events
  always_comb begin
    host_d = '0;
    if (join_lookup_q) begin
      host_d.hit = (|join_data_q.match) || join_data_q.stash_hit;
      host_d.perr = (|join_data_q.rperr) || join_data_q.stash_bad;
      host_d.result = join_data_q.stash_result;
      for (int w = NumWays - 1; w >= 0; w--) begin
        for (int s = BucketEntries - 1; s >= 0; s--) begin
          if (join_data_q.match[w][s]) begin
            host_d.result = join_data_q.result[w][s];
          end
        end
      end
    end

    // way 0 names its bucket ahead of the stash
    perr_d = '0;
    for (int unsigned w = 0; w < NumWays; w++) begin
      perr_d[w].valid = join_lookup_q && join_data_q.rperr[w];
      perr_d[w].addr  = ptr_t'(join_data_q.index[w]);
    end
    if (join_lookup_q && !join_data_q.rperr[0] && join_data_q.stash_bad) begin
      perr_d[0].valid = 1'b1;
      perr_d[0].addr  = StashBase + ptr_t'(join_data_q.stash_first_bad);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_valid_q <= 1'b0;
      perr_valid_q <= '0;
    end else begin
      host_valid_q <= join_busy_q;
      for (int unsigned w = 0; w < NumWays; w++) begin
        perr_valid_q[w] <= perr_d[w].valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (join_busy_q) begin
      host_q <= host_d;
    end
    for (int unsigned w = 0; w < NumWays; w++) begin
      if (perr_d[w].valid) begin
        perr_addr_q[w] <= perr_addr_t'(perr_d[w].addr);
      end
    end
  end

  assign host_valid_o = host_valid_q;
  assign host_o = host_q;

  always_comb begin
    ret_o = '0;
    ret_o.valid = ret_valid_q;
    ret_o.mtag = ret_mtag_q;
    ret_o.mem = way_mem(ret_way_q);
    ret_o.addr = ret_addr_q;
    ret_o.fmt = FmtNone;
    ret_o.perr = ret_perr_q;
    ret_o.data = RetDataWidth'(ret_data_q);
    for (int unsigned w = 0; w < NumWays; w++) begin
      perr_o[w] = '{valid: perr_valid_q[w], mem: way_mem(1'(w)), addr: ptr_t'(perr_addr_q[w])};
    end
  end

  // maintenance rules
  `PNJ_ASSERT(idle_while_sweeping_a, sweeping_q |-> admit_i.kind == SlotIdle && !hash_q.busy)
  `PNJ_ASSERT(one_read_a, $onehot0({hash_d.read, hash_d.stash_read}))
  `PNJ_ASSERT(own_read_and_write_a, !(read_mem[0] && write_mem[0]))
  `PNJ_ASSERT(
      walk_alone_a,
      admit_i.kind == SlotMaint && admit_i.op.walk |-> !admit_i.op.rd_en && !admit_i.op.wr_en)
  `PNJ_ASSERT(fifo_source_a, |write_mem |-> admit_i.op.wr_src == WsrcFifo)
  `PNJ_ASSERT(no_copy_read_a, |read_mem |-> !admit_i.op.rd_copy)
  `PNJ_ASSERT(way0_read_range_a, read_mem[0] |-> admit_i.op.rd_addr < StashEnd)
  `PNJ_ASSERT(way0_write_range_a, write_mem[0] |-> admit_i.op.wr_addr < StashEnd)
  `PNJ_ASSERT(way1_read_range_a, read_mem[1] |-> admit_i.op.rd_addr < StashBase)
  `PNJ_ASSERT(way1_write_range_a, write_mem[1] |-> admit_i.op.wr_addr < StashBase)

  // one result per admitted slot, five cycles after its admission
  `PNJ_ASSERT(result_for_slot_a, admit_i.kind != SlotIdle |-> ##5 host_valid_o)
  `PNJ_ASSERT(slot_for_result_a, host_valid_o |-> $past(admit_i.kind != SlotIdle, 5))

endmodule
