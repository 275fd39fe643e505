module pnj_unit_slots
  import pnj_pkg::*;
#(
    parameter int unsigned Requester = 0,
    // the unit's write-data pops, from memory PopBase up
    parameter int unsigned PopBase   = 0,
    parameter int unsigned NumPops   = 1,
    // the return port of the unit
    parameter int unsigned RetPort   = 0
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // updater
    input  logic                               req_valid_i,
    output logic                               req_ready_o,
    input  maint_op_t                          req_op_i,
    input  key_t                               req_key_i,
    input  logic              [WdataWidth-1:0] req_wdata_i,
    output mtag_t                              issued_mtag_o,
    input  logic                               cmd_start_i,
    input  logic                               cmd_done_i,
    output logic                               slots_valid_o,
    output logic              [          15:0] slots_o,
    output mret_t             [    NumRet-1:0] ret_o,
    // memory unit
    output logic                               maint_valid_o,
    input  logic                               maint_ready_i,
    output maint_op_t                          maint_op_o,
    output key_t                               maint_key_o,
    output wdata_push_t                        wdata_o,
    input  logic              [   NumPops-1:0] pop_i,
    input  mret_t                              ret_i
);

  logic      [NumRequesters-1:0]                 req_valid;
  logic      [NumRequesters-1:0]                 req_ready;
  maint_op_t [NumRequesters-1:0]                 req_op;
  key_t      [NumRequesters-1:0]                 req_key;
  logic      [NumRequesters-1:0][WdataWidth-1:0] req_wdata;
  logic      [       NumMem-1:0]                 wdata_pop;

  // the other requesters stay quiet
  for (genvar r = 0; r < NumRequesters; r++) begin : gen_req
    if (r == Requester) begin : gen_on
      assign req_valid[r] = req_valid_i;
      assign req_op[r]    = req_op_i;
      assign req_key[r]   = req_key_i;
      assign req_wdata[r] = req_wdata_i;
    end else begin : gen_off
      assign req_valid[r] = 1'b0;
      assign req_op[r]    = '0;
      assign req_key[r]   = '0;
      assign req_wdata[r] = '0;
    end
  end

  assign req_ready_o = req_ready[Requester];

  pnj_update_slots #(
      .NumReq(NumRequesters)
  ) u_slots (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (req_valid),
      .req_ready_o  (req_ready),
      .req_op_i     (req_op),
      .req_key_i    (req_key),
      .req_wdata_i  (req_wdata),
      .issued_mtag_o(issued_mtag_o),
      .maint_valid_o(maint_valid_o),
      .maint_ready_i(maint_ready_i),
      .maint_op_o   (maint_op_o),
      .maint_key_o  (maint_key_o),
      .wdata_o      (wdata_o),
      .wdata_pop_i  (wdata_pop),
      .cmd_start_i  (cmd_start_i),
      .cmd_done_i   (cmd_done_i),
      .slots_valid_o(slots_valid_o),
      .slots_o      (slots_o)
  );

  always_comb begin
    wdata_pop = '0;
    wdata_pop[PopBase+:NumPops] = pop_i;
    for (int unsigned r = 0; r < NumRet; r++) ret_o[r] = (r == RetPort) ? ret_i : '0;
  end

endmodule
