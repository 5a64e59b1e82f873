-- L1D snoop port, AXI fill and write-back channels, two cores on one L2 directory

const
  NumCores: 2;
  NumLines: 2;
  X: 0;
  Y: 1;
  EvictBudget: 1;
  ExternalBudget: 1;
  DqDepth: 2;
  SqDepth: 1;
  HoldMax: 2;
  FailBound: 2;
  WasteBound: 3;
  MaxValue: 2;

  -- Each fix below can be cleared to replay its counterexample
  FixDrainHold: true;
  FixFillGuard: true;
  FixRefillHold: true;
  FixNoDataAck: true;
  FixSpecWaiter: true;
  FixReserveHold: true;
  FixHoldLimit: true;
  L2HoldsSnoops: true;

type
  Core: 0..NumCores-1;
  Line: 0..NumLines-1;
  Owner: 0..NumCores;
  Value: 0..MaxValue;
  LineState: enum {Invalid, Clean, Dirty};
  FillState: enum {NoFill, Held, Sent, Beat, Full};
  DrainState: enum {DrainIdle, DrainRead};
  WriteState: enum {WbFree, WbWrite, WbResp};
  LoopState: enum {LoopOff, LoopLr, LoopLoad, LoopSc};
  SnoopState: enum {SnoopIdle, SnoopBusy};
  DirState: enum {DirIdle, DirSnoop, DirAck, DirBeat1, DirBeat2};
  Op: enum {OpNone, OpLoad, OpStore, OpLoop, OpLoopLoad};
  Program: enum {LoadXY, LoadYX, UpdateX, LoopX, LoopXLoadY, LoopYLoadX};

  CacheLine: record
    state: LineState;
    data: Value;
    guard: boolean;
    fill: FillState;
    fill_data: Value;
  end;

  CoreState: record
    line: array [Line] of CacheLine;
    dq: array [0..DqDepth-1] of Line;
    dq_count: 0..DqDepth;
    sq: array [0..SqDepth-1] of Line;
    sq_count: 0..SqDepth;
    drain: DrainState;
    drain_data: Value;
    wb: WriteState;
    wb_line: Line;
    wb_data: Value;
    loop: LoopState;
    constrained: boolean;
    loop_line: Line;
    load_line: Line;
    reserved: boolean;
    hold: 0..HoldMax;
    snoop: SnoopState;
    snoop_line: Line;
    acked: boolean;
    program: Program;
    step: 0..3;
    evicts: 0..EvictBudget;
    fails: 0..FailBound;
    wasted: 0..WasteBound;
  end;

  DirLine: record
    state: DirState;
    owner: Owner;
    requester: Core;
    external: boolean;
    memory: Value;
  end;

var
  cpu: array [Core] of CoreState;
  dir: array [Line] of DirLine;
  read_request: array [Core] of array [Line] of boolean;
  externals: 0..ExternalBudget;
  stores_done: array [Line] of Value;

-- helpers

function program_op(p: Program; s: 0..2): Op;
begin
  switch p
  case LoadXY, LoadYX: return (s < 2 ? OpLoad : OpNone);
  case UpdateX: return (s = 1 ? OpStore : OpLoad);
  case LoopX: return (s = 0 ? OpLoop : OpNone);
  case LoopXLoadY, LoopYLoadX: return (s = 0 ? OpLoopLoad : OpNone);
  end;
end;

function program_line(p: Program; s: 0..2): Line;
begin
  switch p
  case LoadXY: return (s = 0 ? X : Y);
  case LoadYX, LoopYLoadX: return (s = 0 ? Y : X);
  else return X;
  end;
end;

function nonspec_waiter(c: Core; l: Line): boolean;
begin
  return (cpu[c].dq_count > 0 & cpu[c].dq[0] = l)
       | (cpu[c].sq_count > 0 & cpu[c].sq[0] = l)
       | ((cpu[c].loop = LoopLr | cpu[c].loop = LoopSc) & cpu[c].loop_line = l)
       | (cpu[c].loop = LoopLoad & cpu[c].load_line = l);
end;

function any_waiter(c: Core; l: Line): boolean;
begin
  if nonspec_waiter(c, l) then return true; end;
  for i: 0..DqDepth-1 do
    if i < cpu[c].dq_count & cpu[c].dq[i] = l then return true; end;
  end;
  return false;
end;

function guarded_waiter(c: Core; l: Line): boolean;
begin
  if !FixFillGuard then return false; end;
  if FixSpecWaiter then return nonspec_waiter(c, l); end;
  return any_waiter(c, l);
end;

procedure performed(c: Core; l: Line);
begin
  cpu[c].line[l].guard := false;
  cpu[c].wasted := 0;
end;

procedure miss(c: Core; l: Line);
begin
  if cpu[c].line[l].state = Invalid & cpu[c].line[l].fill = NoFill then
    cpu[c].line[l].fill := Held;
  end;
end;

procedure invalidate(c: Core; l: Line);
begin
  cpu[c].line[l].state := Invalid;
  undefine cpu[c].line[l].data;
  cpu[c].line[l].guard := false;
  if cpu[c].reserved & cpu[c].loop_line = l then
    cpu[c].reserved := false;
    cpu[c].hold := 0;
  end;
end;

procedure pop_dq(c: Core);
begin
  for i: 0..DqDepth-1 do
    if i + 1 < cpu[c].dq_count then
      cpu[c].dq[i] := cpu[c].dq[i + 1];
    else
      undefine cpu[c].dq[i];
    end;
  end;
  cpu[c].dq_count := cpu[c].dq_count - 1;
end;

procedure pop_sq(c: Core);
begin
  for i: 0..SqDepth-1 do
    if i + 1 < cpu[c].sq_count then
      cpu[c].sq[i] := cpu[c].sq[i + 1];
    else
      undefine cpu[c].sq[i];
    end;
  end;
  cpu[c].sq_count := cpu[c].sq_count - 1;
end;

procedure write_line(c: Core; l: Line; v: Value);
begin
  assert cpu[c].line[l].state != Invalid "store written into an invalid line";
  assert v = stores_done[l] + 1 "store merged into stale data";
  cpu[c].line[l].data := v;
  cpu[c].line[l].state := Dirty;
  stores_done[l] := v;
  performed(c, l);
end;

function finished(c: Core): boolean;
begin
  return cpu[c].step = 3 | program_op(cpu[c].program, cpu[c].step) = OpNone;
end;

function program_stores(p: Program): 0..1;
begin
  return (p = LoadXY | p = LoadYX ? 0 : 1);
end;

function idle_core(c: Core): boolean;
begin
  return cpu[c].dq_count = 0 & cpu[c].sq_count = 0 & cpu[c].loop = LoopOff;
end;

ruleset first: Program; second: Program do
startstate
begin
  for c: Core do
    undefine cpu[c];
    for l: Line do
      cpu[c].line[l].state := Invalid;
      cpu[c].line[l].guard := false;
      cpu[c].line[l].fill := NoFill;
      read_request[c][l] := false;
    end;
    cpu[c].dq_count := 0;
    cpu[c].sq_count := 0;
    cpu[c].drain := DrainIdle;
    cpu[c].wb := WbFree;
    cpu[c].loop := LoopOff;
    cpu[c].reserved := false;
    cpu[c].hold := 0;
    cpu[c].snoop := SnoopIdle;
    cpu[c].acked := false;
    cpu[c].program := (c = 0 ? first : second);
    cpu[c].step := 0;
    cpu[c].evicts := EvictBudget;
    cpu[c].fails := 0;
    cpu[c].wasted := 0;
  end;
  for l: Line do
    undefine dir[l];
    dir[l].state := DirIdle;
    dir[l].owner := NumCores;
    dir[l].external := false;
    dir[l].memory := 0;
    stores_done[l] := 0;
  end;
  externals := ExternalBudget;
end;
end;

ruleset c: Core do

  -- issue in program order

  rule "issue"
    cpu[c].step < 3 & program_op(cpu[c].program, cpu[c].step) != OpNone
    & cpu[c].loop = LoopOff & cpu[c].dq_count < DqDepth & cpu[c].sq_count < SqDepth
    & (program_op(cpu[c].program, cpu[c].step) = OpLoad | idle_core(c))
  ==>
  var l: Line;
  begin
    l := program_line(cpu[c].program, cpu[c].step);
    switch program_op(cpu[c].program, cpu[c].step)
    case OpLoad:
      if cpu[c].dq_count = 0 & cpu[c].line[l].state != Invalid then
        assert cpu[c].line[l].data = stores_done[l] "load hit returned stale data";
        performed(c, l);
      else
        cpu[c].dq[cpu[c].dq_count] := l;
        cpu[c].dq_count := cpu[c].dq_count + 1;
        miss(c, l);
      end;
    case OpStore:
      cpu[c].sq[cpu[c].sq_count] := l;
      cpu[c].sq_count := cpu[c].sq_count + 1;
    case OpLoop, OpLoopLoad:
      cpu[c].loop := LoopLr;
      cpu[c].loop_line := l;
      cpu[c].constrained := program_op(cpu[c].program, cpu[c].step) = OpLoop;
      if !cpu[c].constrained then cpu[c].load_line := 1 - l; end;
    end;
    cpu[c].step := cpu[c].step + 1;
  end;

  -- replay of the DQ head

  rule "replay head"
    cpu[c].dq_count > 0
  ==>
  begin
    alias l: cpu[c].dq[0] do
      if cpu[c].line[l].state != Invalid then
        assert cpu[c].line[l].data = stores_done[l] "replayed load returned stale data";
        performed(c, l);
        pop_dq(c);
      else
        miss(c, l);
      end;
    end;
  end;

  -- committed store drain, one read-modify-write

  rule "drain read"
    cpu[c].sq_count > 0 & cpu[c].drain = DrainIdle
  ==>
  begin
    alias l: cpu[c].sq[0] do
      if cpu[c].line[l].state != Invalid then
        cpu[c].drain := DrainRead;
        cpu[c].drain_data := cpu[c].line[l].data;
      else
        miss(c, l);
      end;
    end;
  end;

  rule "drain write"
    cpu[c].drain = DrainRead
  ==>
  begin
    write_line(c, cpu[c].sq[0], cpu[c].drain_data + 1);
    cpu[c].drain := DrainIdle;
    undefine cpu[c].drain_data;
    pop_sq(c);
  end;

  -- LR/SC

  rule "lr"
    cpu[c].loop = LoopLr
  ==>
  begin
    alias l: cpu[c].loop_line do
      if cpu[c].line[l].state != Invalid then
        assert cpu[c].line[l].data = stores_done[l] "LR returned stale data";
        performed(c, l);
        cpu[c].reserved := true;
        cpu[c].hold := (FixReserveHold ? HoldMax : 0);
        cpu[c].loop := (cpu[c].constrained ? LoopSc : LoopLoad);
      else
        miss(c, l);
      end;
    end;
  end;

  rule "load inside loop"
    cpu[c].loop = LoopLoad
  ==>
  begin
    alias l: cpu[c].load_line do
      if cpu[c].line[l].state != Invalid then
        assert cpu[c].line[l].data = stores_done[l] "load returned stale data";
        performed(c, l);
        cpu[c].loop := LoopSc;
      else
        miss(c, l);
      end;
    end;
  end;

  -- The hold counts only cycles in which the loop is stalled, so a
  -- constrained loop always reaches its SC before the hold runs out.
  rule "hold count"
    FixHoldLimit & cpu[c].loop = LoopLoad & cpu[c].hold > 0
    & cpu[c].line[cpu[c].load_line].state = Invalid
  ==>
  begin
    cpu[c].hold := cpu[c].hold - 1;
    cover "reservation hold runs out" cpu[c].hold = 0;
  end;

  rule "sc"
    cpu[c].loop = LoopSc
  ==>
  begin
    alias l: cpu[c].loop_line do
      if cpu[c].reserved then
        write_line(c, l, cpu[c].line[l].data + 1);
        cpu[c].reserved := false;
        cpu[c].hold := 0;
        cpu[c].loop := LoopOff;
        cpu[c].fails := 0;
        undefine cpu[c].constrained;
        undefine cpu[c].loop_line;
        undefine cpu[c].load_line;
      else
        if cpu[c].constrained then
          assert cpu[c].fails + 1 < FailBound "constrained LR/SC loop makes no progress";
          cpu[c].fails := cpu[c].fails + 1;
        end;
        cpu[c].loop := LoopLr;
      end;
    end;
  end;

  -- victim eviction

  ruleset l: Line do
    rule "evict"
      cpu[c].evicts > 0 & cpu[c].line[l].state != Invalid
      & !cpu[c].line[l].guard
      & !(cpu[c].reserved & cpu[c].loop_line = l & cpu[c].hold > 0)
      & !(FixDrainHold & cpu[c].drain = DrainRead & cpu[c].sq[0] = l)
      & (cpu[c].line[l].state = Clean | cpu[c].wb = WbFree)
    ==>
    begin
      cpu[c].evicts := cpu[c].evicts - 1;
      if cpu[c].line[l].state = Dirty then
        cpu[c].wb := WbWrite;
        cpu[c].wb_line := l;
        cpu[c].wb_data := cpu[c].line[l].data;
      end;
      invalidate(c, l);
    end;

    -- fill request, held while the line sits in the write-back buffer

    rule "fill request"
      cpu[c].line[l].fill = Held
      & !(FixRefillHold & cpu[c].wb != WbFree & cpu[c].wb_line = l)
    ==>
    begin
      cpu[c].line[l].fill := Sent;
      read_request[c][l] := true;
    end;

    rule "fill allocate"
      cpu[c].line[l].fill = Full
    ==>
    begin
      assert cpu[c].line[l].fill_data = stores_done[l] "fill returned stale data";
      cpu[c].line[l].state := Clean;
      cpu[c].line[l].data := cpu[c].line[l].fill_data;
      cpu[c].line[l].guard := guarded_waiter(c, l);
      cpu[c].line[l].fill := NoFill;
      undefine cpu[c].line[l].fill_data;
    end;
  end;

  -- snoop port

  rule "snoop step"
    cpu[c].snoop = SnoopBusy
  ==>
  var l: Line;
  begin
    l := cpu[c].snoop_line;
    cover "snoop waits for a B response" cpu[c].wb != WbFree & cpu[c].wb_line = l;
    cover "snoop waits for a drain write" FixDrainHold & cpu[c].drain = DrainRead & cpu[c].sq[0] = l
      & !(cpu[c].wb != WbFree & cpu[c].wb_line = l);
    if cpu[c].wb != WbFree & cpu[c].wb_line = l then
      -- wait for the B response
    elsif FixDrainHold & cpu[c].drain = DrainRead & cpu[c].sq[0] = l then
      -- wait for the drain write
    elsif cpu[c].line[l].fill = Held | cpu[c].line[l].fill = Sent then
      if FixNoDataAck then
        cover "snoop acknowledged over a fill with no data" true;
        cpu[c].acked := true;
      end;
    elsif cpu[c].line[l].fill = Beat then
      error "snoop met a fill between its first and last beat";
    elsif cpu[c].line[l].fill = Full then
      if !guarded_waiter(c, l) then
        cover "snoop drops a fill held only by a deferred load" any_waiter(c, l);
        if any_waiter(c, l) then
          assert cpu[c].wasted + 1 < WasteBound "snooped fills make no progress";
          cpu[c].wasted := cpu[c].wasted + 1;
        end;
        cpu[c].line[l].fill := NoFill;
        undefine cpu[c].line[l].fill_data;
        cpu[c].acked := true;
      end;
    elsif cpu[c].line[l].state = Invalid then
      cpu[c].acked := true;
    elsif cpu[c].line[l].guard
          | (cpu[c].reserved & cpu[c].loop_line = l & cpu[c].hold > 0) then
      -- wait for the guarded access or the SC
      cover "snoop waits for a fill's first access" cpu[c].line[l].guard;
      cover "snoop held by a reservation" !cpu[c].line[l].guard;
    elsif cpu[c].line[l].state = Clean then
      invalidate(c, l);
      cpu[c].acked := true;
    elsif cpu[c].wb = WbFree then
      cpu[c].wb := WbWrite;
      cpu[c].wb_line := l;
      cpu[c].wb_data := cpu[c].line[l].data;
      invalidate(c, l);
    end;
    if cpu[c].acked then
      cpu[c].snoop := SnoopIdle;
      undefine cpu[c].snoop_line;
    end;
  end;

  -- L2 side of the snoop, read and write channels

  rule "l2 takes ack"
    cpu[c].acked
  ==>
  var l: Line;
  begin
    cpu[c].acked := false;
    l := 0;
    for i: Line do
      if dir[i].state = DirAck & dir[i].owner = c then l := i; end;
    end;
    assert dir[l].state = DirAck & dir[l].owner = c "acknowledge without a snoop";
    dir[l].owner := NumCores;
    if dir[l].external then
      dir[l].state := DirIdle;
      dir[l].external := false;
    else
      dir[l].state := DirBeat1;
    end;
  end;

  rule "l2 write and B"
    cpu[c].wb = WbWrite
  ==>
  begin
    dir[cpu[c].wb_line].memory := cpu[c].wb_data;
    cpu[c].wb := WbResp;
  end;

  rule "B response"
    cpu[c].wb = WbResp
  ==>
  begin
    cpu[c].wb := WbFree;
    undefine cpu[c].wb_line;
    undefine cpu[c].wb_data;
  end;

  ruleset l: Line do
    rule "l2 accepts read"
      read_request[c][l] & dir[l].state = DirIdle
    ==>
    begin
      read_request[c][l] := false;
      dir[l].requester := c;
      if dir[l].owner = NumCores | dir[l].owner = c then
        dir[l].state := DirBeat1;
      else
        dir[l].state := DirSnoop;
      end;
    end;
  end;
end;

ruleset l: Line do
  rule "l2 sends snoop"
    dir[l].state = DirSnoop & cpu[dir[l].owner].snoop = SnoopIdle
    & !cpu[dir[l].owner].acked
  ==>
  begin
    cpu[dir[l].owner].snoop := SnoopBusy;
    cpu[dir[l].owner].snoop_line := l;
    dir[l].state := DirAck;
  end;

  -- another agent on the L2 takes the line
  rule "l2 external snoop"
    externals > 0 & dir[l].owner != NumCores
    & (dir[l].state = DirIdle | (!L2HoldsSnoops & dir[l].state = DirBeat2))
    & cpu[dir[l].owner].snoop = SnoopIdle & !cpu[dir[l].owner].acked
  ==>
  begin
    externals := externals - 1;
    cpu[dir[l].owner].snoop := SnoopBusy;
    cpu[dir[l].owner].snoop_line := l;
    dir[l].state := DirAck;
    dir[l].external := true;
  end;

  rule "l2 first beat"
    dir[l].state = DirBeat1
  ==>
  begin
    alias f: cpu[dir[l].requester].line[l] do
      assert f.fill = Sent "read data without a request";
      f.fill := Beat;
      f.fill_data := dir[l].memory;
    end;
    dir[l].owner := dir[l].requester;
    dir[l].state := DirBeat2;
  end;

  rule "l2 last beat"
    dir[l].state = DirBeat2
  ==>
  begin
    cpu[dir[l].requester].line[l].fill := Full;
    dir[l].state := DirIdle;
    undefine dir[l].requester;
  end;
end;

rule "done"
  forall c: Core do
    idle_core(c) & finished(c)
    & cpu[c].wb = WbFree & cpu[c].snoop = SnoopIdle & !cpu[c].acked
    & forall l: Line do cpu[c].line[l].fill = NoFill end
  end
  & forall l: Line do dir[l].state = DirIdle end
==>
begin
end;

-- properties

invariant "single writer"
  forall l: Line do
    !(cpu[0].line[l].state != Invalid & cpu[1].line[l].state != Invalid)
  end;

invariant "valid lines hold the latest store"
  forall c: Core do forall l: Line do
    cpu[c].line[l].state != Invalid -> cpu[c].line[l].data = stores_done[l]
  end end;

invariant "directory names the holder"
  forall c: Core do forall l: Line do
    cpu[c].line[l].state != Invalid -> dir[l].owner = c
  end end;

invariant "memory is current when no core holds the line"
  forall l: Line do
    (forall c: Core do
       cpu[c].line[l].state = Invalid & (cpu[c].wb = WbFree | cpu[c].wb_line != l)
     end)
    -> dir[l].memory = stores_done[l]
  end;

invariant "every store written exactly once"
  (forall c: Core do
     idle_core(c) & finished(c)
   end)
  -> stores_done[0] + stores_done[1]
     = program_stores(cpu[0].program) + program_stores(cpu[1].program);

cover "refill waits for a write-back"
  exists c: Core do exists l: Line do
    cpu[c].line[l].fill = Held & cpu[c].wb != WbFree & cpu[c].wb_line = l
  end end;

liveness "work always finishes"
  forall c: Core do
    idle_core(c) & finished(c)
  end;
