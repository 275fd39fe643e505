`include "pnj_assert.svh"

module pnj_acl_search
  import pnj_pkg::*;
  import pnj_acl_pkg::*;
#(
    parameter  int unsigned ValueWidth = AddrWidth,
    localparam int unsigned WordWidth  = ValueWidth + BoundExtraWidth
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          lookup_i,
    input  logic         [ValueWidth-1:0] value_i,
    input  logic                          read_i,
    input  level_t                        read_level_i,
    input  index_t                        read_index_i,
    input  logic                          write_i,
    input  level_t                        write_level_i,
    input  index_t                        write_index_i,
    input  logic         [ NumLevels-1:0] push_i,
    input  logic         [ WordWidth-1:0] push_word_i,
    output logic         [ NumLevels-1:0] pop_o,
    input  logic                          sweep_i,
    // the sweep runs past the deepest level, which takes the low index bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  sweep_index_t                  sweep_index_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output class_t                        class_o,
    output logic                          fault_o,
    output level_t                        fault_level_o,
    output index_t                        fault_index_o,
    output logic                          ret_valid_o,
    output logic                          ret_perr_o,
    output logic         [ WordWidth-1:0] ret_word_o
);

  localparam int unsigned HalfWidth = ValueWidth / 2;

  typedef logic [HalfWidth-1:0] half_t;
  typedef logic [WordWidth-1:0] word_t;

  typedef struct packed {
    logic                     unused;
    logic [RefcountWidth-1:0] refcount;
    class_t                   class_id;
    half_t                    high;
    half_t                    low;
  } bound_t;

  // A lookup carries its value in data. A maintenance read replaces it with the word it read,
  // which then travels to the output with the slot.
  typedef struct packed {
    level_t read_level;
    index_t read_index;
    level_t write_level;
    index_t write_index;
    word_t  data;
    logic   read_perr;
    index_t path;
    class_t class_id;
    logic   fault;
    level_t fault_level;
    index_t fault_index;
  } stage_t;

  // first half of the compare, finished at the next level's address stage
  typedef struct packed {
    logic   high_above;
    logic   high_equal;
    logic   low_not_below;
    logic   unused;
    class_t class_id;
  } compare_t;

  localparam bound_t SweepWord = '{unused: 1'b1, class_id: BaseClass, default: '0};

  function automatic stage_t resolve(input stage_t slot, input compare_t compare);
    stage_t resolved = slot;
    logic   right;
    right = !compare.unused && (compare.high_above || (compare.high_equal && compare.low_not_below));
    resolved.path = {slot.path[IndexWidth-2:0], right};
    if (right) begin
      resolved.class_id = compare.class_id;
    end
    return resolved;
  endfunction

  stage_t entry;

  always_comb begin
    entry = '0;
    entry.read_level = read_level_i;
    entry.read_index = read_index_i;
    entry.write_level = write_level_i;
    entry.write_index = write_index_i;
    entry.data = word_t'(value_i);
    entry.class_id = BaseClass;
  end

  for (genvar level = 0; level < NumLevels; level++) begin : gen_level
    // Level 0 holds one word. Its RAM gets two, of which the second is never addressed, so that a
    // one-bit address cannot read past the array.
    localparam int unsigned Depth = (level > 0) ? (1 << level) : 2;
    localparam int unsigned Words = 1 << level;
    localparam int unsigned RamAddrWidth = (level > 0) ? level : 1;

    typedef logic [RamAddrWidth-1:0] ram_addr_t;

    // address stage
    logic      lookup;
    logic      read;
    logic      write;
    stage_t    slot;
    logic      read_here;
    logic      write_here;

    // write data
    logic      fifo_valid;
    word_t     fifo_word;

    // ram port
    logic      ram_req;
    logic      ram_we;
    ram_addr_t ram_addr;
    word_t     ram_rdata;
    logic      ram_rperr;

    // data stage
    logic      lookup_q;
    logic      read_q;
    logic      write_q;
    logic      read_here_q;
    stage_t    slot_q;
    // the reference count is kept for the updater only
    /* verilator lint_off UNUSEDSIGNAL */
    bound_t    bound;
    /* verilator lint_on UNUSEDSIGNAL */
    stage_t    slot_d;
    compare_t  compare_d;

    // next address stage
    logic      next_lookup_q;
    logic      next_read_q;
    // no write reaches the output
    /* verilator lint_off UNUSEDSIGNAL */
    logic      next_write_q;
    /* verilator lint_on UNUSEDSIGNAL */
    stage_t    next_slot_q;
    compare_t  next_compare_q;

    if (level == 0) begin : gen_entry
      assign lookup = lookup_i;
      assign read   = read_i;
      assign write  = write_i;
      assign slot   = entry;
    end else begin : gen_resolve
      assign lookup = gen_level[level-1].next_lookup_q;
      assign read   = gen_level[level-1].next_read_q;
      assign write  = gen_level[level-1].next_write_q;
      assign slot   = resolve(gen_level[level-1].next_slot_q, gen_level[level-1].next_compare_q);
    end

    assign read_here  = read && (slot.read_level == level_t'(level));
    assign write_here = write && (slot.write_level == level_t'(level));

    pnj_acl_wdata #(
        .Width    ($bits(word_t)),
        .Depth    (acl_level_fifo_depth(level, WdataDepth)),
        .SweepWord(word_t'(SweepWord))
    ) u_wdata_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .push_i     (push_i[level]),
        .push_word_i(push_word_i),
        .pop_i      (write_here),
        .valid_o    (fifo_valid),
        .word_o     (fifo_word)
    );

    assign pop_o[level] = write_here;

    always_comb begin
      ram_req = sweep_i || lookup || read_here || write_here;
      ram_we  = sweep_i || write_here;
      if (level == 0) begin
        ram_addr = '0;
      end else if (sweep_i) begin
        ram_addr = ram_addr_t'(sweep_index_i);
      end else if (write_here) begin
        ram_addr = ram_addr_t'(slot.write_index);
      end else if (read_here) begin
        ram_addr = ram_addr_t'(slot.read_index);
      end else begin
        ram_addr = ram_addr_t'(slot.path);
      end
    end

    pnj_ram_sp #(
        .Depth(Depth),
        .Width(WordWidth)
    ) u_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (ram_req),
        .we_i     (ram_we),
        .addr_i   (ram_addr),
        .wdata_i  (fifo_word),
        .wpoison_i(1'b0),
        .rdata_o  (ram_rdata),
        .rperr_o  (ram_rperr)
    );

    // data stage
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lookup_q <= 1'b0;
        read_q <= 1'b0;
        write_q <= 1'b0;
        read_here_q <= 1'b0;
      end else begin
        lookup_q <= lookup;
        read_q <= read;
        write_q <= write;
        read_here_q <= read_here;
      end
    end

    always_ff @(posedge clk_i) begin
      if (lookup || read || write) begin
        slot_q <= slot;
      end
    end

    assign bound = bound_t'(ram_rdata);

    always_comb begin
      compare_d.high_above = slot_q.data[ValueWidth-1:HalfWidth] > bound.high;
      compare_d.high_equal = slot_q.data[ValueWidth-1:HalfWidth] == bound.high;
      compare_d.low_not_below = slot_q.data[HalfWidth-1:0] >= bound.low;
      compare_d.unused = bound.unused;
      compare_d.class_id = bound.class_id;

      slot_d = slot_q;
      if (read_here_q) begin
        slot_d.data = ram_rdata;
        slot_d.read_perr = ram_rperr;
      end
      if (lookup_q && ram_rperr && !slot_q.fault) begin
        slot_d.fault = 1'b1;
        slot_d.fault_level = level_t'(level);
        slot_d.fault_index = slot_q.path;
      end
    end

    // next address stage
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        next_lookup_q <= 1'b0;
        next_read_q   <= 1'b0;
        next_write_q  <= 1'b0;
      end else begin
        next_lookup_q <= lookup_q;
        next_read_q   <= read_q;
        next_write_q  <= write_q;
      end
    end

    always_ff @(posedge clk_i) begin
      if (lookup_q || read_q || write_q) begin
        next_slot_q <= slot_d;
        next_compare_q <= compare_d;
      end
    end

    `PNJ_ASSERT(one_access_a, !(read_here && write_here))
    `PNJ_ASSERT(access_alone_a, !(lookup && (read || write)))
    `PNJ_ASSERT(sweep_alone_a, !(sweep_i && (lookup || read || write)))
    `PNJ_ASSERT(wdata_present_a, write_here |-> fifo_valid)
    `PNJ_ASSERT(read_in_range_a, read_here |-> 32'(slot.read_index) < Words)
    `PNJ_ASSERT(write_in_range_a, write_here |-> 32'(slot.write_index) < Words)
  end

  // output, after the last level's compare
  logic   out_lookup;
  logic   out_read;
  // the output takes the class, the fault and the returned word
  /* verilator lint_off UNUSEDSIGNAL */
  stage_t out_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  assign out_lookup = gen_level[NumLevels-1].next_lookup_q;
  assign out_read = gen_level[NumLevels-1].next_read_q;
  assign out_slot = resolve(
      gen_level[NumLevels-1].next_slot_q, gen_level[NumLevels-1].next_compare_q
  );

  assign class_o = out_slot.class_id;
  assign fault_o = out_lookup && out_slot.fault;
  assign fault_level_o = out_slot.fault_level;
  assign fault_index_o = out_slot.fault_index;
  assign ret_valid_o = out_read;
  assign ret_perr_o = out_slot.read_perr;
  assign ret_word_o = out_slot.data;

  `PNJ_ASSERT(read_level_a, read_i |-> 32'(read_level_i) < NumLevels)
  `PNJ_ASSERT(write_level_a, write_i |-> 32'(write_level_i) < NumLevels)

endmodule
