-- =============================================================================
-- kh_pipeline.m  Cycle model of one snoop-filter bank and hazard CAM
-- =============================================================================

const
  NUM_RNF      : 2;
  NUM_LINE     : 3;
  NUM_WAY      : 2;
  NUM_TRACKER  : 2;
  NUM_VICTIM   : 1;

  -- Protective rules, each switched off in a run that must fail
  VICTIM_SWAP  : true;
  DAMAGE_RETRY : true;
  ROW_BYPASS   : true;
  WITH_ERRORS  : true;
  -- The top way may be shut down once per run, swept through the victim
  -- buffer while lookups run
  WAY_SHUTDOWN : false;
  TOP_WAY      : NUM_WAY - 1;

type
  Rnf      : scalarset(NUM_RNF);
  Line     : scalarset(NUM_LINE);
  Way      : 0..NUM_WAY-1;
  Tracker  : 0..NUM_TRACKER-1;
  Victim   : NUM_TRACKER..NUM_TRACKER+NUM_VICTIM-1;
  Agent    : 0..NUM_TRACKER+NUM_VICTIM-1;
  AgentRef : 0..NUM_TRACKER+NUM_VICTIM;
  TrkRef   : 0..NUM_TRACKER;
  QCount   : 0..NUM_TRACKER;
  WayRef   : 0..NUM_WAY;

  CState   : enum { CS_I, CS_S, CS_U };
  Opcode   : enum { RD_SHARED, RD_UNIQUE, EVICT };
  TState   : enum { T_FREE, T_WAIT, T_QUEUED, T_PIPE, T_REPLAY, T_FLOW };
  VState   : enum { V_FREE, V_WAIT, V_FLOW };
  WMode    : enum { WM_ALL, WM_LEAVING, WM_SWEPT };

  Entry : record
    valid  : boolean;
    bad    : boolean;
    tag    : Line;
    pres   : array [Rnf] of boolean;
    uniq   : boolean;
  end;

  Row : array [Way] of Entry;

  Input : record
    valid  : boolean;
    rn     : Rnf;
    line   : Line;
    op     : Opcode;
  end;

  TrkRec : record
    st      : TState;
    rn      : Rnf;
    op      : Opcode;
    targets : array [Rnf] of boolean;
    grant   : CState;
  end;

  VicRec : record
    st      : VState;
    pres    : array [Rnf] of boolean;
    uniq    : boolean;
  end;

  -- L2 input: the lookup and the row it read in L1
  Stage2 : record
    trk     : TrkRef;
    sweep   : boolean;
    alloc   : boolean;
    row     : Row;
  end;

  -- L3 input: the row to write, with or without a lookup behind it
  Stage3 : record
    trk     : TrkRef;
    write   : boolean;
    row     : Row;
  end;

var
  cache     : array [Rnf] of array [Line] of CState;

  sf        : Row;
  plru      : Way;
  damaged   : boolean;
  injected  : boolean;

  trk       : array [Tracker] of TrkRec;
  vic       : array [Victim] of VicRec;

  -- Hazard CAM and wait lists over tracker entries and victims
  used      : array [Agent] of boolean;
  line      : array [Agent] of Line;
  owner     : array [Agent] of boolean;
  next      : array [Agent] of AgentRef;

  queue     : array [QCount] of TrkRef;
  qlen      : QCount;

  l2        : Stage2;
  l3        : Stage3;

  -- Way shutdown: allocation into the top way stops at WM_LEAVING, and the
  -- way is no longer read at WM_SWEPT
  wmode     : WMode;
  sweep_pend : boolean;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------

function is_tracker(a : Agent) : boolean;
begin
  return a < NUM_TRACKER;
end;

procedure push_queue(t : Tracker);
begin
  assert qlen < NUM_TRACKER "bank queue overflow";
  queue[qlen] := t;
  qlen := qlen + 1;
  trk[t].st := T_QUEUED;
end;

procedure wake_replays();
begin
  for t : Tracker do
    if trk[t].st = T_REPLAY then push_queue(t); endif;
  end;
end;

procedure clear_agent(a : Agent);
begin
  used[a] := false;
  undefine line[a];
  undefine owner[a];
  undefine next[a];
end;

-- The line passes to exactly one successor, the head of its wait list.
procedure release(a : Agent);
var s : AgentRef;
begin
  s := next[a];
  clear_agent(a);
  if is_tracker(a) then
    undefine trk[a];
    trk[a].st := T_FREE;
  else
    undefine vic[a];
    vic[a].st := V_FREE;
    wake_replays();
  endif;
  if s != NUM_TRACKER + NUM_VICTIM then
    owner[s] := true;
    if is_tracker(s) then push_queue(s); else vic[s].st := V_FLOW; endif;
  endif;
end;

function line_owner(l : Line) : AgentRef;
var o : AgentRef;
begin
  o := NUM_TRACKER + NUM_VICTIM;
  for a : Agent do
    if used[a] & line[a] = l & owner[a] then o := a; endif;
  end;
  return o;
end;

function line_tail(l : Line) : AgentRef;
var o : AgentRef;
begin
  o := NUM_TRACKER + NUM_VICTIM;
  for a : Agent do
    if used[a] & line[a] = l & next[a] = NUM_TRACKER + NUM_VICTIM then o := a; endif;
  end;
  return o;
end;

function find_way(r : Row; l : Line) : WayRef;
var w : WayRef;
begin
  w := NUM_WAY;
  for i : Way do
    if r[i].valid & !r[i].bad & r[i].tag = l then w := i; endif;
  end;
  return w;
end;

function free_way(r : Row; top : boolean) : WayRef;
var w : WayRef;
begin
  w := NUM_WAY;
  for i : Way do
    if !r[i].valid & w = NUM_WAY & (top | i != TOP_WAY) then w := i; endif;
  end;
  return w;
end;

function free_victim() : AgentRef;
var v : AgentRef;
begin
  v := NUM_TRACKER + NUM_VICTIM;
  for i : Victim do
    if vic[i].st = V_FREE & v = NUM_TRACKER + NUM_VICTIM then v := i; endif;
  end;
  return v;
end;

function same_entry(a : Entry; b : Entry) : boolean;
begin
  if a.valid != b.valid | a.bad != b.bad then return false; endif;
  if !a.valid then return true; endif;
  return a.tag = b.tag & a.uniq = b.uniq &
         forall s : Rnf do a.pres[s] = b.pres[s] end;
end;

procedure clear_entry(var e : Entry);
begin
  undefine e;
  e.valid := false;
  e.bad   := false;
end;

-- The victim enters the CAM in the cycle of its eviction, as owner of an idle
-- line or directly behind the current owner, ahead of its waiters.
procedure evict_to(v : Victim; e : Entry);
var o : AgentRef;
begin
  o := line_owner(e.tag);
  vic[v].pres := e.pres;
  vic[v].uniq := e.uniq;
  used[v] := true;
  line[v] := e.tag;
  if o = NUM_TRACKER + NUM_VICTIM then
    owner[v]   := true;
    next[v]    := NUM_TRACKER + NUM_VICTIM;
    vic[v].st  := V_FLOW;
  else
    assert is_tracker(o) "victim line already owned by a victim";
    owner[v]   := false;
    next[v]    := next[o];
    next[o]    := v;
    vic[v].st  := V_WAIT;
  endif;
end;

-- -----------------------------------------------------------------------------
-- L2 compare and decision
-- -----------------------------------------------------------------------------

procedure decide(t : Tracker; rin : Row; top : boolean; var out : Stage3);
var r : Row;
var rq : Rnf;
var l : Line;
var w : WayRef;
var fw : WayRef;
var hit : boolean;
var have : boolean;
var ent : Entry;
var neu : Entry;
var back : AgentRef;
var slot : AgentRef;
var saw_bad : boolean;
var snoop_all : boolean;
var others : boolean;
var needs_way : boolean;
var keep : boolean;
begin
  r  := rin;
  rq := trk[t].rn;
  l  := line[t];
  for s : Rnf do trk[t].targets[s] := false; end;
  undefine trk[t].grant;

  -- Uncorrectable entries are dropped and the set is recorded as damaged.
  saw_bad := false;
  for i : Way do
    if r[i].valid & r[i].bad then
      clear_entry(r[i]);
      saw_bad := true;
    endif;
  end;
  if saw_bad then
    damaged := true;
    if DAMAGE_RETRY then
      out.trk   := NUM_TRACKER;
      out.write := true;
      out.row   := r;
      push_queue(t);
      return;
    endif;
  endif;

  -- Hit in the row, or take-back of the victim directly behind this owner
  w    := find_way(r, l);
  hit  := w != NUM_WAY;
  back := NUM_TRACKER + NUM_VICTIM;
  if !hit & next[t] != NUM_TRACKER + NUM_VICTIM then
    if !is_tracker(next[t]) then back := next[t]; endif;
  endif;
  have := hit | back != NUM_TRACKER + NUM_VICTIM;
  if hit then
    ent := r[w];
  elsif have then
    clear_entry(ent);
    ent.valid := true;
    ent.tag   := l;
    ent.pres  := vic[back].pres;
    ent.uniq  := vic[back].uniq;
  else
    clear_entry(ent);
  endif;

  -- New entry and snoop targets
  clear_entry(neu);
  others := false;
  if have then
    for s : Rnf do if s != rq & ent.pres[s] then others := true; endif; end;
  endif;
  snoop_all := !have & damaged & trk[t].op != EVICT & !saw_bad;

  switch trk[t].op
  case RD_SHARED:
    if others & ent.uniq then
      trk[t].targets := ent.pres;
      trk[t].targets[rq] := false;
      neu := ent;
      neu.pres[rq] := true;
      neu.uniq := false;
      trk[t].grant := CS_S;
    elsif others then
      neu := ent;
      neu.pres[rq] := true;
      trk[t].grant := CS_S;
    else
      neu.valid := true;
      neu.tag   := l;
      for s : Rnf do neu.pres[s] := s = rq; end;
      neu.uniq  := true;
      trk[t].grant := CS_U;
    endif;
  case RD_UNIQUE:
    if have then
      trk[t].targets := ent.pres;
    elsif snoop_all then
      for s : Rnf do trk[t].targets[s] := true; end;
    endif;
    trk[t].targets[rq] := false;
    neu.valid := true;
    neu.tag   := l;
    for s : Rnf do neu.pres[s] := s = rq; end;
    neu.uniq  := true;
    trk[t].grant := CS_U;
  case EVICT:
    if have then
      neu := ent;
      neu.pres[rq] := false;
      keep := false;
      for s : Rnf do if neu.pres[s] then keep := true; endif; end;
      if !keep then clear_entry(neu); endif;
    endif;
  endswitch;
  if snoop_all & trk[t].op = RD_SHARED then
    for s : Rnf do trk[t].targets[s] := s != rq; end;
  endif;

  -- Place the new entry, evicting the pseudo-LRU way if the set is full
  needs_way := !hit & neu.valid;
  fw := free_way(r, top);
  if needs_way & fw = NUM_WAY then
    slot := free_victim();
    if VICTIM_SWAP & back != NUM_TRACKER + NUM_VICTIM then slot := back; endif;
    if slot = NUM_TRACKER + NUM_VICTIM then
      -- Victim buffer full: the lookup returns to its entry and waits for a free slot.
      trk[t].st := T_REPLAY;
      undefine trk[t].targets;
      undefine trk[t].grant;
      out.trk := NUM_TRACKER;
      if saw_bad then
        out.write := true;
        out.row   := r;
      else
        out.write := false;
        undefine out.row;
      endif;
      return;
    endif;
  endif;

  if back != NUM_TRACKER + NUM_VICTIM then
    next[t] := next[back];
    clear_agent(back);
    undefine vic[back];
    vic[back].st := V_FREE;
  endif;

  if hit then
    if neu.valid then r[w] := neu; else clear_entry(r[w]); endif;
    plru := (w + 1) % NUM_WAY;
  elsif neu.valid then
    if fw != NUM_WAY then
      r[fw] := neu;
      plru := (fw + 1) % NUM_WAY;
    elsif !top then
      -- Only the lower ways take new entries while the top way leaves
      evict_to(slot, r[0]);
      r[0] := neu;
    else
      evict_to(slot, r[plru]);
      r[plru] := neu;
      plru := (plru + 1) % NUM_WAY;
    endif;
  endif;

  if back != NUM_TRACKER + NUM_VICTIM & vic[back].st = V_FREE then wake_replays(); endif;

  out.trk   := t;
  out.write := saw_bad;
  for i : Way do
    if !same_entry(r[i], rin[i]) then out.write := true; endif;
  end;
  if out.write then out.row := r; else undefine out.row; endif;
end;

-- -----------------------------------------------------------------------------
-- L2 sweep step of the leaving way
-- -----------------------------------------------------------------------------

-- A live entry goes to a free victim and the row is written without it, and
-- the step repeats. A full victim buffer makes the step repeat without a
-- write. The way is swept once a step finds it empty.
procedure sweep_step(rin : Row; var out : Stage3);
var r : Row;
var slot : AgentRef;
begin
  r := rin;
  out.trk := NUM_TRACKER;
  out.write := false;
  undefine out.row;
  if r[TOP_WAY].valid & r[TOP_WAY].bad then
    clear_entry(r[TOP_WAY]);
    damaged   := true;
    out.write := true;
    out.row   := r;
  elsif r[TOP_WAY].valid then
    slot := free_victim();
    if slot != NUM_TRACKER + NUM_VICTIM then
      evict_to(slot, r[TOP_WAY]);
      clear_entry(r[TOP_WAY]);
      out.write := true;
      out.row   := r;
    endif;
  else
    sweep_pend := false;
    wmode      := WM_SWEPT;
  endif;
end;

-- -----------------------------------------------------------------------------
-- One clock cycle
-- -----------------------------------------------------------------------------

function can_request(rq : Rnf; ln : Line; op : Opcode) : boolean;
begin
  return (exists t : Tracker do trk[t].st = T_FREE end) &
         !(exists t : Tracker do trk[t].st != T_FREE & trk[t].rn = rq & line[t] = ln end) &
         ((op = RD_SHARED & cache[rq][ln] = CS_I) |
          (op = RD_UNIQUE & cache[rq][ln] != CS_U) |
          (op = EVICT     & cache[rq][ln] != CS_I));
end;

procedure clock(inp : Input; sweep_first : boolean);
  var nl2 : Stage2;
  var nl3 : Stage3;
  var writing : boolean;
  var rd : Row;
  var rq : Rnf;
  var ln : Line;
  var slot : TrkRef;
  var tail : AgentRef;
  begin
    undefine nl2;
    nl2.trk := NUM_TRACKER;
    nl2.sweep := false;
    undefine nl3;
    nl3.trk := NUM_TRACKER;
    nl3.write := false;

    -- L3 encode and write
    writing := l3.write;
    if writing then sf := l3.row; endif;
    if l3.trk != NUM_TRACKER then trk[l3.trk].st := T_FLOW; endif;

    -- L2 compare, with the row being written forwarded to it
    if l2.trk != NUM_TRACKER | l2.sweep then
      rd := l2.row;
      if ROW_BYPASS & writing then rd := l3.row; endif;
      if l2.sweep then
        sweep_step(rd, nl3);
      else
        decide(l2.trk, rd, l2.alloc, nl3);
      endif;
    endif;

    -- L1 macro read, stalled by a write in this cycle. A sweep step waits for
    -- the previous one to leave L2, and goes first when the queue is empty
    -- or when it is its turn.
    if !writing & sweep_pend & !l2.sweep & (qlen = 0 | sweep_first) then
      nl2.sweep := true;
      nl2.row   := sf;
    elsif !writing & qlen > 0 then
      nl2.trk   := queue[0];
      nl2.alloc := wmode = WM_ALL;
      nl2.row   := sf;
      if wmode = WM_SWEPT then clear_entry(nl2.row[TOP_WAY]); endif;
      trk[queue[0]].st := T_PIPE;
      for i : QCount do
        if i < qlen - 1 then queue[i] := queue[i + 1]; endif;
      end;
      qlen := qlen - 1;
      queue[qlen] := NUM_TRACKER;
    endif;

    -- Allocation and CAM search, which sees this cycle's victims
    if inp.valid then
      rq := inp.rn;
      ln := inp.line;
      slot := NUM_TRACKER;
      for t : Tracker do
        if slot = NUM_TRACKER & trk[t].st = T_FREE then slot := t; endif;
      end;
      trk[slot].rn := rq;
      trk[slot].op := inp.op;
      if inp.op = EVICT then cache[rq][ln] := CS_I; endif;
      tail := line_tail(ln);
      used[slot] := true;
      line[slot] := ln;
      next[slot] := NUM_TRACKER + NUM_VICTIM;
      if tail = NUM_TRACKER + NUM_VICTIM then
        owner[slot] := true;
        push_queue(slot);
      else
        owner[slot] := false;
        next[tail]  := slot;
        trk[slot].st := T_WAIT;
      endif;
    endif;

    l2 := nl2;
    l3 := nl3;
  end;

ruleset sf_first : boolean do
ruleset rq : Rnf do
ruleset ln : Line do
ruleset op : Opcode do
  -- No request is made while the top way is retired, which keeps the run
  -- within its time
  rule "cycle with request"
    can_request(rq, ln, op) & (sweep_pend | !sf_first) & wmode != WM_SWEPT
  ==>
  var inp : Input;
  begin
    inp.valid := true;
    inp.rn    := rq;
    inp.line  := ln;
    inp.op    := op;
    clock(inp, sf_first);
  end;
end;
end;
end;

rule "idle cycle"
  sweep_pend | !sf_first
==>
var inp : Input;
begin
  undefine inp;
  inp.valid := false;
  clock(inp, sf_first);
end;
end;

-- Once every lookup has left, the way returns from retention holding zero
-- rows, and may be shut down again
rule "way returns"
  WAY_SHUTDOWN & wmode = WM_SWEPT &
  (forall t : Tracker do trk[t].st = T_FREE end) &
  (forall v : Victim do vic[v].st = V_FREE end) &
  l2.trk = NUM_TRACKER & !l2.sweep & !l3.write
==>
begin
  wmode := WM_ALL;
end;

-- Allocation into the top way stops before its sweep is asked for
rule "way shutdown starts"
  WAY_SHUTDOWN & wmode = WM_ALL
==>
begin
  wmode      := WM_LEAVING;
  sweep_pend := true;
end;

-- Completions take effect at the start of the next cycle, so any number of
-- them can fall between two clock edges.
ruleset a : Agent do
  rule "flow completes"
    (is_tracker(a) & trk[a].st = T_FLOW) | (!is_tracker(a) & vic[a].st = V_FLOW)
  ==>
  var rq : Rnf;
  begin
    if is_tracker(a) then
      rq := trk[a].rn;
      for s : Rnf do
        if trk[a].targets[s] then
          if trk[a].grant = CS_S then
            if cache[s][line[a]] = CS_U then cache[s][line[a]] := CS_S; endif;
          else
            cache[s][line[a]] := CS_I;
          endif;
        endif;
      end;
      if trk[a].op != EVICT then cache[rq][line[a]] := trk[a].grant; endif;
    else
      for s : Rnf do
        if vic[a].pres[s] then cache[s][line[a]] := CS_I; endif;
      end;
    endif;
    release(a);
  end;
end;

-- One uncorrectable error per run, in the stored bits of a valid way
ruleset w : Way do
  rule "uncorrectable error"
    WITH_ERRORS & !injected & sf[w].valid & !sf[w].bad
  ==>
  begin
    sf[w].bad := true;
    injected  := true;
  end;
end;

-- -----------------------------------------------------------------------------
-- Start state
-- -----------------------------------------------------------------------------

startstate
begin
  for r : Rnf do for l : Line do cache[r][l] := CS_I; end; end;
  for w : Way do clear_entry(sf[w]); end;
  plru     := 0;
  damaged  := false;
  injected := false;
  for t : Tracker do undefine trk[t]; trk[t].st := T_FREE; end;
  for v : Victim do undefine vic[v]; vic[v].st := V_FREE; end;
  for a : Agent do clear_agent(a); end;
  for i : QCount do queue[i] := NUM_TRACKER; end;
  qlen := 0;
  undefine l2;
  l2.trk := NUM_TRACKER;
  l2.sweep := false;
  wmode := WM_ALL;
  sweep_pend := false;
  undefine l3;
  l3.trk := NUM_TRACKER;
  l3.write := false;
end;

-- -----------------------------------------------------------------------------
-- Invariants
-- -----------------------------------------------------------------------------

invariant "one owner per line"
  forall l : Line do
    forall a : Agent do
      forall b : Agent do
        (used[a] & used[b] & line[a] = l & line[b] = l & owner[a] & owner[b]) -> a = b
      end
    end &
    ((exists a : Agent do used[a] & line[a] = l end) ->
     (exists a : Agent do used[a] & line[a] = l & owner[a] end))
  end;

invariant "wait list is one chain"
  forall a : Agent do
    used[a] ->
      ((next[a] = NUM_TRACKER + NUM_VICTIM |
        (used[next[a]] & line[next[a]] = line[a] & !owner[next[a]])) &
       (!owner[a] ->
         (exists b : Agent do used[b] & next[b] = a end) &
         forall b : Agent do forall c : Agent do
           (used[b] & used[c] & next[b] = a & next[c] = a) -> b = c
         end end))
  end;

invariant "active work belongs to the owner"
  (forall t : Tracker do
     (trk[t].st = T_QUEUED | trk[t].st = T_PIPE | trk[t].st = T_REPLAY | trk[t].st = T_FLOW) ->
       (used[t] & owner[t])
   end) &
  (forall t : Tracker do trk[t].st = T_WAIT -> (used[t] & !owner[t]) end) &
  (forall v : Victim do
     (vic[v].st = V_FLOW -> (used[v] & owner[v])) &
     (vic[v].st = V_WAIT -> (used[v] & !owner[v] &
        exists a : Agent do used[a] & next[a] = v & owner[a] & is_tracker(a) end))
   end);

invariant "at most one unique copy"
  forall l : Line do
    forall r : Rnf do
      cache[r][l] = CS_U -> forall s : Rnf do s = r | cache[s][l] = CS_I end
    end
  end;

-- The row pending in L3 counts as written, as the bypass forwards it.
invariant "presence covers every copy"
  forall r : Rnf do
    forall l : Line do
      cache[r][l] != CS_I ->
        ((exists w : Way do
            (l3.write -> l3.row[w].valid & l3.row[w].tag = l & l3.row[w].pres[r]) &
            (!l3.write -> sf[w].valid & sf[w].tag = l & sf[w].pres[r])
          end) |
         (damaged &
          !(exists w : Way do
              (l3.write -> l3.row[w].valid & l3.row[w].tag = l) &
              (!l3.write -> sf[w].valid & sf[w].tag = l)
            end)) |
         (exists v : Victim do vic[v].st != V_FREE & line[v] = l & vic[v].pres[r] end) |
         (exists t : Tracker do
            (trk[t].st = T_FLOW | (trk[t].st = T_PIPE & l3.trk = t)) &
            line[t] = l & trk[t].targets[r]
          end))
    end
  end;

-- A swept way holds nothing, in the macro or in the row being written
invariant "a swept way stays empty"
  wmode = WM_SWEPT ->
    (!sf[TOP_WAY].valid & (l3.write -> !l3.row[TOP_WAY].valid));

liveness "every request completes"
  forall t : Tracker do trk[t].st = T_FREE end &
  forall v : Victim do vic[v].st = V_FREE end &
  !sweep_pend;
