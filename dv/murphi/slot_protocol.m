const
  Words: 10;
  Cmds: 3;
  Lookups: 2;
  Seqs: 8;
  RobSize: 4;
  QueueLen: 3;
  FifoDepth: 2;
  DeferDepth: 2;
  IssueLen: 8;
  ReturnLen: 3;
  FixHold: true;
  FixRefill: true;
  FixFragment: true;
  FixDrain: true;

type
  word_t: 0..Words-1;
  ptr_t: 0..Words;
  size_t: 0..Words;
  ver_t: 0..Cmds;
  seq_t: 0..Seqs-1;
  look_t: 0..Lookups-1;
  list_t: 0..1;
  cmd_t: 1..Cmds;
  who_t: enum { Engine, Allocator };
  read_t: enum { Refill, ProbeLow, ProbeHigh, LinkLow };
  wop_t: enum { WrCell, WrNext, WrPrev };
  side_t: enum { NoMerge, Fragment, Block };

  cell_t: record
    free: boolean;
    size: size_t;
    next: ptr_t;
    prev: ptr_t;
    ver: ver_t;
  end;

  write_t: record
    addr: word_t;
    op: wop_t;
    cell: cell_t;
    link: ptr_t;
  end;

  root_t: record
    blk: word_t;
    size: size_t;
    ver: ver_t;
  end;

  slot_t: record
    look: boolean;
    who: who_t;
    what: read_t;
    seq: seq_t;
    id: look_t;
    walk: boolean;
    rd: boolean;
    ra: word_t;
    wroot: boolean;
    wr: boolean;
    wa: word_t;
    pass2: boolean;
    blk: ptr_t;
    ver: ver_t;
  end;

  issue_t: record
    rd: boolean;
    what: read_t;
    addr: word_t;
    data: write_t;
  end;

  return_t: record
    what: read_t;
    cell: cell_t;
    perr: boolean;
  end;

  list_rec_t: record
    h: ptr_t;
    n: ptr_t;
    cnt: 0..5;
    known: boolean;
    hsize: size_t;
  end;

  defer_t: record
    addr: word_t;
    size: size_t;
    cmd: cmd_t;
    tagged: boolean;
    seq: seq_t;
    ready: boolean;
  end;

  eng_phase_t: enum { EWalk, EWaitWalk, EFree, EAlloc, EWaitAlloc, ECopy, EBuild, EBarrier, ECommit, EDone };
  rel_phase_t: enum { RIdle, RProbe, RWaitProbe, RLink, RWaitLink, RApply };

var
  mem: array[word_t] of cell_t;
  root: root_t;
  own: array[word_t] of boolean;
  perr_left: 0..1;

  qa: array[0..QueueLen-1] of slot_t;
  na: 0..QueueLen;
  qb: array[0..QueueLen-1] of slot_t;
  nb: 0..QueueLen;
  rq: slot_t;
  rqv: boolean;
  rob_used: array[seq_t] of boolean;
  rob_done: array[seq_t] of boolean;
  rob_look: array[seq_t] of boolean;
  rhead: seq_t;
  rcount: 0..RobSize;
  nextseq: seq_t;

  fifo_root: root_t;
  fifo_root_full: boolean;
  fifo_node: array[0..FifoDepth-1] of write_t;
  fifo_node_count: 0..FifoDepth;
  credit_root: 0..1;
  credit_node: 0..FifoDepth;

  looks_issued: 0..Lookups;
  looks_retired: 0..Lookups;

  eng_cmd: 1..Cmds+1;
  eng_ph: eng_phase_t;
  eng_size: 1..2;
  eng_old: ptr_t;
  eng_oldsize: size_t;
  eng_blk: ptr_t;
  eng_built: 0..2;
  eng_reads: 0..2;
  eng_perr: boolean;
  eng_live_size: size_t;

  list: array[list_t] of list_rec_t;
  refill_busy: boolean;
  refill_list: list_t;
  dq: array[0..DeferDepth-1] of defer_t;
  ndq: 0..DeferDepth;
  alog_valid: boolean;
  alog_addr: word_t;
  alog_size: size_t;
  relist_pending: boolean;
  hold: boolean;
  req_valid: boolean;
  rsp_valid: boolean;
  rsp_ok: boolean;
  rsp_addr: word_t;

  rel_ph: rel_phase_t;
  rel_relist: boolean;
  rel_addr: word_t;
  rel_size: size_t;
  rel_waits: 0..2;
  lo: side_t;
  lo_size: size_t;
  lo_prev: ptr_t;
  lo_next: ptr_t;
  hi: side_t;
  hi_size: size_t;
  hi_prev: ptr_t;
  hi_next: ptr_t;

  aq: array[0..IssueLen-1] of issue_t;
  naq: 0..IssueLen;
  rets: array[0..ReturnLen-1] of return_t;
  nrets: 0..ReturnLen;

-- helpers

function list_of(s: size_t): list_t;
begin
  if s = 2 then return 0; else return 1; end;
end;

function list_size(l: list_t): size_t;
begin
  if l = 0 then return 2; else return list[l].hsize; end;
end;

function poppable(l: list_t): boolean;
begin
  return list[l].cnt >= 1 & list[l].known;
end;

function needs_refill(l: list_t): boolean;
begin
  if l = 0 then
    return list[l].cnt >= 2 & !list[l].known;
  else
    return list[l].cnt >= 1 & !list[l].known;
  end;
end;

procedure mark_unknown(l: list_t);
begin
  if (l = 0 & list[l].cnt >= 2) | (l = 1 & list[l].cnt >= 1) then
    list[l].known := false;
    undefine list[l].n;
    if l = 1 then undefine list[l].hsize; end;
  else
    list[l].known := true;
    if list[l].cnt <= 1 then undefine list[l].n; end;
    if list[l].cnt = 0 then list[l].h := Words; undefine list[l].hsize; end;
  end;
end;

procedure queue_write(a: word_t; op: wop_t; c: cell_t; link: ptr_t);
var e: issue_t;
begin
  assert naq < IssueLen "allocator issue queue overflow";
  undefine e;
  e.rd := false;
  e.addr := a;
  e.data.addr := a;
  e.data.op := op;
  if op = WrCell then e.data.cell := c; else e.data.link := link; end;
  aq[naq] := e;
  naq := naq + 1;
end;

procedure queue_read(a: word_t; w: read_t);
var e: issue_t;
begin
  assert naq < IssueLen "allocator issue queue overflow";
  undefine e;
  e.rd := true;
  e.what := w;
  e.addr := a;
  aq[naq] := e;
  naq := naq + 1;
end;

procedure write_tag(a: word_t; s: size_t; nx: ptr_t; pv: ptr_t; first: boolean);
var c: cell_t;
begin
  undefine c;
  c.free := true;
  c.size := s;
  if first then c.next := nx; c.prev := pv; end;
  queue_write(a, WrCell, c, Words);
end;

procedure push_block(l: list_t; m: word_t; s: size_t);
var old: ptr_t;
begin
  for w: word_t do
    if w >= m & w < m + s then
      assert !own[w] "a block handed out is put on a free list";
    end;
  end;
  old := list[l].h;
  write_tag(m, s, old, Words, true);
  write_tag(m + s - 1, s, Words, Words, false);
  if old != Words then
    queue_write(old, WrPrev, mem[old], m);
    list[l].n := old;
  end;
  list[l].h := m;
  list[l].cnt := list[l].cnt + 1;
  list[l].known := true;
  if l = 1 then list[l].hsize := s; end;
end;

procedure place_free(m: word_t; s: size_t);
begin
  if s = 1 then
    assert !own[m] "a word handed out is marked free";
    write_tag(m, 1, Words, Words, true);
  else
    push_block(list_of(s), m, s);
  end;
end;

procedure unlink(l: list_t; x: word_t; xprev: ptr_t; xnext: ptr_t);
var h: ptr_t;
begin
  h := list[l].h;
  assert list[l].cnt >= 1 "unlink from an empty list";
  if h = x then
    if list[l].known & list[l].cnt >= 2 then
      assert xnext = list[l].n "head link disagrees with the next register";
    end;
    list[l].cnt := list[l].cnt - 1;
    list[l].h := xnext;
    mark_unknown(l);
  elsif list[l].known & list[l].cnt >= 2 & list[l].n = x then
    list[l].cnt := list[l].cnt - 1;
    queue_write(h, WrNext, mem[h], xnext);
    if xnext != Words then
      queue_write(xnext, WrPrev, mem[xnext], h);
      list[l].n := xnext;
    else
      undefine list[l].n;
    end;
  else
    assert xprev != Words "a block behind the head has no predecessor";
    list[l].cnt := list[l].cnt - 1;
    queue_write(xprev, WrNext, mem[xprev], xnext);
    if xnext != Words then
      queue_write(xnext, WrPrev, mem[xnext], xprev);
    end;
  end;
end;

procedure append_a(s: slot_t);
begin
  qa[na] := s;
  na := na + 1;
  rob_used[nextseq] := true;
  rob_done[nextseq] := false;
  rob_look[nextseq] := s.look;
  rcount := rcount + 1;
  nextseq := (nextseq + 1) % Seqs;
end;

function can_issue(): boolean;
begin
  return na < QueueLen & rcount < RobSize;
end;

function new_slot(who: who_t): slot_t;
var s: slot_t;
begin
  undefine s;
  s.look := false;
  s.who := who;
  s.seq := nextseq;
  s.walk := false;
  s.rd := false;
  s.wroot := false;
  s.wr := false;
  s.pass2 := false;
  return s;
end;

procedure finish_b(s: slot_t);
begin
  rob_done[s.seq] := true;
end;

procedure engine_next();
begin
  if eng_cmd = Cmds then
    eng_cmd := Cmds + 1;
    eng_ph := EDone;
  else
    eng_cmd := eng_cmd + 1;
    eng_ph := EWalk;
  end;
  undefine eng_old;
  undefine eng_oldsize;
  undefine eng_blk;
  undefine eng_size;
  eng_built := 0;
  eng_perr := false;
end;

procedure engine_abort();
var i: 0..DeferDepth;
begin
  -- drop the command's frees, return its block
  i := 0;
  while i < ndq do
    if dq[i].cmd = eng_cmd & !dq[i].tagged then
      for j: 0..DeferDepth-2 do
        if j >= i & j < ndq - 1 then dq[j] := dq[j + 1]; end;
      end;
      undefine dq[ndq - 1];
      ndq := ndq - 1;
    else
      i := i + 1;
    end;
  end;
  if alog_valid then relist_pending := true; else hold := false; end;
  engine_next();
end;

function dq_pop(): defer_t;
var d: defer_t;
begin
  d := dq[0];
  for j: 0..DeferDepth-2 do
    if j < ndq - 1 then dq[j] := dq[j + 1]; end;
  end;
  undefine dq[ndq - 1];
  ndq := ndq - 1;
  return d;
end;

procedure start_release(a: word_t; s: size_t; relist: boolean);
begin
  rel_ph := RProbe;
  rel_addr := a;
  rel_size := s;
  rel_relist := relist;
  lo := NoMerge;
  hi := NoMerge;
  rel_waits := 0;
end;

-- lookups

rule "lookup issue"
  looks_issued < Lookups & can_issue()
==>
var s: slot_t;
begin
  s := new_slot(Engine);
  s.look := true;
  undefine s.who;
  s.id := looks_issued;
  append_a(s);
  looks_issued := looks_issued + 1;
end;

-- update engine

rule "engine walk"
  eng_ph = EWalk & can_issue()
==>
var s: slot_t;
begin
  s := new_slot(Engine);
  s.walk := true;
  append_a(s);
  eng_reads := 2;
  eng_ph := EWaitWalk;
end;

rule "engine walk done"
  eng_ph = EWaitWalk & eng_reads = 0
==>
begin
  if eng_perr then
    engine_next();
  else
    eng_ph := EFree;
  end;
end;

rule "engine free"
  eng_ph = EFree & ndq < DeferDepth
==>
begin
  dq[ndq].addr := eng_old;
  dq[ndq].size := eng_oldsize;
  dq[ndq].cmd := eng_cmd;
  dq[ndq].tagged := false;
  dq[ndq].ready := false;
  ndq := ndq + 1;
  eng_ph := EAlloc;
end;

ruleset sz: 1..2 do
  rule "engine allocate"
    eng_ph = EAlloc
  ==>
  begin
    eng_size := sz;
    req_valid := true;
    eng_ph := EWaitAlloc;
  end;
end;

rule "engine allocation answered"
  eng_ph = EWaitAlloc & rsp_valid
==>
begin
  rsp_valid := false;
  if rsp_ok then
    eng_blk := rsp_addr;
    eng_ph := ECopy;
  else
    engine_abort();
  end;
  undefine rsp_ok;
  undefine rsp_addr;
end;

rule "engine copy read"
  eng_ph = ECopy & can_issue()
==>
var s: slot_t;
begin
  s := new_slot(Engine);
  s.rd := true;
  s.ra := eng_old;
  append_a(s);
  eng_reads := eng_reads + 1;
  eng_ph := EBuild;
end;

rule "engine build write"
  eng_ph = EBuild & can_issue() & credit_node > 0
==>
var s: slot_t;
begin
  s := new_slot(Engine);
  s.wr := true;
  s.wa := eng_blk + eng_built;
  append_a(s);
  credit_node := credit_node - 1;
  fifo_node[fifo_node_count].addr := eng_blk + eng_built;
  fifo_node[fifo_node_count].op := WrCell;
  undefine fifo_node[fifo_node_count].cell;
  fifo_node[fifo_node_count].cell.free := false;
  fifo_node[fifo_node_count].cell.ver := eng_cmd;
  undefine fifo_node[fifo_node_count].link;
  fifo_node_count := fifo_node_count + 1;
  eng_built := eng_built + 1;
  if eng_built = eng_size then eng_ph := EBarrier; end;
end;

rule "engine parity barrier"
  eng_ph = EBarrier & eng_reads = 0
==>
begin
  if eng_perr then
    engine_abort();
  else
    eng_ph := ECommit;
  end;
end;

rule "engine commit"
  eng_ph = ECommit & can_issue() & credit_root > 0
==>
var s: slot_t;
begin
  s := new_slot(Engine);
  s.wroot := true;
  credit_root := 0;
  fifo_root.blk := eng_blk;
  fifo_root.size := eng_size;
  fifo_root.ver := eng_cmd;
  fifo_root_full := true;
  -- the allocator tags the command's frees with the commit slot
  for i: 0..DeferDepth-1 do
    if i < ndq then
      if dq[i].cmd = eng_cmd & !dq[i].tagged then
        dq[i].tagged := true;
        dq[i].seq := nextseq;
      end;
    end;
  end;
  append_a(s);
  hold := false;
  alog_valid := false;
  undefine alog_addr;
  undefine alog_size;
  eng_live_size := eng_size;
  engine_next();
end;

-- allocator: allocation

rule "allocator allocate"
  req_valid & rel_ph = RIdle & (!FixHold | !relist_pending) & (!FixRefill | !refill_busy)
  & (!FixDrain | naq = 0)
  & (list[0].cnt = 0 | list[0].known | eng_size = 1 & list[0].known)
  & (list[1].cnt = 0 | list[1].known | list[0].cnt >= 1)
==>
var l: list_t; x: word_t; xs: size_t; r: size_t; found: boolean;
begin
  found := false;
  if list[0].cnt >= 1 then
    l := 0; found := true;
  elsif list[1].cnt >= 1 then
    l := 1; found := true;
  end;
  req_valid := false;
  rsp_valid := true;
  if !found then
    rsp_ok := false;
  else
    x := list[l].h;
    xs := list_size(l);
    if list[l].cnt >= 2 then list[l].h := list[l].n; end;
    list[l].cnt := list[l].cnt - 1;
    mark_unknown(l);
    for w: word_t do
      if w >= x & w < x + eng_size then
        assert !own[w] "a word is handed out twice";
        own[w] := true;
      end;
    end;
    r := xs - eng_size;
    if r = 1 then
      if FixFragment then write_tag(x + eng_size, 1, Words, Words, true); end;
    elsif r >= 2 then
      push_block(list_of(r), x + eng_size, r);
    end;
    rsp_ok := true;
    rsp_addr := x;
    alog_valid := true;
    alog_addr := x;
    alog_size := eng_size;
    if FixHold then hold := true; end;
  end;
end;

rule "allocator refill"
  !refill_busy & (needs_refill(0) | needs_refill(1)) & (!FixRefill | rel_ph = RIdle)
==>
var l: list_t;
begin
  if needs_refill(0) then l := 0; else l := 1; end;
  refill_busy := true;
  refill_list := l;
  queue_read(list[l].h, Refill);
end;

-- allocator: release

rule "allocator release start"
  rel_ph = RIdle & !relist_pending & ndq > 0 & (!FixHold | !hold) & (!FixRefill | !refill_busy)
==>
var d: defer_t;
begin
  d := dq[0];
  if d.ready then
    d := dq_pop();
    assert d.addr != root.blk "a reachable block is released";
    for i: 0..QueueLen-1 do
      if i < nb then
        if (qb[i].look | qb[i].walk) & !isundefined(qb[i].blk) then
          assert qb[i].blk != d.addr "a block is released while an older lookup holds it";
        end;
      end;
    end;
    if rqv then
      assert rq.blk != d.addr "a block is released while a recirculated lookup holds it";
    end;
    start_release(d.addr, d.size, false);
  end;
end;

rule "allocator relist start"
  rel_ph = RIdle & relist_pending & (!FixRefill | !refill_busy)
==>
begin
  relist_pending := false;
  start_release(alog_addr, alog_size, true);
  alog_valid := false;
  undefine alog_addr;
  undefine alog_size;
end;

rule "allocator probe"
  rel_ph = RProbe
==>
begin
  if rel_addr > 0 then
    queue_read(rel_addr - 1, ProbeLow);
    rel_waits := rel_waits + 1;
  end;
  if rel_addr + rel_size < Words then
    queue_read(rel_addr + rel_size, ProbeHigh);
    rel_waits := rel_waits + 1;
  end;
  rel_ph := RWaitProbe;
end;

rule "allocator link read"
  rel_ph = RWaitProbe & rel_waits = 0
==>
begin
  if lo = Block then
    queue_read(rel_addr - lo_size, LinkLow);
    rel_waits := 1;
    rel_ph := RWaitLink;
  else
    rel_ph := RApply;
  end;
end;

rule "allocator link done"
  rel_ph = RWaitLink & rel_waits = 0
==>
begin
  rel_ph := RApply;
end;

rule "allocator merge"
  rel_ph = RApply
==>
var ms: word_t; me: size_t; lstart: word_t;
begin
  for w: word_t do
    if w >= rel_addr & w < rel_addr + rel_size then
      assert own[w] "a word is released that was not handed out";
      own[w] := false;
    end;
  end;
  ms := rel_addr;
  me := rel_addr + rel_size;
  if lo = Fragment then
    ms := rel_addr - 1;
  elsif lo = Block then
    lstart := rel_addr - lo_size;
    unlink(list_of(lo_size), lstart, lo_prev, lo_next);
    ms := lstart;
    if hi = Block then
      if hi_prev = lstart then hi_prev := lo_prev; end;
      if hi_next = lstart then hi_next := lo_next; end;
    end;
  end;
  if hi = Fragment then
    me := me + 1;
  elsif hi = Block then
    unlink(list_of(hi_size), me, hi_prev, hi_next);
    me := me + hi_size;
  end;
  place_free(ms, me - ms);
  if rel_relist then hold := false; end;
  rel_ph := RIdle;
  undefine rel_addr;
  undefine rel_size;
  undefine rel_relist;
  undefine lo_size;
  undefine lo_prev;
  undefine lo_next;
  undefine hi_size;
  undefine hi_prev;
  undefine hi_next;
  lo := NoMerge;
  hi := NoMerge;
end;

rule "allocator return"
  nrets > 0
==>
var r: return_t; l: list_t;
begin
  r := rets[0];
  for j: 0..ReturnLen-2 do
    if j < nrets - 1 then rets[j] := rets[j + 1]; end;
  end;
  undefine rets[nrets - 1];
  nrets := nrets - 1;
  switch r.what
  case Refill:
    assert refill_busy "refill return with no refill outstanding";
    l := refill_list;
    assert r.cell.free "refill read a word that is not free";
    list[l].known := true;
    if r.cell.next != Words then list[l].n := r.cell.next; else undefine list[l].n; end;
    if l = 1 then list[l].hsize := r.cell.size; end;
    refill_busy := false;
    undefine refill_list;
  case ProbeLow:
    assert rel_ph = RWaitProbe "unexpected low probe";
    if r.cell.free then
      if r.cell.size = 1 then
        lo := Fragment;
      else
        lo := Block;
        lo_size := r.cell.size;
        assert lo_size <= rel_addr "a size tag points below the memory";
      end;
    end;
    rel_waits := rel_waits - 1;
  case ProbeHigh:
    assert rel_ph = RWaitProbe "unexpected high probe";
    if r.cell.free then
      if r.cell.size = 1 then
        hi := Fragment;
      else
        assert !isundefined(r.cell.next) "an upper neighbour's first word carries a stale end tag";
        hi := Block;
        hi_size := r.cell.size;
        hi_next := r.cell.next;
        hi_prev := r.cell.prev;
      end;
    end;
    rel_waits := rel_waits - 1;
  case LinkLow:
    assert rel_ph = RWaitLink "unexpected link read";
    assert r.cell.free & r.cell.size = lo_size "size tags of a free block disagree";
    lo_next := r.cell.next;
    lo_prev := r.cell.prev;
    rel_waits := rel_waits - 1;
  end;
end;

rule "allocator issue slot"
  naq > 0 & can_issue() & (aq[0].rd | credit_node > 0)
==>
var e: issue_t; s: slot_t;
begin
  e := aq[0];
  for j: 0..IssueLen-2 do
    if j < naq - 1 then aq[j] := aq[j + 1]; end;
  end;
  undefine aq[naq - 1];
  naq := naq - 1;
  s := new_slot(Allocator);
  if e.rd then
    s.rd := true;
    s.ra := e.addr;
    s.what := e.what;
  else
    s.wr := true;
    s.wa := e.addr;
    credit_node := credit_node - 1;
    fifo_node[fifo_node_count] := e.data;
    fifo_node_count := fifo_node_count + 1;
  end;
  append_a(s);
end;

-- pipeline

rule "stage A"
  na > 0 & nb < QueueLen
==>
var s: slot_t;
begin
  s := qa[0];
  for j: 0..QueueLen-2 do
    if j < na - 1 then qa[j] := qa[j + 1]; end;
  end;
  undefine qa[na - 1];
  na := na - 1;
  if s.look | s.walk then
    s.blk := root.blk;
    s.ver := root.ver;
    if s.walk then
      eng_old := root.blk;
      eng_oldsize := root.size;
      eng_reads := eng_reads - 1;
    end;
  end;
  if s.wroot then
    assert fifo_root_full "commit slot finds no write data";
    root := fifo_root;
    undefine fifo_root;
    fifo_root_full := false;
    credit_root := 1;
  end;
  qb[nb] := s;
  nb := nb + 1;
end;

procedure stage_b(var s: slot_t; recirculate: boolean);
var r: return_t; w: write_t;
begin
  if s.look then
    if recirculate then
      s.pass2 := true;
      rq := s;
      rqv := true;
      return;
    end;
    assert !mem[s.blk].free "a lookup reads a free word";
    assert mem[s.blk].ver = s.ver "a lookup sees a mix of two tables";
  end;
  if s.walk then
    assert !mem[s.blk].free "a walk reads a free word";
    eng_reads := eng_reads - 1;
  end;
  if s.rd then
    if s.who = Engine then
      eng_reads := eng_reads - 1;
    else
      assert nrets < ReturnLen "allocator return overflow";
      undefine r;
      r.what := s.what;
      r.cell := mem[s.ra];
      r.perr := false;
      rets[nrets] := r;
      nrets := nrets + 1;
    end;
  end;
  if s.wr then
    assert fifo_node_count > 0 "write slot finds no write data";
    w := fifo_node[0];
    for j: 0..FifoDepth-2 do
      if j < fifo_node_count - 1 then fifo_node[j] := fifo_node[j + 1]; end;
    end;
    undefine fifo_node[fifo_node_count - 1];
    fifo_node_count := fifo_node_count - 1;
    credit_node := credit_node + 1;
    assert w.addr = s.wa "write data pairs with the wrong slot";
    switch w.op
    case WrCell:
      mem[s.wa] := w.cell;
    case WrNext:
      mem[s.wa].next := w.link;
    case WrPrev:
      mem[s.wa].prev := w.link;
    end;
  end;
  finish_b(s);
end;

rule "stage B"
  !rqv & nb > 0
==>
var s: slot_t;
begin
  s := qb[0];
  for j: 0..QueueLen-2 do
    if j < nb - 1 then qb[j] := qb[j + 1]; end;
  end;
  undefine qb[nb - 1];
  nb := nb - 1;
  stage_b(s, false);
end;

rule "stage B recirculates a lookup"
  !rqv & nb > 0 & qb[0].look & !qb[0].pass2
==>
var s: slot_t;
begin
  s := qb[0];
  for j: 0..QueueLen-2 do
    if j < nb - 1 then qb[j] := qb[j + 1]; end;
  end;
  undefine qb[nb - 1];
  nb := nb - 1;
  stage_b(s, true);
end;

rule "stage B pass 2"
  rqv
==>
var s: slot_t;
begin
  s := rq;
  undefine rq;
  rqv := false;
  stage_b(s, false);
end;

ruleset which: 0..1 do
  rule "engine read meets bad parity"
    perr_left > 0 & eng_reads > 0 & nb > 0
    & (which = 0 & qb[0].walk | which = 1 & qb[0].rd & qb[0].who = Engine)
    & !rqv
  ==>
  begin
    perr_left := 0;
    eng_perr := true;
    -- the read still completes; only its parity is bad
  end;
end;

rule "retire"
  rcount > 0 & rob_used[rhead] & rob_done[rhead]
==>
begin
  if rob_look[rhead] then
    looks_retired := looks_retired + 1;
  end;
  for i: 0..DeferDepth-1 do
    if i < ndq then
      if dq[i].tagged & !dq[i].ready then
        if dq[i].seq = rhead then dq[i].ready := true; end;
      end;
    end;
  end;
  rob_used[rhead] := false;
  undefine rob_done[rhead];
  undefine rob_look[rhead];
  rhead := (rhead + 1) % Seqs;
  rcount := rcount - 1;
end;

rule "finished"
  eng_ph = EDone & looks_retired = Lookups & rcount = 0 & ndq = 0 & rel_ph = RIdle
  & !refill_busy & naq = 0 & nrets = 0 & !relist_pending
  & !needs_refill(0) & !needs_refill(1)
==>
begin
end;

invariant "fifo credits match their fifos"
  credit_node + fifo_node_count = FifoDepth
  & (credit_root = 1) = !fifo_root_full;

invariant "a known list of two or more blocks names its next block"
  forall l: list_t do
    !(list[l].known & list[l].cnt >= 2) | !isundefined(list[l].n)
  end;

invariant "a listed head is a free word once its writes have landed"
  naq > 0 | fifo_node_count > 0 |
  forall l: list_t do
    list[l].cnt = 0 | (list[l].h != Words & mem[list[l].h].free)
  end;

startstate
begin
  for w: word_t do
    undefine mem[w];
    own[w] := false;
  end;
  -- two-word blocks: free at 0, 4 and 8, live at 2 (reachable) and 6
  mem[0].free := true; mem[0].size := 2; mem[0].next := 4; mem[0].prev := Words;
  mem[1].free := true; mem[1].size := 2;
  mem[4].free := true; mem[4].size := 2; mem[4].next := 8; mem[4].prev := 0;
  mem[5].free := true; mem[5].size := 2;
  mem[8].free := true; mem[8].size := 2; mem[8].next := Words; mem[8].prev := 4;
  mem[9].free := true; mem[9].size := 2;
  for w: word_t do
    if w = 2 | w = 3 | w = 6 | w = 7 then
      mem[w].free := false;
      mem[w].ver := 0;
      own[w] := true;
    end;
  end;
  root.blk := 2;
  root.size := 2;
  root.ver := 0;
  perr_left := 1;

  for i: 0..QueueLen-1 do undefine qa[i]; undefine qb[i]; end;
  na := 0;
  nb := 0;
  undefine rq;
  rqv := false;
  for q: seq_t do
    rob_used[q] := false;
    undefine rob_done[q];
    undefine rob_look[q];
  end;
  rhead := 0;
  rcount := 0;
  nextseq := 0;

  undefine fifo_root;
  fifo_root_full := false;
  for i: 0..FifoDepth-1 do undefine fifo_node[i]; end;
  fifo_node_count := 0;
  credit_root := 1;
  credit_node := FifoDepth;
  looks_issued := 0;
  looks_retired := 0;

  eng_cmd := 1;
  eng_ph := EWalk;
  undefine eng_size;
  undefine eng_old;
  undefine eng_oldsize;
  undefine eng_blk;
  eng_built := 0;
  eng_reads := 0;
  eng_perr := false;
  eng_live_size := 2;

  list[0].h := 0;
  list[0].n := 4;
  list[0].cnt := 3;
  list[0].known := true;
  undefine list[0].hsize;
  list[1].h := Words;
  undefine list[1].n;
  list[1].cnt := 0;
  list[1].known := true;
  undefine list[1].hsize;
  refill_busy := false;
  undefine refill_list;
  for i: 0..DeferDepth-1 do undefine dq[i]; end;
  ndq := 0;
  alog_valid := false;
  undefine alog_addr;
  undefine alog_size;
  relist_pending := false;
  hold := false;
  req_valid := false;
  rsp_valid := false;
  undefine rsp_ok;
  undefine rsp_addr;

  rel_ph := RIdle;
  undefine rel_addr;
  undefine rel_size;
  undefine rel_relist;
  rel_waits := 0;
  lo := NoMerge;
  hi := NoMerge;
  undefine lo_size;
  undefine lo_prev;
  undefine lo_next;
  undefine hi_size;
  undefine hi_prev;
  undefine hi_next;
  for i: 0..IssueLen-1 do undefine aq[i]; end;
  naq := 0;
  for i: 0..ReturnLen-1 do undefine rets[i]; end;
  nrets := 0;
end;
