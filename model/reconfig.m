-- Pool, reservation and reconfiguration model

const
  NSEQ: 2;
  NPAGE: 5;
  LOCAL_INIT: 4;
  HZN: 1;
  MAXT: 3;
  RMAX: 2;
  NMOVE: 1;
  MAXCHG: 2;
  NJOB: 2;

type
  Seq: 1..NSEQ;
  SeqOpt: 0..NSEQ;
  Page: 1..NPAGE;
  PageOpt: 0..NPAGE;
  Count: 0..NPAGE;
  Pos: 0..MAXT-1;
  Len: 0..MAXT;
  RLen: 1..RMAX;
  HdrLen: 0..RMAX;
  Slot: 0..RMAX-1;
  Item: 0..RMAX-1;
  Cnt: -1..NSEQ-1;
  Epoch: 0..1;
  Changes: 0..MAXCHG;
  Job: 1..NJOB;
  Commit: 0..NSEQ * RMAX;

  Where: enum {OnLocal, OnGlobal, Out};
  Pool: enum {PLocal, PGlobal};
  SeqState: enum {SClosed, SOpening, SOpen, SClosing, SForking, SChild};
  JobPhase: enum {JIdle, JAdmitted, JReading};

  PageRec: record
    where: Where;
    pool: Pool;
    cnt: Cnt;
    hz: 0..NSEQ * NJOB;
    deferred: boolean;
  end;

  Entry: record
    page: PageOpt;
    lp: Pos;
  end;

  SeqRec: record
    st: SeqState;
    hdr: HdrLen;
    ring: array [Slot] of Entry;
    len: Len;
    next: Len;
    sink: PageOpt;
    resr: HdrLen;
    child: SeqOpt;
    used: boolean;
  end;

  JobRec: record
    phase: JobPhase;
    t: Pos;
    epoch: Epoch;
    rj: RLen;
    list: array [Item] of PageOpt;
    reg: PageOpt;
  end;

var
  pages: array [Page] of PageRec;
  seqs: array [Seq] of SeqRec;
  jobs: array [Seq] of array [Job] of JobRec;
  cur: Epoch;
  rcfg: array [Epoch] of RLen;
  ackpending: boolean;
  changes: Changes;
  lsize: Count;
  gsize: Count;
  lfree: Count;
  gfree: Count;
  owedg: Count;
  owedl: Count;
  held: 0..NSEQ;
  committed: Commit;
  -- Background walker: the table of its step and what it read
  wseq: SeqOpt;
  wring: array [Slot] of Entry;
  whdr: HdrLen;
  wlen: Len;

-- Helpers

function rcur(): RLen;
begin
  return rcfg[cur];
end;

function maxlen(a: HdrLen; b: HdrLen): HdrLen;
begin
  if a > b then return a; else return b; endif;
end;

function reserved(s: Seq): boolean;
begin
  return seqs[s].st = SOpening | seqs[s].st = SOpen | seqs[s].st = SClosing
         | seqs[s].st = SForking | (seqs[s].st = SChild & seqs[s].resr != 0);
end;

-- Pages that sequence s is owed by the committed count
function need(s: Seq): HdrLen;
begin
  if !reserved(s) then
    return 0;
  elsif seqs[s].hdr = 0 then
    return seqs[s].resr;
  else
    return maxlen(seqs[s].hdr, rcur());
  endif;
end;

function needsum(): 0..NSEQ * RMAX;
var n: 0..NSEQ * RMAX;
begin
  n := 0;
  for s: Seq do n := n + need(s); endfor;
  return n;
end;

function refs(p: Page): 0..NSEQ * (RMAX + 1);
var n: 0..NSEQ * (RMAX + 1);
begin
  n := 0;
  for s: Seq do
    for k: Slot do
      if seqs[s].ring[k].page = p then n := n + 1; endif;
    endfor;
    if seqs[s].sink = p then n := n + 1; endif;
  endfor;
  return n;
end;

function pending(p: Page): 0..NSEQ * NJOB;
var n: 0..NSEQ * NJOB;
begin
  n := 0;
  for s: Seq do
    for j: Job do
      if jobs[s][j].phase = JReading & jobs[s][j].reg = p then n := n + 1; endif;
    endfor;
  endfor;
  return n;
end;

function wanted(p: Page): boolean;
begin
  return exists s: Seq do exists j: Job do
    jobs[s][j].phase = JReading
    & exists i: Item do jobs[s][j].list[i] = p endexists
  endexists endexists;
end;

-- A job still in the block-table stage, with pages not yet registered
function listing(): boolean;
begin
  return exists s: Seq do exists j: Job do
    jobs[s][j].phase = JReading
    & exists i: Item do jobs[s][j].list[i] != 0 endexists
  endexists endexists;
end;

function idle(s: Seq): boolean;
begin
  return forall j: Job do jobs[s][j].phase = JIdle endforall;
end;

function tracked(): 0..NPAGE;
var n: 0..NPAGE;
begin
  n := 0;
  for p: Page do
    if pages[p].hz > 0 then n := n + 1; endif;
  endfor;
  return n;
end;

function stacked(w: Where): Count;
var n: Count;
begin
  n := 0;
  for p: Page do
    if pages[p].where = w then n := n + 1; endif;
  endfor;
  return n;
end;

function outof(l: Pool): Count;
var n: Count;
begin
  n := 0;
  for p: Page do
    if pages[p].where = Out & pages[p].pool = l then n := n + 1; endif;
  endfor;
  return n;
end;

-- Local pages held by rings, not counting deferred ones
function inuse(): Count;
var n: Count;
begin
  n := 0;
  for p: Page do
    if pages[p].where = Out & pages[p].pool = PLocal & !pages[p].deferred then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function oldjobs(e: Epoch): boolean;
begin
  return exists s: Seq do exists j: Job do
    jobs[s][j].phase != JIdle & jobs[s][j].epoch = e
  endexists endexists;
end;

function mapped(s: Seq): HdrLen;
var n: HdrLen;
begin
  n := 0;
  for k: Slot do
    if seqs[s].ring[k].page != 0 then n := n + 1; endif;
  endfor;
  return n;
end;

-- An OPEN, FORK, CLOSE or ABORT between dispatch and completion
function command_busy(): boolean;
begin
  return exists s: Seq do
    seqs[s].st = SOpening | seqs[s].st = SClosing
    | seqs[s].st = SForking | seqs[s].st = SChild
  endexists;
end;

function remap_busy(): boolean;
begin
  return exists s: Seq do
    seqs[s].hdr != 0 & seqs[s].hdr != rcur()
  endexists;
end;

-- Sequences the grow adds pages for at its flip
function open_count(): 0..NSEQ;
var n: 0..NSEQ;
begin
  n := 0;
  for s: Seq do
    if seqs[s].st = SOpen | seqs[s].st = SClosing | seqs[s].st = SForking then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- Take the lowest page of one stack
procedure take(w: Where; var p: PageOpt);
begin
  p := 0;
  for q: Page do
    if p = 0 & pages[q].where = w then p := q; endif;
  endfor;
end;

-- Pop for a pool, from the giving stack while IDs are owed to it
procedure pop(l: Pool; var p: PageOpt);
begin
  if l = PLocal then
    assert inuse() < committed "local allocation beyond the reservations";
    assert lfree > 0 "local allocation with no free count";
    if owedl > 0 then
      take(OnGlobal, p);
      owedl := owedl - 1;
    else
      take(OnLocal, p);
    endif;
    assert p != 0 "local allocation found no page";
    lfree := lfree - 1;
  else
    assert gfree > 0 "global allocation with no free count";
    if owedg > 0 then
      take(OnLocal, p);
      owedg := owedg - 1;
    else
      take(OnGlobal, p);
    endif;
    assert p != 0 "global allocation found no page";
    gfree := gfree - 1;
  endif;
  assert pages[p].hz = 0 "reuse of a page with a read in flight";
  assert !wanted(p) "reuse of a page that a job has still to read";
  pages[p].where := Out;
  pages[p].pool := l;
  pages[p].cnt := 0;
end;

procedure push(p: Page);
begin
  if pages[p].pool = PLocal then
    pages[p].where := OnLocal;
    lfree := lfree + 1;
  else
    pages[p].where := OnGlobal;
    gfree := gfree + 1;
  endif;
end;

-- Free through the tracker: defer while a read is pending
procedure decref(p: Page);
begin
  assert pages[p].cnt >= 0 "decrement of an unreferenced page";
  if pages[p].cnt > 0 then
    pages[p].cnt := pages[p].cnt - 1;
  else
    pages[p].cnt := -1;
    if pages[p].hz > 0 then
      pages[p].deferred := true;
    else
      push(p);
    endif;
  endif;
end;

procedure retire(p: Page);
begin
  assert pages[p].hz > 0 "retire without registration";
  pages[p].hz := pages[p].hz - 1;
  if pages[p].hz = 0 & pages[p].deferred then
    pages[p].deferred := false;
    push(p);
  endif;
end;

-- Lay a ring out with length rn, keeping logical pages N - rn + 1 to N
procedure remap(s: Seq; rn: RLen);
var keep: array [Slot] of Entry;
var hold: boolean;
begin
  for k: Slot do
    keep[k].page := 0;
    undefine keep[k].lp;
  endfor;
  for k: Slot do
    if seqs[s].ring[k].page != 0 then
      hold := seqs[s].ring[k].lp + rn >= seqs[s].len;
      if hold then
        assert keep[seqs[s].ring[k].lp % rn].page = 0 "two pages in one slot";
        keep[seqs[s].ring[k].lp % rn] := seqs[s].ring[k];
      else
        decref(seqs[s].ring[k].page);
      endif;
    endif;
  endfor;
  -- Return the shrink's pages of reservation with the new header
  if rn < seqs[s].hdr then
    committed := committed - (seqs[s].hdr - rn);
  endif;
  seqs[s].ring := keep;
  seqs[s].hdr := rn;
end;

procedure clear_job(s: Seq; j: Job);
begin
  undefine jobs[s][j];
  jobs[s][j].phase := JIdle;
end;

procedure clear_seq(s: Seq);
begin
  seqs[s].st := SClosed;
  seqs[s].hdr := 0;
  seqs[s].len := 0;
  seqs[s].next := 0;
  seqs[s].sink := 0;
  seqs[s].resr := 0;
  seqs[s].child := 0;
  for k: Slot do
    seqs[s].ring[k].page := 0;
    undefine seqs[s].ring[k].lp;
  endfor;
end;

-- Flip an epoch change to ring length r
procedure flip(r: RLen);
begin
  cur := 1 - cur;
  rcfg[cur] := r;
  ackpending := true;
  changes := changes + 1;
end;

startstate
begin
  for p: Page do
    pages[p].cnt := -1;
    pages[p].hz := 0;
    pages[p].deferred := false;
    if p <= NPAGE - LOCAL_INIT then
      pages[p].where := OnGlobal;
      pages[p].pool := PGlobal;
    else
      pages[p].where := OnLocal;
      pages[p].pool := PLocal;
    endif;
  endfor;
  for s: Seq do
    clear_seq(s);
    seqs[s].used := false;
    for j: Job do clear_job(s, j); endfor;
  endfor;
  cur := 0;
  rcfg[0] := RMAX;
  rcfg[1] := RMAX;
  ackpending := false;
  changes := 0;
  lsize := LOCAL_INIT;
  gsize := NPAGE - LOCAL_INIT;
  lfree := LOCAL_INIT;
  gfree := NPAGE - LOCAL_INIT;
  owedg := 0;
  owedl := 0;
  held := 0;
  committed := 0;
  wseq := 0;
  undefine wring;
  undefine whdr;
  undefine wlen;
end;

-- Commands

ruleset s: Seq do
  -- One check before any page is taken: hold the sink page, take the reservation.
  -- The sequences are alike, so sequence 1 is taken to open first.
  rule "open"
    seqs[s].st = SClosed & !seqs[s].used & idle(s) & (s = 1 | seqs[1].used)
    & gfree - held >= 1 & committed + rcur() <= lsize - HZN
  ==>
  begin
    seqs[s].used := true;
    seqs[s].st := SOpening;
    seqs[s].resr := rcur();
    committed := committed + rcur();
    held := held + 1;
  end;

  -- The OPEN walker maps the held page and writes the header
  rule "open header"
    seqs[s].st = SOpening
  ==>
  var p: PageOpt;
  begin
    pop(PGlobal, p);
    held := held - 1;
    seqs[s].sink := p;
    seqs[s].hdr := rcur();
    seqs[s].resr := 0;
    seqs[s].st := SOpen;
  end;

  rule "close"
    seqs[s].st = SOpen
  ==>
  begin
    seqs[s].st := SClosing;
  end;

  rule "close walk"
    seqs[s].st = SClosing & idle(s) & wseq != s
  ==>
  begin
    for k: Slot do
      if seqs[s].ring[k].page != 0 then
        decref(seqs[s].ring[k].page);
      endif;
    endfor;
    decref(seqs[s].sink);
    committed := committed - maxlen(seqs[s].hdr, rcur());
    clear_seq(s);
  end;

  ruleset c: Seq do
    rule "fork"
      s != c & seqs[s].st = SOpen & seqs[c].st = SClosed & !seqs[c].used
      & idle(c)
    ==>
    begin
      seqs[s].st := SForking;
      seqs[s].child := c;
      seqs[c].st := SChild;
      seqs[c].used := true;
    end;
  endruleset;

  -- Reserve for the child once the parent has drained and no ring is remapped
  rule "fork reserve"
    seqs[s].st = SForking & idle(s)
    & seqs[seqs[s].child].resr = 0 & !remap_busy()
  ==>
  var c: Seq;
  begin
    c := seqs[s].child;
    if committed + rcur() <= lsize - HZN then
      seqs[c].resr := rcur();
      committed := committed + rcur();
    else
      -- Retry: the child stays closed
      clear_seq(c);
      seqs[s].st := SOpen;
      seqs[s].child := 0;
    endif;
  end;

  -- Bring the parent to the current length, then share every page
  rule "fork walk"
    seqs[s].st = SForking & seqs[seqs[s].child].resr != 0 & wseq != s
  ==>
  var c: Seq;
  begin
    c := seqs[s].child;
    if seqs[s].hdr != rcur() then
      remap(s, rcur());
    endif;
    seqs[c].ring := seqs[s].ring;
    seqs[c].hdr := seqs[s].hdr;
    seqs[c].len := seqs[s].len;
    seqs[c].next := seqs[s].len;
    seqs[c].sink := seqs[s].sink;
    for k: Slot do
      if seqs[s].ring[k].page != 0 then
        pages[seqs[s].ring[k].page].cnt := pages[seqs[s].ring[k].page].cnt + 1;
      endif;
    endfor;
    pages[seqs[s].sink].cnt := pages[seqs[s].sink].cnt + 1;
    seqs[c].resr := 0;
    seqs[c].st := SOpen;
    seqs[s].st := SOpen;
    seqs[s].child := 0;
  end;

  -- Jobs

  -- Slot 1 holds the older job of the table
  rule "admit job"
    seqs[s].st = SOpen & seqs[s].next < MAXT & jobs[s][NJOB].phase = JIdle
  ==>
  var j: Job;
  begin
    j := (jobs[s][1].phase = JIdle) ? 1 : 2;
    jobs[s][j].phase := JAdmitted;
    jobs[s][j].t := seqs[s].next;
    jobs[s][j].epoch := cur;
    jobs[s][j].rj := rcur();
    for i: Item do jobs[s][j].list[i] := 0; endfor;
    jobs[s][j].reg := 0;
    seqs[s].next := seqs[s].next + 1;
  end;

  ruleset j: Job do
    -- Block-table stage in job order: grow remap, slide, page list
    rule "translate"
      jobs[s][j].phase = JAdmitted & (j = 1 | jobs[s][1].phase != JAdmitted)
      & !listing() & wseq != s
    ==>
    var k: Slot;
    var p: PageOpt;
    var n: 0..RMAX;
    begin
      if jobs[s][j].rj > seqs[s].hdr then
        assert jobs[s][j].rj = rcur() "remap to a length that is not current";
        remap(s, jobs[s][j].rj);
      endif;
      k := jobs[s][j].t % seqs[s].hdr;
      -- Release the slot's page before the new one is taken
      if seqs[s].ring[k].page != 0 then
        assert seqs[s].ring[k].lp != jobs[s][j].t "logical page mapped twice";
        decref(seqs[s].ring[k].page);
        seqs[s].ring[k].page := 0;
      endif;
      pop(PLocal, p);
      seqs[s].ring[k].page := p;
      seqs[s].ring[k].lp := jobs[s][j].t;
      seqs[s].len := jobs[s][j].t + 1;
      -- Attend the ring pages of the job's own window
      n := 0;
      for m: Slot do
        if seqs[s].ring[m].page != 0
           & seqs[s].ring[m].lp + jobs[s][j].rj > jobs[s][j].t then
          jobs[s][j].list[n] := seqs[s].ring[m].page;
          n := n + 1;
        endif;
      endfor;
      jobs[s][j].phase := JReading;
    end;

    -- Hand one page to the fetch, registered with the tracker
    rule "register read"
      jobs[s][j].phase = JReading & jobs[s][j].reg = 0
      & exists i: Item do jobs[s][j].list[i] != 0 endexists
    ==>
    var p: PageOpt;
    var done: boolean;
    begin
      done := false;
      for i: Item do
        if !done & jobs[s][j].list[i] != 0 then
          p := jobs[s][j].list[i];
          if pages[p].hz > 0 | tracked() < HZN then
            assert pages[p].where = Out & !pages[p].deferred | pages[p].hz > 0
              "registration of a free page";
            pages[p].hz := pages[p].hz + 1;
            jobs[s][j].reg := p;
            jobs[s][j].list[i] := 0;
          endif;
          done := true;
        endif;
      endfor;
    end;

    rule "read landing"
      jobs[s][j].phase = JReading & jobs[s][j].reg != 0
    ==>
    begin
      retire(jobs[s][j].reg);
      jobs[s][j].reg := 0;
    end;

    -- Keep the older job in slot 1
    rule "job done"
      jobs[s][j].phase = JReading & jobs[s][j].reg = 0
      & forall i: Item do jobs[s][j].list[i] = 0 endforall
    ==>
    begin
      if j = 1 then
        jobs[s][1] := jobs[s][2];
        clear_job(s, 2);
      else
        clear_job(s, 2);
      endif;
    end;
  endruleset;

  -- Background walker, after the old epoch has retired
  rule "walker read"
    wseq = 0 & seqs[s].hdr != 0 & seqs[s].hdr != rcur() & !oldjobs(1 - cur)
    & (seqs[s].st = SOpen | seqs[s].st = SClosing | seqs[s].st = SForking)
  ==>
  begin
    wseq := s;
    wring := seqs[s].ring;
    whdr := seqs[s].hdr;
    wlen := seqs[s].len;
  end;
endruleset;

-- Write the table back laid out with the current length
rule "walker write"
  wseq != 0
==>
var s: Seq;
begin
  s := wseq;
  seqs[s].ring := wring;
  seqs[s].hdr := whdr;
  seqs[s].len := wlen;
  remap(s, rcur());
  wseq := 0;
  undefine wring;
  undefine whdr;
  undefine wlen;
end;

-- Epoch changes

rule "commit grow"
  !ackpending & changes < MAXCHG & rcur() < RMAX
  & !command_busy() & !remap_busy()
  & committed + (RMAX - rcur()) * open_count() <= lsize - HZN
==>
begin
  committed := committed + (RMAX - rcur()) * open_count();
  flip(RMAX);
end;

rule "commit shrink"
  !ackpending & changes < MAXCHG & rcur() > 1
  & !command_busy() & !remap_busy()
==>
begin
  flip(1);
end;

rule "pool resize local to global"
  !ackpending & changes < MAXCHG
  & lfree >= NMOVE & lsize - NMOVE >= committed + HZN & gsize + NMOVE <= NPAGE
==>
begin
  lfree := lfree - NMOVE;
  lsize := lsize - NMOVE;
  gfree := gfree + NMOVE;
  gsize := gsize + NMOVE;
  -- Cancel IDs still owed the other way first
  if owedl >= NMOVE then
    owedl := owedl - NMOVE;
  else
    owedg := owedg + NMOVE - owedl;
    owedl := 0;
  endif;
  flip(rcur());
end;

rule "pool resize global to local"
  !ackpending & changes < MAXCHG
  & gfree - held >= NMOVE & lsize + NMOVE <= NPAGE
==>
begin
  gfree := gfree - NMOVE;
  gsize := gsize - NMOVE;
  lfree := lfree + NMOVE;
  lsize := lsize + NMOVE;
  if owedg >= NMOVE then
    owedg := owedg - NMOVE;
  else
    owedl := owedl + NMOVE - owedg;
    owedg := 0;
  endif;
  flip(rcur());
end;

rule "acknowledge"
  ackpending & !oldjobs(1 - cur)
==>
begin
  ackpending := false;
end;

-- Move one owed ID to the receiving stack
rule "move to global"
  owedg > 0
==>
var p: PageOpt;
begin
  take(OnLocal, p);
  assert p != 0 "owed ID not on the giving stack";
  pages[p].where := OnGlobal;
  pages[p].pool := PGlobal;
  owedg := owedg - 1;
end;

rule "move to local"
  owedl > 0
==>
var p: PageOpt;
begin
  take(OnGlobal, p);
  assert p != 0 "owed ID not on the giving stack";
  pages[p].where := OnLocal;
  pages[p].pool := PLocal;
  owedl := owedl - 1;
end;

-- Invariants

invariant "ownership: on one stack, deferred, or referenced with the correct count"
  forall p: Page do
    (pages[p].where != Out -> (pages[p].cnt = -1 & pages[p].hz = 0 & !pages[p].deferred & refs(p) = 0))
    & (pages[p].deferred -> (pages[p].where = Out & pages[p].cnt = -1 & refs(p) = 0 & pages[p].hz > 0))
    & ((pages[p].where = Out & !pages[p].deferred) -> pages[p].cnt + 1 = refs(p))
  endforall;

invariant "ring pages are local and sink pages global"
  forall s: Seq do
    (forall k: Slot do
       seqs[s].ring[k].page != 0 -> pages[seqs[s].ring[k].page].pool = PLocal
     endforall)
    & (seqs[s].sink != 0 -> pages[seqs[s].sink].pool = PGlobal)
  endforall;

invariant "free counts match the stacks and the IDs owed"
  stacked(OnLocal) + owedl = lfree + owedg
  & stacked(OnGlobal) + owedg = gfree + owedl
  & outof(PLocal) + lfree = lsize
  & outof(PGlobal) + gfree = gsize
  & lsize + gsize = NPAGE;

invariant "pages held for an OPEN are free"
  held <= gfree;

invariant "committed count within its limit"
  committed + HZN <= lsize;

invariant "committed count exact"
  committed = needsum();

invariant "a ring maps no more pages than its header"
  forall s: Seq do
    mapped(s) <= seqs[s].hdr
    & forall k: Slot do seqs[s].ring[k].page != 0 -> k < seqs[s].hdr endforall
  endforall;

invariant "pending reads are registered with the tracker"
  forall p: Page do pages[p].hz = pending(p) endforall
  & tracked() <= HZN;

invariant "everything returned at the end"
  (forall s: Seq do seqs[s].st = SClosed & idle(s) endforall)
  -> (committed = 0 & lfree = lsize & gfree = gsize);

-- The end of a bounded run, not a deadlock
rule "quiescent"
  !ackpending & owedg = 0 & owedl = 0
  & forall s: Seq do seqs[s].st = SClosed & idle(s) endforall
==>
begin
end;
