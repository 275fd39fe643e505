module tb;
  import pnj_pkg::*;
  import pnj_unit_pkg::*;

  localparam int unsigned NumPerr = 16;
  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned RandomAccesses = 6000;
  localparam int unsigned NumIrq = 4;
  localparam logic [31:0] IdValue = 32'h504E_4A01;
  localparam longint unsigned CounterMax = 64'hFFFF_FFFF;

  // register word addresses
  localparam int unsigned WordId = 'h000 / 4;
  localparam int unsigned WordCtrl = 'h004 / 4;
  localparam int unsigned WordHashSeed = 'h008 / 4;
  localparam int unsigned WordStatus = 'h00C / 4;
  localparam int unsigned WordIrqStatus = 'h010 / 4;
  localparam int unsigned WordIrqEnable = 'h014 / 4;
  localparam int unsigned WordErrMem = 'h018 / 4;
  localparam int unsigned WordErrAddr = 'h01C / 4;
  localparam int unsigned WordLookups = 'h020 / 4;
  localparam int unsigned WordStallCycles = 'h024 / 4;
  localparam int unsigned WordRecirculations = 'h028 / 4;
  localparam int unsigned WordLostWords = 'h02C / 4;
  localparam int unsigned WordMaxUpdateSlots = 'h030 / 4;
  localparam int unsigned WordLastUpdateSlots = 'h034 / 4;
  localparam int unsigned WordCmdCount = 'h040 / 4;
  localparam int unsigned WordParityCount = 'h100 / 4;
  localparam int unsigned WordOccupancy = 'h400 / 4;
  localparam int unsigned NumWords = 'h1000 / 4;

  localparam int unsigned IrqLookupParity = 0;
  localparam int unsigned IrqCmdFailed = 1;
  localparam int unsigned IrqLostWords = 2;
  localparam int unsigned IrqUpdateParity = 3;

  logic                             clk;
  logic                             rst_n;
  int unsigned                      seed;
  int unsigned                      cycle;
  int unsigned                      errors;
  int unsigned                      checked_reads;

  logic                             psel;
  logic                             penable;
  logic                             pwrite;
  logic        [        11:0]       paddr;
  logic        [        31:0]       pwdata;
  logic        [        31:0]       prdata;
  logic                             pready;
  logic                             pslverr;
  logic                             irq;
  logic        [         7:0]       maint_share;
  hash_t                            hash_seed;
  logic                             sweep_done;
  logic                             engine_busy;
  logic                             lookup_accept;
  logic                             stall;
  logic                             recirc;
  perr_event_t [ NumPerr-1:0]       perr;
  logic                             cpl_valid;
  status_e                          cpl_status;
  logic                             lost_valid;
  logic        [        15:0]       lost_words;
  logic                             slots_valid;
  logic        [        15:0]       slots;
  logic        [NumAlloc-1:0][31:0] occupancy;

  // stimulus knobs
  bit                               events_on;
  bit                               monitor_on;
  int unsigned                      density;
  int unsigned                      perr_density;

  // coverage of interesting coincidences
  int unsigned                      seen_clear_with_set;
  int unsigned                      seen_rearm_with_event;
  int unsigned                      seen_same_mem;
  int unsigned                      seen_saturated;
  int unsigned                      seen_write_clear_with_event;

  pnj_regs #(
      .NumPerr(NumPerr)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .apb_psel_i     (psel),
      .apb_penable_i  (penable),
      .apb_pwrite_i   (pwrite),
      .apb_paddr_i    (paddr),
      .apb_pwdata_i   (pwdata),
      .apb_prdata_o   (prdata),
      .apb_pready_o   (pready),
      .apb_pslverr_o  (pslverr),
      .irq_o          (irq),
      .maint_share_o  (maint_share),
      .hash_seed_o    (hash_seed),
      .sweep_done_i   (sweep_done),
      .engine_busy_i  (engine_busy),
      .lookup_accept_i(lookup_accept),
      .stall_i        (stall),
      .recirc_i       (recirc),
      .perr_i         (perr),
      .cpl_valid_i    (cpl_valid),
      .cpl_status_i   (cpl_status),
      .update_parity_i(1'b0),
      .lost_valid_i   (lost_valid),
      .lost_words_i   (lost_words),
      .slots_valid_i  (slots_valid),
      .slots_i        (slots),
      .occupancy_i    (occupancy)
  );

  // reference model state
  bit              [         7:0] m_share;
  bit              [        15:0] m_seed;
  bit              [  NumIrq-1:0] m_irq;
  bit              [  NumIrq-1:0] m_enable;
  bit              [         6:0] m_err_mem;
  bit              [PtrWidth-1:0] m_err_addr;
  longint unsigned                m_lookups;
  longint unsigned                m_stall;
  longint unsigned                m_recirc;
  longint unsigned                m_lost;
  int unsigned                    m_max_slots;
  int unsigned                    m_last_slots;
  longint unsigned                m_cmd         [NumStatus];
  longint unsigned                m_parity      [   NumMem];
  bit                             m_pready;
  bit              [        31:0] m_rdata;
  bit                             m_slverr;

  // events as the model has registered them
  bit                             e_lookup;
  bit                             e_stall;
  bit                             e_recirc;
  int unsigned                    e_parity      [   NumMem];
  bit                             e_perr_valid;
  bit              [         6:0] e_perr_mem;
  bit              [PtrWidth-1:0] e_perr_addr;
  bit                             e_cpl;
  int unsigned                    e_cpl_status;
  bit                             e_lost;
  int unsigned                    e_lost_words;
  bit                             e_slots;
  int unsigned                    e_slots_value;

  function automatic longint unsigned saturate(input longint unsigned value);
    return (value > CounterMax) ? CounterMax : value;
  endfunction

  task automatic fail(input string reason);
    errors++;
    finish_test(reason);
  endtask

  // register map read as the reference sees it
  function automatic void model_read(input logic [11:0] addr, output bit [31:0] value,
                                     output bit slverr);
    int unsigned word;
    word   = int'(addr) / 4;
    value  = '0;
    slverr = 1'b0;
    if (word == WordId) begin
      value = IdValue;
    end else if (word == WordCtrl) begin
      value = 32'(m_share);
    end else if (word == WordHashSeed) begin
      value = 32'(m_seed);
    end else if (word == WordStatus) begin
      value = {30'b0, engine_busy, sweep_done};
    end else if (word == WordIrqStatus) begin
      value = 32'(m_irq);
    end else if (word == WordIrqEnable) begin
      value = 32'(m_enable);
    end else if (word == WordErrMem) begin
      value = m_irq[IrqLookupParity] ? {1'b1, 24'b0, m_err_mem} : '0;
    end else if (word == WordErrAddr) begin
      value = m_irq[IrqLookupParity] ? 32'(m_err_addr) : '0;
    end else if (word == WordLookups) begin
      value = 32'(m_lookups);
    end else if (word == WordStallCycles) begin
      value = 32'(m_stall);
    end else if (word == WordRecirculations) begin
      value = 32'(m_recirc);
    end else if (word == WordLostWords) begin
      value = 32'(m_lost);
    end else if (word == WordMaxUpdateSlots) begin
      value = 32'(m_max_slots);
    end else if (word == WordLastUpdateSlots) begin
      value = 32'(m_last_slots);
    end else if (word >= WordCmdCount && word < WordCmdCount + NumStatus) begin
      value = 32'(m_cmd[word-WordCmdCount]);
    end else if (word >= WordParityCount && word < WordParityCount + NumMem) begin
      value = 32'(m_parity[word-WordParityCount]);
    end else if (word >= WordOccupancy && word < WordOccupancy + NumAlloc) begin
      value = occupancy[word-WordOccupancy];
    end else begin
      slverr = 1'b1;
    end
  endfunction

  task automatic model_reset();
    m_share = 8'h10;
    m_seed = 16'hFFFF;
    m_irq = '0;
    m_enable = '0;
    m_err_mem = '0;
    m_err_addr = '0;
    m_lookups = 0;
    m_stall = 0;
    m_recirc = 0;
    m_lost = 0;
    m_max_slots = 0;
    m_last_slots = 0;
    foreach (m_cmd[s]) m_cmd[s] = 0;
    foreach (m_parity[m]) m_parity[m] = 0;
    m_pready = 1'b0;
    m_rdata  = '0;
    m_slverr = 1'b0;
    e_lookup = 1'b0;
    e_stall  = 1'b0;
    e_recirc = 1'b0;
    foreach (e_parity[m]) e_parity[m] = 0;
    e_perr_valid = 1'b0;
    e_perr_mem = '0;
    e_perr_addr = '0;
    e_cpl = 1'b0;
    e_cpl_status = 0;
    e_lost = 1'b0;
    e_lost_words = 0;
    e_slots = 1'b0;
    e_slots_value = 0;
  endtask

  // one clock of the reference
  task automatic model_step();
    bit                       complete;
    bit                       load;
    bit                       write;
    int unsigned              word;
    bit          [      31:0] value;
    bit                       slverr;
    bit          [NumIrq-1:0] clear;
    bit          [NumIrq-1:0] set;
    int unsigned              slots_base;

    complete = psel && penable && m_pready;
    load = psel && !complete;
    write = complete && pwrite;
    word = int'(paddr) / 4;
    model_read(paddr, value, slverr);
    clear = (write && word == WordIrqStatus) ? pwdata[NumIrq-1:0] : '0;

    // counters take the events registered in the previous cycle
    if (write && word == WordLookups) m_lookups = 0;
    if (write && word == WordStallCycles) m_stall = 0;
    if (write && word == WordRecirculations) m_recirc = 0;
    if (write && (e_lookup || e_stall || e_recirc) &&
        (word == WordLookups || word == WordStallCycles || word == WordRecirculations)) begin
      seen_write_clear_with_event++;
    end
    m_lookups = saturate(m_lookups + 64'(e_lookup));
    m_stall = saturate(m_stall + 64'(e_stall));
    m_recirc = saturate(m_recirc + 64'(e_recirc));
    m_lost = saturate(m_lost + (e_lost ? 64'(e_lost_words) : 0));
    slots_base = (write && word == WordMaxUpdateSlots) ? 0 : m_max_slots;
    m_max_slots = (e_slots && e_slots_value > slots_base) ? e_slots_value : slots_base;
    if (e_slots) m_last_slots = e_slots_value;
    for (int s = 0; s < NumStatus; s++) begin
      if (write && word == WordCmdCount + s) m_cmd[s] = 0;
      m_cmd[s] = saturate(m_cmd[s] + 64'(e_cpl && e_cpl_status == s));
    end
    for (int m = 0; m < NumMem; m++) begin
      if (write && word == WordParityCount + m) m_parity[m] = 0;
      m_parity[m] = saturate(m_parity[m] + 64'(e_parity[m]));
      if (m_parity[m] == CounterMax && e_parity[m] != 0) seen_saturated++;
    end

    // interrupt status and first-error capture
    set[IrqLookupParity] = e_perr_valid;
    set[IrqCmdFailed] = e_cpl && (e_cpl_status != int'(StatusOk));
    set[IrqLostWords] = e_lost && (e_lost_words != 0);
    set[IrqUpdateParity] = (e_cpl && (e_cpl_status == int'(StatusParity))) || e_lost;
    if ((clear & set) != 0) seen_clear_with_set++;
    if (e_perr_valid && (!m_irq[IrqLookupParity] || clear[IrqLookupParity])) begin
      if (m_irq[IrqLookupParity]) seen_rearm_with_event++;
      m_err_mem  = e_perr_mem;
      m_err_addr = e_perr_addr;
    end
    m_irq = (m_irq & ~clear) | set;

    // control registers
    if (write && word == WordCtrl) m_share = pwdata[7:0];
    if (write && word == WordHashSeed) m_seed = pwdata[15:0];
    if (write && word == WordIrqEnable) m_enable = pwdata[NumIrq-1:0];

    // register this cycle's events
    e_lookup = lookup_accept;
    e_stall  = stall;
    e_recirc = recirc;
    foreach (e_parity[m]) e_parity[m] = 0;
    e_perr_valid = 1'b0;
    for (int k = 0; k < NumPerr; k++) begin
      if (perr[k].valid) begin
        e_parity[perr[k].mem]++;
        if (!e_perr_valid || perr[k].mem < e_perr_mem) begin
          e_perr_valid = 1'b1;
          e_perr_mem   = perr[k].mem;
          e_perr_addr  = perr[k].addr;
        end
      end
    end
    foreach (e_parity[m]) if (e_parity[m] > 1) seen_same_mem++;
    e_cpl = cpl_valid;
    e_cpl_status = int'(cpl_status);
    e_lost = lost_valid;
    e_lost_words = int'(lost_words);
    e_slots = slots_valid;
    e_slots_value = int'(slots);

    // no wait states; data and error are taken in the setup cycle
    m_pready = 1'b1;
    m_rdata = (load && !pwrite) ? value : '0;
    m_slverr = load && slverr;
  endtask

  // compare before the edge, then advance the reference
  task automatic check_outputs();
    if (pready !== m_pready) fail($sformatf("pready %b, expected %b", pready, m_pready));
    if (psel && penable && m_pready) begin
      if (pslverr !== m_slverr) begin
        fail($sformatf("pslverr %b at 0x%03h, expected %b", pslverr, paddr, m_slverr));
      end
      if (!pwrite) begin
        if (prdata !== m_rdata) begin
          fail($sformatf("read 0x%03h gave 0x%08h, expected 0x%08h", paddr, prdata, m_rdata));
        end
        checked_reads++;
      end
    end
    if (irq !== |(m_irq & m_enable))
      fail($sformatf("irq %b, expected %b", irq, |(m_irq & m_enable)));
    if (maint_share !== m_share) fail("maint_share_o differs from CTRL");
    if (hash_seed !== m_seed) fail("hash_seed_o differs from HASH_SEED");
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      if (monitor_on) check_outputs();
      model_step();
    end
  end

  // event sources; directed checks drive them while events_on is low
  always @(negedge clk) begin
    if (events_on) begin
      lookup_accept <= urandom_chance(density);
      stall <= urandom_chance(density / 2);
      recirc <= urandom_chance(density / 4);
      for (int k = 0; k < NumPerr; k++) begin
        perr[k].valid <= urandom_chance(perr_density);
        perr[k].mem <= urandom_chance(
            60
        ) ? mem_id_t'($urandom_range(
            2
        )) : mem_id_t'($urandom_range(
            NumMem - 1
        ));
        perr[k].addr <= ptr_t'($urandom);
      end
      cpl_valid <= urandom_chance(density / 4);
      cpl_status <= status_e'($urandom_range(NumStatus - 1));
      lost_valid <= urandom_chance(density / 8);
      lost_words <= urandom_chance(20) ? 16'hFFFF : 16'($urandom_range(40));
      slots_valid <= urandom_chance(density / 4);
      slots <= urandom_chance(10) ? 16'($urandom) : 16'($urandom_range(140));
      if (urandom_chance(3)) sweep_done <= !sweep_done;
      if (urandom_chance(3)) engine_busy <= !engine_busy;
      if (urandom_chance(5)) occupancy[$urandom_range(NumAlloc-1)] <= $urandom;
    end
  end

  task automatic zero_events();
    lookup_accept <= 1'b0;
    stall <= 1'b0;
    recirc <= 1'b0;
    for (int k = 0; k < NumPerr; k++) perr[k] <= '0;
    cpl_valid <= 1'b0;
    cpl_status <= StatusOk;
    lost_valid <= 1'b0;
    lost_words <= '0;
    slots_valid <= 1'b0;
    slots <= '0;
  endtask

  // apb master
  task automatic apb_idle();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 12'($urandom);
    pwdata = $urandom;
  endtask

  // setup phase now, access phase from the next cycle until ready
  task automatic apb_begin(input bit write, input logic [11:0] addr, input logic [31:0] data);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
  endtask

  task automatic apb_finish();
    @(negedge clk);
    penable = 1'b1;
    while (!pready) @(negedge clk);
    @(negedge clk);
    apb_idle();
  endtask

  task automatic apb_transfer(input bit write, input logic [11:0] addr, input logic [31:0] data);
    apb_begin(write, addr, data);
    apb_finish();
  endtask

  task automatic apb_read(input logic [11:0] addr);
    apb_transfer(1'b0, addr, $urandom);
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    apb_transfer(1'b1, addr, data);
  endtask

  // expected value right now, for checks that do not go through the monitor
  function automatic bit [31:0] model_value(input int unsigned word);
    bit [31:0] value;
    bit slverr;
    model_read(12'(word * 4), value, slverr);
    return slverr ? '0 : value;
  endfunction

  task automatic quiet(input int unsigned cycles);
    events_on = 1'b0;
    @(negedge clk);
    zero_events();
    repeat (cycles) @(negedge clk);
  endtask

  task automatic reset_cycle(input int unsigned cycles);
    apb_idle();
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // reset values, checked against the register map literally as well as through the model
  task automatic check_reset_values();
    bit [31:0] expected[int unsigned];
    expected[WordId] = IdValue;
    expected[WordCtrl] = 32'h10;
    expected[WordHashSeed] = 32'hFFFF;
    expected[WordIrqStatus] = 0;
    expected[WordIrqEnable] = 0;
    expected[WordErrMem] = 0;
    expected[WordErrAddr] = 0;
    expected[WordLookups] = 0;
    expected[WordStallCycles] = 0;
    expected[WordRecirculations] = 0;
    expected[WordLostWords] = 0;
    expected[WordMaxUpdateSlots] = 0;
    expected[WordLastUpdateSlots] = 0;
    for (int s = 0; s < NumStatus; s++) expected[WordCmdCount+s] = 0;
    for (int m = 0; m < NumMem; m++) expected[WordParityCount+m] = 0;
    foreach (expected[word]) begin
      if (model_value(word) != expected[word]) begin
        fail($sformatf("reference reset value of word 0x%03h is wrong", word * 4));
      end
      apb_read(12'(word * 4));
    end
    if (maint_share !== 8'h10 || hash_seed !== 16'hFFFF) fail("control outputs after reset");
  endtask

  // every word address, read, written with ones, read again, written with zeros
  task automatic sweep_map();
    for (int unsigned word = 0; word < NumWords; word++) begin
      apb_read(12'(word * 4));
      apb_write(12'(word * 4), '1);
      apb_read(12'(word * 4));
      apb_write(12'(word * 4), '0);
      apb_read(12'(word * 4));
    end
    for (int unsigned offset = 1; offset < 4; offset++) begin
      apb_read(12'(WordId * 4 + offset));
      apb_write(12'(WordCtrl * 4 + offset), '1);
      apb_read(12'(WordCtrl * 4));
    end
  endtask

  // first-error capture and its re-arm
  task automatic inject_perr(input int unsigned source, input mem_id_t mem, input ptr_t addr);
    @(negedge clk);
    perr[source].valid <= 1'b1;
    perr[source].mem   <= mem;
    perr[source].addr  <= addr;
    @(negedge clk);
    perr[source].valid <= 1'b0;
  endtask

  task automatic check_capture();
    quiet(4);
    apb_write(12'(WordIrqStatus * 4), '1);
    apb_write(12'(WordIrqEnable * 4), 32'h1);
    inject_perr(3, 7'd22, 19'h12345);
    repeat (3) @(negedge clk);
    if (!irq) fail("no interrupt after a lookup parity error");
    apb_read(12'(WordErrMem * 4));
    apb_read(12'(WordErrAddr * 4));
    if (model_value(
            WordErrMem
        ) != {1'b1, 24'b0, 7'd22} || model_value(
            WordErrAddr
        ) != 32'h12345) begin
      fail("reference missed the first parity error");
    end
    inject_perr(9, 7'd5, 19'h00042);
    repeat (3) @(negedge clk);
    apb_read(12'(WordErrMem * 4));
    apb_read(12'(WordErrAddr * 4));
    apb_write(12'(WordIrqStatus * 4), 32'h1);
    if (irq) fail("interrupt still raised after its status was cleared");
    apb_read(12'(WordErrMem * 4));
    apb_read(12'(WordErrAddr * 4));
    inject_perr(0, 7'd76, 19'h7FFFF);
    repeat (3) @(negedge clk);
    apb_read(12'(WordErrMem * 4));
    apb_read(12'(WordErrAddr * 4));

    // clear and new error in the same cycle: the new error is captured; events are
    // registered before they count, so they arrive with the setup phase
    apb_begin(1'b1, 12'(WordIrqStatus * 4), 32'h1);
    perr[1].valid <= 1'b1;
    perr[1].mem   <= 7'd30;
    perr[1].addr  <= 19'h00abc;
    perr[2].valid <= 1'b1;
    perr[2].mem   <= 7'd31;
    perr[2].addr  <= 19'h00def;
    fork
      apb_finish();
      begin
        @(negedge clk);
        perr[1].valid <= 1'b0;
        perr[2].valid <= 1'b0;
      end
    join
    repeat (2) @(negedge clk);
    apb_read(12'(WordErrMem * 4));
    apb_read(12'(WordErrAddr * 4));
    apb_read(12'(WordParityCount * 4 + 30 * 4));
    apb_write(12'(WordIrqEnable * 4), 32'h0);
  endtask

  // clearing writes whose cycle also counts an event
  task automatic clear_with_events();
    int unsigned words[$];
    quiet(2);
    words = '{
        WordLookups,
        WordStallCycles,
        WordRecirculations,
        WordMaxUpdateSlots,
        WordCmdCount + int'(StatusNoMemory),
        WordParityCount + 2
    };
    foreach (words[n]) begin
      slots_valid <= 1'b1;
      slots <= 16'd900;
      @(negedge clk);
      slots_valid <= 1'b0;
      apb_begin(1'b1, 12'(words[n] * 4), $urandom);
      lookup_accept <= 1'b1;
      stall <= 1'b1;
      recirc <= 1'b1;
      slots_valid <= 1'b1;
      slots <= 16'd17;
      cpl_valid <= 1'b1;
      cpl_status <= StatusNoMemory;
      perr[4] <= '{valid: 1'b1, mem: 7'd2, addr: 19'h1};
      perr[5] <= '{valid: 1'b1, mem: 7'd2, addr: 19'h2};
      fork
        apb_finish();
        begin
          @(negedge clk);
          zero_events();
        end
      join
      apb_read(12'(words[n] * 4));
      if (model_value(words[n]) == 0) fail("reference dropped the event of a clearing write");
    end
  endtask

  // saturation through counters preloaded close to the top
  task automatic preload(input int unsigned word, input longint unsigned value);
    if (word == WordLookups) begin
      u_dut.lookups_q = 32'(value);
      m_lookups = value;
    end else if (word == WordStallCycles) begin
      u_dut.stall_cycles_q = 32'(value);
      m_stall = value;
    end else if (word == WordRecirculations) begin
      u_dut.recirculations_q = 32'(value);
      m_recirc = value;
    end else if (word == WordLostWords) begin
      u_dut.lost_count_q = 32'(value);
      m_lost = value;
    end else if (word >= WordCmdCount && word < WordCmdCount + NumStatus) begin
      u_dut.cmd_count_q[word-WordCmdCount] = 32'(value);
      m_cmd[word-WordCmdCount] = value;
    end else begin
      u_dut.parity_count_q[word-WordParityCount] = 32'(value);
      m_parity[word-WordParityCount] = value;
    end
  endtask

  task automatic check_saturation();
    quiet(4);
    preload(WordLookups, CounterMax - 2);
    preload(WordStallCycles, CounterMax);
    preload(WordRecirculations, CounterMax - 1);
    preload(WordLostWords, CounterMax - 64'hFFFF);
    for (int s = 0; s < NumStatus; s++) preload(WordCmdCount + s, CounterMax - 1);
    for (int m = 0; m < 3; m++) preload(WordParityCount + m, CounterMax - 2);
    preload(WordParityCount + 40, CounterMax - 1);

    // several sources hit one memory in one cycle
    @(negedge clk);
    for (int k = 0; k < NumPerr; k++) begin
      perr[k].valid <= (k < 5);
      perr[k].mem   <= (k < 5) ? 7'd40 : 7'd0;
    end
    lookup_accept <= 1'b1;
    stall <= 1'b1;
    recirc <= 1'b1;
    lost_valid <= 1'b1;
    lost_words <= 16'hFFFF;
    @(negedge clk);
    for (int k = 0; k < NumPerr; k++) perr[k].valid <= 1'b0;
    lost_valid <= 1'b1;
    lost_words <= 16'h0001;
    @(negedge clk);
    lost_valid <= 1'b0;
    lookup_accept <= 1'b0;
    stall <= 1'b0;
    recirc <= 1'b0;
    repeat (2) @(negedge clk);
    if (m_lookups != CounterMax || m_parity[40] != CounterMax || m_lost != CounterMax) begin
      fail("reference did not saturate");
    end
    apb_read(12'(WordLookups * 4));
    apb_read(12'(WordStallCycles * 4));
    apb_read(12'(WordRecirculations * 4));
    apb_read(12'(WordLostWords * 4));
    apb_read(12'(WordParityCount * 4 + 40 * 4));

    // random traffic on top of saturated counters, then clear them
    density = 60;
    perr_density = 30;
    events_on = 1'b1;
    repeat (50) @(negedge clk);
    for (int s = 0; s < NumStatus; s++) apb_read(12'((WordCmdCount + s) * 4));
    for (int m = 0; m < 3; m++) apb_read(12'((WordParityCount + m) * 4));
    apb_write(12'(WordLookups * 4), 0);
    apb_write(12'(WordParityCount * 4 + 40 * 4), 0);
    apb_read(12'(WordLookups * 4));
    apb_read(12'(WordParityCount * 4 + 40 * 4));
    apb_write(12'(WordLostWords * 4), 0);
    apb_read(12'(WordLostWords * 4));
    events_on = 1'b0;
  endtask

  // random accesses against random events
  task automatic random_traffic(input int unsigned accesses);
    for (int unsigned n = 0; n < accesses; n++) begin
      int unsigned word;
      int unsigned pick;
      pick = $urandom_range(99);
      if (pick < 15) word = $urandom_range(WordLastUpdateSlots);
      else if (pick < 30) word = WordIrqStatus;
      else if (pick < 45) word = WordErrMem + $urandom_range(1);
      else if (pick < 60) word = WordCmdCount + $urandom_range(NumStatus - 1);
      else if (pick < 80)
        word = WordParityCount + (urandom_chance(50) ? $urandom_range(2) : $urandom_range(NumMem - 1));
      else if (pick < 90) word = WordOccupancy + $urandom_range(NumAlloc - 1);
      else word = $urandom_range(NumWords - 1);
      if (urandom_chance(10)) begin
        density = $urandom_range(100);
        perr_density = urandom_chance(50) ? $urandom_range(3) : $urandom_range(40);
      end
      if (urandom_chance(30)) begin
        apb_write(12'(word * 4), urandom_chance(50) ? $urandom : 32'(1 << $urandom_range(NumIrq - 1)));
      end else begin
        apb_read(12'(word * 4));
      end
      repeat ($urandom_range(2)) @(negedge clk);
    end
  endtask

  `include "pnj_unit_clock.svh"

  pnj_unit_watchdog #(.Cycles(WatchdogCycles)) u_watchdog ();

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    seed = run_seed();
    void'($urandom(seed));
    cycle = 0;
    checked_reads = 0;
    monitor_on = 1'b0;
    cycle = 0;
    errors = 0;
    events_on = 1'b0;
    density = 0;
    perr_density = 0;
    sweep_done  <= 1'b0;
    engine_busy <= 1'b0;
    for (int a = 0; a < NumAlloc; a++) occupancy[a] <= $urandom;
    zero_events();
    apb_idle();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    monitor_on = 1'b1;

    // an access in the first cycle after reset
    rst_n = 1'b1;
    apb_read(12'(WordId * 4));
    check_reset_values();
    sweep_map();
    check_capture();
    clear_with_events();
    check_saturation();

    events_on = 1'b1;
    density = 50;
    perr_density = 5;
    random_traffic(RandomAccesses / 2);

    // reset in mid-traffic, with the access phase in the first cycle after it, where ready is
    // still low
    for (int n = 0; n < 4; n++) begin
      fork
        random_traffic(RandomAccesses);
        begin
          repeat ($urandom_range(200, 1000)) @(negedge clk);
          repeat (urandom_chance(50) ? $urandom_range(1, 4) : $urandom_range(6, 9)) #1;
        end
      join_any
      disable fork;
      apb_idle();
      rst_n = 1'b0;
      @(negedge clk);
      apb_begin(1'b0, urandom_chance(50) ? 12'(WordId * 4) : 12'(WordLookups * 4), '0);
      @(negedge clk);
      rst_n = 1'b1;
      penable = 1'b1;
      events_on = 1'b0;
      zero_events();
      if (pready) fail("ready in the first cycle after reset");
      @(negedge clk);
      if (!pready) fail("no ready in the second cycle after reset");
      @(negedge clk);
      apb_idle();
      check_reset_values();
      events_on = 1'b1;
      random_traffic(200);
    end

    quiet(4);
    $display(
        "seed %0d: %0d reads checked in %0d cycles; clear with set %0d, re-arm with event %0d,",
        seed, checked_reads, cycle, seen_clear_with_set, seen_rearm_with_event);
    $display("same-memory events %0d, saturated adds %0d, clears with events %0d", seen_same_mem,
             seen_saturated, seen_write_clear_with_event);
    if (checked_reads < 5000) fail("too few reads checked");
    if (seen_clear_with_set == 0 || seen_rearm_with_event == 0 || seen_same_mem == 0 ||
        seen_saturated == 0 || seen_write_clear_with_event == 0) begin
      fail("a coincidence was never exercised");
    end
    finish_test("");
  end

endmodule
