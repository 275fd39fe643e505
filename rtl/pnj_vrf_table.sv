`include "pnj_assert.svh"

module pnj_vrf_table
  import pnj_pkg::*;
#(
    // the table is the same size in every configuration
    parameter bit Reduced = 1'b0
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  slot_t       slot_i,
    output slot_t       slot_o,
    input  wdata_push_t wdata_i,
    output logic        wdata_pop_o,
    output mret_t       ret_o,
    output perr_event_t perr_o,
    output logic        sweep_done_o
);

  localparam int unsigned IndexWidth = $clog2(VrfDepth);
  localparam int unsigned WdataDepth = 4;
  localparam int unsigned WdataCountWidth = $clog2(WdataDepth + 1);

  typedef logic [IndexWidth-1:0] index_t;

  // request decode
  logic                             lookup_read;
  logic                             maint_read;
  logic                             maint_write;
  index_t                           lookup_index;

  // sweep
  logic                             sweeping_q;
  index_t                           sweep_index_q;

  // write data
  logic                             wdata_push;
  logic                             wdata_push_ready;
  logic       [   VrfWordWidth-1:0] wdata_head;
  logic                             wdata_waiting;
  logic       [WdataCountWidth-1:0] wdata_count;

  // ram port
  logic                             ram_req;
  logic                             ram_we;
  index_t                           ram_addr;
  logic       [   VrfWordWidth-1:0] ram_wdata;
  logic       [   VrfWordWidth-1:0] ram_rdata;
  logic                             ram_rperr;

  // read stage
  slot_kind_e                       kind_q;
  slot_t                            slot_q;
  logic                             lookup_read_q;
  logic                             maint_read_q;
  index_t                           read_index_q;
  vrf_entry_t                       entry;
  logic                             lookup_perr;

  // outputs
  slot_t                            slot_d;
  slot_kind_e                       out_kind_q;
  slot_t                            out_slot_q;
  logic                             ret_valid_d;
  logic                             ret_valid_q;
  mtag_t                            ret_mtag_q;
  index_t                           ret_addr_q;
  logic                             ret_walk_q;
  logic                             ret_pass2_q;
  logic                             ret_perr_q;
  logic       [   VrfWordWidth-1:0] ret_data_q;
  logic                             perr_valid_d;
  logic                             perr_valid_q;
  index_t                           perr_addr_q;
  logic                             wdata_pop_q;

  logic                             unused_bits;

  assign lookup_read = (slot_i.kind == SlotLookup) || (slot_i.kind == SlotMaint && slot_i.op.walk);
  assign lookup_index = {slot_i.key.vrf, slot_i.key.family};
  assign maint_read = (slot_i.kind == SlotMaint) && slot_i.op.rd_en && (slot_i.op.rd_mem == MemVrf);
  assign maint_write = (slot_i.kind == SlotMaint) && slot_i.op.wr_en
      && (slot_i.op.wr_mem == MemVrf);

  // write data fifo
  assign wdata_push = wdata_i.valid && (wdata_i.mem == MemVrf);

  pnj_fifo #(
      .Depth        (WdataDepth),
      .T            (logic [VrfWordWidth-1:0]),
      .CreditChecked(1'b1)
  ) u_wdata_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(wdata_push),
      .push_ready_o(wdata_push_ready),
      .push_data_i (wdata_i.data[VrfWordWidth-1:0]),
      .pop_valid_o (wdata_waiting),
      .pop_ready_i (maint_write),
      .pop_data_o  (wdata_head),
      .count_o     (wdata_count)
  );

  // sweep after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweeping_q <= 1'b1;
      sweep_index_q <= '0;
    end else if (sweeping_q) begin
      sweep_index_q <= sweep_index_q + 1'b1;
      if (sweep_index_q == index_t'(VrfDepth - 1)) begin
        sweeping_q <= 1'b0;
      end
    end
  end

  assign sweep_done_o = !sweeping_q;

  // ram port
  always_comb begin
    ram_req = sweeping_q || lookup_read || maint_read || maint_write;
    ram_we = sweeping_q || maint_write;
    ram_wdata = sweeping_q ? '0 : wdata_head;
    if (sweeping_q) begin
      ram_addr = sweep_index_q;
    end else if (maint_write) begin
      ram_addr = index_t'(slot_i.op.wr_addr);
    end else if (maint_read) begin
      ram_addr = index_t'(slot_i.op.rd_addr);
    end else begin
      ram_addr = lookup_index;
    end
  end

  pnj_ram_sp #(
      .Depth(VrfDepth),
      .Width(VrfWordWidth)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (ram_req),
      .we_i     (ram_we),
      .addr_i   (ram_addr),
      .wdata_i  (ram_wdata),
      .wpoison_i(1'b0),
      .rdata_o  (ram_rdata),
      .rperr_o  (ram_rperr)
  );

  // read stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q <= SlotIdle;
      lookup_read_q <= 1'b0;
      maint_read_q <= 1'b0;
      wdata_pop_q <= 1'b0;
    end else begin
      kind_q <= slot_i.kind;
      lookup_read_q <= lookup_read;
      maint_read_q <= maint_read;
      wdata_pop_q <= maint_write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_i.kind != SlotIdle) begin
      slot_q <= slot_i;
      read_index_q <= maint_read ? index_t'(slot_i.op.rd_addr) : lookup_index;
    end
  end

  assign entry = vrf_entry_t'(ram_rdata);
  assign unused_bits = Reduced ^ entry.pad;
  assign lookup_perr = lookup_read_q && ram_rperr;

  always_comb begin
    slot_d = slot_q;
    slot_d.kind = kind_q;
    if (lookup_read_q) begin
      slot_d.next = '0;
      slot_d.best = '0;
      if (!ram_rperr) begin
        if (entry.root_valid) begin
          slot_d.next.fmt = FmtWide;
          slot_d.next.ptr = ptr_t'(entry.root_ptr);
        end
        if (entry.default_valid) begin
          slot_d.best.valid = 1'b1;
          slot_d.best.is_inline = 1'b1;
          slot_d.best.value = rptr_t'(entry.default_result);
        end
      end else if (kind_q == SlotLookup) begin
        slot_d.perr = 1'b1;
      end
    end
  end

  // returns and parity events
  assign ret_valid_d  = maint_read_q || (lookup_read_q && kind_q == SlotMaint);
  assign perr_valid_d = lookup_perr && kind_q == SlotLookup;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_kind_q   <= SlotIdle;
      ret_valid_q  <= 1'b0;
      perr_valid_q <= 1'b0;
    end else begin
      out_kind_q   <= slot_d.kind;
      ret_valid_q  <= ret_valid_d;
      perr_valid_q <= perr_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_d.kind != SlotIdle) begin
      out_slot_q <= slot_d;
    end
    if (ret_valid_d) begin
      ret_mtag_q  <= slot_q.op.mtag;
      ret_addr_q  <= read_index_q;
      ret_walk_q  <= !maint_read_q;
      ret_pass2_q <= slot_q.pass2;
      ret_perr_q  <= ram_rperr;
      ret_data_q  <= ram_rdata;
    end
    if (perr_valid_d) begin
      perr_addr_q <= read_index_q;
    end
  end

  always_comb begin
    slot_o = out_slot_q;
    slot_o.kind = out_kind_q;
  end

  always_comb begin
    ret_o = '0;
    ret_o.valid = ret_valid_q;
    ret_o.mtag = ret_mtag_q;
    ret_o.mem = MemVrf;
    ret_o.addr = ptr_t'(ret_addr_q);
    ret_o.walk = ret_walk_q;
    ret_o.pass2 = ret_pass2_q;
    ret_o.fmt = FmtNone;
    ret_o.perr = ret_perr_q;
    ret_o.data = RetDataWidth'(ret_data_q);
  end

  assign perr_o = '{valid: perr_valid_q, mem: MemVrf, addr: ptr_t'(perr_addr_q)};

  assign wdata_pop_o = wdata_pop_q;

  // maintenance rules
  `PNJ_ASSERT(idle_while_sweeping_a, sweeping_q |-> slot_i.kind == SlotIdle)
  `PNJ_ASSERT(one_access_a, !(maint_read && maint_write))
  `PNJ_ASSERT(walk_alone_a,
              slot_i.kind == SlotMaint && slot_i.op.walk |-> !maint_read && !maint_write)
  `PNJ_ASSERT(fifo_source_a, maint_write |-> slot_i.op.wr_src == WsrcFifo)
  `PNJ_ASSERT(wdata_present_a, maint_write |-> wdata_waiting)
  `PNJ_ASSERT(read_in_range_a, maint_read |-> 32'(slot_i.op.rd_addr) < VrfDepth)
  `PNJ_ASSERT(write_in_range_a, maint_write |-> 32'(slot_i.op.wr_addr) < VrfDepth)
  `PNJ_ASSERT(wdata_room_a, wdata_push |-> wdata_push_ready)
  `PNJ_ASSERT(wdata_bound_a, wdata_count <= WdataCountWidth'(WdataDepth))

endmodule
