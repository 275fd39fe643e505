`include "pnj_assert.svh"

module pnj_regs
  import pnj_pkg::*;
#(
    parameter int unsigned NumPerr = 16
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             apb_psel_i,
    input  logic                             apb_penable_i,
    input  logic                             apb_pwrite_i,
    input  logic        [        11:0]       apb_paddr_i,
    input  logic        [        31:0]       apb_pwdata_i,
    output logic        [        31:0]       apb_prdata_o,
    output logic                             apb_pready_o,
    output logic                             apb_pslverr_o,
    output logic                             irq_o,
    output logic        [         7:0]       maint_share_o,
    output hash_t                            hash_seed_o,
    input  logic                             sweep_done_i,
    input  logic                             engine_busy_i,
    input  logic                             lookup_accept_i,
    input  logic                             stall_i,
    input  logic                             recirc_i,
    input  perr_event_t [ NumPerr-1:0]       perr_i,
    input  logic                             cpl_valid_i,
    input  status_e                          cpl_status_i,
    input  logic                             update_parity_i,
    input  logic                             lost_valid_i,
    input  logic        [        15:0]       lost_words_i,
    input  logic                             slots_valid_i,
    input  logic        [        15:0]       slots_i,
    input  logic        [NumAlloc-1:0][31:0] occupancy_i
);

  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned DataWidth = 32;
  localparam int unsigned WordWidth = ApbAddrWidth - 2;
  localparam int unsigned SlotsWidth = 16;
  localparam int unsigned LostWidth = 16;
  localparam int unsigned IncWidth = $clog2(NumPerr + 1);
  localparam int unsigned TreeLeaves = 2 ** $clog2(NumPerr);
  localparam int unsigned StatusIndexWidth = $clog2(NumStatus);
  localparam int unsigned AllocIndexWidth = $clog2(NumAlloc);

  typedef logic [WordWidth-1:0] word_t;
  typedef logic [DataWidth-1:0] data_t;
  typedef logic [DataWidth-1:0] counter_t;
  typedef logic [IncWidth-1:0] inc_t;
  typedef logic [SlotsWidth-1:0] slots_t;

  // register word addresses
  localparam word_t WordId = word_t'(12'h000 >> 2);
  localparam word_t WordCtrl = word_t'(12'h004 >> 2);
  localparam word_t WordHashSeed = word_t'(12'h008 >> 2);
  localparam word_t WordStatus = word_t'(12'h00C >> 2);
  localparam word_t WordIrqStatus = word_t'(12'h010 >> 2);
  localparam word_t WordIrqEnable = word_t'(12'h014 >> 2);
  localparam word_t WordErrMem = word_t'(12'h018 >> 2);
  localparam word_t WordErrAddr = word_t'(12'h01C >> 2);
  localparam word_t WordLookups = word_t'(12'h020 >> 2);
  localparam word_t WordStallCycles = word_t'(12'h024 >> 2);
  localparam word_t WordRecirculations = word_t'(12'h028 >> 2);
  localparam word_t WordLostWords = word_t'(12'h02C >> 2);
  localparam word_t WordMaxUpdateSlots = word_t'(12'h030 >> 2);
  localparam word_t WordLastUpdateSlots = word_t'(12'h034 >> 2);
  localparam word_t WordCmdCount = word_t'(12'h040 >> 2);
  localparam word_t WordParityCount = word_t'(12'h100 >> 2);
  localparam word_t WordOccupancy = word_t'(12'h400 >> 2);

  // register fields
  localparam data_t IdValue = 32'h504E_4A01;
  localparam logic [7:0] MaintShareReset = 8'h10;
  localparam hash_t HashSeedReset = 16'hFFFF;
  localparam int unsigned StatusSweepDone = 0;
  localparam int unsigned StatusEngineBusy = 1;
  localparam int unsigned ErrValidBit = 31;
  localparam int unsigned NumIrq = 4;
  localparam int unsigned IrqLookupParity = 0;
  localparam int unsigned IrqCmdFailed = 1;
  localparam int unsigned IrqLostWords = 2;
  localparam int unsigned IrqUpdateParity = 3;

  logic                               transfer;
  logic                               waiting;
  logic                               load;
  logic                               write;
  word_t                              word;
  logic                               mapped;
  data_t                              read_value;
  data_t                              array_value;
  logic                               cmd_hit;
  logic                               parity_hit;
  logic                               occupancy_hit;
  logic        [StatusIndexWidth-1:0] cmd_index;
  logic        [      MemIdWidth-1:0] parity_index;
  logic        [ AllocIndexWidth-1:0] occupancy_index;
  logic                               pready_q;
  logic                               pslverr_q;
  data_t                              prdata_q;

  logic        [                 7:0] maint_share_q;
  hash_t                              hash_seed_q;
  logic        [          NumIrq-1:0] irq_status_q;
  logic        [          NumIrq-1:0] irq_enable_q;
  logic        [          NumIrq-1:0] irq_set;
  logic        [          NumIrq-1:0] irq_clear;
  mem_id_t                            err_mem_q;
  ptr_t                               err_addr_q;
  logic                               err_capture;

  logic                               lookup_q;
  logic                               stall_q;
  logic                               recirc_q;
  inc_t                               parity_inc       [        NumMem];
  inc_t                               parity_inc_q     [        NumMem];
  perr_event_t                        first_perr;
  perr_event_t                        perr_tree        [2*TreeLeaves-1];
  perr_event_t                        first_perr_q;
  logic                               cpl_valid_q;
  status_e                            cpl_status_q;
  logic                               lost_valid_q;
  logic                               update_parity_q;
  logic        [       LostWidth-1:0] lost_words_q;
  logic                               slots_valid_q;
  slots_t                             slots_q;

  counter_t                           lookups_q;
  counter_t                           stall_cycles_q;
  counter_t                           recirculations_q;
  counter_t                           lost_count_q;
  slots_t                             max_slots_q;
  slots_t                             max_slots_base;
  logic        [       NumStatus-1:0] cmd_clear;
  logic        [          NumMem-1:0] parity_clear;
  slots_t                             last_slots_q;
  counter_t                           cmd_count_q      [     NumStatus];
  counter_t                           parity_count_q   [        NumMem];

  function automatic counter_t saturate_add(input counter_t value, input counter_t increment);
    logic [DataWidth:0] sum;
    sum = {1'b0, value} + {1'b0, increment};
    return sum[DataWidth] ? '1 : sum[DataWidth-1:0];
  endfunction

  function automatic perr_event_t lower_perr(input perr_event_t left, input perr_event_t right);
    return (left.valid && (!right.valid || left.mem <= right.mem)) ? left : right;
  endfunction

  function automatic logic written(input logic write_access, input word_t address,
                                   input word_t target);
    return write_access && (address == target);
  endfunction

  // apb decode
  assign word = apb_paddr_i[ApbAddrWidth-1:2];
  assign transfer = apb_psel_i && apb_penable_i && pready_q;
  assign load = apb_psel_i && !transfer;
  assign write = transfer && apb_pwrite_i;
  assign waiting = apb_psel_i && apb_penable_i && !pready_q;

  assign cmd_hit = (word >= WordCmdCount) && (word < WordCmdCount + word_t'(NumStatus));
  assign parity_hit = (word >= WordParityCount) && (word < WordParityCount + word_t'(NumMem));
  assign occupancy_hit = (word >= WordOccupancy) && (word < WordOccupancy + word_t'(NumAlloc));
  assign cmd_index = StatusIndexWidth'(word - WordCmdCount);
  assign parity_index = MemIdWidth'(word - WordParityCount);
  assign occupancy_index = AllocIndexWidth'(word - WordOccupancy);

  // read mux
  always_comb begin
    mapped = 1'b1;
    read_value = '0;
    case (word)
      WordId: read_value = IdValue;
      WordCtrl: read_value = data_t'(maint_share_q);
      WordHashSeed: read_value = data_t'(hash_seed_q);
      WordStatus: begin
        read_value[StatusSweepDone]  = sweep_done_i;
        read_value[StatusEngineBusy] = engine_busy_i;
      end
      WordIrqStatus: read_value = data_t'(irq_status_q);
      WordIrqEnable: read_value = data_t'(irq_enable_q);
      WordErrMem: begin
        if (irq_status_q[IrqLookupParity]) begin
          read_value = data_t'(err_mem_q);
          read_value[ErrValidBit] = 1'b1;
        end
      end
      WordErrAddr: read_value = irq_status_q[IrqLookupParity] ? data_t'(err_addr_q) : '0;
      WordLookups: read_value = lookups_q;
      WordStallCycles: read_value = stall_cycles_q;
      WordRecirculations: read_value = recirculations_q;
      WordLostWords: read_value = lost_count_q;
      WordMaxUpdateSlots: read_value = data_t'(max_slots_q);
      WordLastUpdateSlots: read_value = data_t'(last_slots_q);
      default: begin
        read_value = array_value;
        mapped = cmd_hit || parity_hit || occupancy_hit;
      end
    endcase
  end

  // register arrays, selected as an and-or so that no read passes their last entry
  always_comb begin
    array_value = '0;
    for (int unsigned status = 0; status < NumStatus; status++) begin
      array_value |= {DataWidth{cmd_hit && (cmd_index == StatusIndexWidth'(status))}} &
          cmd_count_q[status];
    end
    for (int unsigned mem = 0; mem < NumMem; mem++) begin
      array_value |= {DataWidth{parity_hit && (parity_index == MemIdWidth'(mem))}} &
          parity_count_q[mem];
    end
    for (int unsigned alloc = 0; alloc < NumAlloc; alloc++) begin
      array_value |= {DataWidth{occupancy_hit && (occupancy_index == AllocIndexWidth'(alloc))}} &
          occupancy_i[alloc];
    end
  end

  // apb response without wait states; the read value is taken in the setup cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q  <= 1'b1;
      pslverr_q <= load && !mapped;
      prdata_q  <= (load && !apb_pwrite_i) ? read_value : '0;
    end
  end

  assign apb_pready_o  = pready_q;
  assign apb_pslverr_o = pslverr_q;
  assign apb_prdata_o  = prdata_q;

  // control registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_share_q <= MaintShareReset;
      hash_seed_q   <= HashSeedReset;
      irq_enable_q  <= '0;
    end else begin
      if (written(write, word, WordCtrl)) begin
        maint_share_q <= apb_pwdata_i[7:0];
      end
      if (written(write, word, WordHashSeed)) begin
        hash_seed_q <= apb_pwdata_i[HashWidth-1:0];
      end
      if (written(write, word, WordIrqEnable)) begin
        irq_enable_q <= apb_pwdata_i[NumIrq-1:0];
      end
    end
  end

  assign maint_share_o = maint_share_q;
  assign hash_seed_o   = hash_seed_q;

  // event inputs are registered before they are counted
  always_comb begin
    for (int unsigned mem = 0; mem < NumMem; mem++) begin
      parity_inc[mem] = '0;
      for (int unsigned source = 0; source < NumPerr; source++) begin
        parity_inc[mem] += inc_t'(perr_i[source].valid && (perr_i[source].mem == mem_id_t'(mem)));
      end
    end
  end

  // the capture takes the lowest memory id of a cycle, so the events are reduced by a tree
  always_comb begin
    for (int unsigned node = 0; node < TreeLeaves; node++) begin
      perr_tree[TreeLeaves-1+node] = (node < NumPerr) ? perr_i[node] : '0;
    end
    for (int node = TreeLeaves - 2; node >= 0; node--) begin
      perr_tree[node] = lower_perr(perr_tree[2*node+1], perr_tree[2*node+2]);
    end
  end

  assign first_perr = perr_tree[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_q <= 1'b0;
      stall_q <= 1'b0;
      recirc_q <= 1'b0;
      parity_inc_q <= '{default: '0};
      first_perr_q <= '0;
      cpl_valid_q <= 1'b0;
      cpl_status_q <= StatusOk;
      lost_valid_q <= 1'b0;
      update_parity_q <= 1'b0;
      lost_words_q <= '0;
      slots_valid_q <= 1'b0;
      slots_q <= '0;
    end else begin
      lookup_q <= lookup_accept_i;
      stall_q <= stall_i;
      recirc_q <= recirc_i;
      parity_inc_q <= parity_inc;
      first_perr_q <= first_perr;
      cpl_valid_q <= cpl_valid_i;
      cpl_status_q <= cpl_status_i;
      lost_valid_q <= lost_valid_i;
      update_parity_q <= update_parity_i;
      lost_words_q <= lost_words_i;
      slots_valid_q <= slots_valid_i;
      slots_q <= slots_i;
    end
  end

  // interrupt status; a new event wins over a clear in the same cycle, and a lost free-list
  // link is an allocator read with bad parity, so it also counts as an update parity error
  assign irq_set[IrqLookupParity] = first_perr_q.valid;
  assign irq_set[IrqCmdFailed] = cpl_valid_q && (cpl_status_q != StatusOk);
  assign irq_set[IrqLostWords] = lost_valid_q && (lost_words_q != '0);
  assign irq_set[IrqUpdateParity] = (cpl_valid_q && (cpl_status_q == StatusParity)) || lost_valid_q
                                    || update_parity_q;
  assign irq_clear = written(write, word, WordIrqStatus) ? apb_pwdata_i[NumIrq-1:0] : '0;

  // first lookup parity error, captured again once LOOKUP_PARITY is cleared
  assign err_capture = first_perr_q.valid &&
      (!irq_status_q[IrqLookupParity] || irq_clear[IrqLookupParity]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      err_mem_q <= '0;
      err_addr_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      if (err_capture) begin
        err_mem_q  <= first_perr_q.mem;
        err_addr_q <= first_perr_q.addr;
      end
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  // counters; an event in the cycle of a clearing write is counted after the clear
  assign cmd_clear = (write && cmd_hit) ? NumStatus'(1) << cmd_index : '0;
  assign parity_clear = (write && parity_hit) ? NumMem'(1) << parity_index : '0;
  assign max_slots_base = written(write, word, WordMaxUpdateSlots) ? '0 : max_slots_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookups_q <= '0;
      stall_cycles_q <= '0;
      recirculations_q <= '0;
      lost_count_q <= '0;
      max_slots_q <= '0;
      last_slots_q <= '0;
    end else begin
      lookups_q <= saturate_add(
          written(write, word, WordLookups) ? '0 : lookups_q, counter_t'(lookup_q)
      );
      stall_cycles_q <= saturate_add(
          written(write, word, WordStallCycles) ? '0 : stall_cycles_q, counter_t'(stall_q)
      );
      recirculations_q <= saturate_add(
          written(write, word, WordRecirculations) ? '0 : recirculations_q, counter_t'(recirc_q)
      );
      lost_count_q <= saturate_add(lost_count_q, lost_valid_q ? counter_t'(lost_words_q) : '0);
      max_slots_q <= (slots_valid_q && (slots_q > max_slots_base)) ? slots_q : max_slots_base;
      if (slots_valid_q) begin
        last_slots_q <= slots_q;
      end
    end
  end

  for (genvar status = 0; status < NumStatus; status++) begin : gen_cmd_count
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cmd_count_q[status] <= '0;
      end else begin
        cmd_count_q[status] <= saturate_add(
            cmd_clear[status] ? '0 : cmd_count_q[status],
            counter_t'(cpl_valid_q && (cpl_status_q == status_e'(status)))
        );
      end
    end
  end

  for (genvar mem = 0; mem < NumMem; mem++) begin : gen_parity_count
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        parity_count_q[mem] <= '0;
      end else begin
        parity_count_q[mem] <= saturate_add(parity_clear[mem] ? '0 : parity_count_q[mem],
                                            counter_t'(parity_inc_q[mem]));
      end
    end
  end

  // apb master behaviour
  `PNJ_ASSUME_NEVER(penable_without_psel_a, apb_penable_i && !apb_psel_i)
  `PNJ_ASSERT(setup_then_access_a, apb_psel_i && !apb_penable_i |=> apb_psel_i && apb_penable_i)
  `PNJ_ASSERT(waiting_held_a, waiting |=> apb_psel_i && apb_penable_i)
  `PNJ_ASSERT(waiting_address_a, waiting |=> $stable(apb_paddr_i) && $stable(apb_pwrite_i))
  `PNJ_ASSERT(waiting_data_a, waiting |=> $stable(apb_pwdata_i))

  // event sources
  `PNJ_ASSUME_NEVER(cpl_status_range_a, cpl_valid_i && (32'(cpl_status_i) >= NumStatus))
  for (genvar source = 0; source < NumPerr; source++) begin : gen_perr_check
    `PNJ_ASSUME_NEVER(perr_mem_range_a, perr_i[source].valid && (32'(perr_i[source].mem) >= NumMem))
  end

endmodule
