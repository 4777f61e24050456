-- Page lifecycle message model

const
  NSEQ: 2;
  NPAGE: 3;
  TPP: 2;
  MAXT: 4;
  NLP: 2;
  RBIG: 2;
  RSMALL: 1;

type
  Seq: 1..NSEQ;
  SeqOpt: 0..NSEQ;
  Page: 1..NPAGE;
  PageOpt: 0..NPAGE;
  Pos: 0..MAXT-1;
  Len: 0..MAXT;
  LPage: 0..NLP-1;
  Row: 0..TPP-1;
  Cnt: -1..NSEQ;
  HzCnt: 0..NSEQ * (NLP + 1);
  Epoch: 0..1;
  Ring: 1..RBIG;

  SeqState: enum {SClosed, SOpen, SClosing, SForking, SChild};
  JobPhase: enum {JIdle, JAdmitted, JCopying, JAppending, JWriting, JReading};

  RowData: record
    valid: boolean;
    seq: SeqOpt;
    lp: LPage;
  end;

  PageRec: record
    onstack: boolean;
    cnt: Cnt;
    hz: HzCnt;
    deferred: boolean;
    gated: boolean;
    gaterow: Row;
    rows: array [Row] of RowData;
  end;

  SeqRec: record
    st: SeqState;
    shared: boolean;
    parent: SeqOpt;
    forkchild: SeqOpt;
    len: Len;
    map: array [LPage] of PageOpt;
    ringepoch: Epoch;
    used: boolean;
  end;

  JobRec: record
    phase: JobPhase;
    t: Pos;
    epoch: Epoch;
    r: Ring;
    newpage: PageOpt;
    spare: PageOpt;
    tail: PageOpt;
    src: PageOpt;
    reg: array [LPage] of PageOpt;
    issued: array [LPage] of boolean;
    aborted: boolean;
  end;

var
  pages: array [Page] of PageRec;
  seqs: array [Seq] of SeqRec;
  jobs: array [Seq] of JobRec;
  cur: Epoch;
  rcfg: array [Epoch] of Ring;
  flipped: boolean;
  ackpending: boolean;

-- Helpers

function lineage(s: Seq; w: SeqOpt): boolean;
begin
  return w = s | (w != 0 & seqs[s].parent = w);
end;

function refs(p: Page): 0..NSEQ * NLP + 2 * NSEQ;
var n: 0..NSEQ * NLP + 2 * NSEQ;
begin
  n := 0;
  for s: Seq do
    for lp: LPage do
      if seqs[s].map[lp] = p then n := n + 1; endif;
    endfor;
    if jobs[s].phase != JIdle then
      if jobs[s].newpage = p then n := n + 1; endif;
      if jobs[s].spare = p then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function pending(p: Page): HzCnt;
var n: HzCnt;
begin
  n := 0;
  for s: Seq do
    if jobs[s].phase != JIdle then
      for lp: LPage do
        if jobs[s].reg[lp] = p then n := n + 1; endif;
      endfor;
      if jobs[s].src = p then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function freecount(): 0..NPAGE;
var n: 0..NPAGE;
begin
  n := 0;
  for p: Page do
    if pages[p].onstack then n := n + 1; endif;
  endfor;
  return n;
end;

function oldjobs(e: Epoch): boolean;
begin
  return exists s: Seq do jobs[s].phase != JIdle & jobs[s].epoch = e endexists;
end;

-- Take the lowest free page, count 0
procedure pop(var p: PageOpt);
begin
  p := 0;
  for q: Page do
    if p = 0 & pages[q].onstack then
      p := q;
    endif;
  endfor;
  assert p != 0 "pop from an empty stack";
  pages[p].onstack := false;
  pages[p].cnt := 0;
  for r: Row do
    undefine pages[p].rows[r];
    pages[p].rows[r].valid := false;
  endfor;
end;

-- Return a page to its stack, or defer while a read is pending
procedure free_page(p: Page);
begin
  pages[p].cnt := -1;
  if pages[p].hz > 0 then
    pages[p].deferred := true;
  else
    pages[p].onstack := true;
  endif;
end;

procedure decref(p: Page);
begin
  assert pages[p].cnt >= 0 "decrement of an unreferenced page";
  if pages[p].cnt > 0 then
    pages[p].cnt := pages[p].cnt - 1;
  else
    free_page(p);
  endif;
end;

procedure retire(p: Page);
begin
  assert pages[p].hz > 0 "retire without registration";
  pages[p].hz := pages[p].hz - 1;
  if pages[p].hz = 0 & pages[p].deferred then
    pages[p].deferred := false;
    pages[p].onstack := true;
  endif;
end;

-- Release ring pages outside the window of length r for a sequence of length n
procedure remap(s: Seq; r: Ring; n: Len);
var newest: 0..NLP;
begin
  if n > 0 then
    newest := (n - 1) / TPP;
    for lp: LPage do
      if seqs[s].map[lp] != 0 & lp + r <= newest then
        decref(seqs[s].map[lp]);
        seqs[s].map[lp] := 0;
      endif;
    endfor;
  endif;
  seqs[s].ringepoch := cur;
end;

procedure clear_job(s: Seq);
begin
  undefine jobs[s];
  jobs[s].phase := JIdle;
end;

startstate
begin
  for p: Page do
    undefine pages[p];
    pages[p].onstack := true;
    pages[p].cnt := -1;
    pages[p].hz := 0;
    pages[p].deferred := false;
    pages[p].gated := false;
    for r: Row do
      pages[p].rows[r].valid := false;
    endfor;
  endfor;
  for s: Seq do
    undefine seqs[s];
    seqs[s].st := SClosed;
    seqs[s].shared := false;
    seqs[s].parent := 0;
    seqs[s].forkchild := 0;
    seqs[s].len := 0;
    seqs[s].ringepoch := 0;
    seqs[s].used := false;
    for lp: LPage do
      seqs[s].map[lp] := 0;
    endfor;
    clear_job(s);
  endfor;
  cur := 0;
  rcfg[0] := RBIG;
  rcfg[1] := RBIG;
  flipped := false;
  ackpending := false;
end;

-- Commands

ruleset s: Seq do
  rule "open"
    seqs[s].st = SClosed & jobs[s].phase = JIdle & !seqs[s].used
  ==>
  begin
    seqs[s].st := SOpen;
    seqs[s].used := true;
    seqs[s].len := 0;
    seqs[s].shared := false;
    seqs[s].parent := 0;
    seqs[s].ringepoch := cur;
  end;

  -- Admission takes a tail page at a page start and a spare while shared
  rule "admit job"
    seqs[s].st = SOpen & jobs[s].phase = JIdle & seqs[s].len < MAXT
    & freecount() >= (seqs[s].len % TPP = 0 ? 1 : 0)
                     + (seqs[s].shared & seqs[s].len % TPP != 0 ? 1 : 0)
  ==>
  var p: PageOpt;
  begin
    jobs[s].phase := JAdmitted;
    jobs[s].t := seqs[s].len;
    jobs[s].epoch := cur;
    jobs[s].r := rcfg[cur];
    jobs[s].newpage := 0;
    jobs[s].spare := 0;
    jobs[s].tail := 0;
    jobs[s].src := 0;
    jobs[s].aborted := false;
    for lp: LPage do
      jobs[s].reg[lp] := 0;
      jobs[s].issued[lp] := false;
    endfor;
    if seqs[s].len % TPP = 0 then
      pop(p);
      jobs[s].newpage := p;
    elsif seqs[s].shared then
      pop(p);
      jobs[s].spare := p;
    endif;
  end;

  -- Translation: remap, register pages, map the tail, decide the copy
  rule "translate"
    jobs[s].phase = JAdmitted
  ==>
  var lo: 0..NLP;
  var tlp: LPage;
  var old: PageOpt;
  begin
    tlp := jobs[s].t / TPP;
    if jobs[s].epoch = cur & seqs[s].ringepoch != cur then
      remap(s, jobs[s].r, seqs[s].len);
    endif;
    assert seqs[s].ringepoch = jobs[s].epoch "job met a ring of another epoch";
    if jobs[s].newpage != 0 then
      -- Slide: the slot's previous page leaves before the new one enters
      for lp: LPage do
        if seqs[s].map[lp] != 0 & lp + jobs[s].r <= tlp then
          decref(seqs[s].map[lp]);
          seqs[s].map[lp] := 0;
        endif;
      endfor;
      seqs[s].map[tlp] := jobs[s].newpage;
      jobs[s].tail := jobs[s].newpage;
      jobs[s].newpage := 0;
    else
      old := seqs[s].map[tlp];
      assert old != 0 "tail page not mapped";
      if seqs[s].shared then
        -- Register the copy source before touching its count
        jobs[s].src := old;
        pages[old].hz := pages[old].hz + 1;
        if pages[old].cnt > 0 then
          pages[old].cnt := pages[old].cnt - 1;
          seqs[s].map[tlp] := jobs[s].spare;
          jobs[s].tail := jobs[s].spare;
          jobs[s].spare := 0;
        else
          jobs[s].tail := old;
          decref(jobs[s].spare);
          jobs[s].spare := 0;
          retire(old);
          jobs[s].src := 0;
        endif;
      else
        jobs[s].tail := old;
      endif;
    endif;
    -- Register every page of the window
    lo := (tlp + 1 >= jobs[s].r) ? tlp + 1 - jobs[s].r : 0;
    for lp: LPage do
      if lp >= lo & lp <= tlp then
        assert seqs[s].map[lp] != 0 "window page not mapped";
        jobs[s].reg[lp] := seqs[s].map[lp];
        pages[seqs[s].map[lp]].hz := pages[seqs[s].map[lp]].hz + 1;
      endif;
    endfor;
    -- Gate entry made when the append is accepted
    pages[jobs[s].tail].gated := true;
    pages[jobs[s].tail].gaterow := jobs[s].t % TPP;
    if jobs[s].src != 0 then
      jobs[s].phase := JCopying;
    else
      jobs[s].phase := JAppending;
    endif;
  end;

  -- Copy-on-write of the live rows; its last beat retires the source
  rule "copy"
    jobs[s].phase = JCopying
  ==>
  var src: Page;
  var dst: Page;
  begin
    src := jobs[s].src;
    dst := jobs[s].tail;
    for r: Row do
      if r < jobs[s].t % TPP then
        assert pages[src].rows[r].valid "copy of an unwritten row";
        pages[dst].rows[r] := pages[src].rows[r];
      endif;
    endfor;
    retire(src);
    jobs[s].src := 0;
    jobs[s].phase := JAppending;
  end;

  rule "append write"
    jobs[s].phase = JAppending
  ==>
  begin
    pages[jobs[s].tail].rows[jobs[s].t % TPP].valid := true;
    pages[jobs[s].tail].rows[jobs[s].t % TPP].seq := s;
    pages[jobs[s].tail].rows[jobs[s].t % TPP].lp := jobs[s].t / TPP;
    jobs[s].phase := JWriting;
  end;

  rule "append write response"
    jobs[s].phase = JWriting
  ==>
  begin
    pages[jobs[s].tail].gated := false;
    undefine pages[jobs[s].tail].gaterow;
    jobs[s].phase := JReading;
  end;

  ruleset lp: LPage do
    -- A read of the gated row waits for its write response
    rule "read issue"
      jobs[s].phase != JIdle & jobs[s].phase != JAdmitted
      & jobs[s].reg[lp] != 0 & !jobs[s].issued[lp]
      & !(pages[jobs[s].reg[lp]].gated & jobs[s].reg[lp] = jobs[s].tail)
    ==>
    begin
      jobs[s].issued[lp] := true;
    end;

    rule "read landing"
      jobs[s].phase != JIdle & jobs[s].reg[lp] != 0 & jobs[s].issued[lp]
    ==>
    var p: Page;
    begin
      p := jobs[s].reg[lp];
      for r: Row do
        if lp * TPP + r <= jobs[s].t then
          assert pages[p].rows[r].valid "read of an unwritten row";
          assert pages[p].rows[r].lp = lp "read of another page's token";
          assert lineage(s, pages[p].rows[r].seq) "read of another sequence's data";
        endif;
      endfor;
      jobs[s].reg[lp] := 0;
      jobs[s].issued[lp] := false;
      retire(p);
    end;
  endruleset;

  rule "job done"
    jobs[s].phase = JReading
    & forall lp: LPage do jobs[s].reg[lp] = 0 endforall
  ==>
  begin
    if !jobs[s].aborted then
      seqs[s].len := jobs[s].t + 1;
    endif;
    clear_job(s);
  end;

  -- A control command waits while its sequence has another in progress
  rule "close"
    seqs[s].st = SOpen
  ==>
  begin
    seqs[s].st := SClosing;
  end;

  rule "abort"
    seqs[s].st = SOpen
  ==>
  begin
    seqs[s].st := SClosing;
    if jobs[s].phase != JIdle then
      jobs[s].aborted := true;
    endif;
  end;

  rule "close walk"
    seqs[s].st = SClosing & jobs[s].phase = JIdle
  ==>
  begin
    for lp: LPage do
      if seqs[s].map[lp] != 0 then
        decref(seqs[s].map[lp]);
        seqs[s].map[lp] := 0;
      endif;
    endfor;
    seqs[s].st := SClosed;
    seqs[s].shared := false;
    seqs[s].parent := 0;
    seqs[s].len := 0;
  end;

  ruleset c: Seq do
    rule "fork"
      s != c & seqs[s].st = SOpen & seqs[c].st = SClosed & jobs[c].phase = JIdle
      & seqs[s].parent = 0 & !seqs[c].used
    ==>
    begin
      seqs[s].st := SForking;
      seqs[s].forkchild := c;
      seqs[c].st := SChild;
      seqs[c].used := true;
    end;
  endruleset;

  -- Fork walker after the parent drains: bring the ring forward, then share
  rule "fork walk"
    seqs[s].st = SForking & jobs[s].phase = JIdle
  ==>
  var c: Seq;
  begin
    c := seqs[s].forkchild;
    if seqs[s].ringepoch != cur then
      remap(s, rcfg[cur], seqs[s].len);
    endif;
    for lp: LPage do
      seqs[c].map[lp] := seqs[s].map[lp];
      if seqs[s].map[lp] != 0 then
        assert pages[seqs[s].map[lp]].cnt < NSEQ "count overflow";
        pages[seqs[s].map[lp]].cnt := pages[seqs[s].map[lp]].cnt + 1;
      endif;
    endfor;
    seqs[c].st := SOpen;
    seqs[c].len := seqs[s].len;
    seqs[c].shared := true;
    seqs[c].parent := s;
    seqs[c].ringepoch := cur;
    seqs[s].shared := true;
    seqs[s].st := SOpen;
    seqs[s].forkchild := 0;
  end;

  -- Background remap of a ring no job visits, after the old epoch retires
  rule "background remap"
    flipped & seqs[s].st = SOpen & seqs[s].ringepoch != cur & !oldjobs(1 - cur)
    & jobs[s].phase = JIdle
  ==>
  begin
    remap(s, rcfg[cur], seqs[s].len);
  end;
endruleset;

-- One window shrink through a commit
rule "commit shrink"
  !flipped & !ackpending
  & forall s: Seq do seqs[s].st != SForking endforall
==>
begin
  cur := 1 - cur;
  rcfg[cur] := RSMALL;
  flipped := true;
  ackpending := true;
end;

rule "acknowledge"
  ackpending & !oldjobs(1 - cur)
==>
begin
  assert !oldjobs(1 - cur) "acknowledged before old-epoch retirement";
  ackpending := false;
end;

-- Invariants

invariant "ownership: on the stack or referenced with the correct count"
  forall p: Page do
    (pages[p].onstack -> (pages[p].cnt = -1 & pages[p].hz = 0 & !pages[p].deferred & refs(p) = 0))
    & (pages[p].deferred -> (!pages[p].onstack & pages[p].cnt = -1 & refs(p) = 0 & pages[p].hz > 0))
    & ((!pages[p].onstack & !pages[p].deferred) -> (pages[p].cnt + 1 = refs(p)))
  endforall;

invariant "no reuse in flight: pending reads are registered"
  forall p: Page do
    pages[p].hz = pending(p)
  endforall;

invariant "a gated page belongs to a writing job"
  forall p: Page do
    pages[p].gated -> exists s: Seq do jobs[s].phase != JIdle & jobs[s].tail = p endexists
  endforall;

invariant "one live epoch change at a time"
  !ackpending | flipped;

-- The end of a bounded run, not a deadlock
rule "quiescent"
  !ackpending
  & forall s: Seq do seqs[s].used & seqs[s].st = SClosed & jobs[s].phase = JIdle endforall
==>
begin
end;
