-- Serchio-HNF SLC tag pipeline and SF victims, one rule firing per clock: two sets, two ways,
-- three trackers

const
  N_TRK: 3;
  N_WAY: 2;
  N_LINE: 4;
  WBQ_DEPTH: 1;
  MAX_REPLAY: 3;
  -- a pass whose victim is the line of an older tracker sleeps until that tracker has
  -- had its pass; younger trackers without a pass do not block the victim
  VICTIM_WAIT: true;
  VICTIM_OLDER_ONLY: true;
  -- a pass about to sleep checks its wake condition again at P3
  SLEEP_RECHECK: true;
  -- passes reach P0 through a one-entry issue register, which holds a pass its set's
  -- interlock keeps out; without it P0 picks past a held pass
  ISSUE_REG: true;
  -- a new request may link behind the trackers of its line
  CHAIN_EN: true;
  -- a back-invalidation goes in front of its line's chain, and the displaced head sleeps;
  -- otherwise it links behind the chain's tail
  SF_FRONT: true;

type
  Trk: scalarset(N_TRK);
  Age: 0..N_TRK;
  Way: 0..N_WAY-1;
  Set: 0..1;
  Line: 0..N_LINE-1;
  Ver: 0..1;
  Replays: 0..MAX_REPLAY;
  WbqCount: 0..WBQ_DEPTH;
  WbqSlot: 0..WBQ_DEPTH-1;

  -- TBehind: in a chain behind another tracker or a back-invalidation
  TState: enum {TIdle, TWait, TPipe, TSleep, TDone, TBehind};
  Wake: enum {WkLock, WkWbq, WkPass, WkBi};

  TagEntry: record
    valid: boolean;
    line: Line;
    dirty: boolean;
  end;

  TagRow: array[Way] of TagEntry;

  -- one SF way a set, and a version that every writing pass bumps
  SfRow: record
    ver: Ver;
    valid: boolean;
    line: Line;
  end;

  Tracker: record
    st: TState;
    line: Line;
    write: boolean;
    age: Age;
    replayed: boolean;
    replays: Replays;
    wake: Wake;
    blocker: Trk;
    lock_valid: boolean;
    lock_way: Way;
    sf_lock: boolean;
    pred_valid: boolean;
    pred: Trk;
    behind_bi: boolean;
  end;

  Stage: record
    valid: boolean;
    trk: Trk;
    set: Set;
    tag_row: TagRow;
    sf_row: SfRow;
    hit: boolean;
    hit_way: Way;
    victim_valid: boolean;
    victim_way: Way;
    wbq_hit: boolean;
  end;

  WriteBuffer: record
    valid: boolean;
    set: Set;
    tag_row: TagRow;
  end;

  SfBuffer: record
    valid: boolean;
    row: SfRow;
  end;

var
  trk: array[Trk] of Tracker;
  p1: Stage;
  p2: Stage;
  p3: Stage;

  -- one tag bank holds both sets; the SF has one bank a set
  tag_ram: array[Set] of TagRow;
  tag_wb: WriteBuffer;
  sf_ram: array[Set] of SfRow;
  sf_wb: array[Set] of SfBuffer;

  wbq: array[WbqSlot] of Line;
  wbq_len: WbqCount;

  iss_valid: boolean;
  iss_trk: Trk;

  -- one back-invalidation at a time, and the lines that clusters hold
  bi_valid: boolean;
  bi_line: Line;
  held: array[Line] of boolean;

  -- rows as the last completed pass left them
  tag_arch: array[Set] of TagRow;
  sf_arch: array[Set] of SfRow;

function set_of(x: Line): Set;
begin
  if x = N_LINE - 1 then return 1; else return 0; endif;
end;

function line_in_wbq(x: Line): boolean;
begin
  return exists i: WbqSlot do i < wbq_len & wbq[i] = x end;
end;

function line_tracked(x: Line; except: Trk): boolean;
begin
  return exists t: Trk do t != except & trk[t].st != TIdle & trk[t].line = x end;
end;

function way_locked(s: Set; w: Way): boolean;
begin
  return exists t: Trk do
    trk[t].st != TIdle & trk[t].lock_valid & set_of(trk[t].line) = s & trk[t].lock_way = w
  end;
end;

function sf_locked(s: Set): boolean;
begin
  return exists t: Trk do trk[t].st != TIdle & trk[t].sf_lock & set_of(trk[t].line) = s end;
end;

function bi_of(x: Line): boolean;
begin
  return bi_valid & bi_line = x;
end;

function is_head(t: Trk): boolean;
begin
  return !trk[t].pred_valid & !trk[t].behind_bi;
end;

function in_flight(s: Set): boolean;
begin
  return (p1.valid & p1.set = s) | (p2.valid & p2.set = s) | (p3.valid & p3.set = s);
end;

function active_count(): Age;
var n: Age;
begin
  n := 0;
  for t: Trk do
    if trk[t].st != TIdle then n := n + 1; endif;
  end;
  return n;
end;

procedure clear_stage(var s: Stage);
begin
  undefine s;
  s.valid := false;
end;

procedure wake(k: Wake; s: Set; who: Trk; by_trk: boolean);
begin
  for t: Trk do
    if trk[t].st = TSleep & trk[t].wake = k then
      if (k = WkLock & set_of(trk[t].line) = s) | k = WkWbq | k = WkBi
         | (k = WkPass & by_trk & trk[t].blocker = who) then
        trk[t].st := TWait;
        undefine trk[t].wake;
        undefine trk[t].blocker;
      endif;
    endif;
  end;
end;

procedure replay(t: Trk);
begin
  assert trk[t].replays < MAX_REPLAY "replay bound exceeded";
  trk[t].replays := trk[t].replays + 1;
  trk[t].replayed := true;
  trk[t].st := TWait;
end;

-- A sleep on the victim's tracker counts against the replay bound. Otherwise a miss that sleeps
-- on each new younger tracker of its victim line goes round a loop with no replay in it, and the
-- liveness property, which only asks that a pass stays reachable, cannot see that loop.
procedure sleep(t: Trk; k: Wake);
begin
  if k = WkPass then
    assert trk[t].replays < MAX_REPLAY "replay bound exceeded";
    trk[t].replays := trk[t].replays + 1;
  endif;
  trk[t].st := TSleep;
  trk[t].wake := k;
end;

-- the back-invalidation of an SF victim goes in front of the victim line's chain. The victim
-- search let it through, so every tracker of the line is younger and undecided.
procedure place_bi(v: Line);
begin
  bi_valid := true;
  bi_line := v;
  if SF_FRONT then
    for o: Trk do
      if trk[o].st != TIdle & trk[o].line = v & is_head(o) then
        assert trk[o].st != TDone "back-invalidation displaces a decided head";
        trk[o].behind_bi := true;
        -- a pass in the issue register or the pipeline replays at P3
        if trk[o].st != TPipe then
          trk[o].st := TBehind;
          undefine trk[o].wake;
          undefine trk[o].blocker;
        endif;
      endif;
    end;
  endif;
end;

-- P3: decide and write
procedure stage3();
var t: Trk; s: Set; row: TagRow; w: Way; v: Line; blocked: boolean; sf_v: Line;
    sf_evict: boolean;
begin
  if !p3.valid then return; endif;
  t := p3.trk;
  s := p3.set;
  row := p3.tag_row;

  -- a head displaced by a back-invalidation since its pass was picked replays
  if !is_head(t) then
    assert trk[t].behind_bi "a tracker behind its line's tail has a pass";
    trk[t].replays := trk[t].replays + 1;
    assert trk[t].replays <= MAX_REPLAY "replay bound exceeded";
    trk[t].replayed := true;
    trk[t].st := TBehind;
    return;
  endif;

  -- SF: a hit, a free entry, or a victim that needs a back-invalidation. A head that misses
  -- must find no cluster copy of its line, or it would be served stale data.
  assert (p3.sf_row.valid & p3.sf_row.line = trk[t].line) | !held[trk[t].line]
    "SF miss while clusters hold the line";
  sf_evict := false;
  if !(p3.sf_row.valid & p3.sf_row.line = trk[t].line) & p3.sf_row.valid then
    sf_v := p3.sf_row.line;
    if sf_locked(s) then
      if !SLEEP_RECHECK | sf_locked(s) then
        sleep(t, WkLock);
      else
        replay(t);
      endif;
      return;
    endif;
    blocked := false;
    for o: Trk do
      if o != t & trk[o].st != TIdle & trk[o].line = sf_v
         & (!VICTIM_OLDER_ONLY | trk[o].st = TDone | trk[o].age < trk[t].age) then
        blocked := true;
        if VICTIM_WAIT & trk[o].st != TDone then
          trk[t].blocker := o;
        endif;
      endif;
    end;
    if blocked then
      if VICTIM_WAIT & !isundefined(trk[t].blocker) then
        sleep(t, WkPass);
      else
        replay(t);
      endif;
      return;
    endif;
    assert !bi_of(sf_v) "SF victim with a live back-invalidation";
    if bi_valid then
      sleep(t, WkBi);
      return;
    endif;
    sf_evict := true;
  endif;

  if p3.hit then
    trk[t].lock_valid := true;
    trk[t].lock_way := p3.hit_way;
    if trk[t].write then row[p3.hit_way].dirty := true; endif;
  elsif p3.wbq_hit then
    -- the older write-back must reach memory first; the entry may have gone
    -- since P2, and a sleep then would miss its wake-up, so replay instead
    if !SLEEP_RECHECK | line_in_wbq(trk[t].line) then
      sleep(t, WkWbq);
    else
      replay(t);
    endif;
    return;
  elsif !p3.victim_valid then
    if !SLEEP_RECHECK | forall w: Way do way_locked(s, w) end then
      sleep(t, WkLock);
    else
      replay(t);
    endif;
    return;
  else
    w := p3.victim_way;
    if row[w].valid then
      v := row[w].line;

      -- victim search in the hazard CAM, one stage after the choice
      blocked := false;
      for o: Trk do
        if o != t & trk[o].st != TIdle & trk[o].line = v
           & (!VICTIM_OLDER_ONLY | trk[o].st = TDone | trk[o].age < trk[t].age) then
          blocked := true;
          if VICTIM_WAIT & trk[o].st != TDone then
            trk[t].blocker := o;
          endif;
        endif;
      end;
      if blocked then
        if VICTIM_WAIT & !isundefined(trk[t].blocker) then
          sleep(t, WkPass);
        else
          replay(t);
        endif;
        return;
      endif;

      if row[w].dirty then
        if wbq_len = WBQ_DEPTH then
          replay(t);
          return;
        endif;
        wbq[wbq_len] := v;
        wbq_len := wbq_len + 1;
      endif;
    endif;

    assert !row[w].valid | !(exists o: Trk do o != t & trk[o].st = TDone & trk[o].line = row[w].line end)
      "victim is a line a tracker holds";
    assert !line_in_wbq(trk[t].line) "miss overtakes a write-back";
    row[w].valid := true;
    row[w].line := trk[t].line;
    row[w].dirty := trk[t].write;
    trk[t].lock_valid := true;
    trk[t].lock_way := w;
  endif;

  -- the pass decides
  assert !bi_of(trk[t].line) "pass decides ahead of its line's back-invalidation";
  if sf_evict then
    place_bi(sf_v);
  endif;
  held[trk[t].line] := true;
  trk[t].sf_lock := true;

  -- write both rows into the bank write buffers
  assert !tag_wb.valid | tag_wb.set = s "tag write buffer overflow";
  tag_wb.valid := true;
  tag_wb.set := s;
  tag_wb.tag_row := row;
  tag_arch[s] := row;
  sf_wb[s].valid := true;
  sf_wb[s].row.ver := (p3.sf_row.ver + 1) % 2;
  sf_wb[s].row.valid := true;
  sf_wb[s].row.line := trk[t].line;
  sf_arch[s] := sf_wb[s].row;

  -- a decided tracker keeps only its line, age, locks and chain
  trk[t].st := TDone;
  undefine trk[t].write;
  undefine trk[t].replayed;
  undefine trk[t].replays;
  wake(WkPass, s, t, true);
end;

-- P2: compare, lock mask, victim choice, write-back queue search
procedure stage2();
var t: Trk; s: Set; found: boolean;
begin
  if !p2.valid then return; endif;
  t := p2.trk;
  s := p2.set;
  assert p2.tag_row = tag_arch[s] "stale tag row read";
  assert p2.sf_row = sf_arch[s] "stale SF row read";

  p2.hit := false;
  for w: Way do
    if p2.tag_row[w].valid & p2.tag_row[w].line = trk[t].line then
      p2.hit := true;
      p2.hit_way := w;
    endif;
  end;

  p2.wbq_hit := !p2.hit & line_in_wbq(trk[t].line);

  -- invalid unlocked way first, then the lowest-numbered unlocked way
  found := false;
  if !p2.hit then
    for w: Way do
      if !found & !way_locked(s, w) & !p2.tag_row[w].valid then
        found := true;
        p2.victim_way := w;
      endif;
    end;
    for w: Way do
      if !found & !way_locked(s, w) then
        found := true;
        p2.victim_way := w;
      endif;
    end;
  endif;
  p2.victim_valid := found;
end;

-- P0: arbitration and RAM read on the rows as they stand at the start of the cycle;
-- replays go first, oldest first, and a pass to a set still in P1..P3 is held
function p0_blocked(s: Set): boolean;
begin
  -- a full tag buffer is read past only with the pipeline empty, so no write can land on it
  return (tag_wb.valid & (p1.valid | p2.valid | p3.valid)) | in_flight(s);
end;

procedure read_rows(var next: Stage; t: Trk);
var s: Set;
begin
  s := set_of(trk[t].line);
  next.valid := true;
  next.trk := t;
  next.set := s;
  if tag_wb.valid & tag_wb.set = s then
    next.tag_row := tag_wb.tag_row;
  else
    next.tag_row := tag_ram[s];
  endif;
  if sf_wb[s].valid then
    next.sf_row := sf_wb[s].row;
  else
    next.sf_row := sf_ram[s];
  endif;
end;

procedure stage0(var next: Stage; var read: boolean);
var best: Trk; found: boolean;
begin
  read := false;
  clear_stage(next);

  -- the issue register's pass enters P0 unless the interlock holds it, and the register then
  -- takes the next pass in arbitration order, whatever its set
  if ISSUE_REG then
    if iss_valid & !p0_blocked(set_of(trk[iss_trk].line)) then
      read := true;
      read_rows(next, iss_trk);
      iss_valid := false;
      undefine iss_trk;
    endif;
    if iss_valid then return; endif;
  elsif tag_wb.valid & (p1.valid | p2.valid | p3.valid) then
    return;
  endif;

  found := false;
  for pri: 0..1 do
    for a: Age do
      for t: Trk do
        if !found & trk[t].st = TWait & trk[t].age = a & (trk[t].replayed = (pri = 0))
           & (ISSUE_REG | !in_flight(set_of(trk[t].line))) then
          found := true;
          best := t;
        endif;
      end;
    end;
  end;
  if !found then return; endif;

  trk[best].st := TPipe;
  if ISSUE_REG then
    iss_valid := true;
    iss_trk := best;
  else
    read := true;
    read_rows(next, best);
  endif;
end;

rule "clock"
  true
==>
var next: Stage; read: boolean;
begin
  stage0(next, read);

  -- banks not read this cycle drain their write buffers
  if tag_wb.valid & !read then
    tag_ram[tag_wb.set] := tag_wb.tag_row;
    undefine tag_wb;
    tag_wb.valid := false;
  endif;
  for s: Set do
    if sf_wb[s].valid & !(read & next.set = s) then
      sf_ram[s] := sf_wb[s].row;
      undefine sf_wb[s];
      sf_wb[s].valid := false;
    endif;
  end;

  stage3();
  stage2();
  p3 := p2;
  p2 := p1;
  p1 := next;
end;

-- environment between clocks

ruleset t: Trk; x: Line do
  rule "request"
    trk[t].st = TIdle & (CHAIN_EN | !line_tracked(x, t))
  ==>
  begin
    trk[t].age := active_count();
    trk[t].st := TWait;
    trk[t].line := x;
    trk[t].write := (x % 2 = 0);
    trk[t].replayed := false;
    trk[t].replays := 0;
    trk[t].lock_valid := false;
    trk[t].sf_lock := false;
    trk[t].pred_valid := false;
    trk[t].behind_bi := false;

    -- link behind the tail of the line, else behind its back-invalidation. Without SF_FRONT
    -- the back-invalidation is behind the tail, so a new request also waits for it.
    for o: Trk do
      if o != t & trk[o].st != TIdle & trk[o].line = x
         & !(exists n: Trk do n != t & trk[n].st != TIdle & trk[n].pred_valid & trk[n].pred = o end) then
        trk[t].pred_valid := true;
        trk[t].pred := o;
        trk[t].st := TBehind;
      endif;
    end;
    if bi_of(x) & (!trk[t].pred_valid | !SF_FRONT) then
      trk[t].behind_bi := true;
      trk[t].st := TBehind;
    endif;
  end;
end;

ruleset t: Trk do
  rule "tracker retires"
    trk[t].st = TDone & trk[t].pred_valid = false
  ==>
  var s: Set;
  begin
    s := set_of(trk[t].line);
    for o: Trk do
      if trk[o].st != TIdle & trk[o].age > trk[t].age then
        trk[o].age := trk[o].age - 1;
      endif;
    end;
    for o: Trk do
      if trk[o].st != TIdle & trk[o].pred_valid & trk[o].pred = t then
        trk[o].pred_valid := false;
        undefine trk[o].pred;
        if trk[o].st = TBehind & !trk[o].behind_bi then trk[o].st := TWait; endif;
      endif;
    end;
    undefine trk[t];
    trk[t].st := TIdle;
    wake(WkLock, s, t, true);
  end;

  liveness "every tracker gets its pass"
    trk[t].st = TIdle | trk[t].st = TDone;
end;

rule "write-back completes"
  wbq_len > 0
==>
begin
  for i: WbqSlot do
    if i + 1 < wbq_len then wbq[i] := wbq[i + 1]; endif;
  end;
  wbq_len := wbq_len - 1;
  undefine wbq[wbq_len];
  for t: Trk do
    if trk[t].st = TSleep & trk[t].wake = WkWbq then
      trk[t].st := TWait;
      undefine trk[t].wake;
    endif;
  end;
end;

-- the back-invalidation's snoops come back and the clusters no longer hold the line; placed
-- behind the chain's tail, it waits for the trackers in front of it
rule "back-invalidation completes"
  bi_valid & (SF_FRONT | !(exists o: Trk do trk[o].st != TIdle & trk[o].line = bi_line
                                       & !trk[o].behind_bi end))
==>
begin
  held[bi_line] := false;
  for o: Trk do
    if trk[o].st != TIdle & trk[o].behind_bi then
      trk[o].behind_bi := false;
      if trk[o].st = TBehind & !trk[o].pred_valid then trk[o].st := TWait; endif;
    endif;
  end;
  bi_valid := false;
  undefine bi_line;
  for t: Trk do
    if trk[t].st = TSleep & trk[t].wake = WkBi then
      trk[t].st := TWait;
      undefine trk[t].wake;
    endif;
  end;
end;

startstate
begin
  for t: Trk do
    undefine trk[t];
    trk[t].st := TIdle;
  end;
  clear_stage(p1);
  clear_stage(p2);
  clear_stage(p3);
  for s: Set do
    for w: Way do
      undefine tag_ram[s][w];
      tag_ram[s][w].valid := false;
    end;
    tag_arch[s] := tag_ram[s];
    undefine sf_ram[s];
    sf_ram[s].ver := 0;
    sf_ram[s].valid := false;
    sf_arch[s] := sf_ram[s];
    undefine sf_wb[s];
    sf_wb[s].valid := false;
  end;
  undefine tag_wb;
  tag_wb.valid := false;
  undefine wbq;
  wbq_len := 0;
  iss_valid := false;
  undefine iss_trk;
  bi_valid := false;
  undefine bi_line;
  for x: Line do held[x] := false; end;
end;

invariant "no victim is a tracked line"
  forall s: Set do forall w: Way do
    tag_arch[s][w].valid -> !(exists t: Trk do
      trk[t].st = TDone & trk[t].line != tag_arch[s][w].line & trk[t].lock_valid
      & set_of(trk[t].line) = s & trk[t].lock_way = w end)
  end end;

invariant "a locked way holds its tracker's line"
  forall t: Trk do
    trk[t].st != TIdle & trk[t].lock_valid ->
      tag_arch[set_of(trk[t].line)][trk[t].lock_way].valid
      & tag_arch[set_of(trk[t].line)][trk[t].lock_way].line = trk[t].line
  end;

invariant "SF inclusion"
  forall x: Line do
    held[x] -> (sf_arch[set_of(x)].valid & sf_arch[set_of(x)].line = x) | bi_of(x)
  end;

invariant "a locked SF entry holds its tracker's line"
  forall t: Trk do
    trk[t].st != TIdle & trk[t].sf_lock ->
      sf_arch[set_of(trk[t].line)].valid & sf_arch[set_of(trk[t].line)].line = trk[t].line
  end;

invariant "a displaced head waits for its line's back-invalidation"
  forall t: Trk do
    trk[t].st != TIdle & trk[t].behind_bi -> bi_of(trk[t].line)
  end;
