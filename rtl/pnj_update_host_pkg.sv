package pnj_update_host_pkg;
  import pnj_pkg::*;
  import pnj_host_pkg::*;

  // reads: the two home buckets and the stash, then one per search candidate
  localparam int unsigned NumProbes = 3;
  localparam int unsigned ProbeStash = 2;
  localparam int unsigned FirstLevel = 4;
  localparam int unsigned Levels = 4;
  localparam int unsigned NumCandidates = FirstLevel * (2 ** Levels - 1);
  localparam int unsigned NumParents = NumCandidates / 2 - FirstLevel / 2;
  localparam int unsigned NumReads = NumProbes + NumCandidates;
  localparam int unsigned CandWidth = $clog2(NumCandidates + 1);
  localparam int unsigned ReadWidth = $clog2(NumReads + 1);

  // stored words: the two homes, the buckets between a home and the free one, read again once the
  // path is known, and the target, which is the free bucket of a path or the stash entry
  localparam int unsigned WordPath = NumWays;
  localparam int unsigned WordTarget = NumWays + Levels - 1;
  localparam int unsigned NumWords = WordTarget + 1;
  localparam int unsigned WordWidth = $clog2(NumWords);

  localparam int unsigned MaxWrites = Levels + 1;
  localparam int unsigned StepWidth = $clog2(MaxWrites + 1);
  localparam int unsigned LevelWidth = $clog2(Levels);

  typedef logic [CandWidth-1:0] cand_t;
  typedef logic [ReadWidth-1:0] read_t;
  typedef logic [WordWidth-1:0] word_t;
  typedef logic [StepWidth-1:0] step_t;
  typedef logic [LevelWidth-1:0] level_t;

  localparam word_t Target = word_t'(WordTarget);

  typedef enum logic [3:0] {
    StIdle   = 4'd0,
    StHash   = 4'd1,
    StHome   = 4'd2,
    StProbe  = 4'd3,
    StDecide = 4'd4,
    StSearch = 4'd5,
    StPlan   = 4'd6,
    StPath   = 4'd7,
    StReread = 4'd8,
    StTrace  = 4'd9,
    StWrite  = 4'd10
  } state_e;

  typedef struct packed {
    logic  way;
    ptr_t  addr;
    word_t word;
  } write_t;

  // Candidate c of the first level is the other bucket of entry c[0] of home c[1]. Past it the
  // children of candidate p are 4 + 2p and 5 + 2p, one per entry of p's bucket, in the other way.
  function automatic cand_t parent_of(input cand_t cand);
    return (cand - cand_t'(FirstLevel)) >> 1;
  endfunction

  // level of a candidate, counted from 0
  function automatic level_t level_of(input cand_t cand);
    level_t level;
    level = '0;
    for (int unsigned l = 1; l < Levels; l++) begin
      if (cand >= cand_t'(FirstLevel * (2 ** l - 1))) begin
        level = level_t'(l);
      end
    end
    return level;
  endfunction

  // numbers past the last candidate read as way 0, so that no select runs off the end
  function automatic logic [2**CandWidth-1:0] cand_ways();
    logic [2**CandWidth-1:0] ways;
    ways = '0;
    for (int unsigned c = 0; c < NumCandidates; c++) begin
      if (c < FirstLevel) begin
        ways[c] = !c[1];
      end else begin
        ways[c] = !ways[(c-FirstLevel)/2];
      end
    end
    return ways;
  endfunction

  localparam logic [2**CandWidth-1:0] CandWays = cand_ways();

endpackage
