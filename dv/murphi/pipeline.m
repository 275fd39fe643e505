const
  Blocks: 5;
  Cmds: 3;
  Lookups: 5;
  Seqs: 8;
  RobSize: 6;
  MergeDepth: 2;
  RecircDepth: 2;
  MaintDepth: 4;
  FifoDepth: 2;
  DeferDepth: 2;
  FixRefill: true;
  ReleaseAtRetire: true;

type
  blk_t: 0..Blocks-1;
  ptr_t: 0..Blocks;
  ver_t: 0..Cmds;
  seq_t: 0..Seqs-1;
  kind_t: enum { Idle, Lookup, Maint };
  who_t: enum { Engine, Allocator };
  use_t: enum { Walk, Refill, Build, Commit, Release };

  slot_t: record
    kind: kind_t;
    seq: seq_t;
    long: boolean;
    pass2: boolean;
    who: who_t;
    use: use_t;
    rd2: boolean;
    ra: blk_t;
    wr1: boolean;
    wr2: boolean;
    wa: blk_t;
    ptr: ptr_t;
    ver: ver_t;
  end;

  node1_t: record
    ptr: blk_t;
    ver: ver_t;
  end;

  word2_t: record
    free: boolean;
    next: ptr_t;
    ver: ver_t;
  end;

  ret_t: record
    valid: boolean;
    use: use_t;
    word: word2_t;
    ptr: ptr_t;
  end;

  defer_t: record
    blk: blk_t;
    tagged: boolean;
    seq: seq_t;
    ready: boolean;
  end;

  eng_phase_t: enum { EWalk, EWait, EFree, EAlloc, EBuild, EBarrier, ECommit, EDone };

var
  node1: node1_t;
  m2: array[blk_t] of word2_t;
  own: array[blk_t] of boolean;

  s0: slot_t;
  s1: slot_t;
  s2: slot_t;
  mf: array[0..MergeDepth-1] of slot_t;
  nmf: 0..MergeDepth;
  rq: array[0..RecircDepth-1] of slot_t;
  nrq: 0..RecircDepth;
  bubbles: 0..3;

  rob_used: array[seq_t] of boolean;
  rob_done: array[seq_t] of boolean;
  rob_look: array[seq_t] of boolean;
  rhead: seq_t;
  rcount: 0..RobSize;
  nextseq: seq_t;
  retire_valid: boolean;
  retire_seq: seq_t;

  mq: array[0..MaintDepth-1] of slot_t;
  nmq: 0..MaintDepth;

  fifo1: node1_t;
  fifo1_full: boolean;
  fifo2: array[0..FifoDepth-1] of word2_t;
  nfifo2: 0..FifoDepth;
  credit2: 0..FifoDepth;

  ret_eng: ret_t;
  ret_alloc: ret_t;

  looks_in: 0..Lookups;
  looks_out: 0..Lookups;

  eng_cmd: 1..Cmds+1;
  eng_ph: eng_phase_t;
  eng_old: ptr_t;
  eng_new: ptr_t;
  eng_reads: 0..1;

  h: ptr_t;
  n: ptr_t;
  cnt: 0..Blocks;
  known: boolean;
  refill_busy: boolean;
  dq: array[0..DeferDepth-1] of defer_t;
  ndq: 0..DeferDepth;

function idle_slot(): slot_t;
var s: slot_t;
begin
  undefine s;
  s.kind := Idle;
  return s;
end;

function maint_slot(who: who_t; use: use_t): slot_t;
var s: slot_t;
begin
  undefine s;
  s.kind := Maint;
  s.who := who;
  s.use := use;
  s.rd2 := false;
  s.wr1 := false;
  s.wr2 := false;
  return s;
end;

procedure mq_push(s: slot_t);
begin
  assert nmq < MaintDepth "maintenance queue overflow";
  mq[nmq] := s;
  nmq := nmq + 1;
end;

function slot_holds(s: slot_t; b: blk_t): boolean;
begin
  return s.kind = Lookup & !isundefined(s.ptr) & s.ptr = b;
end;

function lookup_holds(b: blk_t): boolean;
begin
  if slot_holds(s0, b) | slot_holds(s1, b) | slot_holds(s2, b) then return true; end;
  for i: 0..MergeDepth-1 do
    if i < nmf then
      if slot_holds(mf[i], b) then return true; end;
    end;
  end;
  for i: 0..RecircDepth-1 do
    if i < nrq then
      if slot_holds(rq[i], b) then return true; end;
    end;
  end;
  return false;
end;

-- stage S2: the second trie level, the allocator's memory
procedure stage2(var s: slot_t; var out: slot_t);
var w: word2_t;
begin
  out := s;
  if s.kind = Lookup then
    if s.long & !s.pass2 then
      -- pass 1 stops above this level; the pointer is held across the recirculation
      return;
    end;
    assert !m2[s.ptr].free "a lookup reads a free word";
    assert m2[s.ptr].ver = s.ver "a lookup sees a mix of two tables";
  elsif s.kind = Maint then
    if s.rd2 then
      if s.who = Engine then
        ret_eng.valid := true;
        ret_eng.use := s.use;
        ret_eng.word := m2[s.ra];
      else
        ret_alloc.valid := true;
        ret_alloc.use := s.use;
        ret_alloc.word := m2[s.ra];
      end;
    end;
    if s.wr2 then
      assert nfifo2 > 0 "write slot finds no write data";
      w := fifo2[0];
      for j: 0..FifoDepth-2 do
        if j < nfifo2 - 1 then fifo2[j] := fifo2[j + 1]; end;
      end;
      undefine fifo2[nfifo2 - 1];
      nfifo2 := nfifo2 - 1;
      credit2 := credit2 + 1;
      m2[s.wa] := w;
    end;
  end;
end;

-- stage S1: the first trie level, written in place by the commit
procedure stage1(var s: slot_t);
begin
  if (s.kind = Lookup & !s.pass2) | (s.kind = Maint & s.use = Walk) then
    s.ptr := node1.ptr;
    s.ver := node1.ver;
    if s.kind = Maint then
      eng_old := node1.ptr;
      s.rd2 := true;
      s.ra := node1.ptr;
    end;
  end;
  if s.kind = Maint & s.wr1 then
    assert fifo1_full "commit slot finds no write data";
    node1 := fifo1;
    undefine fifo1;
    fifo1_full := false;
  end;
end;

procedure retire_step();
var i: 0..DeferDepth;
begin
  retire_valid := false;
  if rcount > 0 then
    if rob_done[rhead] then
      if rob_look[rhead] then looks_out := looks_out + 1; end;
      retire_valid := true;
      retire_seq := rhead;
      rob_used[rhead] := false;
      undefine rob_done[rhead];
      undefine rob_look[rhead];
      rhead := (rhead + 1) % Seqs;
      rcount := rcount - 1;
    end;
  end;
  if retire_valid then
    for j: 0..DeferDepth-1 do
      if j < ndq then
        if dq[j].tagged & !dq[j].ready & !isundefined(dq[j].seq) then
          if dq[j].seq = retire_seq then dq[j].ready := true; end;
        end;
      end;
    end;
  end;
end;

procedure finish(s: slot_t);
begin
  if s.kind != Idle then rob_done[s.seq] := true; end;
  -- the variant releases when the commit slot leaves the last trie stage instead of at retire
  if !ReleaseAtRetire & s.kind = Maint then
    if s.use = Commit then
      for j: 0..DeferDepth-1 do
        if j < ndq then
          if dq[j].tagged & !isundefined(dq[j].seq) then
            if dq[j].seq = s.seq then dq[j].ready := true; end;
          end;
        end;
      end;
    end;
  end;
end;

procedure allocator_step(go: boolean);
var d: defer_t; s: slot_t; w: word2_t;
begin
  -- refill return
  if ret_alloc.valid then
    assert refill_busy & ret_alloc.use = Refill "return with no refill outstanding";
    assert ret_alloc.word.free "refill reads a word that is not free";
    n := ret_alloc.word.next;
    known := true;
    refill_busy := false;
    ret_alloc.valid := false;
  end;

  -- release: push onto the list, never while a refill is in flight
  if go & ndq > 0 & (!FixRefill | !refill_busy) & nmq < MaintDepth & credit2 > 0 then
    d := dq[0];
    if d.ready then
      assert d.blk != node1.ptr "a reachable block is released";
      assert !lookup_holds(d.blk) "a block is released while an older lookup holds it";
      for j: 0..DeferDepth-2 do
        if j < ndq - 1 then dq[j] := dq[j + 1]; end;
      end;
      undefine dq[ndq - 1];
      ndq := ndq - 1;
      assert own[d.blk] "a block is released that was not handed out";
      own[d.blk] := false;
      s := maint_slot(Allocator, Release);
      s.wr2 := true;
      s.wa := d.blk;
      mq_push(s);
      undefine w;
      w.free := true;
      w.next := h;
      fifo2[nfifo2] := w;
      nfifo2 := nfifo2 + 1;
      credit2 := credit2 - 1;
      if h != Blocks then n := h; known := true; end;
      h := d.blk;
      cnt := cnt + 1;
    end;
  end;

  -- refill: read the head's link
  if !refill_busy & cnt >= 2 & !known & nmq < MaintDepth then
    s := maint_slot(Allocator, Refill);
    s.rd2 := true;
    s.ra := h;
    mq_push(s);
    refill_busy := true;
  end;
end;

procedure engine_step();
var s: slot_t; w: word2_t;
begin
  switch eng_ph
  case EWalk:
    if nmq < MaintDepth then
      mq_push(maint_slot(Engine, Walk));
      eng_reads := 1;
      eng_ph := EWait;
    end;
  case EWait:
    if ret_eng.valid then
      assert ret_eng.use = Walk "unexpected engine return";
      ret_eng.valid := false;
      eng_reads := 0;
      eng_ph := EFree;
    end;
  case EFree:
    if ndq < DeferDepth then
      dq[ndq].blk := eng_old;
      dq[ndq].tagged := false;
      dq[ndq].ready := false;
      ndq := ndq + 1;
      eng_ph := EAlloc;
    end;
  case EAlloc:
    -- a pop completes at once; it needs the next register unless the list ends here
    if cnt >= 1 & (cnt = 1 | known) then
      assert !own[h] "a block is handed out twice";
      own[h] := true;
      eng_new := h;
      if cnt >= 2 then h := n; else h := Blocks; end;
      cnt := cnt - 1;
      undefine n;
      known := cnt <= 1;
      eng_ph := EBuild;
    end;
  case EBuild:
    if nmq < MaintDepth & credit2 > 0 then
      s := maint_slot(Engine, Build);
      s.wr2 := true;
      s.wa := eng_new;
      mq_push(s);
      undefine w;
      w.free := false;
      w.ver := eng_cmd;
      fifo2[nfifo2] := w;
      nfifo2 := nfifo2 + 1;
      credit2 := credit2 - 1;
      eng_ph := EBarrier;
    end;
  case EBarrier:
    if eng_reads = 0 then eng_ph := ECommit; end;
  case ECommit:
    if nmq < MaintDepth & !fifo1_full then
      s := maint_slot(Engine, Commit);
      s.wr1 := true;
      mq_push(s);
      fifo1.ptr := eng_new;
      fifo1.ver := eng_cmd;
      fifo1_full := true;
      -- the commit slot's sequence number is known once it is admitted
      for j: 0..DeferDepth-1 do
        if j < ndq then
          if !dq[j].tagged then dq[j].tagged := true; undefine dq[j].seq; end;
        end;
      end;
      if eng_cmd = Cmds then eng_cmd := Cmds + 1; eng_ph := EDone;
      else eng_cmd := eng_cmd + 1; eng_ph := EWalk; end;
      undefine eng_old;
      undefine eng_new;
    end;
  case EDone:
  end;
end;

procedure admit(var s: slot_t);
begin
  s.seq := nextseq;
  rob_used[nextseq] := true;
  rob_done[nextseq] := false;
  rob_look[nextseq] := s.kind = Lookup;
  rcount := rcount + 1;
  nextseq := (nextseq + 1) % Seqs;
  if s.kind = Maint & s.use = Commit then
    for j: 0..DeferDepth-1 do
      if j < ndq then
        if dq[j].tagged & isundefined(dq[j].seq) then dq[j].seq := s.seq; end;
      end;
    end;
  end;
end;

-- the registers and the links in memory name exactly the blocks not handed out
function list_ok(): boolean;
var p: ptr_t; seen: 0..Blocks+1; visited: array[blk_t] of boolean;
begin
  for b: blk_t do visited[b] := false; end;
  seen := 0;
  p := h;
  while p != Blocks & seen <= Blocks do
    if visited[p] | own[p] then return false; end;
    visited[p] := true;
    seen := seen + 1;
    if seen = 1 & known & cnt >= 2 then
      p := n;
    elsif seen = 1 & !known then
      return true;
    else
      p := m2[p].next;
    end;
  end;
  return seen = cnt;
end;

procedure cycle(arrive: 0..2; go: boolean);
var out2: slot_t; s1n: slot_t; sched: slot_t; r: slot_t;
begin
  -- back end: reorder retire and S2
  retire_step();
  stage2(s2, out2);

  -- merge: the recirculation queue takes S1 first, S0 slots wait in order
  if nrq > 0 then
    s1n := rq[0];
    for j: 0..RecircDepth-2 do
      if j < nrq - 1 then rq[j] := rq[j + 1]; end;
    end;
    undefine rq[nrq - 1];
    nrq := nrq - 1;
    if bubbles < 3 then bubbles := bubbles + 1; end;
    if s0.kind != Idle then
      assert nmf < MergeDepth "merge fifo overflow";
      mf[nmf] := s0;
      nmf := nmf + 1;
    end;
  elsif nmf > 0 then
    s1n := mf[0];
    for j: 0..MergeDepth-2 do
      if j < nmf - 1 then mf[j] := mf[j + 1]; end;
    end;
    undefine mf[nmf - 1];
    nmf := nmf - 1;
    if s0.kind != Idle then
      mf[nmf] := s0;
      nmf := nmf + 1;
    end;
  else
    s1n := s0;
  end;

  -- split: a pass-1 lookup that continues goes to the recirculation queue
  if out2.kind = Lookup & out2.long & !out2.pass2 then
    assert nrq < RecircDepth "recirculation queue overflow";
    out2.pass2 := true;
    rq[nrq] := out2;
    nrq := nrq + 1;
  else
    finish(out2);
  end;
  stage1(s1n);
  s2 := s1;
  s1 := s1n;

  -- scheduler: owed bubbles, then lookups, then maintenance
  sched := idle_slot();
  if bubbles > 0 then
    bubbles := bubbles - 1;
  elsif arrive > 0 & looks_in < Lookups & rcount < RobSize then
    undefine sched;
    sched.kind := Lookup;
    sched.long := arrive = 2;
    sched.pass2 := false;
    looks_in := looks_in + 1;
    admit(sched);
  elsif nmq > 0 & rcount < RobSize then
    sched := mq[0];
    for j: 0..MaintDepth-2 do
      if j < nmq - 1 then mq[j] := mq[j + 1]; end;
    end;
    undefine mq[nmq - 1];
    nmq := nmq - 1;
    admit(sched);
  end;
  s0 := sched;

  -- update engine and allocator see last cycle's returns
  engine_step();
  allocator_step(go);
end;

-- go: the release port is free this cycle, so a release may be held for any number of cycles
ruleset arrive: 0..2; go: boolean do
  rule "cycle"
    !(eng_ph = EDone & looks_out = Lookups & rcount = 0 & ndq = 0 & nmq = 0 & !refill_busy
      & !(cnt >= 2 & !known))
    & (arrive = 0 | looks_in < Lookups)
  ==>
  begin
    cycle(arrive, go);
  end;
end;

rule "finished"
  eng_ph = EDone & looks_out = Lookups & rcount = 0 & ndq = 0 & nmq = 0 & !refill_busy
  & !(cnt >= 2 & !known)
==>
begin
end;

invariant "write-data credits match the fifo"
  credit2 + nfifo2 = FifoDepth;

invariant "a list of two or more blocks names its next block once refilled"
  !(known & cnt >= 2) | (n != Blocks & !isundefined(n));

invariant "the free list holds exactly the blocks not handed out"
  nfifo2 > 0 | refill_busy | list_ok();

invariant "listed blocks are not handed out"
  (h = Blocks | !own[h]) & (!known | cnt < 2 | isundefined(n) | !own[n]);

startstate
begin
  node1.ptr := 0;
  node1.ver := 0;
  for b: blk_t do
    undefine m2[b];
    own[b] := false;
  end;
  m2[0].free := false;
  m2[0].ver := 0;
  own[0] := true;
  m2[1].free := true;
  m2[1].next := 2;
  m2[2].free := true;
  m2[2].next := 3;
  m2[3].free := true;
  m2[3].next := 4;
  m2[4].free := true;
  m2[4].next := Blocks;
  h := 1;
  n := 2;
  cnt := 4;
  known := true;
  refill_busy := false;

  s0 := idle_slot();
  s1 := idle_slot();
  s2 := idle_slot();
  for i: 0..MergeDepth-1 do undefine mf[i]; end;
  nmf := 0;
  for i: 0..RecircDepth-1 do undefine rq[i]; end;
  nrq := 0;
  bubbles := 0;
  for q: seq_t do
    rob_used[q] := false;
    undefine rob_done[q];
    undefine rob_look[q];
  end;
  rhead := 0;
  rcount := 0;
  nextseq := 0;
  retire_valid := false;
  undefine retire_seq;
  for i: 0..MaintDepth-1 do undefine mq[i]; end;
  nmq := 0;
  undefine fifo1;
  fifo1_full := false;
  for i: 0..FifoDepth-1 do undefine fifo2[i]; end;
  nfifo2 := 0;
  credit2 := FifoDepth;
  undefine ret_eng;
  ret_eng.valid := false;
  undefine ret_alloc;
  ret_alloc.valid := false;
  looks_in := 0;
  looks_out := 0;
  eng_cmd := 1;
  eng_ph := EWalk;
  undefine eng_old;
  undefine eng_new;
  eng_reads := 0;
  for i: 0..DeferDepth-1 do undefine dq[i]; end;
  ndq := 0;
end;
