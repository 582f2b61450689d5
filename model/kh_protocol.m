-- =============================================================================
-- kh_protocol.m  Message-level coherence model of the home node
-- =============================================================================

const
  NUM_RNF        : 2;
  NUM_TRACKER    : 2;
  NUM_VALUE      : 3;

  -- High-class reserve and low-class grant period of admission
  RESERVE        : 1;
  LOW_EVERY      : 2;

  -- Switches for the optional behaviours and the unsafe variants
  LOCK_TO_ACK    : true;
  WITH_ATOMICS   : true;
  WITH_OTHER     : true;
  WITH_RESET     : true;
  DRAIN_FIRST    : true;
  SPEC_DISCARD   : true;
  FAR_AFTER_WRITE : true;

  -- Atomics run near, or far in a run of their own to stay within time
  FAR_ATOMICS    : false;

type
  Rnf      : 0..NUM_RNF-1;
  Tracker  : 0..NUM_TRACKER-1;
  Value    : 0..NUM_VALUE-1;
  Cnt      : 0..NUM_TRACKER;
  LowTurn  : 0..LOW_EVERY-1;

  CState   : enum { CS_I, CS_SC, CS_UC, CS_UD };
  Opcode   : enum { RD_SHARED, RD_UNIQUE, CLEAN_UNIQUE, WB_FULL, EVICT, ATOMIC };
  Phase    : enum { PH_SENT, PH_RETRIED };
  SnpKind  : enum { SNP_NSD_FWD, SNP_UNIQUE_FWD, SNP_CLEAN_INV, SNP_UNIQUE };
  CompKind : enum { CK_COMP, CK_COMP_DBID, CK_DATA };
  TState   : enum { T_FREE, T_RESV, T_OTHER, T_WAIT, T_LOOKUP, T_SNOOP, T_ACK, T_CBDATA,
                   T_AMO, T_AMO_WRITE, T_AMO_FAR };
  -- Speculative read of a near atomic: not issued, issued, data in
  Spec     : enum { SP_NONE, SP_OUT, SP_FULL };
  Link     : enum { CO_ON, CO_DRAIN, CO_OFF };

  RnfRec : record
    cache   : CState;
    val     : Value;
    busy    : boolean;
    op      : Opcode;
    phase   : Phase;
    credit  : boolean;
    coreq   : boolean;
    linked  : boolean;
  end;

  ReqMsg : record
    full    : boolean;
    op      : Opcode;
    retry   : boolean;
  end;

  CompMsg : record
    full    : boolean;
    kind    : CompKind;
    st      : CState;
    val     : Value;
    trk     : Tracker;
  end;

  SnpMsg : record
    full    : boolean;
    kind    : SnpKind;
    trk     : Tracker;
    fwd     : Rnf;
  end;

  SnpRspMsg : record
    full    : boolean;
    st      : CState;
    fwded   : boolean;
    dirty   : boolean;
    val     : Value;
    trk     : Tracker;
  end;

  AckMsg : record
    full    : boolean;
    trk     : Tracker;
  end;

  CbMsg : record
    full    : boolean;
    st      : CState;
    val     : Value;
    trk     : Tracker;
  end;

  TrkRec : record
    st      : TState;
    rn      : Rnf;
    op      : Opcode;
    low     : boolean;
    pend    : array [Rnf] of boolean;
    fwd_ok  : boolean;
    acked   : boolean;
    grant   : CState;
    -- Atomics only
    far     : boolean;
    spec    : Spec;
    spec_val : Value;
    init_ok : boolean;
    init_val : Value;
    wr_out  : boolean;
    wr_val  : Value;
  end;

var
  rnf        : array [Rnf] of RnfRec;

  -- Channels, one slot per message class and node
  req_in     : array [Rnf] of ReqMsg;
  retry_out  : array [Rnf] of boolean;
  pcrd_out   : array [Rnf] of boolean;
  comp_out   : array [Rnf] of CompMsg;
  snp_out    : array [Rnf] of SnpMsg;
  snprsp_in  : array [Rnf] of SnpRspMsg;
  ack_in     : array [Rnf] of AckMsg;
  cb_in      : array [Rnf] of CbMsg;

  -- Home node
  trk        : array [Tracker] of TrkRec;
  sf_pres    : array [Rnf] of boolean;
  sf_unique  : boolean;
  owed       : array [Rnf] of boolean;
  low_turn   : LowTurn;
  coack      : array [Rnf] of boolean;
  colink     : array [Rnf] of Link;
  swept      : array [Rnf] of boolean;
  mem        : Value;

  -- Last value in the serial order of writes and atomics
  latest     : Value;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------

function is_low(r : Rnf) : boolean;
begin
  return r = 0;
end;

function low_held() : Cnt;
var n : Cnt;
begin
  n := 0;
  for t : Tracker do
    if trk[t].st != T_FREE & trk[t].low then n := n + 1; endif;
  end;
  return n;
end;

function line_busy() : boolean;
begin
  return exists t : Tracker do
    trk[t].st = T_WAIT | trk[t].st = T_LOOKUP | trk[t].st = T_SNOOP |
    trk[t].st = T_ACK  | trk[t].st = T_CBDATA | trk[t].st = T_AMO |
    trk[t].st = T_AMO_WRITE | trk[t].st = T_AMO_FAR
  end;
end;

function snoopable(r : Rnf) : boolean;
begin
  return colink[r] = CO_ON & sf_pres[r];
end;

function unique_copy(c : CState) : boolean;
begin
  return c = CS_UC | c = CS_UD;
end;

procedure clear_tracker(t : Tracker);
begin
  undefine trk[t];
  trk[t].st := T_FREE;
end;

procedure send_comp(r : Rnf; k : CompKind; s : CState; v : Value; t : Tracker);
begin
  assert !comp_out[r].full "completion slot overwritten";
  comp_out[r].full := true;
  comp_out[r].kind := k;
  if k = CK_DATA then
    comp_out[r].st  := s;
    comp_out[r].val := v;
  endif;
  comp_out[r].trk := t;
end;

procedure send_snoop(r : Rnf; k : SnpKind; t : Tracker; f : Rnf);
begin
  assert !snp_out[r].full "snoop slot overwritten";
  snp_out[r].full := true;
  snp_out[r].kind := k;
  snp_out[r].trk  := t;
  if k = SNP_NSD_FWD | k = SNP_UNIQUE_FWD then snp_out[r].fwd := f; endif;
  trk[t].pend[r] := true;
end;

procedure send_ack(r : Rnf; t : Tracker);
begin
  assert !ack_in[r].full "CompAck slot overwritten";
  ack_in[r].full := true;
  ack_in[r].trk  := t;
end;

procedure send_request(r : Rnf; retry : boolean);
begin
  assert !req_in[r].full "request slot overwritten";
  req_in[r].full  := true;
  req_in[r].op    := rnf[r].op;
  req_in[r].retry := retry;
end;

-- A freed entry goes to an owed port of an eligible class, the low class on every
-- LOW_EVERY-th free, otherwise it returns to the free pool.
procedure free_entry(t : Tracker);
var low_ok : boolean;
var give : 0..NUM_RNF;
begin
  clear_tracker(t);
  low_ok := low_held() < NUM_TRACKER - RESERVE;
  low_turn := (low_turn + 1) % LOW_EVERY;
  give := NUM_RNF;
  if owed[0] & low_ok & (low_turn = 0 | !owed[1]) then
    give := 0;
  elsif owed[1] then
    give := 1;
  endif;
  if give != NUM_RNF then
    trk[t].st  := T_RESV;
    trk[t].rn  := give;
    trk[t].low := is_low(give);
    owed[give] := false;
    assert !pcrd_out[give] "PCrdGrant slot overwritten";
    pcrd_out[give] := true;
  endif;
end;

-- The single waiter of the line becomes active in the release cycle.
procedure release(t : Tracker);
begin
  free_entry(t);
  for w : Tracker do
    if trk[w].st = T_WAIT then trk[w].st := T_LOOKUP; endif;
  end;
end;

procedure wait_ack(t : Tracker);
begin
  if LOCK_TO_ACK then
    if trk[t].acked then release(t); else trk[t].st := T_ACK; endif;
  else
    release(t);
  endif;
end;

-- Snoops of an atomic answered. A near atomic without snoop data reads
-- memory now unless its speculative read is out.
procedure atomic_snoops_done(t : Tracker);
begin
  if trk[t].far then
    trk[t].st := T_AMO_FAR;
  else
    trk[t].st := T_AMO;
    if !trk[t].init_ok & trk[t].spec = SP_NONE then trk[t].spec := SP_OUT; endif;
  endif;
end;

function is_atomic_flow(t : Tracker) : boolean;
begin
  return (trk[t].st = T_LOOKUP | trk[t].st = T_SNOOP | trk[t].st = T_AMO |
          trk[t].st = T_AMO_WRITE | trk[t].st = T_AMO_FAR) & trk[t].op = ATOMIC;
end;

-- An atomic that holds the newest line outside the caches: dirty snoop data
-- or NewData not yet written
function atomic_holds_line() : boolean;
begin
  return exists t : Tracker do
    is_atomic_flow(t) & (trk[t].wr_out | (!trk[t].far & trk[t].init_ok))
  end;
end;

-- Snoops answered: send the completion the flow owes.
procedure finish_snoops(t : Tracker);
var r : Rnf;
begin
  r := trk[t].rn;
  switch trk[t].op
  case RD_SHARED, RD_UNIQUE:
    if trk[t].fwd_ok then
      wait_ack(t);
    else
      send_comp(r, CK_DATA, trk[t].grant, mem, t);
      wait_ack(t);
    endif;
  case CLEAN_UNIQUE:
    send_comp(r, CK_COMP, CS_I, 0, t);
    wait_ack(t);
  case ATOMIC:
    atomic_snoops_done(t);
  else
    error "snoops finished in a flow without snoops";
  endswitch;
end;

-- Presence of a node being disconnected is kept until its sweep clears it.
procedure write_presence(r : Rnf; p : boolean);
begin
  if colink[r] = CO_ON then sf_pres[r] := p; endif;
end;

procedure settle_unique();
begin
  if !(exists r : Rnf do sf_pres[r] end) then sf_unique := false; endif;
end;

-- -----------------------------------------------------------------------------
-- RN-F cache and requests
-- -----------------------------------------------------------------------------

ruleset r : Rnf do

  ruleset o : Opcode do
    rule "rnf issues request"
      !rnf[r].busy & rnf[r].coreq & rnf[r].linked & coack[r] & !req_in[r].full &
      ((o = RD_SHARED    & rnf[r].cache = CS_I) |
       (o = RD_UNIQUE    & rnf[r].cache = CS_I) |
       (o = CLEAN_UNIQUE & rnf[r].cache = CS_SC) |
       (o = WB_FULL      & rnf[r].cache = CS_UD) |
       (o = EVICT        & (rnf[r].cache = CS_SC | rnf[r].cache = CS_UC)) |
       (o = ATOMIC       & WITH_ATOMICS))
    ==>
    begin
      rnf[r].busy   := true;
      rnf[r].op     := o;
      rnf[r].phase  := PH_SENT;
      rnf[r].credit := false;
      if o = EVICT then
        rnf[r].cache := CS_I;
        undefine rnf[r].val;
      endif;
      send_request(r, true);
    end;
  end;

  rule "rnf stores"
    !rnf[r].busy & unique_copy(rnf[r].cache)
  ==>
  begin
    latest       := (latest + 1) % NUM_VALUE;
    rnf[r].val   := latest;
    rnf[r].cache := CS_UD;
  end;

  rule "rnf drops clean line"
    !rnf[r].busy & (rnf[r].cache = CS_SC | rnf[r].cache = CS_UC)
  ==>
  begin
    rnf[r].cache := CS_I;
    undefine rnf[r].val;
  end;

  -- Retry and protocol credit, which may arrive in either order
  rule "rnf receives RetryAck"
    retry_out[r]
  ==>
  begin
    retry_out[r] := false;
    assert rnf[r].busy & rnf[r].phase = PH_SENT "unexpected RetryAck";
    if rnf[r].credit then
      rnf[r].credit := false;
      send_request(r, false);
    else
      rnf[r].phase := PH_RETRIED;
    endif;
  end;

  rule "rnf receives PCrdGrant"
    pcrd_out[r]
  ==>
  begin
    pcrd_out[r] := false;
    assert rnf[r].busy & !rnf[r].credit "unexpected PCrdGrant";
    if rnf[r].phase = PH_RETRIED then
      rnf[r].phase := PH_SENT;
      send_request(r, false);
    else
      rnf[r].credit := true;
    endif;
  end;

  rule "rnf receives completion"
    comp_out[r].full & (LOCK_TO_ACK | !ack_in[r].full)
  ==>
  var m : CompMsg;
  begin
    m := comp_out[r];
    undefine comp_out[r];
    comp_out[r].full := false;
    assert rnf[r].busy & rnf[r].phase = PH_SENT & !rnf[r].credit "completion without request";

    switch m.kind
    case CK_DATA:
      if rnf[r].op = ATOMIC then
        -- InitialData is not cached and not acknowledged
        assert m.st = CS_I "atomic data in a cached state";
      else
        assert rnf[r].op = RD_SHARED | rnf[r].op = RD_UNIQUE "unexpected CompData";
        assert m.val = latest "read returns a stale value";
        rnf[r].cache := m.st;
        rnf[r].val   := m.val;
        send_ack(r, m.trk);
      endif;
    case CK_COMP:
      switch rnf[r].op
      case CLEAN_UNIQUE:
        -- A copy lost to a snoop stays invalid, so the requester reads it again.
        assert rnf[r].cache = CS_SC | rnf[r].cache = CS_I "CleanUnique from a bad state";
        if rnf[r].cache = CS_SC then rnf[r].cache := CS_UC; endif;
        send_ack(r, m.trk);
      case EVICT:
      else
        error "unexpected Comp";
      endswitch;
    case CK_COMP_DBID:
      assert rnf[r].op = WB_FULL "unexpected CompDBIDResp";
      assert !cb_in[r].full "CopyBack slot overwritten";
      cb_in[r].full := true;
      cb_in[r].trk  := m.trk;
      if rnf[r].cache = CS_UD then
        cb_in[r].st  := CS_UD;
        cb_in[r].val := rnf[r].val;
      else
        assert rnf[r].cache = CS_I "CopyBack from a bad state";
        cb_in[r].st := CS_I;
      endif;
      rnf[r].cache := CS_I;
      undefine rnf[r].val;
    endswitch;

    rnf[r].busy := false;
    undefine rnf[r].op;
    undefine rnf[r].phase;
    undefine rnf[r].credit;
  end;

  -- Snoops are answered from the current state. A line with its own CopyBack
  -- outstanding declines to forward and ends invalid.
  rule "rnf receives snoop"
    snp_out[r].full
  ==>
  var s : SnpMsg;
  var crossed : boolean;
  var dirty : boolean;
  begin
    s := snp_out[r];
    undefine snp_out[r];
    snp_out[r].full := false;
    assert rnf[r].coreq | coack[r] "snoop reached a disconnected node";
    assert !snprsp_in[r].full "snoop response slot overwritten";
    crossed := rnf[r].busy & rnf[r].op = WB_FULL;
    dirty   := rnf[r].cache = CS_UD;

    snprsp_in[r].full  := true;
    snprsp_in[r].trk   := s.trk;
    snprsp_in[r].dirty := dirty;
    if dirty then snprsp_in[r].val := rnf[r].val; endif;
    snprsp_in[r].fwded := false;
    snprsp_in[r].st    := CS_I;

    if (s.kind = SNP_NSD_FWD | s.kind = SNP_UNIQUE_FWD) & !crossed & unique_copy(rnf[r].cache) then
      snprsp_in[r].fwded := true;
      if s.kind = SNP_NSD_FWD then
        send_comp(s.fwd, CK_DATA, CS_SC, rnf[r].val, s.trk);
        snprsp_in[r].st := CS_SC;
        rnf[r].cache := CS_SC;
      else
        if dirty then
          send_comp(s.fwd, CK_DATA, CS_UD, rnf[r].val, s.trk);
        else
          send_comp(s.fwd, CK_DATA, CS_UC, rnf[r].val, s.trk);
        endif;
        snprsp_in[r].dirty := false;
        undefine snprsp_in[r].val;
        rnf[r].cache := CS_I;
        undefine rnf[r].val;
      endif;
    else
      assert !(s.kind = SNP_NSD_FWD | s.kind = SNP_UNIQUE_FWD) | rnf[r].cache != CS_SC
        "forwarding snoop reached a shared copy";
      rnf[r].cache := CS_I;
      undefine rnf[r].val;
    endif;
  end;

  -- Coherency connect and disconnect
  rule "rnf lowers SYSCOREQ"
    rnf[r].coreq & rnf[r].linked & coack[r] & !rnf[r].busy & rnf[r].cache = CS_I
  ==>
  begin
    rnf[r].coreq  := false;
    rnf[r].linked := false;
  end;

  rule "rnf raises SYSCOREQ"
    !rnf[r].coreq & !coack[r]
  ==>
  begin
    rnf[r].coreq := true;
  end;

  rule "rnf sees SYSCOACK"
    rnf[r].coreq & !rnf[r].linked & coack[r]
  ==>
  begin
    rnf[r].linked := true;
  end;

end;

-- -----------------------------------------------------------------------------
-- Admission, retry and protocol credits
-- -----------------------------------------------------------------------------

ruleset r : Rnf do
  rule "home admits request"
    req_in[r].full
  ==>
  var m : ReqMsg;
  var slot : 0..NUM_TRACKER;
  begin
    m := req_in[r];
    undefine req_in[r];
    req_in[r].full := false;
    slot := NUM_TRACKER;

    if m.retry then
      if !is_low(r) | low_held() < NUM_TRACKER - RESERVE then
        for t : Tracker do
          if slot = NUM_TRACKER & trk[t].st = T_FREE then slot := t; endif;
        end;
      endif;
      if slot = NUM_TRACKER then
        assert !retry_out[r] & !owed[r] "second RetryAck outstanding";
        retry_out[r] := true;
        owed[r]      := true;
      endif;
    else
      for t : Tracker do
        if trk[t].st = T_RESV & trk[t].rn = r then slot := t; endif;
      end;
      assert slot != NUM_TRACKER "AllowRetry clear without a granted credit";
    endif;

    if slot != NUM_TRACKER then
      clear_tracker(slot);
      trk[slot].rn     := r;
      trk[slot].op     := m.op;
      trk[slot].low    := is_low(r);
      trk[slot].fwd_ok := false;
      trk[slot].acked  := false;
      for s : Rnf do trk[slot].pend[s] := false; end;
      if m.op = ATOMIC then
        trk[slot].far     := FAR_ATOMICS;
        trk[slot].spec    := SP_NONE;
        trk[slot].init_ok := false;
        trk[slot].wr_out  := false;
      endif;
      if line_busy() then trk[slot].st := T_WAIT; else trk[slot].st := T_LOOKUP; endif;
    endif;
  end;
end;

-- Entries held by traffic to other lines, of either class
ruleset low : boolean do
  rule "other line takes entry"
    WITH_OTHER & (exists t : Tracker do trk[t].st = T_FREE end) &
    (!low | low_held() < NUM_TRACKER - RESERVE)
  ==>
  var slot : 0..NUM_TRACKER;
  begin
    slot := NUM_TRACKER;
    for t : Tracker do
      if slot = NUM_TRACKER & trk[t].st = T_FREE then slot := t; endif;
    end;
    trk[slot].st  := T_OTHER;
    trk[slot].low := low;
  end;
end;

ruleset t : Tracker do
  rule "other line frees entry"
    trk[t].st = T_OTHER
  ==>
  begin
    free_entry(t);
  end;
end;

-- -----------------------------------------------------------------------------
-- Snoop filter lookup and flows
-- -----------------------------------------------------------------------------

ruleset t : Tracker do
  rule "home looks up line"
    trk[t].st = T_LOOKUP
  ==>
  var req : Rnf;
  var others : boolean;
  var owner : Rnf;
  begin
    req := trk[t].rn;
    others := false;
    for s : Rnf do
      if s != req & snoopable(s) then others := true; owner := s; endif;
    end;

    switch trk[t].op
    case RD_SHARED:
      if others & sf_unique then
        trk[t].grant := CS_SC;
        send_snoop(owner, SNP_NSD_FWD, t, req);
        trk[t].st := T_SNOOP;
        write_presence(req, true);
        sf_unique := false;
      elsif others then
        send_comp(req, CK_DATA, CS_SC, mem, t);
        wait_ack(t);
        write_presence(req, true);
      else
        send_comp(req, CK_DATA, CS_UC, mem, t);
        wait_ack(t);
        for s : Rnf do write_presence(s, s = req); end;
        sf_unique := true;
      endif;

    case RD_UNIQUE, CLEAN_UNIQUE:
      trk[t].grant := CS_UC;
      if others & sf_unique & trk[t].op = RD_UNIQUE then
        send_snoop(owner, SNP_UNIQUE_FWD, t, req);
        trk[t].st := T_SNOOP;
      elsif others then
        for s : Rnf do
          if s != req & snoopable(s) then send_snoop(s, SNP_CLEAN_INV, t, req); endif;
        end;
        trk[t].st := T_SNOOP;
      elsif trk[t].op = RD_UNIQUE then
        send_comp(req, CK_DATA, CS_UC, mem, t);
        wait_ack(t);
      else
        send_comp(req, CK_COMP, CS_I, 0, t);
        wait_ack(t);
      endif;
      for s : Rnf do write_presence(s, s = req); end;
      sf_unique := true;

    case WB_FULL:
      write_presence(req, false);
      settle_unique();
      send_comp(req, CK_COMP_DBID, CS_I, 0, t);
      trk[t].st := T_CBDATA;

    case EVICT:
      write_presence(req, false);
      settle_unique();
      send_comp(req, CK_COMP, CS_I, 0, t);
      release(t);

    case ATOMIC:
      -- The requester stays in the target vector.
      for s : Rnf do
        if snoopable(s) then send_snoop(s, SNP_UNIQUE, t, req); endif;
      end;
      for s : Rnf do write_presence(s, false); end;
      settle_unique();
      if exists s : Rnf do trk[t].pend[s] end then
        trk[t].st := T_SNOOP;
      else
        atomic_snoops_done(t);
      endif;
    endswitch;
  end;
end;

-- -----------------------------------------------------------------------------
-- Atomics: speculative read, execution and SN-F writes
-- -----------------------------------------------------------------------------

-- TxnData is taken to arrive when the flow needs it. Its timing changes no
-- line state, and modelling it doubled the state space.

ruleset t : Tracker do

  -- Issued once the entry is active and its buffers are held, before the
  -- lookup. Not firing stands for buffers that were not free.
  rule "home issues speculative read"
    trk[t].st = T_LOOKUP & trk[t].op = ATOMIC & !trk[t].far & trk[t].spec = SP_NONE
  ==>
  begin
    trk[t].spec := SP_OUT;
  end;

  -- Both beats in one step. The snoop data is taken in the same way whether
  -- none, one or both beats have arrived, so the split adds no case.
  rule "SN-F returns read data"
    is_atomic_flow(t) & !trk[t].far & trk[t].spec = SP_OUT
  ==>
  begin
    trk[t].spec     := SP_FULL;
    trk[t].spec_val := mem;
  end;

  -- Memory data counts only once every snoop has answered without data
  rule "home takes memory data as InitialData"
    trk[t].st = T_AMO & !trk[t].init_ok & trk[t].spec = SP_FULL
  ==>
  begin
    trk[t].init_ok  := true;
    trk[t].init_val := trk[t].spec_val;
    trk[t].spec     := SP_NONE;
    undefine trk[t].spec_val;
  end;

  rule "home executes near atomic"
    trk[t].st = T_AMO & trk[t].init_ok
  ==>
  begin
    assert trk[t].init_val = latest "atomic reads a stale value";
    latest := (trk[t].init_val + 1) % NUM_VALUE;
    send_comp(trk[t].rn, CK_DATA, CS_I, trk[t].init_val, t);
    trk[t].wr_out := true;
    trk[t].wr_val := latest;
    trk[t].st     := T_AMO_WRITE;
  end;

  rule "SN-F completes write"
    is_atomic_flow(t) & trk[t].wr_out
  ==>
  begin
    mem := trk[t].wr_val;
    trk[t].wr_out := false;
    undefine trk[t].wr_val;
    if trk[t].st = T_AMO_WRITE then release(t); endif;
  end;

  -- The SN-F executes the atomic and returns the InitialData
  rule "home forwards far atomic"
    trk[t].st = T_AMO_FAR & (!FAR_AFTER_WRITE | !trk[t].wr_out)
  ==>
  begin
    assert mem = latest "far atomic reads a stale value";
    send_comp(trk[t].rn, CK_DATA, CS_I, mem, t);
    mem    := (mem + 1) % NUM_VALUE;
    latest := mem;
    if !trk[t].wr_out then release(t); else trk[t].st := T_AMO_WRITE; endif;
  end;

end;

-- -----------------------------------------------------------------------------
-- Responses at the home node
-- -----------------------------------------------------------------------------

ruleset r : Rnf do

  rule "home receives snoop response"
    snprsp_in[r].full
  ==>
  var m : SnpRspMsg;
  var t : Tracker;
  begin
    m := snprsp_in[r];
    undefine snprsp_in[r];
    snprsp_in[r].full := false;
    t := m.trk;
    assert trk[t].st = T_SNOOP & trk[t].pend[r] "unexpected snoop response";
    trk[t].pend[r] := false;
    if m.dirty then
      assert m.val = latest "passed-dirty data is stale";
      if trk[t].op != ATOMIC then
        mem := m.val;
      elsif trk[t].far then
        -- Written to the SN-F ahead of the atomic
        trk[t].wr_out := true;
        trk[t].wr_val := m.val;
      elsif SPEC_DISCARD | trk[t].spec = SP_NONE then
        -- Snoop data is the InitialData, and speculative data is dropped
        -- whether or not any of it has arrived
        trk[t].init_ok  := true;
        trk[t].init_val := m.val;
        trk[t].spec     := SP_NONE;
        undefine trk[t].spec_val;
      endif;
    endif;
    if m.fwded then trk[t].fwd_ok := true; endif;
    if !(exists s : Rnf do trk[t].pend[s] end) then finish_snoops(t); endif;
  end;

  rule "home receives CompAck"
    ack_in[r].full
  ==>
  var t : Tracker;
  begin
    t := ack_in[r].trk;
    undefine ack_in[r];
    ack_in[r].full := false;
    if LOCK_TO_ACK then
      if trk[t].st = T_ACK & trk[t].rn = r then
        release(t);
      elsif trk[t].st = T_SNOOP & trk[t].rn = r & !trk[t].acked &
            (trk[t].op = RD_SHARED | trk[t].op = RD_UNIQUE) then
        -- Forwarded data can be acknowledged before the owner's response.
        trk[t].acked := true;
      else
        error "unexpected CompAck";
      endif;
    endif;
  end;

  rule "home receives CopyBack data"
    cb_in[r].full
  ==>
  var m : CbMsg;
  begin
    m := cb_in[r];
    undefine cb_in[r];
    cb_in[r].full := false;
    assert trk[m.trk].st = T_CBDATA & trk[m.trk].rn = r "unexpected CopyBack data";
    if m.st = CS_UD then
      assert m.val = latest "CopyBack data is stale";
      mem := m.val;
    endif;
    release(m.trk);
  end;

end;

-- -----------------------------------------------------------------------------
-- Coherency disconnect and home-node reset
-- -----------------------------------------------------------------------------

ruleset r : Rnf do

  rule "home sees SYSCOREQ low"
    !rnf[r].coreq & coack[r] & colink[r] = CO_ON
  ==>
  begin
    colink[r] := CO_DRAIN;
    swept[r]  := false;
  end;

  rule "home drains snoops and lowers SYSCOACK"
    colink[r] = CO_DRAIN &
    (!DRAIN_FIRST | !(exists t : Tracker do trk[t].st = T_SNOOP & trk[t].pend[r] end))
  ==>
  begin
    coack[r]  := false;
    colink[r] := CO_OFF;
  end;

  rule "home sweeps presence"
    colink[r] != CO_ON & !swept[r]
  ==>
  begin
    sf_pres[r] := false;
    settle_unique();
    swept[r] := true;
  end;

  rule "home acknowledges reconnect"
    rnf[r].coreq & !coack[r] & colink[r] = CO_OFF & swept[r]
  ==>
  begin
    coack[r]  := true;
    colink[r] := CO_ON;
  end;

end;

-- Reset is a link abort. A connected RN-F sees SYSCOACK fall, drops its lines
-- and its transactions, and lowers SYSCOREQ.
rule "home reset"
  WITH_RESET & (exists r : Rnf do coack[r] end)
==>
begin
  for t : Tracker do clear_tracker(t); end;
  for r : Rnf do
    undefine req_in[r];     req_in[r].full    := false;
    undefine comp_out[r];   comp_out[r].full  := false;
    undefine snp_out[r];    snp_out[r].full   := false;
    undefine snprsp_in[r];  snprsp_in[r].full := false;
    undefine ack_in[r];     ack_in[r].full    := false;
    undefine cb_in[r];      cb_in[r].full     := false;
    retry_out[r] := false;
    pcrd_out[r]  := false;
    owed[r]      := false;
    sf_pres[r]   := false;
    coack[r]     := false;
    colink[r]    := CO_OFF;
    swept[r]     := true;
    if rnf[r].coreq then
      undefine rnf[r];
      rnf[r].cache  := CS_I;
      rnf[r].busy   := false;
      rnf[r].coreq  := false;
      rnf[r].linked := false;
    endif;
  end;
  sf_unique := false;
  low_turn  := 0;
  latest    := mem;
end;

-- -----------------------------------------------------------------------------
-- Start state
-- -----------------------------------------------------------------------------

startstate
begin
  undefine rnf;
  undefine req_in;
  undefine comp_out;
  undefine snp_out;
  undefine snprsp_in;
  undefine ack_in;
  undefine cb_in;
  for r : Rnf do
    rnf[r].cache  := CS_I;
    rnf[r].busy   := false;
    rnf[r].coreq  := true;
    rnf[r].linked := true;
    req_in[r].full    := false;
    comp_out[r].full  := false;
    snp_out[r].full   := false;
    snprsp_in[r].full := false;
    ack_in[r].full    := false;
    cb_in[r].full     := false;
    retry_out[r] := false;
    pcrd_out[r]  := false;
    owed[r]      := false;
    sf_pres[r]   := false;
    coack[r]     := true;
    colink[r]    := CO_ON;
    swept[r]     := true;
  end;
  for t : Tracker do clear_tracker(t); end;
  sf_unique := false;
  low_turn  := 0;
  mem       := 0;
  latest    := 0;
end;

-- -----------------------------------------------------------------------------
-- Invariants
-- -----------------------------------------------------------------------------

invariant "at most one unique copy"
  forall r : Rnf do
    unique_copy(rnf[r].cache) ->
      forall s : Rnf do s = r | rnf[s].cache = CS_I end
  end;

-- A copy is covered by its presence bit, by a snoop still owed to the line's
-- flow, or by its own CopyBack in progress.
invariant "presence covers every copy"
  forall r : Rnf do
    rnf[r].cache != CS_I ->
      (sf_pres[r] |
       (rnf[r].busy & rnf[r].op = WB_FULL) |
       (exists t : Tracker do trk[t].st = T_SNOOP & trk[t].pend[r] end))
  end;

invariant "unique copy recorded unique"
  !line_busy() ->
    forall r : Rnf do unique_copy(rnf[r].cache) -> sf_unique end;

invariant "every copy holds the last written value"
  forall r : Rnf do rnf[r].cache != CS_I -> rnf[r].val = latest end;

invariant "memory current when no dirty data exists"
  (forall r : Rnf do
     rnf[r].cache != CS_UD &
     !(cb_in[r].full & cb_in[r].st = CS_UD) &
     !(snprsp_in[r].full & snprsp_in[r].dirty) &
     !(comp_out[r].full & comp_out[r].kind = CK_DATA & rnf[r].op != ATOMIC)
   end) & !atomic_holds_line() -> mem = latest;

invariant "disconnected node holds nothing"
  forall r : Rnf do !rnf[r].coreq -> (rnf[r].cache = CS_I & !rnf[r].busy) end;

invariant "each owed snoop in flight exactly once"
  forall t : Tracker do
    trk[t].st = T_SNOOP ->
      forall r : Rnf do
        trk[t].pend[r] ->
          ((snp_out[r].full & snp_out[r].trk = t) !=
           (snprsp_in[r].full & snprsp_in[r].trk = t))
      end
  end;

invariant "each owed completion in flight exactly once"
  forall t : Tracker do
    (trk[t].st = T_ACK ->
       ((comp_out[trk[t].rn].full & comp_out[trk[t].rn].trk = t) !=
        (ack_in[trk[t].rn].full & ack_in[trk[t].rn].trk = t))) &
    (trk[t].st = T_CBDATA ->
       ((comp_out[trk[t].rn].full & comp_out[trk[t].rn].trk = t) !=
        (cb_in[trk[t].rn].full & cb_in[trk[t].rn].trk = t)))
  end;

invariant "credit bookkeeping"
  forall r : Rnf do
    (pcrd_out[r] -> !owed[r]) &
    (retry_out[r] -> rnf[r].busy) &
    ((exists t : Tracker do trk[t].st = T_RESV & trk[t].rn = r end) -> (rnf[r].busy & !owed[r]))
  end;

liveness "every request completes"
  forall r : Rnf do !rnf[r].busy end &
  forall t : Tracker do trk[t].st = T_FREE | trk[t].st = T_OTHER end;
