-- Serchio-HNF coherence messages: three clusters, one I/O requester, two lines

const
  DCT_EN: true;
  EXCL_EN: true;
  READ_SHARED_EN: true;
  READ_CLEAN_EN: true;
  READ_UNIQUE_EN: true;
  CLEAN_UNIQUE_EN: true;
  WRITE_BACK_EN: true;
  WRITE_EVICT_EN: true;
  EVICT_EN: true;
  SLC_EVICT_EN: true;
  IO_EN: true;
  STASH_EN: true;
  STASH_FIX: true;
  MAKE_UNIQUE_EN: true;
  WRITE_BACK_PTL_EN: true;
  WRITE_CLEAN_EN: true;
  WRITE_UNIQUE_EN: true;
  WRITE_NO_SNP_EN: true;
  CLEAN_SHARED_EN: true;
  CLEAN_INVALID_EN: true;
  ATOMIC_EN: true;
  STASH_PTL_EN: true;
  -- dirty data of a back-invalidation updates an SLC copy of the line
  BACK_INV_FIX: true;
  -- dirty data of a CleanShared snoop updates an SLC copy of the line
  CLEAN_SHARED_FIX: true;
  -- a ReadShared granted UC clears the other monitors on the line
  UNIQUE_GRANT_FIX: true;
  QUEUE_DEPTH: 5;
  -- requests in flight at once, clusters and I/O together
  MAX_OUTSTANDING: 2;
  -- CompAck travels on its own, or reaches the home with the data receipt
  ACK_IN_FLIGHT: false;

type
  Cl: scalarset(3);
  Ln: scalarset(2);
  -- data is kept as its age: 0 is the last write, 1 is any older one
  Val: 0..1;
  Depth: 0..QUEUE_DEPTH;
  Slot: 0..QUEUE_DEPTH-1;

  CState: enum {I, SC, UC, UD};
  ReqOp: enum {RdShared, RdClean, RdUnique, ClnUnique, MkUnique, Evict, WrBack, WrBackPtl, WrClean, WrEvict,
                IoReq, BackInv};
  IoOp: enum {StashFull, StashPtl, WuFull, WuPtl, WnsFull, WnsPtl, ClnShared, ClnInvalid, MkInvalid,
              AtomicSt, AtomicLd};
  SnpOp: enum {SnpNone, SnpShared, SnpUnique, SnpCleanInv, SnpMakeInv, SnpSharedFwd, SnpUniqueFwd, SnpStash,
               SnpCleanShared};
  SnpRspKind: enum {SrNone, SrResp, SrRespData, SrFwded, SrDataFwded, SrStashAccept, SrStashDecline};
  ToClKind: enum {TcNone, TcCompData, TcComp, TcCompDbid};
  IoRspKind: enum {IrNone, IrDbid, IrComp, IrCompData};
  IoStep: enum {IoInval, IoOffer, IoDone};

  -- cluster line, with its one outstanding request
  ClLine: record
    st: CState;
    val: Val;
    pend: ReqOp;
    busy: boolean;
    excl: boolean;
    stash_wait: boolean;
  end;

  -- queued request at the home, head first
  Entry: record
    op: ReqOp;
    io: boolean;
    src: Cl;
    excl: boolean;
  end;

  Tracker: record
    passed: boolean;
    snp_wait: array[Cl] of boolean;
    fwd_done: boolean;
    ack_wait: boolean;
    ack_from: Cl;
    data_wait: boolean;
    data_valid: boolean;
    data_dirty: boolean;
    data_val: Val;
    grant: CState;
    exok: boolean;
    io_step: IoStep;
    io_ack_wait: boolean;
    cancel: boolean;
    -- SLC line as the deciding pass found it, for a completing pass that restores it
    slc_hit: boolean;
    slc_was_dirty: boolean;
  end;

  SnpRsp: record
    kind: SnpRspKind;
    st: CState;
    dirty: boolean;
    val: Val;
  end;

  ToCl: record
    kind: ToClKind;
    st: CState;
    val: Val;
    exok: boolean;
  end;

  CopyBack: record
    valid: boolean;
    st: CState;
    val: Val;
  end;

  SlcLine: record
    valid: boolean;
    dirty: boolean;
    val: Val;
  end;

  Monitor: record
    valid: boolean;
    line: Ln;
  end;

var
  -- clusters
  cl: array[Cl] of array[Ln] of ClLine;

  -- I/O requester, one write at a time
  io_busy: boolean;
  io_op: IoOp;
  io_line: Ln;
  io_target: Cl;
  io_cancel: boolean;

  -- channels, one slot a message; delivery order between slots is free
  req_net: array[Cl] of array[Ln] of boolean;
  io_req_net: boolean;
  snp_net: array[Cl] of array[Ln] of SnpOp;
  snp_rsp_net: array[Cl] of array[Ln] of SnpRsp;
  to_cl_net: array[Cl] of array[Ln] of ToCl;
  ack_net: array[Cl] of array[Ln] of boolean;
  cb_net: array[Cl] of array[Ln] of CopyBack;
  io_rsp_net: IoRspKind;
  io_data_net: boolean;

  -- home
  queue: array[Ln] of array[Slot] of Entry;
  queue_len: array[Ln] of Depth;
  trk: array[Ln] of Tracker;
  sf_valid: boolean;
  sf_line: Ln;
  sf_pres: array[Cl] of boolean;
  sf_unique: boolean;
  slc: array[Ln] of SlcLine;
  mem: array[Ln] of Val;
  mon: array[Cl] of Monitor;
  -- no other agent has written the monitored line since the exclusive read's data arrived
  mon_clean: array[Cl] of boolean;

-- helpers

function older(v: Val): Val;
begin
  return 1;
end;

function sf_hit(l: Ln): boolean;
begin
  return sf_valid & sf_line = l;
end;

function present(l: Ln; c: Cl): boolean;
begin
  return sf_hit(l) & sf_pres[c];
end;

function others_present(l: Ln; c: Cl): boolean;
begin
  return exists o: Cl do o != c & present(l, o) end;
end;

function outstanding(): 0..4;
var n: 0..4;
begin
  n := 0;
  for c: Cl do
    if exists l: Ln do cl[c][l].busy | cl[c][l].stash_wait end then n := n + 1; endif;
  end;
  if io_busy then n := n + 1; endif;
  return n;
end;

-- silent drops and SLC write-backs happen only with nothing in flight, to keep the state space small
function quiet(): boolean;
begin
  return outstanding() = 0 & forall l: Ln do queue_len[l] = 0 end;
end;

function cl_idle(c: Cl): boolean;
begin
  return (forall l: Ln do !cl[c][l].busy & !cl[c][l].stash_wait end) & outstanding() < MAX_OUTSTANDING;
end;

-- software keeps clusters off a line while a WriteNoSnp to it is in flight
function may_request(c: Cl; l: Ln): boolean;
begin
  return cl_idle(c) & !(io_busy & (io_op = WnsFull | io_op = WnsPtl) & io_line = l);
end;

function head_cl(l: Ln): Cl;
begin
  return queue[l][0].src;
end;

function snoops_pending(l: Ln): boolean;
begin
  return exists c: Cl do trk[l].snp_wait[c] end;
end;

-- an entry whose presence empties is dropped so it never needs a back-invalidation
procedure sf_tidy();
begin
  if sf_valid & !(exists c: Cl do sf_pres[c] end) then
    sf_valid := false;
    sf_unique := false;
    undefine sf_line;
  endif;
end;

procedure sf_install(l: Ln);
begin
  if !sf_hit(l) then
    assert !sf_valid "SF way taken without a victim";
    sf_valid := true;
    sf_line := l;
    sf_unique := false;
    for c: Cl do sf_pres[c] := false; end;
  endif;
end;

procedure sf_set_unique(l: Ln; c: Cl);
begin
  sf_install(l);
  for o: Cl do sf_pres[o] := (o = c); end;
  sf_unique := true;
end;

procedure send_snoop(l: Ln; c: Cl; op: SnpOp);
begin
  assert snp_net[c][l] = SnpNone "second snoop to one cluster for one line";
  snp_net[c][l] := op;
  trk[l].snp_wait[c] := true;
end;

procedure send_to_cl(l: Ln; c: Cl; k: ToClKind; st: CState; v: Val; exok: boolean);
begin
  assert to_cl_net[c][l].kind = TcNone "response slot to cluster busy";
  to_cl_net[c][l].kind := k;
  to_cl_net[c][l].st := st;
  if k = TcCompData then to_cl_net[c][l].val := v; endif;
  to_cl_net[c][l].exok := exok;
end;

procedure clear_monitors(l: Ln; keep: Cl; keep_valid: boolean);
begin
  for c: Cl do
    if mon[c].valid & mon[c].line = l & !(keep_valid & c = keep) then
      mon[c].valid := false;
      undefine mon[c].line;
      mon_clean[c] := false;
    endif;
  end;
end;

procedure clear_all_monitors(l: Ln);
begin
  for c: Cl do
    if mon[c].valid & mon[c].line = l then
      mon[c].valid := false;
      undefine mon[c].line;
      mon_clean[c] := false;
    endif;
  end;
end;

procedure slc_drop(l: Ln);
begin
  if slc[l].valid & slc[l].dirty then mem[l] := slc[l].val; endif;
  slc[l].valid := false;
  slc[l].dirty := false;
  undefine slc[l].val;
end;

procedure slc_discard(l: Ln);
begin
  undefine slc[l];
  slc[l].valid := false;
  slc[l].dirty := false;
end;

procedure sf_invalidate(l: Ln);
begin
  if sf_hit(l) then
    sf_valid := false;
    sf_unique := false;
    undefine sf_line;
    for c: Cl do sf_pres[c] := false; end;
  endif;
end;

procedure sf_remove(l: Ln; c: Cl);
begin
  if present(l, c) then
    sf_pres[c] := false;
    sf_unique := false;
    sf_tidy();
  endif;
end;

procedure slc_fill(l: Ln; dirty: boolean; v: Val);
begin
  if !(slc[l].valid & slc[l].dirty & !dirty) then
    slc[l].valid := true;
    slc[l].dirty := dirty;
    slc[l].val := v;
  endif;
end;

-- a new write ages every other copy of the line, in caches, home and flight
procedure age_copies(l: Ln);
begin
  for c: Cl do
    if cl[c][l].st != I then cl[c][l].val := older(cl[c][l].val); endif;
    if to_cl_net[c][l].kind = TcCompData then
      to_cl_net[c][l].val := older(to_cl_net[c][l].val);
    endif;
    if snp_rsp_net[c][l].kind = SrRespData | snp_rsp_net[c][l].kind = SrDataFwded then
      snp_rsp_net[c][l].val := older(snp_rsp_net[c][l].val);
    endif;
    if cb_net[c][l].valid & cb_net[c][l].st != I then
      cb_net[c][l].val := older(cb_net[c][l].val);
    endif;
  end;
  if slc[l].valid then slc[l].val := older(slc[l].val); endif;
  mem[l] := older(mem[l]);
  if queue_len[l] > 0 & trk[l].passed then
    if !isundefined(trk[l].data_val) then trk[l].data_val := older(trk[l].data_val); endif;
  endif;
end;

procedure new_write(l: Ln);
begin
  for c: Cl do
    if mon[c].valid & mon[c].line = l then mon_clean[c] := false; endif;
  end;
  age_copies(l);
end;

-- a cluster's own store leaves its own monitor as it was
procedure new_write_by(l: Ln; w: Cl);
begin
  for c: Cl do
    if mon[c].valid & mon[c].line = l & c != w then mon_clean[c] := false; endif;
  end;
  age_copies(l);
end;

-- data source when no snoop supplied it
function home_val(l: Ln): Val;
begin
  if slc[l].valid then return slc[l].val; else return mem[l]; endif;
end;

procedure trk_open(l: Ln);
begin
  undefine trk[l];
  trk[l].passed := true;
  for c: Cl do trk[l].snp_wait[c] := false; end;
  trk[l].fwd_done := false;
  trk[l].ack_wait := false;
  trk[l].data_wait := false;
  trk[l].data_valid := false;
  trk[l].data_dirty := false;
  trk[l].exok := false;
  trk[l].io_ack_wait := false;
  trk[l].cancel := false;
end;

procedure queue_push(l: Ln; op: ReqOp; io: boolean; src: Cl; excl: boolean);
begin
  assert queue_len[l] < QUEUE_DEPTH "hazard chain overflow";
  queue[l][queue_len[l]].op := op;
  queue[l][queue_len[l]].io := io;
  if !io then queue[l][queue_len[l]].src := src; endif;
  queue[l][queue_len[l]].excl := excl;
  queue_len[l] := queue_len[l] + 1;
end;

-- every snoop answered: send what the requester still needs
procedure snoops_done(l: Ln);
var r: Cl; op: ReqOp; v: Val;
begin
  op := queue[l][0].op;
  if queue[l][0].io | op = BackInv then
    return;
  endif;
  r := head_cl(l);
  switch op
  case RdShared, RdClean:
    if !trk[l].fwd_done then
      if trk[l].data_valid then
        v := trk[l].data_val;
      else
        v := home_val(l);
      endif;
      send_to_cl(l, r, TcCompData, SC, v, trk[l].exok);
    endif;
  case RdUnique:
    if !trk[l].fwd_done then
      if trk[l].data_valid then
        if trk[l].data_dirty then
          send_to_cl(l, r, TcCompData, UD, trk[l].data_val, false);
        else
          send_to_cl(l, r, TcCompData, UC, trk[l].data_val, false);
        endif;
        slc_drop(l);
      elsif slc[l].valid then
        -- a dirty SLC line passes its dirtiness to the new owner
        if slc[l].dirty then
          send_to_cl(l, r, TcCompData, UD, slc[l].val, false);
        else
          send_to_cl(l, r, TcCompData, UC, slc[l].val, false);
        endif;
        undefine slc[l];
        slc[l].valid := false;
        slc[l].dirty := false;
      else
        send_to_cl(l, r, TcCompData, UC, mem[l], false);
      endif;
    else
      slc_drop(l);
    endif;
  case ClnUnique, MkUnique:
    send_to_cl(l, r, TcComp, UC, 0, trk[l].exok);
  else
    error "snoops done for an op that sends none";
  endswitch;
end;

function io_partial(): boolean;
begin
  return io_op = StashPtl | io_op = WuPtl | io_op = WnsPtl;
end;

function io_stash(): boolean;
begin
  return io_op = StashFull | io_op = StashPtl;
end;

function io_atomic(): boolean;
begin
  return io_op = AtomicSt | io_op = AtomicLd;
end;

function io_cmo(): boolean;
begin
  return io_op = ClnShared | io_op = ClnInvalid | io_op = MkInvalid;
end;

procedure io_send(k: IoRspKind);
begin
  assert io_rsp_net = IrNone "I/O response slot busy";
  io_rsp_net := k;
end;

-- deciding pass of a write, CMO or atomic from the I/O requester
procedure io_pass(l: Ln);
var op: SnpOp;
begin
  trk[l].slc_hit := slc[l].valid;
  trk[l].slc_was_dirty := slc[l].dirty;
  trk[l].io_step := IoInval;

  switch io_op
  case StashFull, StashPtl:
    if io_op = StashFull then op := SnpMakeInv; else op := SnpCleanInv; endif;
    for c: Cl do
      if present(l, c) then send_snoop(l, c, op); endif;
    end;
    sf_set_unique(l, io_target);
    clear_all_monitors(l);

  case WuFull, WuPtl, AtomicSt, AtomicLd:
    if io_op = WuFull then op := SnpMakeInv;
    elsif io_op = WuPtl then op := SnpCleanInv;
    else op := SnpUnique;
    endif;
    for c: Cl do
      if present(l, c) then send_snoop(l, c, op); endif;
    end;
    sf_invalidate(l);
    clear_all_monitors(l);
    if (io_op = WuFull | io_op = WuPtl) & slc[l].valid then slc[l].dirty := true; endif;

  case WnsFull, WnsPtl:
    clear_all_monitors(l);
    if slc[l].valid then slc[l].dirty := true; endif;

  case ClnShared:
    if sf_hit(l) & sf_unique then
      for c: Cl do
        if sf_pres[c] then send_snoop(l, c, SnpCleanShared); endif;
      end;
    endif;
    if slc[l].valid & slc[l].dirty then
      mem[l] := slc[l].val;
      slc[l].dirty := false;
    endif;

  case ClnInvalid, MkInvalid:
    if io_op = ClnInvalid then op := SnpCleanInv; else op := SnpMakeInv; endif;
    for c: Cl do
      if present(l, c) then send_snoop(l, c, op); endif;
    end;
    sf_invalidate(l);
    if io_op = ClnInvalid then slc_drop(l); else slc_discard(l); endif;
  endswitch;

  if !io_cmo() then
    trk[l].data_wait := true;
    io_send(IrDbid);
  endif;
end;

-- the deciding pass of the request at the head of the chain
procedure pass(l: Ln);
var e: Entry; r: Cl; holder: Cl; uniq_other: boolean; any: boolean;
begin
  e := queue[l][0];
  trk_open(l);

  if e.io then
    io_pass(l);
    return;
  endif;

  r := e.src;
  uniq_other := false;
  for c: Cl do
    if present(l, c) & sf_unique & c != r then
      uniq_other := true;
      holder := c;
    endif;
  end;

  switch e.op
  case RdShared, RdClean:
    trk[l].ack_wait := true;
    trk[l].ack_from := r;
    trk[l].exok := e.excl;
    if e.excl then
      mon[r].valid := true;
      mon[r].line := l;
      mon_clean[r] := false;
    endif;
    if uniq_other then
      -- forwarded data cannot carry EXOK, so exclusive reads are not forwarded
      if DCT_EN & !e.excl then
        send_snoop(l, holder, SnpSharedFwd);
      else
        send_snoop(l, holder, SnpShared);
      endif;
      sf_install(l);
      sf_pres[r] := true;
      sf_unique := false;
    elsif slc[l].valid then
      send_to_cl(l, r, TcCompData, SC, slc[l].val, e.excl);
      sf_install(l);
      sf_pres[r] := true;
      sf_unique := false;
    elsif e.op = RdShared & !others_present(l, r) then
      -- R may now write without asking again, so nobody else's exclusive sequence may pass
      send_to_cl(l, r, TcCompData, UC, mem[l], e.excl);
      sf_set_unique(l, r);
      if UNIQUE_GRANT_FIX then clear_monitors(l, r, true); endif;
    else
      send_to_cl(l, r, TcCompData, SC, mem[l], e.excl);
      sf_install(l);
      sf_pres[r] := true;
      sf_unique := false;
    endif;

  case RdUnique:
    trk[l].ack_wait := true;
    trk[l].ack_from := r;
    any := false;
    if uniq_other & DCT_EN then
      send_snoop(l, holder, SnpUniqueFwd);
      any := true;
    else
      for c: Cl do
        if present(l, c) & c != r then
          send_snoop(l, c, SnpUnique);
          any := true;
        endif;
      end;
    endif;
    sf_set_unique(l, r);
    clear_monitors(l, r, true);
    if !any then snoops_done(l); endif;

  case ClnUnique:
    trk[l].ack_wait := true;
    trk[l].ack_from := r;
    if !present(l, r) then
      -- the requester lost the line to an earlier snoop: no grant, no write
      send_to_cl(l, r, TcComp, I, 0, false);
    elsif e.excl & !(mon[r].valid & mon[r].line = l) then
      send_to_cl(l, r, TcComp, SC, 0, false);
    else
      assert !e.excl | mon_clean[r] "exclusive CleanUnique passed after another agent wrote the line";
      trk[l].exok := e.excl;
      any := false;
      for c: Cl do
        if present(l, c) & c != r then
          send_snoop(l, c, SnpCleanInv);
          any := true;
        endif;
      end;
      sf_set_unique(l, r);
      clear_monitors(l, r, false);
      slc_drop(l);
      if !any then snoops_done(l); endif;
    endif;

  case MkUnique:
    trk[l].ack_wait := true;
    trk[l].ack_from := r;
    any := false;
    for c: Cl do
      if present(l, c) & c != r then
        send_snoop(l, c, SnpMakeInv);
        any := true;
      endif;
    end;
    sf_set_unique(l, r);
    clear_monitors(l, r, true);
    slc_discard(l);
    if !any then snoops_done(l); endif;

  case Evict:
    sf_remove(l, r);
    send_to_cl(l, r, TcComp, I, 0, false);

  case WrBack, WrEvict, WrClean, WrBackPtl:
    -- the deciding pass places the line as the request implies
    trk[l].data_wait := true;
    trk[l].slc_hit := slc[l].valid;
    trk[l].slc_was_dirty := slc[l].dirty;
    if e.op != WrClean then sf_remove(l, r); endif;
    if e.op = WrBack | e.op = WrClean then
      if !slc[l].valid then slc[l].val := 1; endif;
      slc[l].valid := true;
      slc[l].dirty := true;
    elsif e.op = WrEvict & !slc[l].valid then
      slc[l].valid := true;
      slc[l].dirty := false;
      slc[l].val := 1;
    endif;
    send_to_cl(l, r, TcCompDbid, I, 0, false);

  else
    error "pass for an unknown request";
  endswitch;
end;

-- the tracker retires as soon as nothing is outstanding
procedure retire_if_done(l: Ln);
begin
  if queue_len[l] > 0 & trk[l].passed & !snoops_pending(l) & !trk[l].ack_wait & !trk[l].data_wait & !trk[l].io_ack_wait
     & (!queue[l][0].io | trk[l].io_step = IoDone) then
    for i: Slot do
      if i + 1 < queue_len[l] then
        queue[l][i] := queue[l][i + 1];
      endif;
    end;
    queue_len[l] := queue_len[l] - 1;
    undefine queue[l][queue_len[l]];
    undefine trk[l];
    trk[l].passed := false;
  endif;
end;

procedure comp_ack(c: Cl; l: Ln);
begin
  assert queue_len[l] > 0 & trk[l].passed & trk[l].ack_wait & trk[l].ack_from = c "unexpected CompAck";
  trk[l].ack_wait := false;
  retire_if_done(l);
end;

procedure send_ack(c: Cl; l: Ln);
begin
  if ACK_IN_FLIGHT then
    assert !ack_net[c][l] "CompAck slot busy";
    ack_net[c][l] := true;
  else
    comp_ack(c, l);
  endif;
end;

-- does the head pass need an SF way for its line
function needs_way(l: Ln): boolean;
var e: Entry;
begin
  e := queue[l][0];
  if sf_hit(l) then return false; endif;
  if e.io then return io_stash(); endif;
  return e.op = RdShared | e.op = RdClean | e.op = RdUnique | e.op = MkUnique;
end;

-- cluster rules

ruleset c: Cl; l: Ln do

  rule "read shared"
    READ_SHARED_EN & may_request(c, l) & cl[c][l].st = I
  ==>
  begin
    cl[c][l].busy := true;
    cl[c][l].pend := RdShared;
    cl[c][l].excl := false;
    req_net[c][l] := true;
  end;

  rule "read shared exclusive"
    EXCL_EN & may_request(c, l) & cl[c][l].st = I
  ==>
  begin
    cl[c][l].busy := true;
    cl[c][l].pend := RdShared;
    cl[c][l].excl := true;
    req_net[c][l] := true;
  end;

  rule "read clean"
    READ_CLEAN_EN & may_request(c, l) & cl[c][l].st = I
  ==>
  begin
    cl[c][l].busy := true;
    cl[c][l].pend := RdClean;
    cl[c][l].excl := false;
    req_net[c][l] := true;
  end;

  rule "read unique"
    READ_UNIQUE_EN & may_request(c, l) & cl[c][l].st = I
  ==>
  begin
    cl[c][l].busy := true;
    cl[c][l].pend := RdUnique;
    cl[c][l].excl := false;
    req_net[c][l] := true;
  end;

  rule "clean unique"
    CLEAN_UNIQUE_EN & may_request(c, l) & cl[c][l].st = SC
  ==>
  begin
    cl[c][l].busy := true;
    cl[c][l].pend := ClnUnique;
    cl[c][l].excl := false;
    req_net[c][l] := true;
  end;

  rule "clean unique exclusive"
    EXCL_EN & may_request(c, l) & cl[c][l].st = SC
  ==>
  begin
    cl[c][l].busy := true;
    cl[c][l].pend := ClnUnique;
    cl[c][l].excl := true;
    req_net[c][l] := true;
  end;

  rule "evict"
    EVICT_EN & may_request(c, l) & (cl[c][l].st = SC | cl[c][l].st = UC)
  ==>
  begin
    cl[c][l].busy := true;
    cl[c][l].pend := Evict;
    cl[c][l].excl := false;
    cl[c][l].st := I;
    undefine cl[c][l].val;
    req_net[c][l] := true;
  end;

  rule "write back full"
    WRITE_BACK_EN & may_request(c, l) & cl[c][l].st = UD
  ==>
  begin
    cl[c][l].busy := true;
    cl[c][l].pend := WrBack;
    cl[c][l].excl := false;
    req_net[c][l] := true;
  end;

  rule "write evict full"
    WRITE_EVICT_EN & may_request(c, l) & cl[c][l].st = UC
  ==>
  begin
    cl[c][l].busy := true;
    cl[c][l].pend := WrEvict;
    cl[c][l].excl := false;
    req_net[c][l] := true;
  end;

  rule "make unique"
    MAKE_UNIQUE_EN & may_request(c, l) & (cl[c][l].st = I | cl[c][l].st = SC)
  ==>
  begin
    cl[c][l].busy := true;
    cl[c][l].pend := MkUnique;
    cl[c][l].excl := false;
    req_net[c][l] := true;
  end;

  rule "write back partial"
    WRITE_BACK_PTL_EN & may_request(c, l) & cl[c][l].st = UD
  ==>
  begin
    cl[c][l].busy := true;
    cl[c][l].pend := WrBackPtl;
    cl[c][l].excl := false;
    req_net[c][l] := true;
  end;

  rule "write clean full"
    WRITE_CLEAN_EN & may_request(c, l) & cl[c][l].st = UD
  ==>
  begin
    cl[c][l].busy := true;
    cl[c][l].pend := WrClean;
    cl[c][l].excl := false;
    req_net[c][l] := true;
  end;

  rule "store"
    !cl[c][l].busy & cl[c][l].st = UC
  ==>
  begin
    new_write_by(l, c);
    cl[c][l].st := UD;
    cl[c][l].val := 0;
  end;

  rule "silent drop"
    quiet() & (cl[c][l].st = SC | cl[c][l].st = UC)
  ==>
  begin
    cl[c][l].st := I;
    undefine cl[c][l].val;
  end;

  -- snoop arrives at the cluster
  rule "snoop"
    snp_net[c][l] != SnpNone
  ==>
  var op: SnpOp; st: CState; r: Cl; rsp: SnpRsp;
  begin
    op := snp_net[c][l];
    snp_net[c][l] := SnpNone;
    st := cl[c][l].st;
    assert snp_rsp_net[c][l].kind = SrNone "snoop response slot busy";
    undefine rsp;
    rsp.kind := SrResp;
    rsp.dirty := false;
    rsp.st := I;

    switch op
    case SnpShared:
      if st = UC | st = UD then
        rsp.kind := SrRespData;
        rsp.dirty := (st = UD);
        rsp.val := cl[c][l].val;
        rsp.st := SC;
        cl[c][l].st := SC;
      else
        rsp.st := st;
      endif;

    case SnpSharedFwd, SnpUniqueFwd:
      if st = UC | st = UD then
        r := head_cl(l);
        if op = SnpSharedFwd then
          send_to_cl(l, r, TcCompData, SC, cl[c][l].val, false);
          cl[c][l].st := SC;
          rsp.st := SC;
          if st = UD then
            rsp.kind := SrDataFwded;
            rsp.dirty := true;
            rsp.val := cl[c][l].val;
          else
            rsp.kind := SrFwded;
          endif;
        else
          if st = UD then
            send_to_cl(l, r, TcCompData, UD, cl[c][l].val, false);
          else
            send_to_cl(l, r, TcCompData, UC, cl[c][l].val, false);
          endif;
          cl[c][l].st := I;
          undefine cl[c][l].val;
          rsp.kind := SrFwded;
        endif;
      else
        -- no longer unique: answer without forwarding
        rsp.st := st;
        if op = SnpUniqueFwd then
          cl[c][l].st := I;
          undefine cl[c][l].val;
          rsp.st := I;
        endif;
      endif;

    case SnpUnique, SnpCleanInv:
      if st = UD then
        rsp.kind := SrRespData;
        rsp.dirty := true;
        rsp.val := cl[c][l].val;
      endif;
      cl[c][l].st := I;
      undefine cl[c][l].val;

    case SnpMakeInv:
      cl[c][l].st := I;
      undefine cl[c][l].val;

    case SnpCleanShared:
      rsp.st := st;
      if st = UD then
        rsp.kind := SrRespData;
        rsp.dirty := true;
        rsp.val := cl[c][l].val;
        rsp.st := UC;
        cl[c][l].st := UC;
      endif;

    case SnpStash:
      rsp.kind := SrStashDecline;

    else
      error "unknown snoop";
    endswitch;

    snp_rsp_net[c][l] := rsp;
  end;

  -- a target that is idle on the line may take the stash
  rule "snoop stash accept"
    snp_net[c][l] = SnpStash & cl[c][l].st = I & !cl[c][l].busy & !cl[c][l].stash_wait
  ==>
  begin
    snp_net[c][l] := SnpNone;
    assert snp_rsp_net[c][l].kind = SrNone "snoop response slot busy";
    snp_rsp_net[c][l].kind := SrStashAccept;
    snp_rsp_net[c][l].st := I;
    snp_rsp_net[c][l].dirty := false;
    cl[c][l].stash_wait := true;
  end;

  -- a response from the home, or forwarded data, arrives at the cluster
  rule "response to cluster"
    to_cl_net[c][l].kind != TcNone
  ==>
  var m: ToCl;
  begin
    m := to_cl_net[c][l];
    undefine to_cl_net[c][l];
    to_cl_net[c][l].kind := TcNone;

    switch m.kind
    case TcCompData:
      if cl[c][l].stash_wait then
        cl[c][l].stash_wait := false;
      else
        assert cl[c][l].busy & (cl[c][l].pend = RdShared | cl[c][l].pend = RdClean | cl[c][l].pend = RdUnique)
          "unexpected CompData";
        assert cl[c][l].st = I "CompData to a cluster holding the line";
        assert cl[c][l].pend != RdClean | m.st = SC "ReadClean granted more than SC";
        assert cl[c][l].pend != RdUnique | m.st = UC | m.st = UD "ReadUnique granted a shared state";
        -- the exclusive read has seen every write up to here
        if cl[c][l].excl & mon[c].valid & mon[c].line = l then mon_clean[c] := true; endif;
        cl[c][l].busy := false;
        undefine cl[c][l].pend;
        cl[c][l].excl := false;
      endif;
      assert m.val = 0 "read returned stale data";
      cl[c][l].st := m.st;
      cl[c][l].val := m.val;
      send_ack(c, l);

    case TcComp:
      assert cl[c][l].busy & (cl[c][l].pend = ClnUnique | cl[c][l].pend = MkUnique | cl[c][l].pend = Evict)
        "unexpected Comp";
      if cl[c][l].pend = MkUnique then
        -- the full-line write that MakeUnique was for
        assert m.st = UC "MakeUnique granted less than UC";
        new_write_by(l, c);
        cl[c][l].st := UD;
        cl[c][l].val := 0;
        send_ack(c, l);
      elsif cl[c][l].pend = ClnUnique then
        if m.st = UC then
          assert cl[c][l].st = SC "CleanUnique granted to a cluster without the line";
          assert !cl[c][l].excl | m.exok "exclusive CleanUnique granted without EXOK";
          cl[c][l].st := UC;
        elsif m.st = SC then
          assert cl[c][l].st = SC "CleanUnique kept SC for a cluster without the line";
        endif;
        send_ack(c, l);
      endif;
      cl[c][l].busy := false;
      undefine cl[c][l].pend;
      cl[c][l].excl := false;

    case TcCompDbid:
      assert cl[c][l].busy & (cl[c][l].pend = WrBack | cl[c][l].pend = WrEvict | cl[c][l].pend = WrClean
        | cl[c][l].pend = WrBackPtl) "unexpected CompDBIDResp";
      assert !cb_net[c][l].valid "copy-back data slot busy";
      cb_net[c][l].valid := true;
      cb_net[c][l].st := cl[c][l].st;
      if cl[c][l].st != I then cb_net[c][l].val := cl[c][l].val; endif;
      if cl[c][l].pend = WrClean then
        if cl[c][l].st = UD then cl[c][l].st := UC; endif;
      else
        cl[c][l].st := I;
        undefine cl[c][l].val;
      endif;
      cl[c][l].busy := false;
      undefine cl[c][l].pend;
      cl[c][l].excl := false;

    else
      error "unknown response";
    endswitch;
  end;

  -- home side of each cluster channel

  rule "request arrives"
    req_net[c][l]
  ==>
  begin
    req_net[c][l] := false;
    queue_push(l, cl[c][l].pend, false, c, cl[c][l].excl);
  end;

  rule "snoop response arrives"
    snp_rsp_net[c][l].kind != SrNone
  ==>
  var m: SnpRsp; op: ReqOp; t: Cl;
  begin
    m := snp_rsp_net[c][l];
    undefine snp_rsp_net[c][l];
    snp_rsp_net[c][l].kind := SrNone;
    assert queue_len[l] > 0 & trk[l].passed "snoop response to an idle tracker";
    op := queue[l][0].op;

    if m.kind = SrStashAccept | m.kind = SrStashDecline then
      assert queue[l][0].io & trk[l].io_step = IoOffer & c = io_target "unexpected stash response";
      if m.kind = SrStashAccept then
        send_to_cl(l, c, TcCompData, UD, trk[l].data_val, false);
        trk[l].ack_wait := true;
        trk[l].ack_from := c;
      else
        -- declined: the node keeps the data dirty, and the completing pass
        -- drops the target's presence so a later CleanUnique cannot trust it
        slc_fill(l, true, trk[l].data_val);
        if STASH_FIX & present(l, c) then
          sf_pres[c] := false;
          sf_unique := false;
          sf_tidy();
        endif;
      endif;
      trk[l].io_step := IoDone;
      assert io_rsp_net = IrNone "I/O response slot busy";
      io_rsp_net := IrComp;
      retire_if_done(l);
      return;
    endif;

    assert trk[l].snp_wait[c] "unexpected snoop response";
    trk[l].snp_wait[c] := false;

    if m.kind = SrFwded | m.kind = SrDataFwded then
      trk[l].fwd_done := true;
    endif;
    if m.kind = SrRespData | m.kind = SrDataFwded then
      if queue[l][0].io then
        if io_cmo() then
          -- CMO data goes to memory, and the CMO completes once it is there
          assert io_op != MkInvalid "data returned to a make-invalid snoop";
          if m.dirty then
            mem[l] := m.val;
            if io_op = ClnShared & CLEAN_SHARED_FIX & slc[l].valid then slc[l].val := m.val; endif;
          endif;
        else
          assert io_op != StashFull & io_op != WuFull "data returned to a make-invalid snoop";
          trk[l].data_valid := true;
          trk[l].data_dirty := m.dirty;
          trk[l].data_val := m.val;
        endif;
      elsif op = RdShared | op = RdClean then
        -- dirty data passed to the node is kept in the SLC
        if m.dirty then slc_fill(l, true, m.val); endif;
        trk[l].data_valid := true;
        trk[l].data_dirty := m.dirty;
        trk[l].data_val := m.val;
      elsif op = RdUnique then
        trk[l].data_valid := true;
        trk[l].data_dirty := m.dirty;
        trk[l].data_val := m.val;
      elsif op = BackInv & BACK_INV_FIX & slc[l].valid then
        -- the SLC may hold an older copy beside the holder (WriteCleanFull)
        if m.dirty then
          slc[l].val := m.val;
          slc[l].dirty := true;
        endif;
      else
        if m.dirty then mem[l] := m.val; endif;
      endif;
    endif;

    if !snoops_pending(l) then snoops_done(l); endif;
    retire_if_done(l);
  end;

  rule "CompAck arrives"
    ack_net[c][l]
  ==>
  begin
    ack_net[c][l] := false;
    comp_ack(c, l);
  end;

  rule "copy-back data arrives"
    cb_net[c][l].valid
  ==>
  var m: CopyBack; op: ReqOp;
  begin
    m := cb_net[c][l];
    undefine cb_net[c][l];
    cb_net[c][l].valid := false;
    assert queue_len[l] > 0 & trk[l].passed & trk[l].data_wait & !queue[l][0].io & head_cl(l) = c
      "unexpected copy-back data";
    trk[l].data_wait := false;
    op := queue[l][0].op;
    if op = WrBackPtl then
      -- merged into a hit line, else written to memory with its byte enables
      if m.st != I then
        if slc[l].valid then
          slc[l].val := m.val;
          slc[l].dirty := true;
        else
          mem[l] := m.val;
        endif;
      endif;
    elsif m.st = I then
      -- the cluster lost the line: undo the deciding pass
      if trk[l].slc_hit then
        slc[l].dirty := trk[l].slc_was_dirty;
      else
        slc_discard(l);
      endif;
    elsif m.st = UD then
      slc[l].val := m.val;
      slc[l].dirty := true;
    elsif op = WrEvict & trk[l].slc_hit & trk[l].slc_was_dirty then
      -- the dirty SLC line is as new as the clean data
    else
      slc[l].val := m.val;
      if op != WrEvict then
        slc[l].dirty := trk[l].slc_hit & trk[l].slc_was_dirty;
      endif;
    endif;
    retire_if_done(l);
  end;

end;

-- home rules per line

ruleset l: Ln do

  rule "pass"
    queue_len[l] > 0 & !trk[l].passed & (!needs_way(l) | !sf_valid | queue_len[sf_line] = 0)
  ==>
  var victim: Ln;
  begin
    if needs_way(l) & sf_valid then
      -- back-invalidate the victim entry, which no tracker holds
      victim := sf_line;
      undefine queue[victim][0];
      queue[victim][0].op := BackInv;
      queue[victim][0].io := false;
      queue[victim][0].excl := false;
      queue_len[victim] := 1;
      trk_open(victim);
      for c: Cl do
        if sf_pres[c] then send_snoop(victim, c, SnpCleanInv); endif;
      end;
      sf_valid := false;
      sf_unique := false;
      undefine sf_line;
      for c: Cl do sf_pres[c] := false; end;
    endif;
    pass(l);
    retire_if_done(l);
  end;

  -- every snoop answered and the data in: the write, CMO or atomic is placed
  rule "I/O request placed"
    queue_len[l] > 0 & trk[l].passed & queue[l][0].io & trk[l].io_step = IoInval
    & !trk[l].data_wait & !snoops_pending(l)
  ==>
  var base: Val; snoop_dirty: boolean;
  begin
    snoop_dirty := trk[l].data_valid & trk[l].data_dirty;
    if snoop_dirty | (io_atomic() & trk[l].data_valid) then
      base := trk[l].data_val;
    elsif slc[l].valid then
      base := slc[l].val;
    else
      base := mem[l];
    endif;
    trk[l].io_step := IoDone;

    if io_cmo() then
      if io_op = MkInvalid then
        -- discarded dirty data is gone, and memory now defines the line
        mem[l] := 0;
      else
        assert mem[l] = 0 | exists c: Cl do cl[c][l].st = UD end "CMO completed before memory held the line";
      endif;
      io_send(IrComp);

    elsif trk[l].cancel then
      -- nothing written: dirty snoop data is kept and a hit line gets its dirty bit back
      if slc[l].valid then
        slc[l].dirty := trk[l].slc_was_dirty;
      endif;
      if snoop_dirty then
        if slc[l].valid then
          slc[l].val := trk[l].data_val;
          slc[l].dirty := true;
        elsif io_stash() then
          slc_fill(l, true, trk[l].data_val);
        else
          mem[l] := trk[l].data_val;
        endif;
      endif;
      if io_stash() then sf_remove(l, io_target); endif;
      io_send(IrComp);

    elsif io_stash() then
      if io_op = StashFull then base := 0; endif;
      new_write(l);
      trk[l].data_val := base;
      slc_discard(l);
      if STASH_EN then
        send_snoop(l, io_target, SnpStash);
        trk[l].snp_wait[io_target] := false;
        trk[l].io_step := IoOffer;
      else
        slc_fill(l, true, base);
        io_send(IrComp);
      endif;

    elsif io_atomic() then
      assert base = 0 "atomic read a stale line";
      new_write(l);
      slc_fill(l, true, 0);
      if io_op = AtomicLd then
        trk[l].io_ack_wait := true;
        io_send(IrCompData);
      else
        io_send(IrComp);
      endif;

    else
      -- full writes replace the line, partial ones merge into the old line
      if io_op = WuFull | io_op = WnsFull then base := 0; endif;
      new_write(l);
      if slc[l].valid then
        slc[l].val := base;
        slc[l].dirty := true;
      else
        mem[l] := base;
      endif;
      io_send(IrComp);
    endif;
    retire_if_done(l);
  end;

  rule "SLC evicts an idle dirty line"
    SLC_EVICT_EN & quiet() & slc[l].valid & slc[l].dirty
  ==>
  begin
    slc_drop(l);
  end;

  -- I/O requester

  ruleset t: Cl do
    rule "write unique full stash"
      IO_EN & !io_busy & outstanding() < MAX_OUTSTANDING
    ==>
    begin
      io_busy := true;
      io_op := StashFull;
      io_line := l;
      io_target := t;
      io_req_net := true;
    end;

    rule "write unique partial stash"
      STASH_PTL_EN & !io_busy & outstanding() < MAX_OUTSTANDING
    ==>
    begin
      io_busy := true;
      io_op := StashPtl;
      io_line := l;
      io_target := t;
      io_req_net := true;
    end;
  end;

  ruleset op: IoOp do
    rule "I/O write, CMO or atomic"
      !io_busy & outstanding() < MAX_OUTSTANDING
      & (((op = WuFull | op = WuPtl) & WRITE_UNIQUE_EN)
         | (op = ClnShared & CLEAN_SHARED_EN)
         | ((op = ClnInvalid | op = MkInvalid) & CLEAN_INVALID_EN)
         | ((op = AtomicSt | op = AtomicLd) & ATOMIC_EN)
         -- WriteNoSnp only to a line that no cluster holds, as software must ensure
         | ((op = WnsFull | op = WnsPtl) & WRITE_NO_SNP_EN & quiet()
            & forall c: Cl do cl[c][l].st = I end))
    ==>
    begin
      io_busy := true;
      io_op := op;
      io_line := l;
      io_req_net := true;
    end;
  end;

end;

rule "I/O request arrives"
  io_req_net
==>
begin
  io_req_net := false;
  queue_push(io_line, IoReq, true, io_target, false);
end;

rule "I/O response arrives"
  io_rsp_net != IrNone
==>
begin
  if io_rsp_net = IrDbid then
    assert !io_data_net "I/O data slot busy";
    io_data_net := true;
    io_cancel := false;
    io_rsp_net := IrNone;
  else
    if io_rsp_net = IrCompData then
      -- CompAck reaches the home with the data receipt
      assert io_op = AtomicLd & trk[io_line].io_ack_wait "unexpected CompData to the I/O requester";
      trk[io_line].io_ack_wait := false;
      retire_if_done(io_line);
    endif;
    io_rsp_net := IrNone;
    io_busy := false;
    undefine io_op;
    undefine io_line;
    undefine io_target;
    io_cancel := false;
  endif;
end;

rule "I/O DBIDResp arrives, partial write cancelled"
  io_rsp_net = IrDbid & io_partial()
==>
begin
  assert !io_data_net "I/O data slot busy";
  io_data_net := true;
  io_cancel := true;
  io_rsp_net := IrNone;
end;

rule "I/O data arrives"
  io_data_net
==>
begin
  io_data_net := false;
  assert queue_len[io_line] > 0 & queue[io_line][0].io & trk[io_line].data_wait "unexpected I/O data";
  trk[io_line].data_wait := false;
  trk[io_line].cancel := io_cancel;
  io_cancel := false;
  retire_if_done(io_line);
end;

startstate
begin
  for c: Cl do
    for l: Ln do
      undefine cl[c][l];
      cl[c][l].st := I;
      cl[c][l].busy := false;
      cl[c][l].excl := false;
      cl[c][l].stash_wait := false;
      req_net[c][l] := false;
      snp_net[c][l] := SnpNone;
      undefine snp_rsp_net[c][l];
      snp_rsp_net[c][l].kind := SrNone;
      undefine to_cl_net[c][l];
      to_cl_net[c][l].kind := TcNone;
      ack_net[c][l] := false;
      undefine cb_net[c][l];
      cb_net[c][l].valid := false;
    end;
    undefine mon[c];
    mon[c].valid := false;
    mon_clean[c] := false;
    sf_pres[c] := false;
  end;
  io_busy := false;
  undefine io_op;
  undefine io_line;
  undefine io_target;
  io_cancel := false;
  io_req_net := false;
  io_rsp_net := IrNone;
  io_data_net := false;
  for l: Ln do
    undefine queue[l];
    queue_len[l] := 0;
    undefine trk[l];
    trk[l].passed := false;
    undefine slc[l];
    slc[l].valid := false;
    slc[l].dirty := false;
    mem[l] := 0;
  end;
  sf_valid := false;
  undefine sf_line;
  sf_unique := false;
end;

-- properties

invariant "single writer or many readers"
  forall l: Ln do forall a: Cl do forall b: Cl do
    a != b & (cl[a][l].st = UC | cl[a][l].st = UD) -> cl[b][l].st = I
  end end end;

invariant "every copy holds the last write"
  forall l: Ln do forall c: Cl do
    cl[c][l].st != I -> cl[c][l].val = 0
  end end;

-- a copy-back's deciding pass removes R before its CompDBIDResp arrives
invariant "SF inclusion"
  forall l: Ln do forall c: Cl do
    cl[c][l].st != I ->
      (present(l, c) | snp_net[c][l] = SnpUnique | snp_net[c][l] = SnpCleanInv
       | snp_net[c][l] = SnpMakeInv | snp_net[c][l] = SnpUniqueFwd | to_cl_net[c][l].kind = TcCompDbid)
  end end;

invariant "unique holder is the unique SF entry"
  forall l: Ln do forall c: Cl do
    (cl[c][l].st = UC | cl[c][l].st = UD) ->
      ((present(l, c) & sf_unique) | snp_net[c][l] != SnpNone | to_cl_net[c][l].kind = TcCompDbid)
  end end;

-- WriteCleanFull leaves an SLC copy beside the UC holder, so this holds for the plain copy-backs only.
-- A copy-back's deciding pass places the line before its data, which may then come back invalid.
invariant "no SLC copy beside a unique holder"
  !WRITE_CLEAN_EN ->
  forall l: Ln do forall c: Cl do
    (cl[c][l].st = UC | cl[c][l].st = UD) & snp_net[c][l] = SnpNone & to_cl_net[c][l].kind != TcCompDbid
    & !(queue_len[l] > 0 & trk[l].passed & trk[l].data_wait & !queue[l][0].io)
    -> !slc[l].valid
  end end;
