-- Serchio-HNF SLC tag pipeline, one rule firing per clock: two sets, two ways, three trackers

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

  TState: enum {TIdle, TWait, TPipe, TSleep, TDone};
  Wake: enum {WkLock, WkWbq, WkPass};

  TagEntry: record
    valid: boolean;
    line: Line;
    dirty: boolean;
  end;

  TagRow: array[Way] of TagEntry;

  -- the SF row is reduced to a version that every writing pass bumps
  SfRow: Ver;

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
      if (k = WkLock & set_of(trk[t].line) = s) | k = WkWbq | (k = WkPass & by_trk & trk[t].blocker = who) then
        trk[t].st := TWait;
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

procedure sleep(t: Trk; k: Wake);
begin
  trk[t].st := TSleep;
  trk[t].wake := k;
end;

-- P3: decide and write
procedure stage3();
var t: Trk; s: Set; row: TagRow; w: Way; v: Line; blocked: boolean;
begin
  if !p3.valid then return; endif;
  t := p3.trk;
  s := p3.set;
  row := p3.tag_row;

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

  -- write both rows into the bank write buffers
  assert !tag_wb.valid | tag_wb.set = s "tag write buffer overflow";
  tag_wb.valid := true;
  tag_wb.set := s;
  tag_wb.tag_row := row;
  tag_arch[s] := row;
  sf_wb[s].valid := true;
  sf_wb[s].row := (p3.sf_row + 1) % 2;
  sf_arch[s] := sf_wb[s].row;

  trk[t].st := TDone;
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
procedure stage0(var next: Stage; var read: boolean);
var best: Trk; s: Set;
begin
  read := false;
  clear_stage(next);

  -- a full tag buffer is read past only with the pipeline empty, so no write can land on it
  if tag_wb.valid & (p1.valid | p2.valid | p3.valid) then return; endif;

  for pri: 0..1 do
    for a: Age do
      for t: Trk do
        if !read & trk[t].st = TWait & trk[t].age = a & (trk[t].replayed = (pri = 0))
           & !in_flight(set_of(trk[t].line)) then
          read := true;
          best := t;
        endif;
      end;
    end;
  end;
  if !read then return; endif;

  s := set_of(trk[best].line);
  trk[best].st := TPipe;
  next.valid := true;
  next.trk := best;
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
    trk[t].st = TIdle & !line_tracked(x, t)
  ==>
  begin
    trk[t].age := active_count();
    trk[t].st := TWait;
    trk[t].line := x;
    trk[t].write := (x % 2 = 0);
    trk[t].replayed := false;
    trk[t].replays := 0;
    trk[t].lock_valid := false;
  end;
end;

ruleset t: Trk do
  rule "tracker retires"
    trk[t].st = TDone
  ==>
  var s: Set;
  begin
    s := set_of(trk[t].line);
    for o: Trk do
      if trk[o].st != TIdle & trk[o].age > trk[t].age then
        trk[o].age := trk[o].age - 1;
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
    if trk[t].st = TSleep & trk[t].wake = WkWbq then trk[t].st := TWait; endif;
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
    sf_ram[s] := 0;
    sf_arch[s] := 0;
    undefine sf_wb[s];
    sf_wb[s].valid := false;
  end;
  undefine tag_wb;
  tag_wb.valid := false;
  undefine wbq;
  wbq_len := 0;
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
