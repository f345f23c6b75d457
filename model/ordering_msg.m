-- ===========================================================================
-- ordering_msg.m    Update ordering, message-level model
-- ===========================================================================

-- ===========================================================================
-- Sizes and rule switches
-- ===========================================================================

const
  LOOKUPS       : 1;
  COMMANDS      : 2;
  CHUNKS        : 2;
  OPS           : 3;
  PREFIXES      : 2;

  -- Setting a switch to false drops that ordering rule, and the model must
  -- then fail. The make fragment checks each of these variants.
  NEXTHOP_WAIT  : true;
  DRAIN_WAIT    : true;
  FRESH_FIRST   : true;
  LIVE_IN_ORDER : true;

  MISS          : 3;

-- ===========================================================================
-- Types
-- ===========================================================================

type
  LookupId  : 0..LOOKUPS-1;
  Slot      : 0..COMMANDS-1;
  ChunkId   : scalarset(CHUNKS);
  Position  : 0..CHUNKS-1;
  OpId      : 0..OPS-1;
  Sequence  : 0..COMMANDS-1;
  Lane      : 0..1;
  NhIndex   : 0..1;
  Adjacency : 0..2;
  Result    : 0..MISS;
  Prefix    : 0..PREFIXES-1;
  FreeCount : 0..CHUNKS;

  RootKind  : enum { ROOT_INHERIT, ROOT_OWN, ROOT_CHILD };
  Target    : enum { T_ROOT, T_ENTRY, T_HEADER, T_NEXTHOP };
  Opcode    : enum { OP_ADD, OP_DELETE, OP_MODIFY, OP_NEXTHOP };
  Status    : enum { ST_OK, ST_EXISTS, ST_NOT_FOUND, ST_NO_SPACE, ST_ECC_ERROR };
  CmdPhase  : enum { PLANNED, COMMITTED };
  ChunkPhase: enum { CH_FREE, CH_USED, CH_DRAIN };
  LookStage : enum { AT_LEVEL2, AT_NEXTHOP };
  LookupMask: array [LookupId] of boolean;

  -- arrays
  RootEntry : record
    kind    : RootKind;
    nh      : NhIndex;
    child   : ChunkId;
  end;

  ChunkEntry: record
    own     : boolean;
    nh      : NhIndex;
  end;

  Header    : record
    valid   : boolean;
    nh      : NhIndex;
  end;

  Chunk     : record
    header  : Header;
    entry   : array [Lane] of ChunkEntry;
  end;

  Image     : record
    root    : RootEntry;
    chunk   : array [ChunkId] of Chunk;
    nexthop : array [NhIndex] of Adjacency;
  end;

  -- reference route table
  Route     : record
    present : boolean;
    nh      : NhIndex;
  end;

  Golden    : record
    short   : Route;
    long    : array [Lane] of Route;
    nexthop : array [NhIndex] of Adjacency;
  end;

  -- write operations and commands
  Operation : record
    target  : Target;
    chunk   : ChunkId;
    lane    : Lane;
    live    : boolean;
    root    : RootEntry;
    entry   : ChunkEntry;
    header  : Header;
    value   : Adjacency;
  end;

  Command   : record
    phase   : CmdPhase;
    seq     : Sequence;
    opcode  : Opcode;
    prefix  : Prefix;
    nh      : NhIndex;
    value   : Adjacency;
    status  : Status;
    op      : array [OpId] of Operation;
    popped  : ChunkId;
    unlinked: ChunkId;
  end;

  -- chunk allocator
  Meta      : record
    phase       : ChunkPhase;
    dirtyEntry  : boolean;
    dirtyHeader : boolean;
    drain       : LookupMask;
  end;

  -- lookup pipeline
  Lookup    : record
    stage   : LookStage;
    lane    : Lane;
    chunk   : ChunkId;
    miss    : boolean;
    index   : NhIndex;
    accept  : array [Result] of boolean;
  end;

-- ===========================================================================
-- State
-- ===========================================================================

var
  mem        : Image;
  golden     : Golden;
  cmd        : array [Slot] of Command;
  count      : 0..COMMANDS;
  meta       : array [ChunkId] of Meta;
  freeList   : array [Position] of ChunkId;
  freeCount  : FreeCount;
  levelDrain : LookupMask;
  lookup     : array [LookupId] of Lookup;

-- ===========================================================================
-- Helpers
-- ===========================================================================

function Busy(s: Slot): boolean;
begin
  return s < count;
end;

function InFlight(l: LookupId): boolean;
begin
  return !isundefined(lookup[l].stage);
end;

function Pending(s: Slot; i: OpId): boolean;
begin
  return Busy(s) & !isundefined(cmd[s].op[i].target);
end;

function SameWord(a: Operation; b: Operation): boolean;
begin
  if a.target != b.target then return false; end;
  switch a.target
  case T_ROOT:             return true;
  case T_ENTRY, T_HEADER:  return a.chunk = b.chunk;
  case T_NEXTHOP:          return a.lane = b.lane;
  end;
  return false;
end;

function LiveOps(s: Slot): 0..OPS;
var n: 0..OPS;
begin
  n := 0;
  for i: OpId do
    if Pending(s, i) then
      if cmd[s].op[i].live then n := n + 1; end;
    end;
  end;
  return n;
end;

function AnyLivePending(): boolean;
begin
  for s: Slot do
    if LiveOps(s) > 0 then return true; end;
  end;
  return false;
end;

function Drained(mask: LookupMask): boolean;
begin
  for l: LookupId do
    if mask[l] then return false; end;
  end;
  return true;
end;

procedure MarkInFlight(var mask: LookupMask);
begin
  for l: LookupId do
    mask[l] := InFlight(l);
  end;
end;

function AllPerformed(s: Slot): boolean;
begin
  for i: OpId do
    if !isundefined(cmd[s].op[i].target) then return false; end;
  end;
  return true;
end;

function Allocated(): 0..CHUNKS;
var n: 0..CHUNKS;
begin
  n := 0;
  for c: ChunkId do
    if meta[c].phase != CH_FREE then n := n + 1; end;
  end;
  return n;
end;

function ChunkClean(c: ChunkId): boolean;
begin
  if mem.chunk[c].header.valid then return false; end;
  for k: Lane do
    if mem.chunk[c].entry[k].own then return false; end;
  end;
  return true;
end;

-- ===========================================================================
-- Reference longest match and the same walk over an image
-- ===========================================================================

function Expected(k: Lane): Result;
begin
  if golden.long[k].present then
    return golden.nexthop[golden.long[k].nh];
  end;
  if golden.short.present then
    return golden.nexthop[golden.short.nh];
  end;
  return MISS;
end;

function Walk(m: Image; k: Lane): Result;
var c: ChunkId;
begin
  switch m.root.kind
  case ROOT_INHERIT:
    return MISS;
  case ROOT_OWN:
    return m.nexthop[m.root.nh];
  case ROOT_CHILD:
    c := m.root.child;
    if m.chunk[c].entry[k].own then
      return m.nexthop[m.chunk[c].entry[k].nh];
    end;
    if m.chunk[c].header.valid then
      return m.nexthop[m.chunk[c].header.nh];
    end;
    return MISS;
  end;
  return MISS;
end;

-- ===========================================================================
-- Planner view with every queued write applied
-- ===========================================================================

procedure Apply(var m: Image; op: Operation);
begin
  switch op.target
  case T_ROOT:    m.root := op.root;
  case T_ENTRY:   m.chunk[op.chunk].entry[op.lane] := op.entry;
  case T_HEADER:  m.chunk[op.chunk].header := op.header;
  case T_NEXTHOP: m.nexthop[op.lane] := op.value;
  end;
end;

function View(): Image;
var m: Image; s: Slot;
begin
  m := mem;
  for s: Slot do
    if s < count then
      for i: OpId do
        if !isundefined(cmd[s].op[i].target) then
          Apply(m, cmd[s].op[i]);
        end;
      end;
    end;
  end;
  return m;
end;

function NexthopSettled(): boolean;
begin
  for s: Slot do
    for i: OpId do
      if Pending(s, i) then
        if cmd[s].op[i].target = T_NEXTHOP then return false; end;
      end;
    end;
  end;
  return true;
end;

-- ===========================================================================
-- Operation builders
-- ===========================================================================

procedure Queue(s: Slot; i: OpId; target: Target; live: boolean);
begin
  cmd[s].op[i].target := target;
  cmd[s].op[i].live   := live;
end;

procedure QueueLeaf(s: Slot; i: OpId; kind: RootKind; nh: NhIndex);
begin
  Queue(s, i, T_ROOT, true);
  cmd[s].op[i].root.kind := kind;
  if kind = ROOT_OWN then cmd[s].op[i].root.nh := nh; end;
end;

procedure QueueLink(s: Slot; i: OpId; child: ChunkId);
begin
  Queue(s, i, T_ROOT, true);
  cmd[s].op[i].root.kind  := ROOT_CHILD;
  cmd[s].op[i].root.child := child;
end;

procedure QueueEntry(s: Slot; i: OpId; c: ChunkId; k: Lane; own: boolean; nh: NhIndex; live: boolean);
begin
  Queue(s, i, T_ENTRY, live);
  cmd[s].op[i].chunk     := c;
  cmd[s].op[i].lane      := k;
  cmd[s].op[i].entry.own := own;
  if own then cmd[s].op[i].entry.nh := nh; end;
end;

procedure QueueHeader(s: Slot; i: OpId; c: ChunkId; valid: boolean; nh: NhIndex; live: boolean);
begin
  Queue(s, i, T_HEADER, live);
  cmd[s].op[i].chunk        := c;
  cmd[s].op[i].header.valid := valid;
  if valid then cmd[s].op[i].header.nh := nh; end;
end;

-- ===========================================================================
-- Planner
-- ===========================================================================

-- Prefix 0 is 0*/1, prefix 1 is 00/2 and prefix 2, when present, is 01/2.
-- Each command gets at most one LIVE operation, so a lookup sees it either
-- wholly or not at all.
procedure Plan(s: Slot; opcode: Opcode; p: Prefix; nh: NhIndex; value: Adjacency);
var v: Image; c: ChunkId; k: Lane; other: Lane;
begin
  v := View();
  alias x: cmd[s] do

  undefine x;
  x.phase  := PLANNED;
  x.seq    := s;
  x.opcode := opcode;
  x.status := ST_OK;
  if opcode = OP_NEXTHOP then
    x.nh    := nh;
    x.value := value;
  else
    x.prefix := p;
    if opcode != OP_DELETE then x.nh := nh; end;
  end;

  -- next-hop write
  if opcode = OP_NEXTHOP then
    Queue(s, 0, T_NEXTHOP, true);
    x.op[0].lane  := nh;
    x.op[0].value := value;

  -- 0*/1 at the root level, or in the chunk header below a pivot
  elsif p = 0 then
    switch v.root.kind
    case ROOT_INHERIT:
      if opcode = OP_ADD then
        QueueLeaf(s, 0, ROOT_OWN, nh);
      else
        x.status := ST_NOT_FOUND;
      end;
    case ROOT_OWN:
      switch opcode
      case OP_ADD:    x.status := ST_EXISTS;
      case OP_DELETE: QueueLeaf(s, 0, ROOT_INHERIT, 0);
      case OP_MODIFY: QueueLeaf(s, 0, ROOT_OWN, nh);
      end;
    case ROOT_CHILD:
      c := v.root.child;
      if v.chunk[c].header.valid then
        switch opcode
        case OP_ADD:    x.status := ST_EXISTS;
        case OP_DELETE: QueueHeader(s, 0, c, false, 0, true);
        case OP_MODIFY: QueueHeader(s, 0, c, true, nh, true);
        end;
      elsif opcode = OP_ADD then
        QueueHeader(s, 0, c, true, nh, true);
      else
        x.status := ST_NOT_FOUND;
      end;
    end;

  -- 00/2 and 01/2 in the level-2 chunk
  else
    k := p - 1;
    other := 1 - k;
    if v.root.kind = ROOT_CHILD then
      c := v.root.child;
      if v.chunk[c].entry[k].own then
        switch opcode
        case OP_ADD:
          x.status := ST_EXISTS;
        case OP_MODIFY:
          QueueEntry(s, 0, c, k, true, nh, true);
        case OP_DELETE:
          if v.chunk[c].entry[other].own then
            QueueEntry(s, 0, c, k, false, 0, true);
          else
            -- collapse to a leaf holding the header route
            if v.chunk[c].header.valid then
              QueueLeaf(s, 0, ROOT_OWN, v.chunk[c].header.nh);
            else
              QueueLeaf(s, 0, ROOT_INHERIT, 0);
            end;
            x.unlinked := c;
          end;
        end;
      elsif opcode = OP_ADD then
        QueueEntry(s, 0, c, k, true, nh, true);
      else
        x.status := ST_NOT_FOUND;
      end;
    elsif opcode != OP_ADD then
      x.status := ST_NOT_FOUND;
    elsif freeCount = 0 then
      x.status := ST_NO_SPACE;
    else
      -- split into a clean chunk
      freeCount := freeCount - 1;
      c := freeList[freeCount];
      undefine freeList[freeCount];
      if meta[c].phase != CH_FREE then error "free list holds a chunk in use"; end;
      if !ChunkClean(c) then error "allocated chunk is not clean"; end;
      meta[c].phase := CH_USED;
      x.popped := c;
      QueueEntry(s, 0, c, k, true, nh, false);
      if v.root.kind = ROOT_OWN then
        QueueHeader(s, 1, c, true, v.root.nh, false);
      end;
      QueueLink(s, 2, c);
    end;
  end;

  -- Only a split can still fail after planning, so every other command
  -- commits at once.
  if x.status != ST_OK then
    x.phase := COMMITTED;
    undefine x.opcode;
    undefine x.prefix;
    undefine x.nh;
    undefine x.value;
  elsif isundefined(x.popped) then
    x.phase := COMMITTED;
  end;

  end;
end;

-- ===========================================================================
-- Reference update at the LIVE write
-- ===========================================================================

procedure SetRoute(var r: Route; present: boolean; nh: NhIndex);
begin
  undefine r;
  r.present := present;
  if present then r.nh := nh; end;
end;

procedure Publish(s: Slot);
var k: Lane;
begin
  alias x: cmd[s] do
  if x.opcode = OP_NEXTHOP then
    golden.nexthop[x.nh] := x.value;
  elsif x.prefix = 0 then
    switch x.opcode
    case OP_ADD:
      if golden.short.present then error "add of a present prefix reached the arrays"; end;
      SetRoute(golden.short, true, x.nh);
    case OP_DELETE:
      if !golden.short.present then error "delete of an absent prefix reached the arrays"; end;
      SetRoute(golden.short, false, 0);
    case OP_MODIFY:
      if !golden.short.present then error "modify of an absent prefix reached the arrays"; end;
      SetRoute(golden.short, true, x.nh);
    end;
  else
    k := x.prefix - 1;
    switch x.opcode
    case OP_ADD:
      if golden.long[k].present then error "add of a present prefix reached the arrays"; end;
      SetRoute(golden.long[k], true, x.nh);
    case OP_DELETE:
      if !golden.long[k].present then error "delete of an absent prefix reached the arrays"; end;
      SetRoute(golden.long[k], false, 0);
    case OP_MODIFY:
      if !golden.long[k].present then error "modify of an absent prefix reached the arrays"; end;
      SetRoute(golden.long[k], true, x.nh);
    end;
  end;

  undefine x.opcode;
  undefine x.prefix;
  undefine x.nh;
  undefine x.value;
  end;

  for l: LookupId do
    if InFlight(l) then
      lookup[l].accept[Expected(lookup[l].lane)] := true;
    end;
  end;
end;

-- ===========================================================================
-- Bank side
-- ===========================================================================

function Eligible(s: Slot; i: OpId): boolean;
var t: Slot;
begin
  if !Pending(s, i) then return false; end;
  if cmd[s].phase != COMMITTED then return false; end;

  alias op: cmd[s].op[i] do

  -- same word in sequence order, and LIVE behind older LIVE
  for t: Slot do
    if t < s then
      for j: OpId do
        if !isundefined(cmd[t].op[j].target) then
          if SameWord(cmd[t].op[j], op) then return false; end;
          if LIVE_IN_ORDER & op.live & cmd[t].op[j].live then return false; end;
        end;
      end;
    end;
  end;

  -- child before parent
  if FRESH_FIRST & op.live then
    for j: OpId do
      if Pending(s, j) then
        if !cmd[s].op[j].live then return false; end;
      end;
    end;
  end;

  -- next-hop writes wait out lookups that read the levels before an earlier
  -- LIVE level write, or such a lookup would pair an old index with a new value
  if NEXTHOP_WAIT & op.live & op.target = T_NEXTHOP then
    if !Drained(levelDrain) then return false; end;
  end;

  end;
  return true;
end;

procedure Perform(s: Slot; i: OpId);
var c: ChunkId;
begin
  alias op: cmd[s].op[i] do

  switch op.target
  case T_ROOT:
    if op.root.kind = ROOT_CHILD then
      if meta[op.root.child].phase != CH_USED then error "link to a chunk not in use"; end;
    end;
    if !isundefined(cmd[s].unlinked) then
      c := cmd[s].unlinked;
      if mem.root.kind != ROOT_CHILD then error "unlink of a leaf"; end;
      if mem.root.child != c then error "unlink of another chunk"; end;
      if meta[c].phase != CH_USED then error "unlink of a chunk not in use"; end;
      meta[c].phase := CH_DRAIN;
      if DRAIN_WAIT then
        MarkInFlight(meta[c].drain);
      else
        for l: LookupId do meta[c].drain[l] := false; end;
      end;
      undefine cmd[s].unlinked;
    end;
  case T_ENTRY:
    if meta[op.chunk].phase != CH_USED then error "entry write to a chunk not in use"; end;
    meta[op.chunk].dirtyEntry := true;
  case T_HEADER:
    if meta[op.chunk].phase != CH_USED then error "header write to a chunk not in use"; end;
    meta[op.chunk].dirtyHeader := true;
  case T_NEXTHOP:
  end;

  Apply(mem, op);

  if op.live then
    if op.target != T_NEXTHOP then
      MarkInFlight(levelDrain);
    end;
    Publish(s);
  end;

  undefine op;
  end;
end;

-- ===========================================================================
-- Initial state
-- ===========================================================================

startstate "reset"
begin
  undefine mem;
  mem.root.kind := ROOT_INHERIT;
  for c: ChunkId do
    mem.chunk[c].header.valid := false;
    for k: Lane do mem.chunk[c].entry[k].own := false; end;
  end;
  for n: NhIndex do mem.nexthop[n] := n; end;

  undefine golden;
  golden.short.present := false;
  for k: Lane do golden.long[k].present := false; end;
  for n: NhIndex do golden.nexthop[n] := n; end;

  undefine cmd;
  count     := 0;

  undefine meta;
  undefine freeList;
  freeCount := 0;
  for c: ChunkId do
    meta[c].phase       := CH_FREE;
    meta[c].dirtyEntry  := false;
    meta[c].dirtyHeader := false;
    freeList[freeCount] := c;
    freeCount           := freeCount + 1;
  end;

  for l: LookupId do levelDrain[l] := false; end;
  undefine lookup;
end;

-- ===========================================================================
-- Command source and planner
-- ===========================================================================

function PlannerFree(): boolean;
begin
  if count = COMMANDS then return false; end;
  for s: Slot do
    if Busy(s) then
      if cmd[s].phase = PLANNED then return false; end;
    end;
  end;
  return true;
end;

procedure Take();
begin
  count := count + 1;
end;

ruleset p: Prefix; nh: NhIndex do
  rule "add route"
    PlannerFree()
  ==>
  begin
    Plan(count, OP_ADD, p, nh, 0);
    Take();
  end;

  rule "modify route"
    PlannerFree()
  ==>
  begin
    Plan(count, OP_MODIFY, p, nh, 0);
    Take();
  end;
end;

ruleset p: Prefix do
  rule "delete route"
    PlannerFree()
  ==>
  begin
    Plan(count, OP_DELETE, p, 0, 0);
    Take();
  end;
end;

-- Only next hop 0 is rewritten, which is the index that a modify moves away
-- from. It never takes adjacency 1, the value of next hop 1, because two next
-- hops with one adjacency hide a wrong version, and the cut keeps the run
-- within five minutes.
ruleset value: Adjacency do
  rule "write next hop"
    PlannerFree() & NexthopSettled() & mem.nexthop[0] != value & value != 1
  ==>
  begin
    Plan(count, OP_NEXTHOP, 0, 0, value);
    Take();
  end;
end;

ruleset s: Slot do
  rule "commit"
    Busy(s) & cmd[s].phase = PLANNED
  ==>
  begin
    cmd[s].phase := COMMITTED;
    undefine cmd[s].popped;
  end;

  -- A late uncorrectable read fails a command after it popped a chunk.
  rule "abort"
    Busy(s) & cmd[s].phase = PLANNED & !isundefined(cmd[s].popped)
  ==>
  var c: ChunkId;
  begin
    c := cmd[s].popped;
    if meta[c].phase != CH_USED then error "abort returns a chunk not in use"; end;
    if !ChunkClean(c) then error "abort returns a written chunk"; end;
    meta[c].phase     := CH_FREE;
    freeList[freeCount] := c;
    freeCount         := freeCount + 1;
    undefine cmd[s].op;
    undefine cmd[s].popped;
    undefine cmd[s].prefix;
    undefine cmd[s].nh;
    cmd[s].status     := ST_ECC_ERROR;
    cmd[s].phase      := COMMITTED;
  end;
end;

-- ===========================================================================
-- Write queues and bank schedulers
-- ===========================================================================

ruleset s: Slot; i: OpId do
  rule "perform operation"
    Eligible(s, i)
  ==>
  begin
    Perform(s, i);
  end;
end;

-- ===========================================================================
-- Sequencer and completion FIFO
-- ===========================================================================

-- Slot 0 holds the oldest command, and sequence numbers are kept relative
-- to the one that software expects next.
rule "post completion"
  count > 0 & cmd[0].phase = COMMITTED & AllPerformed(0)
==>
begin
  if cmd[0].seq != 0 then error "completion out of sequence order"; end;
  for s: Slot do
    if s + 1 < count then
      cmd[s] := cmd[s + 1];
      cmd[s].seq := cmd[s].seq - 1;
    end;
  end;
  undefine cmd[count - 1];
  count := count - 1;
end;

-- ===========================================================================
-- Chunk allocator
-- ===========================================================================

ruleset c: ChunkId do
  -- Cleaning writes only the dirty words and the header, and the chunk
  -- goes back on the free list once they are performed.
  rule "reclaim chunk"
    meta[c].phase = CH_DRAIN & Drained(meta[c].drain)
  ==>
  begin
    undefine meta[c].drain;
    if meta[c].dirtyEntry then
      for k: Lane do
        undefine mem.chunk[c].entry[k];
        mem.chunk[c].entry[k].own := false;
      end;
      meta[c].dirtyEntry := false;
    end;
    if meta[c].dirtyHeader then
      undefine mem.chunk[c].header;
      mem.chunk[c].header.valid := false;
      meta[c].dirtyHeader := false;
    end;
    if !ChunkClean(c) then error "dirty mask missed a written word"; end;
    meta[c].phase := CH_FREE;
    freeList[freeCount] := c;
    freeCount := freeCount + 1;
  end;
end;

-- ===========================================================================
-- Lookup pipeline
-- ===========================================================================

ruleset l: LookupId; k: Lane do
  rule "lookup enters and reads root"
    !InFlight(l)
  ==>
  begin
    alias x: lookup[l] do
    undefine x;
    x.lane := k;
    for r: Result do x.accept[r] := false; end;
    x.accept[Expected(k)] := true;
    x.miss := false;
    switch mem.root.kind
    case ROOT_INHERIT:
      x.miss  := true;
      x.stage := AT_NEXTHOP;
    case ROOT_OWN:
      x.index := mem.root.nh;
      x.stage := AT_NEXTHOP;
    case ROOT_CHILD:
      x.chunk := mem.root.child;
      x.stage := AT_LEVEL2;
    end;
    end;
  end;
end;

ruleset l: LookupId do
  rule "lookup reads level 2"
    InFlight(l) & lookup[l].stage = AT_LEVEL2
  ==>
  var c: ChunkId; k: Lane;
  begin
    alias x: lookup[l] do
    c := x.chunk;
    k := x.lane;
    if mem.chunk[c].entry[k].own then
      x.index := mem.chunk[c].entry[k].nh;
    elsif mem.chunk[c].header.valid then
      x.index := mem.chunk[c].header.nh;
    else
      x.miss := true;
    end;
    undefine x.chunk;
    x.stage := AT_NEXTHOP;
    end;
  end;

  rule "lookup reads next hop and leaves"
    InFlight(l) & lookup[l].stage = AT_NEXTHOP
  ==>
  var r: Result;
  begin
    alias x: lookup[l] do
    if x.miss then
      r := MISS;
    else
      r := mem.nexthop[x.index];
    end;
    if !x.accept[r] then error "lookup result matches no version in its flight window"; end;
    undefine x;
    end;
    levelDrain[l] := false;
    for c: ChunkId do
      if meta[c].phase = CH_DRAIN then meta[c].drain[l] := false; end;
    end;
  end;
end;

-- ===========================================================================
-- Properties
-- ===========================================================================

invariant "free plus allocated equals the pool"
  freeCount + Allocated() = CHUNKS;

invariant "free list holds only free chunks, once each"
  forall i: Position do
    i < freeCount ->
      (meta[freeList[i]].phase = CH_FREE &
       forall j: Position do (j < freeCount & j != i) -> freeList[j] != freeList[i] end)
  end;

invariant "no chunk is reclaimed while a lookup can reach it"
  forall l: LookupId do
    (InFlight(l) & lookup[l].stage = AT_LEVEL2) ->
      (meta[lookup[l].chunk].phase = CH_USED | meta[lookup[l].chunk].phase = CH_DRAIN)
  end;

invariant "linked chunk is in use"
  mem.root.kind = ROOT_CHILD -> meta[mem.root.child].phase = CH_USED;

invariant "arrays resolve to the reference once LIVE writes are performed"
  !AnyLivePending() ->
    forall k: Lane do Walk(mem, k) = Expected(k) end;

liveness "every command completes"
  count = 0;
