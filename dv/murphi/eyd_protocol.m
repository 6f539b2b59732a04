-- ============================================================================
-- eyd_protocol.m : directory protocol model, agents, DMA and fences
-- ============================================================================

-- ============================================================================
-- Configuration
-- ============================================================================

const
  NumAgents  : 3;
  NumLines   : 2;
  FwdDepth   : 2;
  MaxSilent  : 2;
  DmaEnable  : false;
  EvictOn    : true;
  Budgeted   : true;
  GetBudget  : 2;
  DmaBudget  : 1;

  -- progress by liveness, needed when requests are not budgeted
  LiveOn     : false;

  -- fence release, and whether the fence waits for the agent's queues
  ReleaseOn     : true;
  WaitRequests  : true;
  WaitResponses : true;

  -- one set recall with every line of the set unreadable, and whether
  -- software may then clear the set loss flag
  SetRecallOn   : false;
  LossClearOn   : false;

-- ============================================================================
-- Types
-- ============================================================================

type
  Agent : scalarset(NumAgents);
  Line  : scalarset(NumLines);

  DirState : enum { D_I, D_V, D_S, D_E, D_M, D_SD, D_MD, D_SMA, D_SIA, D_EID, D_MID };

  AgState  : enum { A_I, A_S, A_E, A_M,
                    A_IS_D, A_IS_D_I, A_IM_D, A_IM_D_I, A_SM_D,
                    A_MI_A, A_EI_A, A_SI_A, A_II_A };

  ReqOp    : enum { R_GETS, R_GETM, R_PUTS, R_PUTM };
  FwdOp    : enum { F_FWD_GETS, F_FWD_GETM, F_INV, F_PUT_ACK };
  InOp     : enum { I_INV_ACK, I_DATA, I_SET_DATA };
  Grant    : enum { G_S, G_E, G_M };
  TrkKind  : enum { K_GETS, K_GETM, K_EVICT, K_DMA };
  DmaState : enum { DMA_IDLE, DMA_REQ, DMA_WAIT };

  -- abstract data: a copy holds the newest ordered write or an older one
  Data : record
    fresh  : boolean;
    poison : boolean;
  end;

  FwdQueue : record
    count : 0..FwdDepth;
    op    : array [0..FwdDepth-1] of FwdOp;
  end;

  RspSlot : record
    valid : boolean;
    grant : Grant;
    data  : Data;
  end;

  InSlot : record
    valid : boolean;
    op    : InOp;
    dirty : boolean;
    data  : Data;
  end;

  ReqSlot : record
    valid : boolean;
    op    : ReqOp;
    data  : Data;
  end;

  AgentLine : record
    state     : AgState;
    data      : Data;
    deferred  : boolean;
    defer_op  : FwdOp;
  end;

  Tracker : record
    kind    : TrkKind;
    req     : Agent;
    pending : array [Agent] of boolean;
    got     : boolean;
    data    : Data;
    dirty   : boolean;
    lost    : boolean;
  end;

  HomeLine : record
    state   : DirState;
    owner   : Agent;
    sharers : array [Agent] of boolean;
    dirty   : boolean;
    llc     : Data;
    mem     : Data;
    trk     : Tracker;
  end;

  DmaPort : record
    state : DmaState;
    line  : Line;
    write : boolean;
    coh   : boolean;
  end;

-- ============================================================================
-- State
-- ============================================================================

var
  dir          : array [Line] of HomeLine;
  cache        : array [Agent] of array [Line] of AgentLine;
  req          : array [Agent] of array [Line] of ReqSlot;
  fwd          : array [Agent] of array [Line] of FwdQueue;
  rsp          : array [Agent] of array [Line] of RspSlot;
  rspin        : array [Agent] of array [Line] of InSlot;
  silent       : array [Agent] of boolean;
  fenced       : array [Agent] of boolean;
  silent_count : 0..MaxSilent;
  release_req  : array [Agent] of boolean;
  in_sweep     : array [Agent] of boolean;
  released     : array [Agent] of boolean;
  sweep_on     : boolean;
  swept        : array [Line] of boolean;
  dma          : DmaPort;
  get_budget   : 0..GetBudget;
  dma_budget   : 0..DmaBudget;

  -- set recall: Inv-Set and its ack travel on the planes of their agent
  recall_on    : boolean;
  recall_done  : boolean;
  recall_wait  : array [Agent] of boolean;
  inv_set      : array [Agent] of boolean;
  set_ack      : array [Agent] of boolean;
  set_loss     : boolean;

-- ============================================================================
-- State classes
-- ============================================================================

function Busy(l : Line) : boolean;
begin
  return dir[l].state = D_SD | dir[l].state = D_MD | dir[l].state = D_SMA |
         dir[l].state = D_SIA | dir[l].state = D_EID | dir[l].state = D_MID;
end;

function IsReader(s : AgState) : boolean;
begin
  return s = A_S | s = A_E | s = A_M | s = A_SM_D;
end;

function IsWriter(s : AgState) : boolean;
begin
  return s = A_E | s = A_M;
end;

function Good(d : Data) : boolean;
begin
  return d.fresh | d.poison;
end;

function Live(a : Agent) : boolean;
begin
  return !silent[a] & !fenced[a];
end;

-- fenced agents count as absent from sharer vectors and owner fields
function LiveSharer(l : Line; a : Agent) : boolean;
begin
  return dir[l].sharers[a] & !fenced[a];
end;

function AnySharer(l : Line) : boolean;
begin
  return exists a : Agent do LiveSharer(l, a) endexists;
end;

function AnyRecorded(l : Line) : boolean;
begin
  return exists a : Agent do dir[l].sharers[a] endexists;
end;

function OwnerIs(l : Line; a : Agent) : boolean;
begin
  return (dir[l].state = D_E | dir[l].state = D_M) & dir[l].owner = a;
end;

function NamesAgent(l : Line; a : Agent) : boolean;
begin
  return Busy(l) &
         (dir[l].trk.pending[a] |
          ((dir[l].trk.kind = K_GETS | dir[l].trk.kind = K_GETM) &
           dir[l].trk.req = a));
end;

-- ============================================================================
-- Channels
-- ============================================================================

procedure SendFwd(a : Agent; op : FwdOp; l : Line);
begin
  -- egress of a fenced agent discards
  if !fenced[a] then
    assert fwd[a][l].count < FwdDepth "forward queue overflow";
    fwd[a][l].op[fwd[a][l].count] := op;
    fwd[a][l].count := fwd[a][l].count + 1;
  endif;
end;

procedure PopFwd(a : Agent; l : Line);
begin
  for i : 0..FwdDepth-2 do
    if i + 1 < fwd[a][l].count then
      fwd[a][l].op[i] := fwd[a][l].op[i+1];
    else
      undefine fwd[a][l].op[i];
    endif;
  endfor;
  undefine fwd[a][l].op[FwdDepth-1];
  fwd[a][l].count := fwd[a][l].count - 1;
end;

procedure SendData(a : Agent; l : Line; g : Grant; d : Data);
begin
  assert Good(d) "home sends old data";
  if !fenced[a] then
    assert !rsp[a][l].valid "response slot overflow";
    rsp[a][l].valid := true;
    rsp[a][l].grant := g;
    rsp[a][l].data  := d;
  endif;
end;

procedure ClearRsp(a : Agent; l : Line);
begin
  rsp[a][l].valid := false;
  undefine rsp[a][l].grant;
  undefine rsp[a][l].data;
end;

procedure SendIn(a : Agent; op : InOp; l : Line; dirty : boolean; var d : Data);
begin
  assert !rspin[a][l].valid "response-in slot overflow";
  rspin[a][l].valid := true;
  rspin[a][l].op    := op;
  if op != I_INV_ACK then
    rspin[a][l].dirty := dirty;
    rspin[a][l].data  := d;
  endif;
end;

procedure ClearIn(a : Agent; l : Line);
begin
  rspin[a][l].valid := false;
  undefine rspin[a][l].op;
  undefine rspin[a][l].dirty;
  undefine rspin[a][l].data;
end;

procedure SendReq(a : Agent; l : Line; op : ReqOp);
begin
  assert !req[a][l].valid "second request for one line";
  req[a][l].valid := true;
  req[a][l].op    := op;
  if op = R_PUTM then
    req[a][l].data := cache[a][l].data;
  endif;
end;

procedure ClearReq(a : Agent; l : Line);
begin
  req[a][l].valid := false;
  undefine req[a][l].op;
  undefine req[a][l].data;
end;

-- ============================================================================
-- Data versions
-- ============================================================================

-- a store or DMA write makes every other copy of the line old
procedure MarkStale(l : Line);
begin
  for a : Agent do
    if !isundefined(cache[a][l].data.fresh) then
      cache[a][l].data.fresh := false;
    endif;
    if req[a][l].valid & req[a][l].op = R_PUTM then
      req[a][l].data.fresh := false;
    endif;
    if rsp[a][l].valid then
      rsp[a][l].data.fresh := false;
    endif;
    if rspin[a][l].valid & rspin[a][l].op = I_DATA then
      rspin[a][l].data.fresh := false;
    endif;
  endfor;
  if !isundefined(dir[l].llc.fresh) then
    dir[l].llc.fresh := false;
  endif;
  dir[l].mem.fresh := false;
  if !isundefined(dir[l].trk.data.fresh) then
    dir[l].trk.data.fresh := false;
  endif;
end;

-- ============================================================================
-- Home helpers
-- ============================================================================

procedure ClearTracker(l : Line);
begin
  undefine dir[l].trk;
end;

procedure StartTracker(l : Line; k : TrkKind);
begin
  dir[l].trk.kind := k;
  for b : Agent do
    dir[l].trk.pending[b] := false;
  endfor;
  dir[l].trk.got  := false;
  dir[l].trk.lost := false;
end;

procedure ClearSharers(l : Line);
begin
  for b : Agent do
    dir[l].sharers[b] := false;
  endfor;
end;

-- miss fill, atomic in this model
procedure Fill(l : Line);
begin
  dir[l].llc   := dir[l].mem;
  dir[l].dirty := false;
  if set_loss then
    dir[l].llc.poison := true;
    dir[l].dirty      := true;
  endif;
end;

procedure DropLine(l : Line);
begin
  if dir[l].dirty then
    dir[l].mem := dir[l].llc;
  endif;
  dir[l].state := D_I;
  dir[l].dirty := false;
  undefine dir[l].llc;
  undefine dir[l].owner;
  ClearSharers(l);
end;

-- DMA access on a line with no private copies left
procedure DmaFinish(l : Line);
begin
  assert dma.state = DMA_WAIT & dma.line = l "DMA completion without a request";
  if dma.write then
    MarkStale(l);
    dir[l].llc.fresh := true;
    dir[l].dirty     := true;
  else
    assert Good(dir[l].llc) "DMA read returns old data";
  endif;
  dma.state := DMA_IDLE;
  undefine dma.line;
  undefine dma.write;
  undefine dma.coh;
end;

-- recall the owner or invalidate the sharers before Evict or coherent DMA
procedure StartRecall(l : Line; k : TrkKind);
begin
  StartTracker(l, k);
  switch dir[l].state
  case D_S:
    for b : Agent do
      if LiveSharer(l, b) then
        dir[l].trk.pending[b] := true;
        SendFwd(b, F_INV, l);
      endif;
    endfor;
    dir[l].state := D_SIA;
  case D_E, D_M:
    dir[l].trk.pending[dir[l].owner] := true;
    SendFwd(dir[l].owner, F_FWD_GETM, l);
    if dir[l].state = D_E then
      dir[l].state := D_EID;
    else
      dir[l].state := D_MID;
    endif;
  else
    error "recall from a stable state without copies";
  endswitch;
end;

-- ============================================================================
-- Fence and release
-- ============================================================================

procedure LoseCopy(l : Line);
begin
  dir[l].llc.poison := true;
  dir[l].dirty      := true;
  dir[l].state      := D_V;
  undefine dir[l].owner;
end;

-- a line owned by a fenced agent is a lost copy when next used
procedure UseLine(l : Line);
begin
  if (dir[l].state = D_E | dir[l].state = D_M) & fenced[dir[l].owner] then
    LoseCopy(l);
  endif;
end;

-- Idle directory entries keep the agent, which counts as absent from then on.
-- A queued response may still be delivered and a queued request is refused.
procedure Fence(p : Agent);
begin
  fenced[p]      := true;
  recall_wait[p] := false;
  inv_set[p]     := false;
  set_ack[p]     := false;

  for l : Line do
    fwd[p][l].count := 0;
    undefine fwd[p][l].op;
    ClearIn(p, l);
    undefine cache[p][l];

    if Busy(l) then
      if dir[l].trk.pending[p] then
        dir[l].trk.pending[p] := false;
        if (dir[l].state = D_SD | dir[l].state = D_MD |
            dir[l].state = D_EID | dir[l].state = D_MID) &
           dir[l].owner = p & !dir[l].trk.got then
          dir[l].trk.lost := true;
        endif;
      endif;
    endif;
  endfor;
end;

-- one sweep operation, serialized on the line like a request
procedure SweepLine(l : Line);
begin
  for a : Agent do
    if in_sweep[a] then
      dir[l].sharers[a] := false;
    endif;
  endfor;
  if dir[l].state = D_S & !AnyRecorded(l) then
    dir[l].state := D_V;
  endif;
  if (dir[l].state = D_E | dir[l].state = D_M) & in_sweep[dir[l].owner] then
    LoseCopy(l);
  endif;
  swept[l] := true;
end;

procedure EndSweep();
begin
  for a : Agent do
    if in_sweep[a] then
      for l : Line do
        assert !dir[l].sharers[a] "released agent left in a sharer vector";
        if !isundefined(dir[l].owner) then
          assert dir[l].owner != a "released agent left as owner";
        endif;
        assert !NamesAgent(l, a) "released agent named by a tracker";
      endfor;
      fenced[a]   := false;
      in_sweep[a] := false;
      released[a] := true;
    endif;
  endfor;
  sweep_on := false;
  undefine swept;
end;

-- ============================================================================
-- Home: request service
-- ============================================================================

procedure ServeGetS(a : Agent; l : Line);
begin
  switch dir[l].state
  case D_I:
    Fill(l);
    dir[l].state := D_E;
    dir[l].owner := a;
    SendData(a, l, G_E, dir[l].llc);
  case D_V:
    dir[l].state := D_E;
    dir[l].owner := a;
    SendData(a, l, G_E, dir[l].llc);
  case D_S:
    dir[l].sharers[a] := true;
    SendData(a, l, G_S, dir[l].llc);
  case D_E, D_M:
    assert dir[l].owner != a "GetS from the owner";
    StartTracker(l, K_GETS);
    dir[l].trk.req := a;
    dir[l].trk.pending[dir[l].owner] := true;
    SendFwd(dir[l].owner, F_FWD_GETS, l);
    dir[l].state := D_SD;
  else
    error "GetS served on a busy line";
  endswitch;
end;

procedure ServeGetM(a : Agent; l : Line);
var others : boolean;
begin
  switch dir[l].state
  case D_I:
    Fill(l);
    dir[l].state := D_M;
    dir[l].owner := a;
    SendData(a, l, G_M, dir[l].llc);
  case D_V:
    dir[l].state := D_M;
    dir[l].owner := a;
    SendData(a, l, G_M, dir[l].llc);
  case D_S:
    others := exists b : Agent do b != a & LiveSharer(l, b) endexists;
    if others then
      StartTracker(l, K_GETM);
      dir[l].trk.req := a;
      for b : Agent do
        if b != a & LiveSharer(l, b) then
          dir[l].trk.pending[b] := true;
          SendFwd(b, F_INV, l);
        endif;
      endfor;
      dir[l].state := D_SMA;
    else
      ClearSharers(l);
      dir[l].state := D_M;
      dir[l].owner := a;
      SendData(a, l, G_M, dir[l].llc);
    endif;
  case D_E, D_M:
    assert dir[l].owner != a "GetM from the owner";
    StartTracker(l, K_GETM);
    dir[l].trk.req := a;
    dir[l].trk.pending[dir[l].owner] := true;
    SendFwd(dir[l].owner, F_FWD_GETM, l);
    dir[l].state := D_MD;
  else
    error "GetM served on a busy line";
  endswitch;
end;

-- a Put from a sharer leaves the sharer vector, a Put from the owner ends
-- ownership, anything else only gets its Put-Ack
procedure ServePut(a : Agent; l : Line; op : ReqOp; d : Data);
begin
  if dir[l].state = D_S & dir[l].sharers[a] then
    dir[l].sharers[a] := false;
    if !AnySharer(l) then
      ClearSharers(l);
      dir[l].state := D_V;
    endif;
  elsif (dir[l].state = D_E | dir[l].state = D_M) & dir[l].owner = a then
    if op = R_PUTM then
      dir[l].llc   := d;
      dir[l].dirty := true;
    else
      assert dir[l].state = D_E "clean PutS from an M owner";
    endif;
    dir[l].state := D_V;
    undefine dir[l].owner;
  endif;
  SendFwd(a, F_PUT_ACK, l);
end;

-- ============================================================================
-- Home: completion
-- ============================================================================

procedure Complete(l : Line);
var r : Agent;
begin
  -- owner data or its loss
  if dir[l].state = D_SD | dir[l].state = D_MD |
     dir[l].state = D_EID | dir[l].state = D_MID then
    if dir[l].trk.got then
      dir[l].llc := dir[l].trk.data;
      if dir[l].trk.dirty then
        dir[l].dirty := true;
      endif;
    elsif dir[l].trk.lost then
      dir[l].llc.poison := true;
      dir[l].dirty      := true;
    endif;
  endif;

  switch dir[l].state
  case D_SD:
    r := dir[l].trk.req;
    ClearSharers(l);
    if dir[l].trk.got & !fenced[dir[l].owner] then
      dir[l].sharers[dir[l].owner] := true;
    endif;
    undefine dir[l].owner;
    if !fenced[r] then
      assert Good(dir[l].llc) "GetS returns old data";
      dir[l].sharers[r] := true;
      SendData(r, l, G_S, dir[l].llc);
    endif;
    if AnySharer(l) then
      dir[l].state := D_S;
    else
      dir[l].state := D_V;
    endif;

  case D_MD, D_SMA:
    r := dir[l].trk.req;
    ClearSharers(l);
    if !fenced[r] then
      assert Good(dir[l].llc) "GetM returns old data";
      dir[l].state := D_M;
      dir[l].owner := r;
      SendData(r, l, G_M, dir[l].llc);
    else
      dir[l].state := D_V;
      undefine dir[l].owner;
    endif;

  case D_SIA, D_EID, D_MID:
    ClearSharers(l);
    undefine dir[l].owner;
    if dir[l].trk.kind = K_EVICT then
      DropLine(l);
    else
      dir[l].state := D_V;
      DmaFinish(l);
    endif;

  else
    error "completion on an idle line";
  endswitch;

  ClearTracker(l);
end;

-- ============================================================================
-- Agent: forward handling
-- ============================================================================

-- answers a forward that the agent is ready to take, defers it otherwise
procedure TakeFwd(a : Agent; l : Line; op : FwdOp; clean_ack : boolean);
begin
  alias c : cache[a][l] do
  switch op
  case F_INV:
    switch c.state
    case A_I, A_IM_D, A_IS_D_I, A_IM_D_I:
      SendIn(a, I_INV_ACK, l, false, c.data);
    case A_S:
      SendIn(a, I_INV_ACK, l, false, c.data);
      c.state := A_I;
      undefine c.data;
    case A_IS_D:
      SendIn(a, I_INV_ACK, l, false, c.data);
      c.state := A_IS_D_I;
    case A_SM_D:
      SendIn(a, I_INV_ACK, l, false, c.data);
      c.state := A_IM_D;
      undefine c.data;
    case A_SI_A:
      SendIn(a, I_INV_ACK, l, false, c.data);
      c.state := A_II_A;
      undefine c.data;
    else
      error "Inv in an unexpected state";
    endswitch;

  case F_FWD_GETS:
    switch c.state
    case A_E, A_EI_A:
      SendIn(a, I_DATA, l, false, c.data);
      if c.state = A_E then c.state := A_S; else c.state := A_SI_A; endif;
    case A_M, A_MI_A:
      SendIn(a, I_DATA, l, true, c.data);
      if c.state = A_M then c.state := A_S; else c.state := A_SI_A; endif;
    case A_IS_D, A_IS_D_I, A_IM_D, A_IM_D_I, A_SM_D:
      assert !c.deferred "second deferred forward";
      c.deferred := true;
      c.defer_op := op;
    else
      error "Fwd-GetS in an unexpected state";
    endswitch;

  case F_FWD_GETM:
    switch c.state
    case A_E, A_EI_A:
      if clean_ack then
        SendIn(a, I_INV_ACK, l, false, c.data);
      else
        SendIn(a, I_DATA, l, false, c.data);
      endif;
      if c.state = A_E then c.state := A_I; else c.state := A_II_A; endif;
      undefine c.data;
    case A_M, A_MI_A:
      SendIn(a, I_DATA, l, true, c.data);
      if c.state = A_M then c.state := A_I; else c.state := A_II_A; endif;
      undefine c.data;
    case A_IS_D, A_IS_D_I, A_IM_D, A_IM_D_I, A_SM_D:
      assert !c.deferred "second deferred forward";
      c.deferred := true;
      c.defer_op := op;
    else
      error "Fwd-GetM in an unexpected state";
    endswitch;

  case F_PUT_ACK:
    switch c.state
    case A_MI_A, A_EI_A, A_SI_A, A_II_A:
      c.state := A_I;
      undefine c.data;
    else
      error "Put-Ack in an unexpected state";
    endswitch;
  endswitch;
  endalias;
end;

-- ============================================================================
-- Start state
-- ============================================================================

startstate "reset"
begin
  for l : Line do
    dir[l].state     := D_I;
    undefine dir[l].owner;
    ClearSharers(l);
    dir[l].dirty     := false;
    undefine dir[l].llc;
    dir[l].mem.fresh  := true;
    dir[l].mem.poison := false;
    undefine dir[l].trk;
  endfor;
  for a : Agent do
    for l : Line do
      cache[a][l].state    := A_I;
      undefine cache[a][l].data;
      cache[a][l].deferred := false;
      undefine cache[a][l].defer_op;
      ClearReq(a, l);
      fwd[a][l].count := 0;
      undefine fwd[a][l].op;
      ClearRsp(a, l);
      ClearIn(a, l);
    endfor;
    silent[a]      := false;
    fenced[a]      := false;
    release_req[a] := false;
    in_sweep[a]    := false;
    released[a]    := false;
  endfor;
  sweep_on := false;
  undefine swept;
  for a : Agent do
    recall_wait[a] := false;
    inv_set[a]     := false;
    set_ack[a]     := false;
  endfor;
  recall_on   := false;
  recall_done := false;
  set_loss    := false;
  silent_count := 0;
  get_budget   := GetBudget;
  dma_budget   := DmaBudget;
  dma.state := DMA_IDLE;
  undefine dma.line;
  undefine dma.write;
  undefine dma.coh;
endstartstate;

-- ============================================================================
-- Agent rules
-- ============================================================================

ruleset a : Agent; l : Line do

  -- software keeps agents off a line while LLC-coherent DMA works on it
  rule "agent GetS"
    Live(a) & cache[a][l].state = A_I & (!Budgeted | get_budget > 0) &
    !(dma.state != DMA_IDLE & dma.line = l & !dma.coh)
  ==>
  begin
    cache[a][l].state := A_IS_D;
    SendReq(a, l, R_GETS);
    if Budgeted then get_budget := get_budget - 1; endif;
  endrule;

  rule "agent GetM"
    Live(a) & (cache[a][l].state = A_I | cache[a][l].state = A_S) &
    (!Budgeted | get_budget > 0) &
    !(dma.state != DMA_IDLE & dma.line = l & !dma.coh)
  ==>
  begin
    if cache[a][l].state = A_I then
      cache[a][l].state := A_IM_D;
    else
      cache[a][l].state := A_SM_D;
    endif;
    SendReq(a, l, R_GETM);
    if Budgeted then get_budget := get_budget - 1; endif;
  endrule;

  rule "agent store"
    Live(a) & IsWriter(cache[a][l].state) & !cache[a][l].deferred &
    !(cache[a][l].state = A_M & cache[a][l].data.fresh)
  ==>
  begin
    cache[a][l].state := A_M;
    MarkStale(l);
    cache[a][l].data.fresh := true;
  endrule;

  rule "agent silent drop of S"
    Live(a) & cache[a][l].state = A_S
  ==>
  begin
    cache[a][l].state := A_I;
    undefine cache[a][l].data;
  endrule;

  rule "agent PutS"
    Live(a) & (cache[a][l].state = A_S | cache[a][l].state = A_E) &
    !cache[a][l].deferred
  ==>
  begin
    if cache[a][l].state = A_S then
      cache[a][l].state := A_SI_A;
    else
      cache[a][l].state := A_EI_A;
    endif;
    SendReq(a, l, R_PUTS);
  endrule;

  rule "agent PutM"
    Live(a) & cache[a][l].state = A_M & !cache[a][l].deferred
  ==>
  begin
    cache[a][l].state := A_MI_A;
    SendReq(a, l, R_PUTM);
  endrule;

  rule "agent answers deferred forward"
    Live(a) & cache[a][l].deferred &
    (cache[a][l].state = A_S | cache[a][l].state = A_E |
     cache[a][l].state = A_M | cache[a][l].state = A_EI_A |
     cache[a][l].state = A_MI_A)
  ==>
  var op : FwdOp;
  begin
    op := cache[a][l].defer_op;
    cache[a][l].deferred := false;
    undefine cache[a][l].defer_op;
    TakeFwd(a, l, op, false);
  endrule;

  rule "agent answers deferred Fwd-GetM with clean Inv-Ack"
    Live(a) & cache[a][l].deferred & cache[a][l].defer_op = F_FWD_GETM &
    (cache[a][l].state = A_E | cache[a][l].state = A_EI_A)
  ==>
  begin
    cache[a][l].deferred := false;
    undefine cache[a][l].defer_op;
    TakeFwd(a, l, F_FWD_GETM, true);
  endrule;

endruleset;

ruleset a : Agent; l : Line do

  rule "agent takes forward"
    !silent[a] & !fenced[a] & fwd[a][l].count > 0
  ==>
  var op : FwdOp;
  begin
    op := fwd[a][l].op[0];
    PopFwd(a, l);
    TakeFwd(a, l, op, false);
  endrule;

  rule "agent takes Fwd-GetM in E with clean Inv-Ack"
    !silent[a] & !fenced[a] & fwd[a][l].count > 0 &
    fwd[a][l].op[0] = F_FWD_GETM &
    (cache[a][l].state = A_E | cache[a][l].state = A_EI_A)
  ==>
  begin
    PopFwd(a, l);
    TakeFwd(a, l, F_FWD_GETM, true);
  endrule;

  rule "agent takes data"
    !silent[a] & !fenced[a] & rsp[a][l].valid
  ==>
  var m : RspSlot;
  begin
    m := rsp[a][l];
    ClearRsp(a, l);
    cover "a released agent takes data" !ReleaseOn | released[a];
    alias c : cache[a][l] do
    switch c.state
    case A_IS_D:
      assert m.grant != G_M "GetS granted M";
      assert m.grant = G_E | !c.deferred "forward to an agent granted S";
      assert Good(m.data) "load returns old data";
      c.data := m.data;
      if m.grant = G_S then c.state := A_S; else c.state := A_E; endif;
    case A_IS_D_I:
      -- the data serves one load ordered before the invalidation
      assert m.grant != G_M "GetS granted M";
      assert m.grant = G_E | !c.deferred "forward to an agent granted S";
      if m.grant = G_S then
        c.state := A_I;
      else
        c.data  := m.data;
        c.state := A_EI_A;
        SendReq(a, l, R_PUTS);
      endif;
    case A_IM_D, A_SM_D:
      assert m.grant = G_M "GetM granted less than M";
      assert Good(m.data) "GetM data is old";
      c.data  := m.data;
      c.state := A_M;
    case A_IM_D_I:
      -- the data serves one store and goes back at once
      assert m.grant = G_M "GetM granted less than M";
      MarkStale(l);
      c.data       := m.data;
      c.data.fresh := true;
      c.state      := A_MI_A;
      SendReq(a, l, R_PUTM);
    else
      error "data in an unexpected state";
    endswitch;
    endalias;
  endrule;

endruleset;

-- Inv-Set leaves the forward plane behind every earlier forward, and a
-- deferred forward is answered before the agent takes the next message.
ruleset a : Agent do

  rule "agent takes Inv-Set"
    !silent[a] & !fenced[a] & inv_set[a] &
    forall l : Line do
      fwd[a][l].count = 0 &
      !(cache[a][l].deferred &
        (cache[a][l].state = A_S | cache[a][l].state = A_E |
         cache[a][l].state = A_M | cache[a][l].state = A_EI_A |
         cache[a][l].state = A_MI_A))
    endforall
  ==>
  begin
    inv_set[a] := false;
    for l : Line do
      alias c : cache[a][l] do
      switch c.state
      case A_S, A_E:
        c.state := A_I;
        undefine c.data;
      case A_M:
        SendIn(a, I_SET_DATA, l, true, c.data);
        c.state := A_I;
        undefine c.data;
      case A_MI_A:
        SendIn(a, I_SET_DATA, l, true, c.data);
        c.state := A_II_A;
        undefine c.data;
      case A_EI_A, A_SI_A:
        c.state := A_II_A;
        undefine c.data;
      case A_IS_D:
        c.state := A_IS_D_I;
      case A_IM_D, A_SM_D:
        c.state := A_IM_D_I;
        undefine c.data;
      else
      endswitch;
      endalias;
    endfor;
    set_ack[a] := true;
  endrule;

endruleset;

ruleset a : Agent do

  rule "agent goes silent"
    Live(a) & silent_count < MaxSilent
  ==>
  begin
    silent[a] := true;
    silent_count := silent_count + 1;
  endrule;

  -- timeout of any tracker waiting on the agent, or egress timeout
  rule "home fences silent agent"
    silent[a] & !fenced[a]
  ==>
  begin
    Fence(a);
  endrule;

  -- The agent comes out of its reset with an empty cache, sends nothing until
  -- its release ends, and takes every beat offered to it.
  rule "software resets fenced agent and writes FENCE_RELEASE"
    ReleaseOn & fenced[a] & silent[a]
  ==>
  begin
    silent[a] := false;
    for l : Line do
      cache[a][l].state    := A_I;
      undefine cache[a][l].data;
      cache[a][l].deferred := false;
      undefine cache[a][l].defer_op;
    endfor;
    release_req[a] := true;
  endrule;

endruleset;

ruleset a : Agent; l : Line do

  -- Taken and dropped by the reset agent. Discarding it earlier at the egress
  -- gives the same states, so that choice is not modelled.
  rule "reset agent drops queued response"
    fenced[a] & !silent[a] & rsp[a][l].valid
  ==>
  begin
    ClearRsp(a, l);
  endrule;

endruleset;

-- ============================================================================
-- Release sweep
-- ============================================================================

-- written releases are gathered into one sweep when it starts
rule "release sweep starts"
  !sweep_on & exists a : Agent do release_req[a] endexists
==>
begin
  for a : Agent do
    in_sweep[a]    := release_req[a];
    release_req[a] := false;
  endfor;
  sweep_on := true;
  for l : Line do
    swept[l] := false;
  endfor;
endrule;

ruleset l : Line do
  rule "release sweep visits line"
    sweep_on & !swept[l] & !Busy(l) & !recall_on
  ==>
  begin
    SweepLine(l);
  endrule;
endruleset;

-- The fence clears only once no request of the agent waits in the home and
-- its response egress is empty, so nothing from before its reset reaches it.
rule "release sweep ends"
  sweep_on & (forall l : Line do swept[l] endforall) &
  forall a : Agent do
    in_sweep[a] ->
    forall l : Line do
      (!WaitRequests | !req[a][l].valid) & (!WaitResponses | !rsp[a][l].valid)
    endforall
  endforall
==>
begin
  EndSweep();
endrule;

-- ============================================================================
-- Home rules
-- ============================================================================

ruleset a : Agent; l : Line do

  rule "home accepts request"
    req[a][l].valid & !Busy(l) & !recall_on
  ==>
  var op : ReqOp;
  var d  : Data;
  begin
    op := req[a][l].op;
    d  := req[a][l].data;
    ClearReq(a, l);

    -- error response with ERR_FENCED, the line is untouched
    if fenced[a] then
      return;
    endif;

    UseLine(l);
    switch op
    case R_GETS:
      ServeGetS(a, l);
    case R_GETM:
      ServeGetM(a, l);
    else
      ServePut(a, l, op, d);
    endswitch;
  endrule;

endruleset;

ruleset a : Agent; l : Line do

  rule "home takes response"
    rspin[a][l].valid & rspin[a][l].op != I_SET_DATA
  ==>
  var m : InSlot;
  begin
    m := rspin[a][l];
    ClearIn(a, l);
    alias h : dir[l] do
    assert Busy(l) "response to an idle line";
    assert h.trk.pending[a] "response from an agent that is not pending";
    if m.op = I_DATA then
      assert (h.state = D_SD | h.state = D_MD | h.state = D_EID | h.state = D_MID) &
             h.owner = a "data from an agent that is not the owner";
      h.trk.got   := true;
      h.trk.data  := m.data;
      h.trk.dirty := m.dirty;
    else
      assert h.state != D_SD "Inv-Ack answers Fwd-GetS";
      assert h.state != D_MID "Inv-Ack from an M owner";
    endif;
    h.trk.pending[a] := false;
    endalias;
  endrule;

endruleset;

ruleset l : Line do

  rule "home completes transaction"
    Busy(l) & !(exists b : Agent do dir[l].trk.pending[b] endexists)
  ==>
  begin
    Complete(l);
  endrule;

  rule "home evicts line"
    EvictOn & !Busy(l) & !recall_on & dir[l].state != D_I
  ==>
  begin
    UseLine(l);
    if dir[l].state = D_V then
      DropLine(l);
    else
      StartRecall(l, K_EVICT);
    endif;
  endrule;

  ruleset wr : boolean; coh : boolean do
    rule "DMA issues line request"
      DmaEnable & dma.state = DMA_IDLE & (!Budgeted | dma_budget > 0) &
      (coh | forall b : Agent do
               fenced[b] | (cache[b][l].state = A_I & !req[b][l].valid)
             endforall)
    ==>
    begin
      if Budgeted then dma_budget := dma_budget - 1; endif;
      dma.state := DMA_REQ;
      dma.line  := l;
      dma.write := wr;
      dma.coh   := coh;
    endrule;
  endruleset;

  rule "home accepts DMA request"
    dma.state = DMA_REQ & dma.line = l & !Busy(l) & !recall_on
  ==>
  begin
    dma.state := DMA_WAIT;
    if dir[l].state = D_I then
      Fill(l);
      dir[l].state := D_V;
    endif;
    UseLine(l);
    if dma.coh & dir[l].state != D_V then
      StartRecall(l, K_DMA);
    else
      assert dir[l].state != D_E & dir[l].state != D_M "LLC-coherent DMA on an owned line";
      DmaFinish(l);
    endif;
  endrule;

endruleset;

-- ============================================================================
-- Set recall
-- ============================================================================

-- Every way of the set is unreadable, so no line is evicted first and the
-- whole directory of the set is lost.
rule "home starts set recall"
  SetRecallOn & !recall_done & forall l : Line do !Busy(l) endforall
==>
begin
  recall_on   := true;
  recall_done := true;
  for a : Agent do
    if !fenced[a] then
      recall_wait[a] := true;
      inv_set[a]     := true;
    endif;
  endfor;
endrule;

ruleset a : Agent; l : Line do
  rule "home takes Inv-Set data"
    rspin[a][l].valid & rspin[a][l].op = I_SET_DATA
  ==>
  begin
    assert recall_on & recall_wait[a] "Inv-Set data outside a set recall";
    dir[l].mem := rspin[a][l].data;
    ClearIn(a, l);
  endrule;
endruleset;

ruleset a : Agent do
  rule "home takes Inv-Set ack"
    set_ack[a] &
    forall l : Line do
      !(rspin[a][l].valid & rspin[a][l].op = I_SET_DATA)
    endforall
  ==>
  begin
    assert recall_on & recall_wait[a] "Inv-Set ack outside a set recall";
    recall_wait[a] := false;
    set_ack[a]     := false;
  endrule;
endruleset;

rule "home completes set recall"
  recall_on & forall a : Agent do !recall_wait[a] endforall
==>
begin
  for a : Agent do
    for l : Line do
      if !fenced[a] then
        assert !IsReader(cache[a][l].state) & cache[a][l].state != A_SI_A
          "agent keeps a copy after the set recall";
      endif;
    endfor;
  endfor;
  for l : Line do
    dir[l].state := D_I;
    dir[l].dirty := false;
    undefine dir[l].llc;
    undefine dir[l].owner;
    ClearSharers(l);
  endfor;
  set_loss  := true;
  recall_on := false;
endrule;

rule "software clears the set loss flag"
  LossClearOn & set_loss & !recall_on
==>
begin
  set_loss := false;
endrule;

-- ============================================================================
-- Quiescence
-- ============================================================================

function Quiet() : boolean;
begin
  return dma.state = DMA_IDLE & !sweep_on & !recall_on &
    (forall a : Agent do !release_req[a] endforall) &
    forall l : Line do
      !Busy(l) &
      forall a : Agent do
        fenced[a] |
        (!req[a][l].valid & fwd[a][l].count = 0 & !rsp[a][l].valid &
         !rspin[a][l].valid & !cache[a][l].deferred &
         (cache[a][l].state = A_I | cache[a][l].state = A_S |
          cache[a][l].state = A_E | cache[a][l].state = A_M))
      endforall
    endforall;
end;

-- the verifier runs with stuck detection, so only a quiet state may end
rule "quiet end"
  Quiet()
==>
begin
end;

-- ============================================================================
-- Invariants
-- ============================================================================

invariant "single writer or many readers"
  forall l : Line do
    forall a : Agent do
      (!fenced[a] & IsWriter(cache[a][l].state)) ->
      forall b : Agent do
        b = a | fenced[b] | !IsReader(cache[b][l].state)
      endforall
    endforall
  endforall;

invariant "readers hold the last ordered write"
  forall l : Line do
    forall a : Agent do
      (!fenced[a] & IsReader(cache[a][l].state)) -> Good(cache[a][l].data)
    endforall
  endforall;

-- during a set recall the directory of the set is unreadable
invariant "idle LLC copy without owner is current"
  forall l : Line do
    (!recall_on & (dir[l].state = D_V | dir[l].state = D_S)) -> Good(dir[l].llc)
  endforall;

-- the set loss flag poisons every later fill
invariant "memory is current when the line is absent"
  forall l : Line do
    dir[l].state = D_I -> (Good(dir[l].mem) | set_loss)
  endforall;

-- an unfenced owner holds the line, has it on the way or is giving it up
invariant "recorded owner holds the line"
  !recall_on ->
  forall l : Line do
    forall a : Agent do
      (OwnerIs(l, a) & !fenced[a]) ->
      (cache[a][l].state = A_E | cache[a][l].state = A_M |
       cache[a][l].state = A_EI_A | cache[a][l].state = A_MI_A |
       ((cache[a][l].state = A_IS_D | cache[a][l].state = A_IS_D_I |
         cache[a][l].state = A_IM_D | cache[a][l].state = A_IM_D_I |
         cache[a][l].state = A_SM_D) &
        rsp[a][l].valid))
    endforall
  endforall;

invariant "S has a recorded sharer"
  forall l : Line do
    dir[l].state = D_S -> AnyRecorded(l)
  endforall;

-- ============================================================================
-- Progress
-- ============================================================================

liveness "a quiet state is always reachable"
  !LiveOn | Quiet();

-- ============================================================================
-- Release cover points
-- ============================================================================

-- a point that the configuration cannot reach counts as hit
cover "a sweep has a lost copy to handle"
  !ReleaseOn |
  (sweep_on &
   exists l : Line do exists a : Agent do
     !swept[l] & in_sweep[a] & OwnerIs(l, a)
   endexists endexists);

cover "a sweep runs while another agent stays fenced"
  !ReleaseOn | MaxSilent < 2 |
  (sweep_on & exists a : Agent do fenced[a] & !in_sweep[a] endexists);

cover "two agents released in one sweep"
  !ReleaseOn | MaxSilent < 2 |
  (sweep_on &
   exists a : Agent do exists b : Agent do
     a != b & in_sweep[a] & in_sweep[b]
   endexists endexists);

cover "a GetM granted before a set recall ends in IM_D_I"
  !SetRecallOn |
  exists a : Agent do exists l : Line do
    !fenced[a] & cache[a][l].state = A_IM_D_I & rsp[a][l].valid
  endexists endexists;

cover "Inv-Set data returns an M copy"
  !SetRecallOn |
  exists a : Agent do exists l : Line do
    rspin[a][l].valid & rspin[a][l].op = I_SET_DATA
  endexists endexists;
