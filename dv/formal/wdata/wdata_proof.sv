module wdata_proof
  import pnj_pkg::*;
(
    input logic            clk_i,
    input logic [1:0]      req_valid_i,
    input logic [1:0]      req_fifo_i,
    input logic [1:0]      req_result_i,
    input logic [1:0][7:0] req_ident_i,
    input logic            maint_ready_i,
    input logic            advance_i
);

  localparam int unsigned NumReq = 2;
  localparam int unsigned FifoDepth = 2;
  localparam int unsigned ResultFifoDepth = 3;
  localparam int unsigned QueueDepth = 4;
  localparam mem_id_t Mems[2] = '{MemRoot, MemResult};

  typedef logic [7:0] word_t;

  logic                                     rst_ni;
  logic        [NumReq-1:0]                 req_ready;
  maint_op_t   [NumReq-1:0]                 req_op;
  key_t        [NumReq-1:0]                 req_key;
  logic        [NumReq-1:0][WdataWidth-1:0] req_wdata;
  mtag_t                                    issued_mtag;
  logic        [       1:0]                 rider_take;
  logic                                     maint_valid;
  maint_op_t                                maint_op;
  key_t                                     maint_key;
  wdata_push_t                              wdata;
  logic        [NumMem-1:0]                 wdata_pop_q;
  logic                                     slots_valid;
  logic        [      15:0]                 slots;

  logic        [       3:0]                 cycle_q = '0;
  logic        [NumReq-1:0]                 held_q;
  maint_op_t   [NumReq-1:0]                 held_op_q;
  maint_op_t                                queue_q       [QueueDepth];
  logic        [       2:0]                 queue_count_q;
  logic        [       1:0]                 queue_read_q;
  logic        [       1:0]                 queue_write_q;
  logic                                     take;
  logic                                     advance;
  maint_op_t                                head;
  logic        [       1:0]                 push;
  logic        [       1:0]                 push_ready;
  logic        [       1:0]                 pop;
  logic        [       1:0]                 pop_valid;
  word_t       [       1:0]                 pop_data;

  pnj_update_slots #(
      .NumReq         (NumReq),
      .FifoDepth      (FifoDepth),
      .ResultFifoDepth(ResultFifoDepth),
      .Carrier        (0),
      .Rider          (1)
  ) dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (req_valid_i),
      .req_ready_o  (req_ready),
      .req_op_i     (req_op),
      .req_key_i    (req_key),
      .req_wdata_i  (req_wdata),
      .issued_mtag_o(issued_mtag),
      .rider_valid_i('0),
      .rider_mem_i  ('0),
      .rider_addr_i ('0),
      .rider_take_o (rider_take),
      .maint_valid_o(maint_valid),
      .maint_ready_i(maint_ready_i),
      .maint_op_o   (maint_op),
      .maint_key_o  (maint_key),
      .wdata_o      (wdata),
      .wdata_pop_i  (wdata_pop_q),
      .cmd_start_i  (1'b0),
      .cmd_done_i   (1'b0),
      .slots_valid_o(slots_valid),
      .slots_o      (slots)
  );

  // reset in the first cycle only
  assign rst_ni = cycle_q != '0;
  always_ff @(posedge clk_i) begin
    if (cycle_q != '1) cycle_q <= cycle_q + 1'b1;
  end

  // each requester writes one of two memories from the fifo or the copy register, with its
  // number in the address and in the data
  always_comb begin
    for (int r = 0; r < NumReq; r++) begin
      req_op[r] = '0;
      req_op[r].wr_en = 1'b1;
      req_op[r].wr_src = req_fifo_i[r] ? WsrcFifo : WsrcCopyLast;
      req_op[r].wr_mem = Mems[req_result_i[r]];
      req_op[r].wr_addr = ptr_t'(req_ident_i[r]);
      req_key[r] = '0;
      req_wdata[r] = WdataWidth'(req_ident_i[r]);
      assume (!(held_q[r] && !(req_valid_i[r] && req_op[r] == held_op_q[r])));
    end
  end

  always_ff @(posedge clk_i) begin
    held_q <= rst_ni ? req_valid_i & ~req_ready : '0;
    held_op_q <= req_op;
  end

  // slots taken by the scheduler reach their memory in order after any number of cycles
  assign take = maint_valid && maint_ready_i;
  assign advance = advance_i && queue_count_q != '0;
  assign head = queue_q[queue_read_q];

  always_comb begin
    assume (!(maint_ready_i && queue_count_q == 3'(QueueDepth)));
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      queue_count_q <= '0;
      queue_read_q  <= '0;
      queue_write_q <= '0;
      wdata_pop_q   <= '0;
    end else begin
      if (take) begin
        queue_q[queue_write_q] <= maint_op;
        queue_write_q <= queue_write_q + 1'b1;
      end
      if (advance) queue_read_q <= queue_read_q + 1'b1;
      queue_count_q <= queue_count_q + 3'(take) - 3'(advance);
      wdata_pop_q <= '0;
      wdata_pop_q[Mems[0]] <= pop[0];
      wdata_pop_q[Mems[1]] <= pop[1];
    end
  end

  // the write-data fifo of each memory, popped by a write slot that takes its word from it
  for (genvar m = 0; m < 2; m++) begin : gen_mem
    assign push[m] = wdata.valid && wdata.mem == Mems[m];
    assign pop[m]  = advance && head.wr_en && head.wr_src == WsrcFifo && head.wr_mem == Mems[m];

    pnj_fifo #(
        .Depth        (m == 0 ? FifoDepth : ResultFifoDepth),
        .T            (word_t),
        .CreditChecked(1'b1)
    ) u_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(push[m]),
        .push_ready_o(push_ready[m]),
        .push_data_i (word_t'(wdata.data)),
        .pop_valid_o (pop_valid[m]),
        .pop_ready_i (pop[m]),
        .pop_data_o  (pop_data[m]),
        .count_o     ()
    );

    // never pushed full, never popped empty, and the word is the one of its slot
    always_comb begin
      if (rst_ni) begin
        assert (!push[m] || push_ready[m]);
        assert (!pop[m] || pop_valid[m]);
`ifdef DATA
        assert (!pop[m] || pop_data[m] == word_t'(head.wr_addr));
`endif
      end
    end
  end

endmodule
