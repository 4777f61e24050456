-- Pipeline model of the count, tracker and translation-cache paths

const
  NPAGE: 2;
  MAXREF: 2;
  HZN: 1;
  MAXPEND: 2;
  NENT: 2;
  FILL_LAT: 2;

type
  Page: 1..NPAGE;
  PageOpt: 0..NPAGE;
  Cnt: -1..MAXREF - 1;
  Ref: 0..MAXREF;
  Pend: 0..MAXPEND;
  Slot: 1..HZN;
  Ent: 0..NENT - 1;
  Val: 0..NPAGE;
  Delay: 0..FILL_LAT;

  COp: enum {CNone, CAlloc, CDec, CInc, CRel};

  CStage: record
    valid: boolean;
    op: COp;
    page: PageOpt;
    val: Cnt;
    expect: Cnt;
  end;

  HzEntry: record
    valid: boolean;
    page: PageOpt;
    pend: Pend;
    deferred: boolean;
  end;

var
  -- Count RAM and its two-stage read-modify-write pipeline
  cnt: array [Page] of Cnt;
  s1: CStage;
  s2: CStage;
  onstack: array [Page] of boolean;
  -- Tracker table
  hz: array [Slot] of HzEntry;
  -- Reference view: references, pending reads, frees in transit
  aref: array [Page] of Ref;
  apend: array [Page] of Pend;
  afree: array [Page] of boolean;
  -- Block-table line in memory, its cached copy, a fill and a write in flight
  truth: array [Ent] of Val;
  mem: array [Ent] of Val;
  cvalid: boolean;
  cdata: array [Ent] of Val;
  fvalid: boolean;
  fsampled: boolean;
  fdelay: Delay;
  fdata: array [Ent] of Val;
  wvalid: boolean;
  went: Ent;
  wval: Val;

-- Tracker look-up
function hz_slot(p: Page): 0..HZN;
var k: 0..HZN;
begin
  k := 0;
  for i: Slot do
    if hz[i].valid & hz[i].page = p then k := i; endif;
  endfor;
  return k;
end;

function hz_free_slot(): 0..HZN;
var k: 0..HZN;
begin
  k := 0;
  for i: Slot do
    if !hz[i].valid & k = 0 then k := i; endif;
  endfor;
  return k;
end;

procedure push_page(p: Page);
begin
  assert apend[p] = 0 "page returned to its stack with a read pending";
  assert aref[p] = 0 "page returned to its stack while referenced";
  assert afree[p] "page returned to its stack without a free";
  afree[p] := false;
  onstack[p] := true;
end;

function apply(op: COp; v: Cnt): Cnt;
begin
  switch op
  case CAlloc: return 0;
  case CDec: return v - 1;
  case CInc: return v + 1;
  case CRel: if v > 0 then return v - 1; else return v; endif;
  else return v;
  endswitch;
end;

startstate
begin
  for p: Page do
    cnt[p] := -1;
    onstack[p] := true;
    aref[p] := 0;
    apend[p] := 0;
    afree[p] := false;
  endfor;
  undefine s1;
  s1.valid := false;
  undefine s2;
  s2.valid := false;
  for i: Slot do
    undefine hz[i];
    hz[i].valid := false;
  endfor;
  for e: Ent do
    truth[e] := 0;
    mem[e] := 0;
    undefine cdata[e];
    undefine fdata[e];
  endfor;
  cvalid := false;
  fvalid := false;
  fsampled := false;
  fdelay := 0;
  wvalid := false;
  undefine went;
  undefine wval;
end;

-- One clock of the count pipeline and the tracker, with one request of each kind
ruleset op: COp; cp: Page; regp: PageOpt; retp: PageOpt do
  rule "count and tracker cycle"
    -- Requests that the clients may legally make this cycle
    (op = CNone | (op = CAlloc & onstack[cp])
      | (op = CDec & aref[cp] > 0)
      | (op = CInc & aref[cp] > 0 & aref[cp] < MAXREF)
      | (op = CRel & aref[cp] > 0))
    & (regp = 0 | (aref[regp] > 0 & apend[regp] < MAXPEND))
    & (retp = 0 | apend[retp] > 0)
  ==>
  var nv: Cnt;
  var fwd: Cnt;
  var k: 0..HZN;
  var freep: PageOpt;
  var new1: CStage;
  begin
    -- Stage 2 writes the modified count
    freep := 0;
    if s2.valid then
      nv := apply(s2.op, s2.val);
      assert nv = s2.expect "count pipeline lost an update";
      if s2.op = CDec & s2.val = 0 then
        freep := s2.page;
      endif;
    endif;

    -- Stage 1 reads, forwarded from the write in the same cycle
    if s1.valid then
      if s2.valid & s2.page = s1.page then
        fwd := nv;
      else
        fwd := cnt[s1.page];
      endif;
    endif;

    -- Issue, with the reference view updated in request order
    undefine new1;
    new1.valid := false;
    if op != CNone then
      new1.valid := true;
      new1.op := op;
      new1.page := cp;
      switch op
      case CAlloc:
        onstack[cp] := false;
        aref[cp] := 1;
      case CDec:
        aref[cp] := aref[cp] - 1;
      case CInc:
        aref[cp] := aref[cp] + 1;
      case CRel:
        if aref[cp] > 1 then aref[cp] := aref[cp] - 1; endif;
      endswitch;
      new1.expect := aref[cp] - 1;
      if op = CDec & aref[cp] = 0 then
        afree[cp] := true;
      endif;
    endif;

    -- Stage registers and the count RAM
    if s2.valid then
      cnt[s2.page] := nv;
    endif;
    if s1.valid then
      s2 := s1;
      s2.val := fwd;
    else
      undefine s2;
      s2.valid := false;
    endif;
    s1 := new1;

    -- Tracker: registration, retirement and a free, all in one cycle
    if regp != 0 then
      k := hz_slot(regp);
      if k = 0 then k := hz_free_slot(); endif;
      if k != 0 then
        if !hz[k].valid then
          hz[k].valid := true;
          hz[k].page := regp;
          hz[k].pend := 0;
          hz[k].deferred := false;
        endif;
        hz[k].pend := hz[k].pend + 1;
        apend[regp] := apend[regp] + 1;
      endif;
    endif;
    if retp != 0 then
      k := hz_slot(retp);
      assert k != 0 "retirement of an untracked page";
      hz[k].pend := hz[k].pend - 1;
      apend[retp] := apend[retp] - 1;
    endif;
    if freep != 0 then
      k := hz_slot(freep);
      if k != 0 & hz[k].pend > 0 then
        hz[k].deferred := true;
      else
        push_page(freep);
      endif;
    endif;
    for i: Slot do
      if hz[i].valid & hz[i].pend = 0 then
        if hz[i].deferred then
          push_page(hz[i].page);
        endif;
        undefine hz[i];
        hz[i].valid := false;
      endif;
    endfor;
  end;
endruleset;

-- Translation cache: write, fill, evict, each a clock of its own path
ruleset e: Ent; v: Val do
  rule "block-table write"
    !wvalid & v != truth[e]
  ==>
  begin
    truth[e] := v;
    wvalid := true;
    went := e;
    wval := v;
    -- A write updates the cached line and a fill in flight of the same line
    if cvalid then cdata[e] := v; endif;
    if fvalid then fdata[e] := v; endif;
  end;
endruleset;

rule "write lands in memory"
  wvalid
==>
begin
  mem[went] := wval;
  wvalid := false;
  undefine went;
  undefine wval;
end;

rule "miss issues a fill"
  !cvalid & !fvalid
==>
begin
  fvalid := true;
  fsampled := false;
  fdelay := FILL_LAT;
end;

-- The read reaches memory at some point before its data returns
rule "fill samples memory"
  fvalid & !fsampled
==>
begin
  for e: Ent do
    fdata[e] := mem[e];
  endfor;
  -- A write not yet in memory is merged from bt's pending write
  if wvalid then fdata[went] := wval; endif;
  fsampled := true;
end;

rule "fill returns"
  fvalid & fsampled
==>
begin
  cvalid := true;
  for e: Ent do
    cdata[e] := fdata[e];
    undefine fdata[e];
  endfor;
  fvalid := false;
  fsampled := false;
  fdelay := 0;
end;

rule "evict"
  cvalid
==>
begin
  cvalid := false;
  for e: Ent do
    undefine cdata[e];
  endfor;
end;

-- Invariants

invariant "cached entries equal the last block-table write"
  cvalid -> forall e: Ent do cdata[e] = truth[e] endforall;

invariant "ownership: a page on its stack has no references and no count"
  forall p: Page do
    onstack[p] -> (aref[p] = 0 & apend[p] = 0 & !afree[p])
  endforall;

invariant "tracker counts match pending reads"
  forall p: Page do
    (hz_slot(p) = 0 -> apend[p] = 0)
    & (hz_slot(p) != 0 -> hz[hz_slot(p)].pend = apend[p])
  endforall;

invariant "a drained count pipeline holds references minus one"
  (!s1.valid & !s2.valid) ->
    forall p: Page do
      (aref[p] > 0 -> cnt[p] = aref[p] - 1)
      & ((aref[p] = 0 & !onstack[p]) -> (afree[p] & cnt[p] = -1))
    endforall;

invariant "no leak: a freed page with no pending read is back on its stack"
  forall p: Page do
    (afree[p] & apend[p] = 0) ->
      ((s1.valid & s1.page = p & s1.op = CDec) | (s2.valid & s2.page = p & s2.op = CDec))
  endforall;
