-- ===========================================================================
-- ordering_pipe.m    Planner walk front, plan back and bank
-- ===========================================================================

-- ===========================================================================
-- Sizes and rule switches
-- ===========================================================================

const
  IN_FLIGHT          : 3;
  WALKS              : 2;
  WORDS              : 2;
  LATENCY            : 2;

  -- Setting a switch to false drops that rule, and the model must then
  -- fail. The make fragment checks each of these variants.
  READ_WAITS         : true;
  RESTART_ON_WRITE   : true;
  SAME_CYCLE_COMPARE : true;
  PUSH_IN_CHECK      : true;
  BACK_WAITS_OLDER   : true;
  ALONE_WAITS_OLDER  : true;
  SAME_WORD_HOLD     : true;
  RESPONSE_GUARD     : true;

-- ===========================================================================
-- Types
-- ===========================================================================

type
  Slot      : 0..IN_FLIGHT-1;
  SlotOrNone: 0..IN_FLIGHT;
  WalkSlot  : 0..WALKS-1;
  Word      : 0..WORDS-1;
  Lane      : 0..1;
  Bit       : 0..1;
  Data      : array [Lane] of Bit;
  OpIndex   : 0..1;

  -- A set changes lane 0 of word 0 and pushes the new value into lane 0 of
  -- word 1, as a route change pushes into a child header. A walk follows the
  -- pointer in lane 0 of word 0 and sets the lane of word 1 that it names. A
  -- copy rewrites word 1 in full with lane 0 of word 0 placed in one lane, as
  -- a split copies a leaf, and is never walked ahead. Lane 1 of word 0 is
  -- never written, which keeps the state space small.
  Kind      : enum { K_SET, K_WALK, K_COPY };
  Arrival   : enum { NONE, SET_CMD, WALK_CMD, COPY_CMD };
  Steal     : enum { FREE, LOOKUP, SCRUB_W0, SCRUB_W1 };

  -- FRONT: walked ahead by the front, or waiting there for the back
  -- BACK:  walked again by the back, alone
  -- PUSH:  main write queued, push write still to be queued
  -- DONE:  every write queued
  Phase     : enum { FRONT, BACK, PUSH, DONE };
  Port      : enum { IDLE, PASSED, FLIGHT };

  -- A partial write changes one lane by read-modify-write at the bank, and a
  -- full write replaces the whole word.
  Write     : record
    word    : Word;
    full    : boolean;
    lane    : Lane;
    data    : Data;
    busy    : boolean;
    fresh   : boolean;
    late    : boolean;
  end;

  -- planner table entry
  Command   : record
    kind    : Kind;
    value   : Bit;
    phase   : Phase;
    stale   : boolean;
    port    : Port;
    latency : 0..LATENCY;
    pending : Word;
    answer  : Data;
    walk    : WalkSlot;
    read    : array [Word] of Data;
    seen    : array [Word] of boolean;
    op      : array [OpIndex] of Write;
  end;

  -- walk slot of the front, with the response of a discarded walk still on
  -- its way back
  Walker    : record
    owner   : Slot;
    late    : boolean;
    due     : 0..LATENCY;
    answer  : Data;
  end;

  -- read-modify-write in flight
  Modify    : record
    word    : Word;
    scrub   : boolean;
    slot    : Slot;
    index   : OpIndex;
    data    : Data;
    ready   : boolean;
  end;

-- ===========================================================================
-- State
-- ===========================================================================

var
  mem       : array [Word] of Data;
  reference : array [Word] of Data;
  cmd       : array [Slot] of Command;
  count     : 0..IN_FLIGHT;
  rmw       : Modify;
  walker    : array [WalkSlot] of Walker;

-- ===========================================================================
-- Helpers
-- ===========================================================================

function Pending(s: Slot; i: OpIndex): boolean;
begin
  return s < count & !isundefined(cmd[s].op[i].word);
end;

-- An operation is in a write queue once its command has queued it. The push
-- write of a command in PUSH is planned but not yet queued.
function Queued(s: Slot; i: OpIndex): boolean;
begin
  if !Pending(s, i) then return false; end;
  return i = 0 | cmd[s].phase = DONE;
end;

function AnyQueued(s: Slot): boolean;
begin
  return Queued(s, 0) | Queued(s, 1);
end;

-- Word that a command reads next, or WORDS when its reads are done.
function NextRead(s: Slot): 0..WORDS;
begin
  if isundefined(cmd[s].read[0][0]) then return 0; end;
  if cmd[s].kind = K_SET then return WORDS; end;
  if isundefined(cmd[s].read[1][0]) then return 1; end;
  return WORDS;
end;

function ReadsDone(s: Slot): boolean;
begin
  return cmd[s].port = IDLE & NextRead(s) = WORDS;
end;

function WantsRead(s: Slot): boolean;
begin
  if s >= count then return false; end;
  if cmd[s].port != IDLE | NextRead(s) = WORDS then return false; end;
  if cmd[s].phase = BACK then return true; end;
  return cmd[s].phase = FRONT & cmd[s].kind != K_COPY & !cmd[s].stale &
         !isundefined(cmd[s].walk);
end;

function RmwOn(w: Word): boolean;
begin
  return !isundefined(rmw.word) & rmw.word = w;
end;

function OlderDone(s: Slot): boolean;
begin
  for t: Slot do
    if t < s & cmd[t].phase != DONE then return false; end;
  end;
  return true;
end;

-- The planner rule for both the pipeline (from the words read) and the
-- reference (from the arrays in sequence order).
procedure Plan(var main: Write; var push: Write; kind: Kind; value: Bit;
               image: array [Word] of Data);
var target: Lane;
begin
  undefine main;
  undefine push;
  if kind = K_SET then
    if image[0][0] != value then
      main.word := 0;
      main.full := false;
      main.lane := 0;
      main.data[0] := value;
      main.busy := false;
      push.word := 1;
      push.full := false;
      push.lane := 0;
      push.data[0] := value;
      push.busy := false;
    end;
  elsif kind = K_WALK then
    target := image[0][0];
    if image[1][target] != value then
      main.word := 1;
      main.full := false;
      main.lane := target;
      main.data[target] := value;
      main.busy := false;
    end;
  else
    main.word := 1;
    main.full := true;
    main.data := image[1];
    main.data[value] := image[0][0];
    main.busy := false;
  end;
end;

procedure ApplyWrite(var image: array [Word] of Data; op: Write);
begin
  if !isundefined(op.word) then
    if op.full then
      image[op.word] := op.data;
    else
      image[op.word][op.lane] := op.data[op.lane];
    end;
  end;
end;

function SameWrite(a: Write; b: Write): boolean;
begin
  if isundefined(a.word) | isundefined(b.word) then
    return isundefined(a.word) & isundefined(b.word);
  end;
  if a.word != b.word | a.full != b.full then return false; end;
  if a.full then return a.data = b.data; end;
  return a.lane = b.lane & a.data[a.lane] = b.data[b.lane];
end;

-- Drop the words and record of a command whose record was hit. A read still
-- in the port is dropped. A response in flight stays with the walk slot, which
-- the command gives up, until it comes back.
procedure MarkStale(s: Slot);
var k: WalkSlot;
begin
  if !isundefined(cmd[s].walk) then
    k := cmd[s].walk;
    if cmd[s].port = FLIGHT then
      walker[k].late   := true;
      walker[k].due    := cmd[s].latency;
      walker[k].answer := cmd[s].answer;
    end;
    undefine walker[k].owner;
    undefine cmd[s].walk;
  end;
  cmd[s].stale := true;
  undefine cmd[s].read;
  undefine cmd[s].pending;
  undefine cmd[s].answer;
  for w: Word do cmd[s].seen[w] := false; end;
  cmd[s].port := IDLE;
  cmd[s].latency := 0;
end;

-- A queued write is compared with the records of every younger command that
-- the front walked. The word of a read that passed the hazard check in this
-- cycle is in the record only with the same-cycle compare. A command never
-- reads one word twice, so that word was not in its record before.
procedure Compare(s: Slot; w: Word; passed: SlotOrNone);
begin
  if RESTART_ON_WRITE then
    for t: Slot do
      if t > s & t < count then
        if cmd[t].phase = FRONT & !cmd[t].stale & cmd[t].seen[w] then
          if SAME_CYCLE_COMPARE | passed != t | NextRead(t) != w then
            MarkStale(t);
          end;
        end;
      end;
    end;
  end;
end;

-- ===========================================================================
-- Read port, one hazard check per cycle, oldest read first
-- ===========================================================================

-- The design registers the hazard check, which covers the queues and the
-- write queued in the cycle of the check, and offers the read from the next
-- cycle, in which it passes. Check and pass are modelled together at the
-- start of that next cycle, against the queues as they then stand. A write
-- performed in the cycle of the check still counts as a hazard in the design
-- and not here, so the model lets through a read that the design holds back
-- for a cycle. Without PUSH_IN_CHECK the check misses the write queued in its
-- own cycle, which is marked late at the start of the next.
function ReadPort(): SlotOrNone;
var w: Word; head: SlotOrNone;
begin
  head := IN_FLIGHT;
  for s: Slot do
    if head = IN_FLIGHT & WantsRead(s) then head := s; end;
  end;
  if head = IN_FLIGHT then return IN_FLIGHT; end;
  w := NextRead(head);

  if READ_WAITS then
    if RmwOn(w) then return IN_FLIGHT; end;
    for t: Slot do
      for i: OpIndex do
        if t < head & Queued(t, i) then
          if cmd[t].op[i].word = w & !cmd[t].op[i].late then
            return IN_FLIGHT;
          end;
        end;
      end;
    end;
  end;

  cmd[head].port := PASSED;
  if cmd[head].phase = FRONT then cmd[head].seen[w] := true; end;
  return head;
end;

-- ===========================================================================
-- Plan back
-- ===========================================================================

procedure Decide(s: Slot; passed: SlotOrNone);
var main: Write; push: Write; expected_main: Write; expected_push: Write;
begin
  Plan(main, push, cmd[s].kind, cmd[s].value, cmd[s].read);
  Plan(expected_main, expected_push, cmd[s].kind, cmd[s].value, reference);
  if !SameWrite(main, expected_main) | !SameWrite(push, expected_push) then
    error "command planned from stale data";
  end;
  ApplyWrite(reference, expected_main);
  ApplyWrite(reference, expected_push);

  undefine cmd[s].read;
  undefine cmd[s].kind;
  undefine cmd[s].value;
  for w: Word do cmd[s].seen[w] := false; end;
  cmd[s].op[0] := main;
  cmd[s].op[1] := push;
  if !isundefined(main.word) then
    cmd[s].op[0].fresh := true;
    cmd[s].op[0].late := false;
  end;
  if !isundefined(push.word) then
    cmd[s].op[1].fresh := true;
    cmd[s].op[1].late := false;
  end;
  if !isundefined(main.word) then Compare(s, main.word, passed); end;
  if isundefined(push.word) then
    cmd[s].phase := DONE;
  else
    cmd[s].phase := PUSH;
  end;
end;

procedure Back(passed: SlotOrNone; push_now: boolean);
var b: SlotOrNone; older_done: boolean;
begin
  -- oldest command not yet planned, and whether every older one had queued
  -- all of its writes when the cycle began
  b := IN_FLIGHT;
  for s: Slot do
    if b = IN_FLIGHT & s < count then
      if cmd[s].phase = FRONT | cmd[s].phase = BACK then b := s; end;
    end;
  end;

  if b != IN_FLIGHT then
    older_done := OlderDone(b);
    if cmd[b].phase = FRONT then
      if cmd[b].kind = K_COPY | cmd[b].stale then
        if older_done | !ALONE_WAITS_OLDER then
          undefine cmd[b].read;
          for w: Word do cmd[b].seen[w] := false; end;
          cmd[b].stale := false;
          cmd[b].port := IDLE;
          cmd[b].latency := 0;
          cmd[b].phase := BACK;
        end;
      elsif ReadsDone(b) & (older_done | !BACK_WAITS_OLDER) then
        Decide(b, passed);
      end;
    elsif ReadsDone(b) then
      Decide(b, passed);
    end;
  end;

  -- The push engine queues a header write after its own reads, which take
  -- any number of cycles, so the cycle input decides when it is ready.
  if push_now then
    for s: Slot do
      if s < count & cmd[s].phase = PUSH then
        cmd[s].phase := DONE;
        cmd[s].op[1].fresh := true;
        cmd[s].op[1].late := false;
        Compare(s, cmd[s].op[1].word, passed);
      end;
    end;
  end;
end;

-- ===========================================================================
-- Bank, one access per cycle
-- ===========================================================================

function OpEligible(s: Slot; i: OpIndex): boolean;
var w: Word;
begin
  if !Queued(s, i) then return false; end;
  if cmd[s].op[i].busy | cmd[s].op[i].fresh then return false; end;
  w := cmd[s].op[i].word;

  for t: Slot do
    for j: OpIndex do
      if t < s & Queued(t, j) then
        if cmd[t].op[j].word = w then return false; end;
      end;
    end;
  end;

  if cmd[s].op[i].full then
    if SAME_WORD_HOLD & RmwOn(w) then return false; end;
  else
    if !isundefined(rmw.word) then return false; end;
  end;
  return true;
end;

procedure Bank(steal: Steal);
var granted: boolean; merged: Data; w: Word; s: Slot; i: OpIndex;
begin
  granted := steal = LOOKUP;

  -- write half of a read-modify-write, two cycles after its read half
  if !isundefined(rmw.word) & !rmw.ready then
    rmw.ready := true;
  elsif !granted & !isundefined(rmw.word) then
    w := rmw.word;
    if rmw.scrub then
      mem[w] := rmw.data;
    else
      s := rmw.slot;
      i := rmw.index;
      merged := rmw.data;
      merged[cmd[s].op[i].lane] := cmd[s].op[i].data[cmd[s].op[i].lane];
      mem[w] := merged;
      undefine cmd[s].op[i];
    end;
    undefine rmw;
    granted := true;
  end;

  -- oldest planner read that passed its hazard check
  for t: Slot do
    if !granted & t < count & cmd[t].port = PASSED then
      granted := true;
      w := NextRead(t);
      cmd[t].pending := w;
      cmd[t].answer := mem[w];
      cmd[t].port := FLIGHT;
      cmd[t].latency := LATENCY;
    end;
  end;

  -- oldest eligible queued write
  for t: Slot do
    for j: OpIndex do
      if !granted & OpEligible(t, j) then
        granted := true;
        w := cmd[t].op[j].word;
        if cmd[t].op[j].full then
          mem[w] := cmd[t].op[j].data;
          undefine cmd[t].op[j];
        else
          rmw.word  := w;
          rmw.scrub := false;
          rmw.slot  := t;
          rmw.index := j;
          rmw.data  := mem[w];
          rmw.ready := false;
          cmd[t].op[j].busy := true;
        end;
      end;
    end;
  end;

  -- scrub read
  if !granted & (steal = SCRUB_W0 | steal = SCRUB_W1) & isundefined(rmw.word) then
    if steal = SCRUB_W0 then w := 0; else w := 1; end;
    rmw.word  := w;
    rmw.scrub := true;
    rmw.data  := mem[w];
    rmw.ready := false;
  end;
end;

-- ===========================================================================
-- Responses, completion and arrival
-- ===========================================================================

-- A planner read's word is used LATENCY cycles after the bank grant. In the
-- design that is the array read and the read port's response head register,
-- four cycles, which the latency run checks. The response of a discarded
-- walk comes back on its walk slot's tag. With the guard the slot cannot have
-- moved on, because it waits for that response, and the response is dropped.
-- Without it the response is taken as the answer to the read that the slot's
-- next command has in flight, as it would be with no generation bit.
procedure Settle();
var o: Slot;
begin
  for k: WalkSlot do
    if walker[k].late then
      walker[k].due := walker[k].due - 1;
      if walker[k].due = 0 then
        if !isundefined(walker[k].owner) & !RESPONSE_GUARD then
          o := walker[k].owner;
          if cmd[o].port = FLIGHT then cmd[o].answer := walker[k].answer; end;
        end;
        walker[k].late := false;
        undefine walker[k].due;
        undefine walker[k].answer;
      end;
    end;
  end;

  for s: Slot do
    if s < count & cmd[s].port = FLIGHT then
      cmd[s].latency := cmd[s].latency - 1;
      if cmd[s].latency = 0 then
        cmd[s].read[cmd[s].pending] := cmd[s].answer;
        undefine cmd[s].pending;
        undefine cmd[s].answer;
        cmd[s].port := IDLE;
      end;
    end;
  end;
end;

-- A walk gives up its slot once its last word is back. A slot is handed to
-- the oldest waiting walk, and with the guard only once the response of a
-- discarded walk has come back.
procedure Walks();
var given: boolean;
begin
  for s: Slot do
    if s < count & !isundefined(cmd[s].walk) then
      if cmd[s].phase != FRONT | ReadsDone(s) then
        undefine walker[cmd[s].walk].owner;
        undefine cmd[s].walk;
      end;
    end;
  end;

  for s: Slot do
    if s < count & isundefined(cmd[s].walk) & cmd[s].phase = FRONT &
       cmd[s].kind != K_COPY & !cmd[s].stale & NextRead(s) != WORDS then
      given := false;
      for k: WalkSlot do
        if !given & isundefined(walker[k].owner) & (!walker[k].late | !RESPONSE_GUARD) then
          given := true;
          walker[k].owner := s;
          cmd[s].walk := k;
        end;
      end;
    end;
  end;
end;

-- A write queue registers the eligibility of its head, so a write is
-- performed no earlier than the cycle after it is queued. A write is fresh in
-- the cycle it is queued. Without PUSH_IN_CHECK it is late in the next cycle,
-- whose hazard check stands for the check of the cycle it was queued in.
procedure Age();
begin
  for s: Slot do
    for i: OpIndex do
      if Queued(s, i) then
        cmd[s].op[i].late := cmd[s].op[i].fresh & !PUSH_IN_CHECK;
        cmd[s].op[i].fresh := false;
      end;
    end;
  end;
end;

procedure Retire();
begin
  if count > 0 then
    if cmd[0].phase = DONE & !Pending(0, 0) & !Pending(0, 1) then
      for s: Slot do
        if s + 1 < count then cmd[s] := cmd[s + 1]; end;
      end;
      undefine cmd[count - 1];
      if !isundefined(rmw.word) then
        if !rmw.scrub then rmw.slot := rmw.slot - 1; end;
      end;
      for k: WalkSlot do
        if !isundefined(walker[k].owner) then
          walker[k].owner := walker[k].owner - 1;
        end;
      end;
      count := count - 1;
    end;
  end;
end;

procedure Arrive(arrival: Arrival; value: Bit);
begin
  if arrival != NONE & count < IN_FLIGHT then
    alias x: cmd[count] do
      undefine x;
      x.value   := value;
      x.phase   := FRONT;
      x.stale   := false;
      x.port    := IDLE;
      x.latency := 0;
      for w: Word do x.seen[w] := false; end;
      if arrival = SET_CMD then
        x.kind := K_SET;
      elsif arrival = WALK_CMD then
        x.kind := K_WALK;
      else
        x.kind := K_COPY;
      end;
    end;
    count := count + 1;
  end;
end;

-- ===========================================================================
-- Initial state and the clock
-- ===========================================================================

startstate "reset"
begin
  for w: Word do
    for k: Lane do
      mem[w][k] := 0;
      reference[w][k] := 0;
    end;
  end;
  undefine cmd;
  count := 0;
  undefine rmw;
  for k: WalkSlot do
    undefine walker[k];
    walker[k].late := false;
  end;
end;

-- Every cycle picks whether a lookup takes the bank or the scrubber asks for a
-- word, whether the push engine has its write ready, and which command
-- arrives. A lookup and a scrub request in one cycle
-- act as the lookup alone, because the lookup wins the bank. A copy takes its
-- target lane from the value parameter.
ruleset steal: Steal; push_now: boolean; arrival: Arrival; value: Bit do
  rule "cycle"
    (arrival != NONE | value = 0) & (arrival = NONE | count < IN_FLIGHT) &
    (!push_now | exists s: Slot do s < count & cmd[s].phase = PUSH end)
  ==>
  var passed: SlotOrNone;
  begin
    passed := ReadPort();
    Back(passed, push_now);
    Bank(steal);
    Age();
    Settle();
    Walks();
    Retire();
    Arrive(arrival, value);
  end;
end;

-- ===========================================================================
-- Properties
-- ===========================================================================

invariant "arrays match the reference once writes are performed"
  ((forall s: Slot do !Pending(s, 0) & !Pending(s, 1) end) & isundefined(rmw.word)) ->
    forall w: Word do mem[w] = reference[w] end;

invariant "planned in sequence order"
  forall s: Slot do
    (s > 0 & s < count & (cmd[s].phase = PUSH | cmd[s].phase = DONE)) ->
      (cmd[s - 1].phase = PUSH | cmd[s - 1].phase = DONE)
  end;

invariant "writes queued only by planned commands"
  forall s: Slot do
    (s < count & (cmd[s].phase = FRONT | cmd[s].phase = BACK)) ->
      (!Pending(s, 0) & !Pending(s, 1))
  end;

liveness "every command completes"
  count = 0;
