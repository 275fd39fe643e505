`include "pnj_assert.svh"

module pnj_update_host_slot
  import pnj_pkg::*;
  import pnj_host_pkg::*;
  import pnj_update_host_pkg::*;
#(
    parameter bit Reduced = 1'b0,
    localparam int unsigned Buckets = host_buckets(Reduced),
    localparam int unsigned IndexWidth = $clog2(Buckets)
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  state_e                                        state_i,
    input  read_t                                         probe_i,
    input  logic         [   NumWays-1:0][IndexWidth-1:0] home_i,
    input  level_t                                        reread_i,
    input  level_t                                        path_reads_i,
    input  cand_t                                         reread_cand_i,
    input  ptr_t                                          reread_addr_i,
    input  logic                                          search_issue_i,
    input  cand_t                                         search_cand_i,
    input  logic                                          search_way_i,
    input  logic         [IndexWidth-1:0]                 search_bucket_i,
    input  step_t                                         step_i,
    input  step_t                                         plan_count_i,
    input  write_t       [ MaxWrites-1:0]                 plan_i,
    input  host_bucket_t [  NumWords-1:0]                 words_i,
    output logic                                          out_free_o,
    output logic                                          out_fire_o,
    output logic                                          out_load_o,
    output logic                                          out_valid_o,
    output logic         [  NumReads-1:0]                 pending_set_o,
    output logic                                          req_valid_o,
    input  logic                                          req_ready_i,
    output maint_op_t                                     req_op_o,
    output logic         [WdataWidth-1:0]                 req_wdata_o
);

  localparam ptr_t StashBase = ptr_t'(Buckets);

  logic         out_valid_q;
  logic         out_read_q;
  read_t        out_index_q;
  mem_id_t      out_rd_mem_q;
  ptr_t         out_rd_addr_q;
  logic         out_wr_en_q;
  mem_id_t      out_wr_mem_q;
  ptr_t         out_wr_addr_q;
  host_bucket_t out_wdata_q;
  logic         load_read;
  read_t        load_index;
  logic         load_way;
  ptr_t         load_addr;
  write_t       step_write;
  host_bucket_t step_word;

  assign out_free_o = !out_valid_q || req_ready_i;
  assign out_fire_o = out_valid_q && req_ready_i;

  always_comb begin
    step_write = plan_i[0];
    for (int unsigned k = 1; k < MaxWrites; k++) begin
      if (step_i == step_t'(k)) begin
        step_write = plan_i[k];
      end
    end
    step_word = '0;
    for (int unsigned w = 0; w < NumWords; w++) begin
      if (step_write.word == word_t'(w)) begin
        step_word = words_i[w];
      end
    end
  end

  always_comb begin
    out_load_o = 1'b0;
    load_read  = 1'b1;
    load_index = '0;
    load_way   = 1'b0;
    load_addr  = '0;
    case (state_i)
      StProbe: begin
        out_load_o = out_free_o && (probe_i < read_t'(NumProbes));
        load_index = probe_i;
        load_way   = (probe_i == read_t'(1));
        load_addr  = (probe_i == read_t'(ProbeStash)) ? StashBase : ptr_t'(home_i[load_way]);
      end
      StReread: begin
        out_load_o = out_free_o && (reread_i < path_reads_i);
        load_index = read_t'(reread_cand_i) + read_t'(NumProbes);
        load_way   = CandWays[reread_cand_i];
        load_addr  = reread_addr_i;
      end
      StSearch: begin
        out_load_o = search_issue_i;
        load_index = read_t'(search_cand_i) + read_t'(NumProbes);
        load_way   = search_way_i;
        load_addr  = ptr_t'(search_bucket_i);
      end
      StWrite: begin
        out_load_o = out_free_o && (step_i < plan_count_i);
        load_read  = 1'b0;
        load_way   = step_write.way;
        load_addr  = step_write.addr;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_free_o) begin
      out_valid_q <= out_load_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load_o) begin
      out_read_q <= load_read;
      out_index_q <= load_index;
      out_rd_mem_q <= '0;
      out_rd_addr_q <= '0;
      out_wr_en_q <= !load_read;
      out_wr_mem_q <= '0;
      out_wr_addr_q <= '0;
      if (load_read) begin
        out_rd_mem_q  <= way_mem(load_way);
        out_rd_addr_q <= load_addr;
      end else begin
        out_wr_mem_q  <= way_mem(load_way);
        out_wr_addr_q <= load_addr;
      end
    end
    if (out_load_o && !load_read) begin
      out_wdata_q <= step_word;
    end
  end

  assign out_valid_o = out_valid_q;
  assign req_valid_o = out_valid_q;
  // the slot issuer fills in the tag
  always_comb begin
    req_op_o = '0;
    req_op_o.rd_en = out_read_q;
    req_op_o.rd_mem = out_rd_mem_q;
    req_op_o.rd_addr = out_rd_addr_q;
    req_op_o.wr_en = out_wr_en_q;
    req_op_o.wr_mem = out_wr_mem_q;
    req_op_o.wr_addr = out_wr_addr_q;
    req_op_o.wr_src = WsrcFifo;
  end

  assign req_wdata_o = WdataWidth'(out_wdata_q);

  always_comb begin
    pending_set_o = '0;
    pending_set_o[out_index_q] = out_fire_o && out_read_q;
  end

  `PNJ_ASSERT(one_access_a, req_valid_o |-> req_op_o.rd_en != req_op_o.wr_en)

endmodule
