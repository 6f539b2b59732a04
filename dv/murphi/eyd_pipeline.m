-- ============================================================================
-- eyd_pipeline.m : slice tag pipeline, one set, cycle by cycle
-- ============================================================================

-- ============================================================================
-- Configuration
-- ============================================================================

const
  NumWays    : 2;
  NumAgents  : 2;
  NumTrk     : 4;
  OpBudget   : 4;
  DmaOps     : 1;
  HistDepth  : 3;

  -- set bypass: 0 none, 1 last HistDepth writes by cycle count, 2 whole set
  BypassMode : 2;

  -- check the copy at P; off to let an old copy reach the tag write
  CheckAtP   : true;

  -- head check at P: 1 victim tags in the bypass, 2 tracker file head
  HeadCheck  : 2;

-- ============================================================================
-- Types
-- ============================================================================

type
  Way     : 0..NumWays-1;
  AgentId : 0..NumAgents-1;
  TrkId   : 0..NumTrk-1;

  -- L0 and L1 are requested, LZ starts resident and owned
  LineId  : enum { L0, L1, LZ };

  Stage   : enum { S_A, S_T1, S_T2, S_P, S_W, S_D2, S_O };
  DirSt   : enum { D_V, D_M, D_T };
  OpKind  : enum { K_GETM, K_PUTM, K_DMAW, K_CMPL, K_MRGW, K_EMPTY };
  TrkSt   : enum { T_FREE, T_CHAIN, T_QUEUE, T_PIPE, T_WAIT, T_MERGE,
                   T_PARK_HEAD, T_PARK_SET };
  InKind  : enum { IN_NONE, IN_GETM, IN_PUTM, IN_DMAW, IN_REPLAY };

  Entry : record
    valid : boolean;
    tag   : LineId;
    st    : DirSt;
    owner : AgentId;
  end;

  Ways : array [Way] of Entry;

  SetCopy : record
    way : Ways;
    -- victim tags travel with the bypass, never in the array
    vic : array [LineId] of boolean;
  end;

  Op : record
    valid  : boolean;
    kind   : OpKind;
    trk    : TrkId;
    line   : LineId;
    copy   : SetCopy;
    writes : boolean;
    expect : Ways;
  end;

  Tracker : record
    st     : TrkSt;
    kind   : OpKind;
    line   : LineId;
    agent  : AgentId;
    seq    : 0..OpBudget;
    victim : boolean;
    cmpl   : boolean;
    way    : Way;
    wait   : AgentId;
  end;

-- ============================================================================
-- State
-- ============================================================================

var
  pipe       : array [Stage] of Op;
  tags       : Ways;
  ideal      : Ways;
  hist       : array [0..HistDepth-1] of SetCopy;
  hist_valid : array [0..HistDepth-1] of boolean;
  trk        : array [TrkId] of Tracker;

  -- slots the arbiter reserves behind a merge read
  force_n    : 0..2;
  force_trk  : TrkId;

  -- data versions: each copy holds the newest write or an older one
  arr_fresh  : array [Way] of boolean;
  mem_fresh  : array [LineId] of boolean;
  mbuf_fresh : boolean;

  -- ghost ownership and the agents' view of it
  held       : array [LineId] of boolean;
  holder     : array [LineId] of AgentId;
  view       : array [AgentId] of array [LineId] of boolean;
  busy_agent : array [AgentId] of array [LineId] of boolean;
  dma_busy   : boolean;
  dma_left   : 0..DmaOps;

  budget     : 0..OpBudget;
  next_seq   : array [LineId] of 0..OpBudget;
  done_seq   : array [LineId] of 0..OpBudget;

-- ============================================================================
-- Helpers
-- ============================================================================

function SameEntry(a : Entry; b : Entry) : boolean;
begin
  if a.valid != b.valid then return false; endif;
  if !a.valid then return true; endif;
  if a.tag != b.tag | a.st != b.st then return false; endif;
  if a.st = D_V then return true; endif;
  return a.owner = b.owner;
end;

function SameWays(a : Ways; b : Ways) : boolean;
begin
  return forall w : Way do SameEntry(a[w], b[w]) endforall;
end;

function Find(var s : Ways; l : LineId; var w : Way) : boolean;
begin
  for i : Way do
    if s[i].valid then
      if s[i].tag = l then
        w := i;
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

-- a way held by a live tracker that has passed P
function WayBusy(w : Way) : boolean;
begin
  return exists t : TrkId do
    trk[t].st != T_FREE & !trk[t].victim & !isundefined(trk[t].way) & trk[t].way = w
  endexists;
end;

function FreeCount() : 0..NumTrk;
var n : 0..NumTrk;
begin
  n := 0;
  for t : TrkId do
    if trk[t].st = T_FREE then n := n + 1; endif;
  endfor;
  return n;
end;

procedure FreeTrk(t : TrkId);
begin
  undefine trk[t];
  trk[t].st := T_FREE;
end;

procedure ClearOp(var o : Op);
begin
  undefine o;
  o.valid := false;
end;

procedure ClearVic(var s : SetCopy);
begin
  for l : LineId do s.vic[l] := false; endfor;
end;

-- the oldest live tracker of the line is the head, and runs if it waits
procedure WakeLine(l : LineId);
var best  : TrkId;
var found : boolean;
begin
  found := false;
  for t : TrkId do
    if trk[t].st != T_FREE & !trk[t].victim & trk[t].line = l then
      if !found then
        best  := t;
        found := true;
      elsif trk[t].seq < trk[best].seq then
        best := t;
      endif;
    endif;
  endfor;
  if found then
    if trk[best].st = T_CHAIN | trk[best].st = T_PARK_HEAD then
      trk[best].st := T_QUEUE;
    endif;
  endif;
end;

procedure WakeSet();
begin
  for t : TrkId do
    if trk[t].st = T_PARK_SET then
      trk[t].st := T_QUEUE;
    endif;
  endfor;
end;

procedure Retire(t : TrkId);
var l : LineId;
var freed_way : boolean;
begin
  l := trk[t].line;
  freed_way := !isundefined(trk[t].way);
  if !trk[t].victim then
    assert trk[t].seq = done_seq[l] + 1 "same-line ops complete out of order";
    done_seq[l] := trk[t].seq;
    if trk[t].kind = K_DMAW then
      dma_busy := false;
    else
      busy_agent[trk[t].agent][l] := false;
      if trk[t].kind = K_GETM then
        view[trk[t].agent][l] := true;
      endif;
    endif;
  endif;
  FreeTrk(t);
  WakeLine(l);
  if freed_way then WakeSet(); endif;
end;

procedure MarkStale(l : LineId);
var w : Way;
begin
  if Find(ideal, l, w) then
    arr_fresh[w] := false;
  endif;
  mem_fresh[l] := false;
end;

function PickVictim(var s : Ways; var w : Way) : boolean;
begin
  for i : Way do
    if !s[i].valid & !WayBusy(i) then w := i; return true; endif;
  endfor;
  for i : Way do
    if s[i].valid then
      if s[i].st = D_V & !WayBusy(i) then w := i; return true; endif;
    endif;
  endfor;
  for i : Way do
    if s[i].valid then
      if s[i].st = D_M & !WayBusy(i) then w := i; return true; endif;
    endif;
  endfor;
  return false;
end;

-- ============================================================================
-- Decision in P
-- ============================================================================

procedure StartMerge(t : TrkId; w : Way; l : LineId);
begin
  assert arr_fresh[w] "merge reads old data";
  MarkStale(l);
  mbuf_fresh := true;
  trk[t].st  := T_MERGE;
  trk[t].way := w;
end;

-- takes a way for line l, with a victim tracker if the way is owned
procedure Allocate(var o : Op; v : Way; l : LineId; st : DirSt; a : AgentId);
var vt  : TrkId;
var got : boolean;
begin
  if o.copy.way[v].valid then
    if o.copy.way[v].st = D_M then
      got := false;
      for i : TrkId do
        if !got & trk[i].st = T_FREE then vt := i; got := true; endif;
      endfor;
      assert got "no victim tracker";
      trk[vt].st     := T_WAIT;
      trk[vt].kind   := K_GETM;
      trk[vt].line   := o.copy.way[v].tag;
      trk[vt].victim := true;
      trk[vt].cmpl   := false;
      trk[vt].wait   := o.copy.way[v].owner;
      trk[vt].seq    := 0;
      o.copy.vic[o.copy.way[v].tag] := true;
    else
      mem_fresh[o.copy.way[v].tag] := arr_fresh[v];
    endif;
  endif;
  assert mem_fresh[l] "fill reads old data";
  o.copy.way[v].valid := true;
  o.copy.way[v].tag   := l;
  o.copy.way[v].st    := st;
  if st = D_M then
    o.copy.way[v].owner := a;
  else
    undefine o.copy.way[v].owner;
  endif;
  arr_fresh[v] := true;
  o.writes := true;
end;

procedure Decide(var o : Op);
var before : Ways;
var t   : TrkId;
var l   : LineId;
var w   : Way;
var v   : Way;
var hit : boolean;
var a   : AgentId;
begin
  o.writes := false;
  if o.kind = K_EMPTY then return; endif;
  t := o.trk;
  l := o.line;
  before := o.copy.way;

  if CheckAtP then
    assert SameWays(o.copy.way, ideal) "P decides on an old copy of the set";
  endif;

  -- write half of a merge
  if o.kind = K_MRGW then
    if trk[t].st = T_MERGE then
      assert ideal[trk[t].way].valid & ideal[trk[t].way].tag = l
        "merged write lands on another line";
    endif;
    return;
  endif;

  -- a victim tracker now heads the line
  if (HeadCheck = 1 & o.copy.vic[l]) |
     (HeadCheck = 2 & exists u : TrkId do
                        trk[u].st != T_FREE & trk[u].victim & trk[u].line = l
                      endexists) then
    trk[t].st := T_PARK_HEAD;
    return;
  endif;

  hit := Find(o.copy.way, l, w);
  if trk[t].kind != K_DMAW then a := trk[t].agent; endif;

  if o.kind = K_CMPL then
    assert hit & o.copy.way[w].st = D_T "completion without a transient way";
    if trk[t].kind = K_GETM then
      o.copy.way[w].st    := D_M;
      o.copy.way[w].owner := a;
      held[l]   := true;
      holder[l] := a;
      o.writes  := true;
      Retire(t);
    else
      o.copy.way[w].st := D_V;
      undefine o.copy.way[w].owner;
      held[l] := false;
      undefine holder[l];
      o.writes := true;
      StartMerge(t, w, l);
    endif;

  elsif o.kind = K_PUTM then
    if hit & o.copy.way[w].st = D_M & o.copy.way[w].owner = a then
      o.copy.way[w].st := D_V;
      undefine o.copy.way[w].owner;
      held[l] := false;
      undefine holder[l];
      o.writes := true;
    endif;
    Retire(t);

  elsif hit & o.copy.way[w].st = D_V then
    if o.kind = K_GETM then
      assert arr_fresh[w] "GetM hit returns old data";
      assert !held[l] "second owner";
      o.copy.way[w].st    := D_M;
      o.copy.way[w].owner := a;
      held[l]   := true;
      holder[l] := a;
      o.writes  := true;
      Retire(t);
    else
      StartMerge(t, w, l);
    endif;

  elsif hit then
    -- owned: recall, then a completion op finishes the request
    assert o.copy.way[w].st = D_M "head op sees a transient way";
    assert held[l] & holder[l] = o.copy.way[w].owner "owner lost";
    o.copy.way[w].st := D_T;
    o.writes    := true;
    trk[t].st   := T_WAIT;
    trk[t].wait := o.copy.way[w].owner;
    trk[t].way  := w;

  else
    assert !held[l] "miss on an owned line";
    if PickVictim(o.copy.way, v) then
      if o.kind = K_GETM then
        Allocate(o, v, l, D_M, a);
        held[l]   := true;
        holder[l] := a;
        Retire(t);
      else
        -- the fill merges the DMA bytes, no merge slot needed
        MarkStale(l);
        mem_fresh[l] := true;
        Allocate(o, v, l, D_V, 0);
        Retire(t);
      endif;
    else
      trk[t].st := T_PARK_SET;
    endif;
  endif;

  if o.writes then
    for i : Way do
      if !SameEntry(o.copy.way[i], before[i]) then
        ideal[i] := o.copy.way[i];
      endif;
    endfor;
  endif;
  o.expect := ideal;
end;

-- ============================================================================
-- Start state
-- ============================================================================

startstate "reset"
begin
  for s : Stage do ClearOp(pipe[s]); endfor;

  for i : Way do
    tags[i].valid := false;
    undefine tags[i].tag;
    undefine tags[i].st;
    undefine tags[i].owner;
  endfor;
  tags[0].valid := true;
  tags[0].tag   := LZ;
  tags[0].st    := D_M;
  tags[0].owner := 0;
  ideal := tags;

  for h : 0..HistDepth-1 do
    undefine hist[h];
    hist_valid[h] := false;
  endfor;
  for t : TrkId do FreeTrk(t); endfor;
  force_n := 0;
  undefine force_trk;

  for i : Way do arr_fresh[i] := true; endfor;
  for l : LineId do
    mem_fresh[l] := true;
    held[l]      := false;
    undefine holder[l];
    next_seq[l]  := 0;
    done_seq[l]  := 0;
  endfor;
  for a : AgentId do
    for l : LineId do
      view[a][l]       := false;
      busy_agent[a][l] := false;
    endfor;
  endfor;
  mem_fresh[LZ] := false;
  held[LZ]      := true;
  holder[LZ]    := 0;
  view[0][LZ]   := true;
  mbuf_fresh    := false;
  dma_busy      := false;
  dma_left      := DmaOps;
  budget        := OpBudget;
endstartstate;

-- ============================================================================
-- Clock
-- ============================================================================

procedure Issue(t : TrkId; k : OpKind);
begin
  pipe[S_A].valid  := true;
  pipe[S_A].kind   := k;
  pipe[S_A].trk    := t;
  pipe[S_A].line   := trk[t].line;
  pipe[S_A].writes := false;
  ClearVic(pipe[S_A].copy);
  -- the arbiter holds the next slot empty and gives the one after to the write
  if k = K_DMAW | (k = K_CMPL & trk[t].kind = K_DMAW) then
    force_n   := 2;
    force_trk := t;
  endif;
end;

-- The data array takes its controls a cycle ahead, so an op makes its
-- array access in its first cycle in W, also when W then stalls. Nothing
-- reads the array before the next clock, so the write is applied as the op
-- enters W. The tag write still lands as W advances.
procedure MergeLands();
var t : TrkId;
begin
  if pipe[S_W].valid & pipe[S_W].kind = K_MRGW then
    t := pipe[S_W].trk;
    if trk[t].st = T_MERGE then
      assert tags[trk[t].way].valid & tags[trk[t].way].tag = pipe[S_W].line
        "merged write lands on another line";
      arr_fresh[trk[t].way] := mbuf_fresh;
    endif;
  endif;
end;

procedure Clock(stall : boolean; ik : InKind; il : LineId; ia : AgentId; it : TrkId);
var t   : TrkId;
var got : boolean;
var k   : OpKind;
begin
  -- cycle-counting history shifts on every clock
  if BypassMode = 1 then
    for h : 0..HistDepth-2 do
      hist[HistDepth-1-h]       := hist[HistDepth-2-h];
      hist_valid[HistDepth-1-h] := hist_valid[HistDepth-2-h];
    endfor;
    undefine hist[0];
    hist_valid[0] := false;
  endif;

  if stall then return; endif;

  -- set bypass
  if BypassMode = 2 & pipe[S_W].valid & pipe[S_W].writes then
    for s : Stage do
      if (s = S_T1 | s = S_T2 | s = S_P) & pipe[s].valid then
        pipe[s].copy := pipe[S_W].copy;
      endif;
    endfor;
  endif;
  if BypassMode = 1 & pipe[S_P].valid then
    for h : 0..HistDepth-1 do
      if hist_valid[HistDepth-1-h] then
        pipe[S_P].copy := hist[HistDepth-1-h];
      endif;
    endfor;
    if pipe[S_W].valid & pipe[S_W].writes then
      pipe[S_P].copy := pipe[S_W].copy;
    endif;
  endif;

  -- decision
  if pipe[S_P].valid then
    Decide(pipe[S_P]);
  endif;

  -- tag write lands, a merge write retires
  if pipe[S_W].valid & pipe[S_W].writes then
    assert SameWays(pipe[S_W].copy.way, pipe[S_W].expect) "old set copy written back";
    tags := pipe[S_W].copy.way;
    if BypassMode = 1 then
      hist[0]       := pipe[S_W].copy;
      hist_valid[0] := true;
    endif;
  endif;
  if pipe[S_W].valid & pipe[S_W].kind = K_MRGW then
    t := pipe[S_W].trk;
    if trk[t].st = T_MERGE then Retire(t); endif;
  endif;

  -- advance
  pipe[S_O]  := pipe[S_D2];
  pipe[S_D2] := pipe[S_W];
  pipe[S_W]  := pipe[S_P];
  pipe[S_P]  := pipe[S_T2];
  pipe[S_T2] := pipe[S_T1];
  pipe[S_T1] := pipe[S_A];
  ClearOp(pipe[S_A]);
  MergeLands();
  if pipe[S_T1].valid then
    pipe[S_T1].copy.way := tags;
  endif;

  -- past W only the slot itself matters for backpressure
  for s : Stage do
    if (s = S_D2 | s = S_O) & pipe[s].valid then
      ClearOp(pipe[s]);
      pipe[s].valid := true;
    endif;
  endfor;

  -- stage A
  if force_n > 0 then
    if force_n = 2 then k := K_EMPTY; else k := K_MRGW; endif;
    pipe[S_A].valid  := true;
    pipe[S_A].kind   := k;
    pipe[S_A].trk    := force_trk;
    pipe[S_A].line   := trk[force_trk].line;
    pipe[S_A].writes := false;
    ClearVic(pipe[S_A].copy);
    force_n := force_n - 1;
    if force_n = 0 then undefine force_trk; endif;

  elsif ik = IN_REPLAY then
    trk[it].st := T_PIPE;
    if trk[it].cmpl then k := K_CMPL; else k := trk[it].kind; endif;
    Issue(it, k);

  elsif ik != IN_NONE then
    -- tracker allocation and same-line lookup
    got := false;
    for i : TrkId do
      if !got & trk[i].st = T_FREE then t := i; got := true; endif;
    endfor;
    budget := budget - 1;
    next_seq[il] := next_seq[il] + 1;
    trk[t].seq    := next_seq[il];
    trk[t].line   := il;
    trk[t].victim := false;
    trk[t].cmpl   := false;
    switch ik
    case IN_GETM:
      trk[t].kind  := K_GETM;
      trk[t].agent := ia;
      busy_agent[ia][il] := true;
    case IN_PUTM:
      trk[t].kind  := K_PUTM;
      trk[t].agent := ia;
      busy_agent[ia][il] := true;
      view[ia][il] := false;
    else
      trk[t].kind := K_DMAW;
      dma_busy    := true;
      dma_left    := dma_left - 1;
    endswitch;
    if exists u : TrkId do
         u != t & trk[u].st != T_FREE & trk[u].line = il
       endexists then
      trk[t].st := T_CHAIN;
    else
      trk[t].st := T_PIPE;
      Issue(t, trk[t].kind);
    endif;
  endif;
end;

ruleset stall : boolean; ik : InKind; il : LineId; ia : AgentId; it : TrkId do
  rule "clock"
    -- output backpressure holds the whole pipe
    (!stall | (pipe[S_O].valid & ik = IN_NONE)) &
    (force_n = 0 | ik = IN_NONE) &
    -- an empty pipe waits for input instead of counting idle cycles
    (ik != IN_NONE | force_n > 0 | exists s : Stage do pipe[s].valid endexists) &
    (ik = IN_NONE -> (il = L0 & ia = 0 & it = 0)) &
    (ik = IN_GETM -> (budget > 0 & FreeCount() > 1 & it = 0 &
                      !view[ia][il] & !busy_agent[ia][il])) &
    (ik = IN_PUTM -> (budget > 0 & FreeCount() > 1 & it = 0 &
                      view[ia][il] & !busy_agent[ia][il])) &
    (ik = IN_DMAW -> (budget > 0 & FreeCount() > 1 & it = 0 & ia = 0 & !dma_busy &
                      dma_left > 0)) &
    (ik = IN_REPLAY -> (il = L0 & ia = 0 & trk[it].st = T_QUEUE))
  ==>
  begin
    Clock(stall, ik, il, ia, it);
  endrule;
endruleset;

-- ============================================================================
-- Agents answer recalls
-- ============================================================================

ruleset t : TrkId do
  rule "owner answers recall"
    trk[t].st = T_WAIT
  ==>
  var l : LineId;
  begin
    l := trk[t].line;
    view[trk[t].wait][l] := false;
    if trk[t].victim then
      mem_fresh[l] := true;
      held[l] := false;
      undefine holder[l];
      Retire(t);
    else
      trk[t].cmpl := true;
      trk[t].st   := T_QUEUE;
    endif;
  endrule;
endruleset;

-- ============================================================================
-- Invariants
-- ============================================================================

invariant "a line sits in at most one way"
  forall i : Way do
    forall j : Way do
      (i != j & ideal[i].valid & ideal[j].valid) -> ideal[i].tag != ideal[j].tag
    endforall
  endforall;

invariant "an owned line is recorded once"
  forall l : LineId do
    held[l] ->
      ((exists i : Way do
          ideal[i].valid & ideal[i].tag = l & ideal[i].st != D_V & ideal[i].owner = holder[l]
        endexists) |
       (exists t : TrkId do
          trk[t].st != T_FREE & trk[t].victim & trk[t].line = l
        endexists))
  endforall;

function Quiet() : boolean;
begin
  return (forall s : Stage do !pipe[s].valid endforall) &
         (forall t : TrkId do trk[t].st = T_FREE endforall);
end;

-- the verifier runs with stuck detection, so only a quiet state may end
rule "quiet end"
  Quiet()
==>
begin
end;
