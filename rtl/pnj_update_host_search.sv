`include "pnj_assert.svh"

module pnj_update_host_search
  import pnj_pkg::*;
  import pnj_host_pkg::*;
  import pnj_update_host_pkg::*;
#(
    parameter bit Reduced = 1'b0,
    localparam int unsigned Buckets = host_buckets(Reduced),
    localparam int unsigned IndexWidth = $clog2(Buckets)
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      start_i,
    input  logic                                      searching_i,
    input  logic                                      stop_i,
    input  logic                                      out_free_i,
    input  logic                                      out_idle_i,
    input  logic  [      NumWays-1:0][IndexWidth-1:0] home_i,
    input  crc_t  [NumCandidates-1:0]                 cand_crc_i,
    input  logic                                      returned_i,
    input  cand_t                                     returned_cand_i,
    output logic                                      issue_o,
    output cand_t                                     cand_o,
    output logic                                      way_o,
    output logic  [   IndexWidth-1:0]                 bucket_o,
    output logic  [NumCandidates-1:0][IndexWidth-1:0] cand_bucket_o,
    output logic                                      over_o
);

  typedef logic [IndexWidth-1:0] index_t;

  cand_t                      gen_q;
  cand_t                      gen_parent;
  logic                       gen_parent_ready;
  logic                       gen_skip;
  logic                       gen_advance;
  logic                       gen_feed;
  logic                       hash_valid_q;
  cand_t                      hash_cand_q;
  crc_t                       hash_crc_q;
  logic                       hash_accept;
  logic                       bucket_valid_q;
  cand_t                      bucket_cand_q;
  index_t                     bucket_q;
  logic                       bucket_way;
  logic                       bucket_seen;
  logic                       bucket_take;
  logic                       bucket_accept;
  index_t [NumCandidates-1:0] cand_bucket_q;
  logic   [NumCandidates-1:0] cand_decided_q;
  logic   [NumCandidates-1:0] cand_read_q;
  logic   [NumCandidates-1:0] cand_returned_q;

  function automatic crc_t crc_of(input cand_t cand);
    crc_t value;
    value = '0;
    for (int unsigned c = 0; c < NumCandidates; c++) begin
      if (cand == cand_t'(c)) begin
        value = cand_crc_i[c];
      end
    end
    return value;
  endfunction

  assign gen_parent = parent_of(gen_q);

  // a candidate waits for its parent's word, and the children of a skipped bucket are skipped
  // with it
  always_comb begin
    gen_parent_ready = 1'b1;
    gen_skip = 1'b0;
    if (gen_q >= cand_t'(FirstLevel)) begin
      gen_parent_ready = cand_decided_q[gen_parent]
          && (!cand_read_q[gen_parent] || cand_returned_q[gen_parent]);
      gen_skip = !cand_read_q[gen_parent];
    end
  end

  assign bucket_way = CandWays[bucket_cand_q];

  // a bucket already read, or on its way to be read, is not read again
  always_comb begin
    bucket_seen = (bucket_q == home_i[bucket_way]);
    for (int unsigned c = 0; c < NumCandidates; c++) begin
      if (cand_read_q[c] && CandWays[c] == bucket_way && cand_bucket_q[c] == bucket_q) begin
        bucket_seen = 1'b1;
      end
    end
  end

  // A skipped candidate waits for the slot register like one that is read, so that the compare
  // with the buckets read stays off the enables of the search pipeline.
  assign bucket_take = bucket_valid_q && !stop_i && out_free_i;
  assign issue_o = bucket_take && !bucket_seen;
  assign bucket_accept = !bucket_valid_q || bucket_take;
  assign hash_accept = !hash_valid_q || bucket_accept;
  assign gen_advance = searching_i && !stop_i && (gen_q < cand_t'(NumCandidates))
      && gen_parent_ready && (gen_skip || hash_accept);
  assign gen_feed = gen_advance && !gen_skip;
  assign over_o = (stop_i || gen_q == cand_t'(NumCandidates)) && !hash_valid_q
      && !bucket_valid_q && out_idle_i;

  // pipeline, emptied once a path is found or a read is bad
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q <= '0;
      hash_valid_q <= 1'b0;
      bucket_valid_q <= 1'b0;
      cand_decided_q <= '0;
      cand_read_q <= '0;
      cand_returned_q <= '0;
    end else begin
      if (returned_i) begin
        cand_returned_q[returned_cand_i] <= 1'b1;
      end
      if (gen_advance) begin
        gen_q <= gen_q + cand_t'(1);
      end
      if (gen_advance && gen_skip) begin
        cand_decided_q[gen_q] <= 1'b1;
      end
      if (stop_i) begin
        hash_valid_q   <= 1'b0;
        bucket_valid_q <= 1'b0;
      end else begin
        if (hash_accept) begin
          hash_valid_q <= gen_feed;
        end
        if (bucket_accept) begin
          bucket_valid_q <= hash_valid_q;
        end
      end
      if (bucket_take) begin
        cand_decided_q[bucket_cand_q] <= 1'b1;
        cand_read_q[bucket_cand_q] <= !bucket_seen;
      end
      if (start_i) begin
        gen_q <= '0;
        cand_decided_q <= '0;
        cand_read_q <= '0;
        cand_returned_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (gen_feed) begin
      hash_cand_q <= gen_q;
      hash_crc_q  <= crc_of(gen_q);
    end
    if (bucket_accept && hash_valid_q) begin
      bucket_cand_q <= hash_cand_q;
      bucket_q <= index_t'(bucket_index(hash_crc_q, Buckets));
    end
    if (issue_o) begin
      cand_bucket_q[bucket_cand_q] <= bucket_q;
    end
  end

  assign cand_o = bucket_cand_q;
  assign way_o = bucket_way;
  assign bucket_o = bucket_q;
  assign cand_bucket_o = cand_bucket_q;

  `PNJ_ASSERT(reads_bounded_a, gen_q <= cand_t'(NumCandidates))
  `PNJ_ASSERT(search_ordered_a, hash_valid_q && bucket_valid_q |-> hash_cand_q > bucket_cand_q)

endmodule
