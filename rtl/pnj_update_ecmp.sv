`include "pnj_assert.svh"

module pnj_update_ecmp
  import pnj_pkg::*;
#(
    parameter int unsigned Requester = ReqEcmp
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        ecmp_valid_i,
    output logic                        ecmp_ready_o,
    input  ecmp_cmd_t                   ecmp_i,
    output logic                        ecmp_done_o,
    output status_e                     ecmp_status_o,
    output logic       [           7:0] ecmp_detail_o,
    output logic                        req_valid_o,
    input  logic                        req_ready_i,
    output maint_op_t                   req_op_o,
    output key_t                        req_key_o,
    output logic       [WdataWidth-1:0] req_wdata_o,
    input  mtag_t                       issued_mtag_i,
    input  mret_t      [    NumRet-1:0] ret_i,
    output logic                        alloc_valid_o,
    input  logic                        alloc_ready_i,
    output alloc_req_t                  alloc_o,
    input  logic                        alloc_rsp_valid_i,
    input  alloc_rsp_t                  alloc_rsp_i,
    output logic                        free_valid_o,
    input  logic                        free_ready_i,
    output free_req_t                   free_o,
    output logic                        cmd_start_o,
    output logic                        cmd_commit_o,
    output mtag_t                       commit_mtag_o,
    output logic                        cmd_abort_o,
    input  logic                        alloc_busy_i
);

  localparam int unsigned PairWidth = 2 * NextHopWidth;
  localparam int unsigned MaxWords = MaxMembers / 2;
  localparam int unsigned WordCountWidth = $clog2(MaxWords + 1);

  typedef logic [MemberCountWidth-1:0] count_t;
  typedef logic [WordCountWidth-1:0] words_t;
  typedef logic [MaxMembers-1:0][NextHopWidth-1:0] members_t;

  typedef enum logic [3:0] {
    StIdle,
    StStart,
    StRead,
    StReadWait,
    StFree,
    StAlloc,
    StAllocWait,
    StMembers,
    StCommit,
    StCommitWait,
    StAbort,
    StDone
  } state_e;

  // member words of a count, an odd count leaving the last odd half at 0
  function automatic words_t words_of(input count_t count);
    return words_t'((count + count_t'(1)) >> 1);
  endfunction

  state_e                        state_q;
  logic         [GroupWidth-1:0] group_q;
  count_t                        count_q;
  members_t                      members_q;
  group_entry_t                  old_q;
  ptr_t                          base_q;
  ptr_t                          write_addr_q;
  words_t                        words_left_q;
  status_e                       status_q;
  mem_id_t                       detail_q;
  logic                          read_pending_q;
  logic                          commit_q;
  mtag_t                         commit_mtag_q;
  ptr_t                          block_end;
  logic                          member_offered;

  // returns
  mret_t                         ret;
  logic                          ret_mine;
  group_entry_t                  ret_group;
  logic                          unused_ret;

  // slot output register
  logic                          out_valid_q;
  logic                          out_rd_en_q;
  mem_id_t                       out_rd_mem_q;
  logic         [GroupWidth-1:0] out_rd_addr_q;
  logic                          out_wr_en_q;
  mem_id_t                       out_wr_mem_q;
  ptr_t                          out_wr_addr_q;
  logic         [ PairWidth-1:0] out_wdata_q;
  logic                          out_free;
  logic                          out_fire;
  logic                          load_read;
  logic                          load_member;
  logic                          load_commit;
  logic                          out_commit;
  group_entry_t                  new_group;

  // command
  assign ecmp_ready_o = (state_q == StIdle);
  assign new_group = '{
          valid: (count_q != '0),
          count: count_q,
          base: (count_q != '0) ? member_ptr_t'(base_q << 1) : '0
      };

  // the group read is the only read, so the requester field alone marks its return
  assign ret = ret_i[RetNexthop];
  assign ret_mine = ret.valid && (mtag_requester(ret.mtag) == RequesterWidth'(Requester));
  assign ret_group = group_entry_t'(ret.data[GroupWordWidth-1:0]);
  assign unused_ret = ^{ret.data[RetDataWidth-1:GroupWordWidth], ret.addr, ret.walk, ret.pass2,
                        ret.fmt, ret_i};

  // the member RAM's reserve is never drawn in the way that the result RAM's is
  logic unused_drawn;
  assign unused_drawn = alloc_rsp_i.drawn;

  // slot output register
  assign out_free = !out_valid_q || req_ready_i;
  assign out_fire = out_valid_q && req_ready_i;
  assign load_read = (state_q == StRead) && out_free;
  assign load_member = (state_q == StMembers) && out_free && (words_left_q != '0);
  assign load_commit = (state_q == StCommit) && out_free;
  assign out_commit = out_wr_en_q && (out_wr_mem_q == MemGroup);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= load_read || load_member || load_commit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_read) begin
      out_rd_en_q   <= 1'b1;
      out_rd_mem_q  <= MemGroup;
      out_rd_addr_q <= group_q;
      out_wr_en_q   <= 1'b0;
      out_wr_mem_q  <= MemNone;
      out_wr_addr_q <= '0;
    end
    if (load_member) begin
      out_rd_en_q   <= 1'b0;
      out_rd_mem_q  <= MemNone;
      out_rd_addr_q <= '0;
      out_wr_en_q   <= 1'b1;
      out_wr_mem_q  <= MemMember;
      out_wr_addr_q <= write_addr_q;
      out_wdata_q   <= {members_q[1], members_q[0]};
    end
    if (load_commit) begin
      out_rd_en_q   <= 1'b0;
      out_rd_mem_q  <= MemNone;
      out_rd_addr_q <= '0;
      out_wr_en_q   <= 1'b1;
      out_wr_mem_q  <= MemGroup;
      out_wr_addr_q <= ptr_t'(group_q);
      out_wdata_q   <= PairWidth'(new_group);
    end
  end

  // the slot issuer fills in the tag
  always_comb begin
    req_op_o = '0;
    req_op_o.rd_en = out_rd_en_q;
    req_op_o.rd_mem = out_rd_mem_q;
    req_op_o.rd_addr = ptr_t'(out_rd_addr_q);
    req_op_o.wr_en = out_wr_en_q;
    req_op_o.wr_mem = out_wr_mem_q;
    req_op_o.wr_addr = out_wr_addr_q;
    req_op_o.wr_src = WsrcFifo;
  end

  assign req_valid_o = out_valid_q;
  assign req_key_o = '0;
  assign req_wdata_o = WdataWidth'(out_wdata_q);

  // the old block is freed before the new one is taken, so that the reserve counts it
  assign free_valid_o = (state_q == StFree) && old_q.valid && (old_q.count != '0);
  assign free_o = '{
          mem: alloc_id_t'(AllocMember),
          addr: ptr_t'(old_q.base[MemberPtrWidth-1:1]),
          size: size_t'(words_of(old_q.count))
      };
  assign alloc_valid_o = (state_q == StAlloc);
  assign alloc_o = '{
          mem: alloc_id_t'(AllocMember),
          size: size_t'(words_of(count_q)),
          route_delete: 1'b0
      };

  // sequencing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      status_q <= StatusOk;
      detail_q <= '0;
      read_pending_q <= 1'b0;
      commit_q <= 1'b0;
      commit_mtag_q <= '0;
      words_left_q <= '0;
    end else begin
      commit_q <= out_fire && out_commit;
      if (out_fire && out_commit) begin
        commit_mtag_q <= issued_mtag_i;
      end
      if (out_fire && out_rd_en_q) begin
        read_pending_q <= 1'b1;
      end else if (ret_mine) begin
        read_pending_q <= 1'b0;
      end
      if (load_member) begin
        words_left_q <= words_left_q - words_t'(1);
      end

      case (state_q)
        StIdle: begin
          if (ecmp_valid_i) begin
            status_q <= StatusOk;
            detail_q <= '0;
            words_left_q <= words_of(ecmp_i.count);
            state_q <= StStart;
          end
        end
        StStart: begin
          if (!alloc_busy_i) begin
            state_q <= StRead;
          end
        end
        StRead: begin
          if (out_free) begin
            state_q <= StReadWait;
          end
        end
        StReadWait: begin
          if (ret_mine) begin
            if (ret.perr) begin
              status_q <= StatusParity;
              detail_q <= ret.mem;
              state_q  <= StAbort;
            end else begin
              state_q <= StFree;
            end
          end
        end
        StFree: begin
          if (!free_valid_o || free_ready_i) begin
            state_q <= (count_q == '0) ? StCommit : StAlloc;
          end
        end
        StAlloc: begin
          if (alloc_ready_i) begin
            state_q <= StAllocWait;
          end
        end
        StAllocWait: begin
          if (alloc_rsp_valid_i) begin
            if (alloc_rsp_i.ok) begin
              state_q <= StMembers;
            end else begin
              status_q <= StatusNoMemory;
              detail_q <= MemMember;
              state_q  <= StAbort;
            end
          end
        end
        StMembers: begin
          if (words_left_q == '0) begin
            state_q <= StCommit;
          end
        end
        StCommit: begin
          if (out_free) begin
            state_q <= StCommitWait;
          end
        end
        StCommitWait: begin
          if (commit_q) begin
            state_q <= StDone;
          end
        end
        StAbort: begin
          state_q <= StDone;
        end
        StDone: begin
          state_q <= StIdle;
        end
        default: begin
          state_q <= StIdle;
        end
      endcase
    end
  end

  // data
  always_ff @(posedge clk_i) begin
    if (state_q == StIdle && ecmp_valid_i) begin
      group_q   <= ecmp_i.group;
      count_q   <= ecmp_i.count;
      members_q <= ecmp_i.members;
    end
    if (state_q == StReadWait && ret_mine) begin
      old_q <= ret_group;
    end
    if (state_q == StAllocWait && alloc_rsp_valid_i) begin
      base_q <= alloc_rsp_i.addr;
      write_addr_q <= alloc_rsp_i.addr;
    end
    if (load_member) begin
      write_addr_q <= write_addr_q + ptr_t'(1);
      members_q <= members_q >> PairWidth;
    end
  end

  assign block_end = base_q + ptr_t'(words_of(count_q));
  assign member_offered = req_valid_o && req_op_o.wr_en && (req_op_o.wr_mem == MemMember);

  assign cmd_start_o = (state_q == StStart) && !alloc_busy_i;
  assign cmd_commit_o = commit_q;
  assign commit_mtag_o = commit_mtag_q;
  assign cmd_abort_o = (state_q == StAbort);
  assign ecmp_done_o = (state_q == StDone);
  assign ecmp_status_o = status_q;
  assign ecmp_detail_o = 8'(detail_q);

  // handshakes
  `PNJ_ASSERT(req_hold_a, req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_op_o)
                          && $stable(req_wdata_o))
  `PNJ_ASSERT(alloc_hold_a, alloc_valid_o && !alloc_ready_i |=> alloc_valid_o && $stable(alloc_o))
  `PNJ_ASSERT(free_hold_a, free_valid_o && !free_ready_i |=> free_valid_o && $stable(free_o))
  `PNJ_ASSERT(done_once_a, ecmp_done_o |=> !ecmp_done_o)
  `PNJ_ASSERT(one_access_a, req_valid_o |-> req_op_o.rd_en != req_op_o.wr_en)
  `PNJ_ASSUME_NEVER(cmd_while_busy_a, ecmp_valid_i && state_q != StIdle)
  `PNJ_ASSUME_NEVER(count_range_a,
                    ecmp_valid_i && ecmp_ready_o && ecmp_i.count > count_t'(MaxMembers))
  `PNJ_ASSUME_NEVER(ret_unexpected_a, ret_mine && !read_pending_q)
  `PNJ_ASSUME_NEVER(ret_elsewhere_a,
                    ret_mine && (ret.mem != MemGroup || ret.addr != ptr_t'(group_q)))
  `PNJ_ASSUME_NEVER(rsp_unexpected_a, alloc_rsp_valid_i && state_q != StAllocWait)

  // member writes land in the new block, and the group write is the last slot, issued once
  // every member write has gone out and the group read has come back good
  `PNJ_ASSERT(commit_after_members_a,
              req_valid_o && out_commit |-> words_left_q == '0 && !read_pending_q
              && status_q == StatusOk)
  `PNJ_ASSERT(writes_after_read_a,
              req_valid_o && req_op_o.wr_en |-> !read_pending_q && status_q == StatusOk)
  `PNJ_ASSERT(member_in_block_a,
              member_offered |-> req_op_o.wr_addr >= base_q && req_op_o.wr_addr < block_end)
  `PNJ_ASSERT(one_commit_a, commit_q |-> state_q == StCommitWait)
  `PNJ_ASSERT(abort_apart_a, cmd_abort_o |-> !commit_q && !alloc_valid_o)

endmodule
