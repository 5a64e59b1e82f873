-- Speculation pipeline: checkpoints, deferred queues, replay, commit and fail

const
  NumRegs: 3;
  NumLines: 2;
  Width: 2;
  DqDepth: 3;
  SqDepth: 2;
  ProgramLength: 6;
  FillLatency: 3;
  RecoverBound: FillLatency + 3;
  ValueCount: 4;
  EventBudget: 3;

  -- Each fix below can be cleared to replay its counterexample
  FixCommitInflight: true;
  FixTakeNextState: true;
  FixRestoreNextState: true;
  FixAliasInflight: true;
  FixSnoopInflight: true;
  FixReplayInterlock: true;

type
  Reg: 0..NumRegs-1;
  Line: 0..NumLines-1;
  Value: 0..ValueCount-1;
  Index: 0..ProgramLength;
  Epoch: 0..1;
  Slot: 0..Width-1;
  OpKind: enum {AddI, Load, Store, Branch};
  Program: enum {PairCopy, SyncInflight, StoreAlias, MergeRestore, BranchNoCheckpoint};
  Policy: enum {Exclusive, Simultaneous};
  Event: enum {Quiet, FillA, FillB, Bubble, SnoopA, SnoopB, Interrupt, Poison};
  Mode: enum {NonSpec, Spec};

  RegEntry: record
    value: Value;
    na: boolean;
    tag: Index;
  end;

  Uop: record
    valid: boolean;
    index: Index;
    behind: boolean;
    epoch: Epoch;
    operand: RegEntry;
    cascade: boolean;
    result: Value;
    miss: boolean;
    passed: boolean;
  end;

  RegFile: array [Reg] of RegEntry;

  DqEntry: record
    index: Index;
    operand: RegEntry;
    poisoned: boolean;
  end;

  SqEntry: record
    index: Index;
    known: boolean;
    line: Line;
    data: Value;
    epoch: Epoch;
    committed: boolean;
  end;

var
  program: Program;
  policy: Policy;
  mode: Mode;
  fetch: Index;
  retired: Index;
  wrf: RegFile;
  cpf: RegFile;
  arf: array [Reg] of Value;
  brf: array [Reg] of Value;
  second: boolean;
  second_start: Index;
  second_branch: Index;
  dq: array [Epoch] of array [0..DqDepth-1] of DqEntry;
  dq_count: array [Epoch] of 0..DqDepth;
  sq: array [0..SqDepth-1] of SqEntry;
  sq_count: 0..SqDepth;
  x1: array [Slot] of Uop;
  x2: array [Slot] of Uop;
  replaying: boolean;
  present: array [Line] of boolean;
  fresh: array [Line] of boolean;
  fill: array [Line] of 0..FillLatency;
  memory: array [Line] of Value;
  spec_read: array [Line] of array [Epoch] of boolean;
  alias_bit: array [Line] of array [Epoch] of boolean;
  blocked: Index;
  oldest: Index;
  recover: 0..RecoverBound;
  events: 0..EventBudget;
  failed: boolean;
  ref_pc: Index;
  ref_regs: array [Reg] of Value;
  ref_memory: array [Line] of Value;

-- program tables (X and Y are lines 0 and 1; X holds 1 and Y holds 2 at reset)

function program_end(p: Program): Index;
begin
  switch p
  case PairCopy, SyncInflight: return 4;
  case StoreAlias: return 6;
  else return 5;
  end;
end;

function op_kind(p: Program; i: Index): OpKind;
begin
  switch p
  case PairCopy: return (i = 1 | i = 3 ? Load : AddI);
  case SyncInflight: return (i = 1 ? Store : (i = 3 ? AddI : Load));
  case StoreAlias: return (i = 0 | i = 4 ? Load : (i = 1 ? Store : AddI));
  case MergeRestore: return (i < 2 ? Load : (i = 2 ? Branch : AddI));
  case BranchNoCheckpoint: return (i = 0 ? Load : (i = 3 ? Branch : AddI));
  end;
end;

function op_dest(p: Program; i: Index): Reg;
begin
  switch p
  case PairCopy: return (i = 0 | i = 3 ? 0 : i);
  case SyncInflight: return (i = 0 ? 1 : (i = 3 ? 2 : 0));
  case StoreAlias: return (i = 0 ? 1 : (i >= 4 ? 2 : 0));
  case MergeRestore: return (i = 0 ? 1 : (i = 1 ? 2 : 0));
  case BranchNoCheckpoint: return (i = 0 ? 1 : (i = 1 ? 2 : 0));
  end;
end;

function op_source(p: Program; i: Index): Reg;
begin
  switch p
  case PairCopy: return (i = 2 ? 1 : 0);
  case SyncInflight: return (i = 3 ? 1 : 0);
  case StoreAlias: return (i = 1 ? 1 : (i = 5 ? 2 : 0));
  case MergeRestore: return (i = 3 ? 2 : (i = 4 ? 0 : 1));
  case BranchNoCheckpoint: return (i = 4 ? 0 : 1);
  end;
end;

function op_line(p: Program; i: Index): Line;
begin
  return (i = 0 ? 0 : 1);
end;

function warm(p: Program; l: Line): boolean;
begin
  return l = 1 & (p = SyncInflight | p = StoreAlias);
end;

function taken(v: Value): boolean;
begin
  return v % 2 = 1;
end;

-- reference: sequential execution up to a boundary

procedure reference_run(boundary: Index);
var v: Value;
begin
  while ref_pc < boundary do
    v := ref_regs[op_source(program, ref_pc)];
    switch op_kind(program, ref_pc)
    case AddI:
      ref_regs[op_dest(program, ref_pc)] := (v + 1) % ValueCount;
      ref_pc := ref_pc + 1;
    case Load:
      ref_regs[op_dest(program, ref_pc)] := ref_memory[op_line(program, ref_pc)];
      ref_pc := ref_pc + 1;
    case Store:
      ref_memory[v % NumLines] := v;
      ref_pc := ref_pc + 1;
    case Branch:
      ref_pc := (taken(v) ? (ref_pc + 2 > program_end(program) ? program_end(program) : ref_pc + 2) : ref_pc + 1);
    end;
  end;
end;

-- helpers

function pending(t: Index): boolean;
begin
  for e: Epoch do
    for i: 0..DqDepth-1 do
      if i < dq_count[e] & dq[e][i].index = t then return true; end;
    end;
  end;
  for s: Slot do
    if x1[s].valid & x1[s].behind & x1[s].index = t then return true; end;
    if x2[s].valid & x2[s].behind & x2[s].index = t then return true; end;
  end;
  return false;
end;

function current_epoch(): Epoch;
begin
  return (second ? 1 : 0);
end;

function committed_view(l: Line): Value;
var v: Value;
begin
  v := memory[l];
  for i: 0..SqDepth-1 do
    if i < sq_count & sq[i].committed & sq[i].line = l then v := sq[i].data; end;
  end;
  return v;
end;

procedure clear_uop(var u: Uop);
begin
  undefine u;
  u.valid := false;
end;

procedure flush(keep_epoch0_replay: boolean);
begin
  for s: Slot do
    if !(keep_epoch0_replay & x1[s].valid & x1[s].behind & x1[s].epoch = 0) then
      clear_uop(x1[s]);
    end;
    if !(keep_epoch0_replay & x2[s].valid & x2[s].behind & x2[s].epoch = 0) then
      clear_uop(x2[s]);
    end;
  end;
end;

procedure release_sq(e: Epoch);
var n: 0..SqDepth;
begin
  n := 0;
  for i: 0..SqDepth-1 do
    if i < sq_count & (sq[i].committed | sq[i].epoch < e) then n := i + 1; end;
  end;
  for i: 0..SqDepth-1 do
    if i >= n then undefine sq[i]; end;
  end;
  sq_count := n;
end;

-- fail epoch e and every younger one
procedure fail(e: Epoch; restart: Index; cause: Index; var cpf_start: RegFile);
begin
  if e = 0 then
    for r: Reg do
      wrf[r].value := arf[r];
      wrf[r].na := false;
      undefine wrf[r].tag;
    end;
    blocked := cause;
    oldest := ref_pc;
    recover := 0;
    mode := NonSpec;
    replaying := false;
  else
    if FixRestoreNextState then wrf := cpf; else wrf := cpf_start; end;
  end;
  for f: Epoch do
    if f >= e then
      dq_count[f] := 0;
      undefine dq[f];
      for l: Line do
        spec_read[l][f] := false;
        alias_bit[l][f] := false;
      end;
    end;
  end;
  release_sq(e);
  second := false;
  undefine second_start;
  undefine second_branch;
  undefine cpf;
  flush(e = 1);
  fetch := restart;
  retired := restart;
  failed := true;
end;

procedure take_second(start: Index; branch: Index; var wrf_start: RegFile);
begin
  second := true;
  second_start := start;
  second_branch := branch;
  for r: Reg do
    if FixTakeNextState then cpf[r] := wrf[r]; else cpf[r] := wrf_start[r]; end;
  end;
end;

-- load data read in E2, with store-queue forwarding
procedure load_read(var u: Uop);
var l: Line;
begin
  l := op_line(program, u.index);
  fresh[l] := false;
  u.passed := false;
  u.miss := !present[l];
  u.result := memory[l];
  for i: 0..SqDepth-1 do
    if i < sq_count & sq[i].index < u.index then
      if sq[i].known then
        if sq[i].line = l then
          u.result := sq[i].data;
          u.miss := false;
          u.passed := false;
        end;
      else
        u.passed := true;
      end;
    end;
  end;
  if u.behind then
    spec_read[l][u.epoch] := true;
  end;
end;

-- one W slot
procedure retire_slot(s: Slot; event: Event; var wrf_start: RegFile;
                      var cpf_start: RegFile; var stall: boolean);
var u: Uop; i: Index; k: OpKind; d: Reg; v: Value; e: Epoch; defer: boolean; l: Line;
begin
  u := x2[s];
  i := u.index;
  k := op_kind(program, i);
  d := op_dest(program, i);
  if u.cascade then
    u.operand := wrf[op_source(program, i)];
  end;
  v := (u.operand.na ? 0 : u.operand.value);

  if u.behind then
    -- replay
    if u.operand.na then v := brf[op_source(program, i)]; end;
    switch k
    case AddI: v := (v + 1) % ValueCount;
    case Load: v := u.result;
    case Store:
      l := v % NumLines;
      for j: 0..SqDepth-1 do
        if j < sq_count & sq[j].index = i then
          sq[j].known := true;
          sq[j].line := l;
          sq[j].data := v;
        end;
      end;
      for f: Epoch do
        if f >= u.epoch & alias_bit[l][f] then
          cover "fail: deferred store alias" true;
          fail(u.epoch, (u.epoch = 0 ? ref_pc : second_start), (u.epoch = 0 ? i : ProgramLength), cpf_start);
          return;
        end;
      end;
      if FixAliasInflight then
        for t: Slot do
          if (x1[t].valid & !x1[t].behind & op_kind(program, x1[t].index) = Load & op_line(program, x1[t].index) = l)
             | (x2[t].valid & !x2[t].behind & op_kind(program, x2[t].index) = Load & op_line(program, x2[t].index) = l) then
            cover "fail: store alias with a load in flight" true;
            fail(u.epoch, (u.epoch = 0 ? ref_pc : second_start), (u.epoch = 0 ? i : ProgramLength), cpf_start);
            return;
          end;
        end;
      end;
    case Branch:
      if taken(v) then
        cover "fail: deferred branch, checkpoint after it" second & second_branch = i;
        cover "fail: deferred branch, no checkpoint after it" !(second & second_branch = i);
        if second & second_branch = i then
          fail(1, (i + 2 > program_end(program) ? program_end(program) : i + 2), ProgramLength, cpf_start);
        else
          fail(0, ref_pc, i, cpf_start);
        end;
        return;
      end;
    end;
    if k = AddI | k = Load then
      brf[d] := v;
      if wrf[d].na & wrf[d].tag = i then
        wrf[d].value := v;
        wrf[d].na := false;
        undefine wrf[d].tag;
      end;
      if second & cpf[d].na & cpf[d].tag = i then
        cpf[d].value := v;
        cpf[d].na := false;
        undefine cpf[d].tag;
      end;
    end;
    return;
  end;

  -- ahead thread
  if k = Load & u.miss & present[op_line(program, i)] & !u.operand.na then
    load_read(u);
  end;
  defer := u.operand.na | (k = Load & u.miss)
           | (k = Load & event = Poison & mode = Spec);
  if u.operand.na & mode = NonSpec then
    error "NA operand outside speculation";
  end;
  if defer & mode = NonSpec & blocked != ProgramLength then
    -- speculation stays off until the failing instruction retires
    if fill[op_line(program, i)] = 0 then fill[op_line(program, i)] := FillLatency; end;
    stall := true;
    return;
  end;
  if defer & mode = Spec & dq_count[current_epoch()] = DqDepth then
    stall := true;
    return;
  end;

  -- checkpoint take
  if defer & mode = NonSpec then
    reference_run(i);
    for r: Reg do
      arf[r] := (FixTakeNextState ? wrf[r].value : wrf_start[r].value);
      brf[r] := arf[r];
    end;
    mode := Spec;
  end;
  e := (mode = Spec ? current_epoch() : 0);

  if defer then
    dq[e][dq_count[e]].index := i;
    dq[e][dq_count[e]].operand := u.operand;
    dq[e][dq_count[e]].poisoned := !u.operand.na & !(k = Load & u.miss);
    dq_count[e] := dq_count[e] + 1;
    if k = AddI | k = Load then
      wrf[d].na := true;
      wrf[d].tag := i;
      undefine wrf[d].value;
    end;
    if k = Load & fill[op_line(program, i)] = 0 & !present[op_line(program, i)] then
      fill[op_line(program, i)] := FillLatency;
    end;
  else
    switch k
    case AddI: wrf[d].value := (v + 1) % ValueCount;
    case Load:
      wrf[d].value := u.result;
      if mode = Spec then
        spec_read[op_line(program, i)][e] := true;
        if u.passed then alias_bit[op_line(program, i)][e] := true; end;
      end;
    else
    end;
    if k = AddI | k = Load then
      wrf[d].na := false;
      undefine wrf[d].tag;
    end;
  end;
  if k = Store then
    sq[sq_count].index := i;
    sq[sq_count].known := !defer;
    if !defer then
      sq[sq_count].line := v % NumLines;
      sq[sq_count].data := v;
    end;
    sq[sq_count].epoch := e;
    sq[sq_count].committed := mode = NonSpec;
    sq_count := sq_count + 1;
  end;
  retired := (k = Branch & !defer & taken(v) ? (i + 2 > program_end(program) ? program_end(program) : i + 2) : i + 1);
  if mode = NonSpec then
    if blocked = i then blocked := ProgramLength; end;
    if oldest = i then oldest := ProgramLength; recover := 0; end;
  end;

  -- second checkpoint after a deferred branch or when the DQ fills
  if defer & mode = Spec & !second
     & (k = Branch | dq_count[e] = DqDepth) & retired < program_end(program) then
    take_second(retired, (k = Branch ? i : ProgramLength), wrf_start);
  end;
end;

-- an in-flight ahead uop that will write r, so its consumer takes the bypass
function writes(u: Uop; r: Reg): boolean;
begin
  return u.valid & !u.behind
         & (op_kind(program, u.index) = AddI | op_kind(program, u.index) = Load)
         & op_dest(program, u.index) = r;
end;

-- issue a uop into E1
procedure issue(s: Slot; i: Index; from_dq: boolean; var entry: DqEntry);
begin
  x1[s].valid := true;
  x1[s].index := i;
  x1[s].behind := from_dq;
  x1[s].cascade := false;
  x1[s].miss := false;
  x1[s].passed := false;
  if from_dq then
    x1[s].epoch := 0;
    x1[s].operand := entry.operand;
  else
    if op_kind(program, i) = Load then
      x1[s].operand.na := false;
      x1[s].operand.value := 0;
    else
      x1[s].operand := wrf[op_source(program, i)];
      x1[s].cascade := (s = 1 & writes(x1[0], op_source(program, i)))
                       | exists t: Slot do writes(x2[t], op_source(program, i)) end;
    end;
  end;
  if op_kind(program, i) = Load then
    load_read(x1[s]);
  end;
end;

function head_ready(n: 0..DqDepth-1): boolean;
begin
  if n >= dq_count[0] then return false; end;
  if FixReplayInterlock & op_kind(program, dq[0][n].index) = Load
     & exists t: Slot do
         x2[t].valid & x2[t].behind & op_kind(program, x2[t].index) = Store
       end then
    return false;
  end;
  if dq[0][n].operand.na & pending(dq[0][n].operand.tag) then return false; end;
  if op_kind(program, dq[0][n].index) = Load & !present[op_line(program, dq[0][n].index)] then
    return false;
  end;
  return true;
end;

function fits_pair(a: Index; b: Index): boolean;
begin
  return !(op_kind(program, a) = Load | op_kind(program, a) = Store)
           | !(op_kind(program, b) = Load | op_kind(program, b) = Store);
end;

ruleset p: Program; q: Policy do
startstate
begin
  undefine wrf;
  undefine cpf;
  undefine dq;
  undefine sq;
  program := p;
  policy := q;
  mode := NonSpec;
  fetch := 0;
  retired := 0;
  for r: Reg do
    wrf[r].value := 0;
    wrf[r].na := false;
    arf[r] := 0;
    brf[r] := 0;
    ref_regs[r] := 0;
  end;
  second := false;
  for e: Epoch do dq_count[e] := 0; end;
  sq_count := 0;
  for s: Slot do
    clear_uop(x1[s]);
    clear_uop(x2[s]);
  end;
  replaying := false;
  for l: Line do
    present[l] := warm(p, l);
    fresh[l] := false;
    fill[l] := 0;
    memory[l] := l + 1;
    ref_memory[l] := l + 1;
    for e: Epoch do
      spec_read[l][e] := false;
      alias_bit[l][e] := false;
    end;
  end;
  blocked := ProgramLength;
  oldest := ProgramLength;
  recover := 0;
  events := EventBudget;
  failed := false;
  ref_pc := 0;
end;
end;

ruleset event: Event do
  rule "cycle"
    (event = Bubble ? mode = Spec : (event = Quiet | event = FillA | event = FillB | events > 0))
    -- a snoop waits for a new fill to serve its first access
    & !(event = SnoopA & fresh[0]) & !(event = SnoopB & fresh[1])
    & !(ref_pc = program_end(program) & sq_count = 0 & !x1[0].valid & !x2[0].valid)
  ==>
  var wrf_start: RegFile;
      cpf_start: array [Reg] of RegEntry;
      stall: boolean;
      l: Line;
      n: 0..Width;
      none: DqEntry;
  begin
    wrf_start := wrf;
    if second then cpf_start := cpf; else undefine cpf_start; end;
    undefine none;
    stall := false;
    failed := false;
    if event = SnoopA | event = SnoopB | event = Interrupt | event = Poison then
      events := events - 1;
    end;

    -- environment
    switch event
    case FillA, FillB:
      l := (event = FillA ? 0 : 1);
      if fill[l] > 0 then fill[l] := 0; present[l] := true; fresh[l] := true; end;
    case SnoopA, SnoopB:
      -- another agent takes the line and writes it
      l := (event = SnoopA ? 0 : 1);
      present[l] := false;
      memory[l] := (memory[l] + 1) % ValueCount;
      if committed_view(l) = memory[l] then ref_memory[l] := memory[l]; end;
      if mode = Spec & (spec_read[l][0] | spec_read[l][1]) then
        cover "fail: snoop to a speculatively read line" true;
        fail((spec_read[l][0] ? 0 : 1), (spec_read[l][0] ? ref_pc : second_start), ref_pc, cpf_start);
      else
        -- a load between its data read and W has not set its bit yet
        for s: Slot do
          if !failed & ((x1[s].valid & op_kind(program, x1[s].index) = Load & op_line(program, x1[s].index) = l)
             | (x2[s].valid & op_kind(program, x2[s].index) = Load & op_line(program, x2[s].index) = l)) then
            if mode = Spec then
              if FixSnoopInflight then
                cover "fail: snoop to a line read by a load in flight" true;
                fail(0, ref_pc, ref_pc, cpf_start);
              end;
            else
              -- the reference executes loads at W, so the model squashes here
              flush(false);
              fetch := retired;
              recover := 0;
            end;
          end;
        end;
      end;
    case Interrupt:
      cover "fail: interrupt" mode = Spec;
      if mode = Spec then fail(0, ref_pc, ref_pc, cpf_start); end;
    else
    end;

    -- W
    if !failed then
      for s: Slot do
        if !failed & !stall & x2[s].valid then
          retire_slot(s, event, wrf_start, cpf_start, stall);
          if !failed & !stall then clear_uop(x2[s]); end;
        end;
      end;
    end;
    if mode = NonSpec then reference_run(retired); end;

    -- commit of the oldest epoch
    if mode = Spec & dq_count[0] = 0
       & !exists s: Slot do
            (x1[s].valid & x1[s].behind) | (x2[s].valid & x2[s].behind)
            | (FixCommitInflight & !second & x1[s].valid & !x1[s].behind & x1[s].operand.na)
            | (FixCommitInflight & !second & x2[s].valid & !x2[s].behind & x2[s].operand.na)
          end then
      for i: 0..SqDepth-1 do
        if i < sq_count & sq[i].epoch = 0 then sq[i].committed := true; end;
      end;
      cover "commit with a younger epoch" second;
      cover "thread sync" !second;
      if second then
        for r: Reg do
          assert !cpf[r].na "checkpoint copy still NA at commit";
          arf[r] := cpf[r].value;
        end;
        reference_run(second_start);
        dq[0] := dq[1];
        dq_count[0] := dq_count[1];
        dq_count[1] := 0;
        undefine dq[1];
        for i: 0..SqDepth-1 do
          if i < sq_count & sq[i].epoch = 1 then sq[i].epoch := 0; end;
        end;
        for ll: Line do
          spec_read[ll][0] := spec_read[ll][1];
          alias_bit[ll][0] := alias_bit[ll][1];
          spec_read[ll][1] := false;
          alias_bit[ll][1] := false;
        end;
        second := false;
        undefine second_start;
        undefine second_branch;
        undefine cpf;
      else
        mode := NonSpec;
        replaying := false;
        for ll: Line do
          spec_read[ll][0] := false;
          alias_bit[ll][0] := false;
        end;
        reference_run(retired);
      end;
    end;

    -- drain one committed store
    if sq_count > 0 & sq[0].committed then
      assert sq[0].known "committed store without an address";
      memory[sq[0].line] := sq[0].data;
      for i: 0..SqDepth-1 do
        if i + 1 < sq_count then sq[i] := sq[i + 1]; else undefine sq[i]; end;
      end;
      sq_count := sq_count - 1;
    end;

    -- advance and issue
    if !stall then
      x2 := x1;
      for s: Slot do clear_uop(x1[s]); end;
      n := 0;
      if !failed & mode = Spec & head_ready(0) then
        if dq[0][0].poisoned then
          cover "fail: poisoned entry" true;
          fail(0, ref_pc, dq[0][0].index, cpf_start);
        else
          -- behind thread: up to two ready entries, the second independent of the first
          issue(0, dq[0][0].index, true, dq[0][0]);
          n := 1;
          if head_ready(1) & !dq[0][1].poisoned
             & !(dq[0][1].operand.na & dq[0][1].operand.tag = dq[0][0].index)
             & fits_pair(dq[0][0].index, dq[0][1].index) then
            issue(1, dq[0][1].index, true, dq[0][1]);
            n := 2;
          end;
          for j: 0..DqDepth-1 do
            if j + n < dq_count[0] then dq[0][j] := dq[0][j + n]; else undefine dq[0][j]; end;
          end;
          dq_count[0] := dq_count[0] - n;
          replaying := true;
        end;
      elsif !failed & !(policy = Exclusive & replaying) & event != Bubble then
        -- a fetch bubble (I-cache miss, redirect) starves the ahead thread
        -- ahead thread
        while n < Width & fetch < program_end(program)
              & (n = 0 | fits_pair(x1[0].index, fetch))
              & (op_kind(program, fetch) != Store | sq_count + n < SqDepth)
              & !(op_kind(program, fetch) = Load
                  & exists t: Slot do
                      x2[t].valid & !x2[t].behind & op_kind(program, x2[t].index) = Store
                    end)
              & !(op_kind(program, fetch) = Branch
                  & ((n = 1 & writes(x1[0], op_source(program, fetch)))
                     | exists t: Slot do writes(x2[t], op_source(program, fetch)) end)) do
          issue(n, fetch, false, none);
          if op_kind(program, fetch) = Branch & !x1[n].operand.na & !x1[n].cascade
             & taken(x1[n].operand.value) then
            fetch := (fetch + 2 > program_end(program) ? program_end(program) : fetch + 2);
            n := Width;
          else
            fetch := fetch + 1;
            n := n + 1;
          end;
        end;
      end;
    end;

    -- a replayed load whose line was taken away misses again
    if mode = Spec & dq_count[0] > 0 & op_kind(program, dq[0][0].index) = Load then
      l := op_line(program, dq[0][0].index);
      if !present[l] & fill[l] = 0 then fill[l] := FillLatency; end;
    end;

    -- fills
    for ll: Line do
      if fill[ll] > 0 then
        fill[ll] := fill[ll] - 1;
        if fill[ll] = 0 then present[ll] := true; fresh[ll] := true; end;
      end;
    end;

    if oldest != ProgramLength then
      assert recover < RecoverBound "oldest instruction not retired within the bound after a fail";
      recover := recover + 1;
    end;
  end;
end;

rule "done"
  ref_pc = program_end(program) & sq_count = 0 & !x1[0].valid & !x2[0].valid
==>
begin
end;

-- properties

invariant "committed registers equal sequential execution"
  forall r: Reg do
    (mode = NonSpec -> !wrf[r].na & wrf[r].value = ref_regs[r])
    & (mode = Spec -> arf[r] = ref_regs[r])
  end;

invariant "committed memory equals sequential execution"
  forall l: Line do committed_view(l) = ref_memory[l] end;

invariant "NA only while the producer waits unreplayed"
  forall r: Reg do
    (wrf[r].na -> pending(wrf[r].tag))
    & (second & cpf[r].na -> pending(cpf[r].tag))
  end;

invariant "no uncommitted store without its epoch"
  forall i: 0..SqDepth-1 do
    i < sq_count & !sq[i].committed -> mode = Spec
  end;

liveness "program completes"
  ref_pc = program_end(program) & sq_count = 0;
