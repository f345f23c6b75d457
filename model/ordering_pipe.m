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
  SCRUBS             : true;
  COPIES             : true;

  -- Setting a switch to false drops that rule, and the model must then
  -- fail. The make fragment checks each of these variants.
  READ_WAITS         : true;
  RESTART_ON_WRITE   : true;
  SAME_CYCLE_COMPARE : true;
  PUSH_IN_CHECK      : true;
  BACK_WAITS_OLDER   : true;
  ALONE_WAITS_OLDER  : true;
  SAME_WORD_HOLD     : true;
  PUSH_READ_WAITS    : true;

  -- Order switches, which change no rule. The check is made against the
  -- queues as they stand before the bank access of its cycle, and the front
  -- offers a waiting read of its last read's word first.
  CHECK_BEFORE_BANK  : true;
  SAME_ARRAY_FIRST   : true;

-- ===========================================================================
-- Types
-- ===========================================================================

type
  Slot      : 0..IN_FLIGHT-1;
  SlotOrNone: 0..IN_FLIGHT;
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
  -- never written, which keeps the state space small. Word 0 and word 1 stand
  -- for two arrays, one level and the level below it.
  Kind      : enum { K_SET, K_WALK, K_COPY };
  Arrival   : enum { NONE, SET_CMD, WALK_CMD, COPY_CMD };
  Steal     : enum { FREE, LOOKUP, SCRUB };

  -- FRONT: walked ahead by the front, or waiting there for the back
  -- BACK:  walked again by the back, alone
  -- PUSH:  main write queued, push engine read and write still to come
  -- DONE:  every write queued
  Phase     : enum { FRONT, BACK, PUSH, DONE };

  -- QUEUED:  in the read port, hazard check not yet cleared
  -- CHECKED: check cleared in this cycle, offered from the next
  -- PASSED:  offered to the bank, in the read record
  -- FLIGHT:  granted, word on its way back
  Port      : enum { IDLE, QUEUED, CHECKED, PASSED, FLIGHT };

  -- A partial write changes one lane by read-modify-write at the bank, and a
  -- full write replaces the whole word.
  Write     : record
    word    : Word;
    full    : boolean;
    lane    : Lane;
    data    : Data;
    busy    : boolean;
    fresh   : boolean;
  end;

  -- Planner table entry. A command's reads are tagged with its own slot, as
  -- the design tags walk reads with the command slot, so a walk that is
  -- marked stale keeps its read until the word comes back.
  Command   : record
    kind    : Kind;
    value   : Bit;
    phase   : Phase;
    stale   : boolean;
    walking : boolean;
    port    : Port;
    latency : 0..LATENCY;
    pending : Word;
    answer  : Data;
    read    : array [Word] of Data;
    seen    : array [Word] of boolean;
    op      : array [OpIndex] of Write;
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
  last      : Word;
  presented : SlotOrNone;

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

-- Word that a command reads next, or WORDS when its reads are done. The push
-- engine reads word 1.
function NextRead(s: Slot): 0..WORDS;
begin
  if cmd[s].phase = PUSH then
    if isundefined(cmd[s].read[1][0]) then return 1; end;
    return WORDS;
  end;
  if cmd[s].phase = DONE then return WORDS; end;
  if isundefined(cmd[s].read[0][0]) then return 0; end;
  if cmd[s].kind = K_SET then return WORDS; end;
  if isundefined(cmd[s].read[1][0]) then return 1; end;
  return WORDS;
end;

function ReadsDone(s: Slot): boolean;
begin
  return cmd[s].port = IDLE & NextRead(s) = WORDS;
end;

function FrontWants(s: Slot): boolean;
begin
  return s < count & cmd[s].phase = FRONT & cmd[s].walking & !cmd[s].stale &
         cmd[s].port = IDLE & NextRead(s) != WORDS;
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

-- Drop the words and record of a command whose record was hit. A read that
-- is already in the port goes on, and its word is dropped when it comes back.
procedure MarkStale(s: Slot);
begin
  cmd[s].stale := true;
  undefine cmd[s].read;
  for w: Word do cmd[s].seen[w] := false; end;
end;

-- A queued write is compared with the records of every younger command that
-- the front walked, and with the read that passes in this cycle, whose word
-- enters its record only at the end of the cycle.
procedure Compare(s: Slot; w: Word; passed: SlotOrNone);
begin
  if RESTART_ON_WRITE then
    for t: Slot do
      if t > s & t < count then
        if cmd[t].phase = FRONT & !cmd[t].stale & cmd[t].seen[w] then
          if SAME_CYCLE_COMPARE | passed != t then
            MarkStale(t);
          elsif cmd[t].pending != w then
            MarkStale(t);
          end;
        end;
      end;
    end;
  end;
end;

-- ===========================================================================
-- Read port
-- ===========================================================================

-- A read cleared in the cycle before passes now: it is offered to the bank,
-- and a read of the front enters its command's record.
function Pass(): SlotOrNone;
var passed: SlotOrNone;
begin
  passed := IN_FLIGHT;
  for s: Slot do
    if s < count & cmd[s].port = CHECKED then
      passed := s;
      cmd[s].port := PASSED;
      if cmd[s].phase = FRONT & !cmd[s].stale then
        cmd[s].seen[cmd[s].pending] := true;
      end;
    end;
  end;
  return passed;
end;

-- The port takes a read when it holds none waiting for its check: the push
-- engine first, then the back, then the front. The front offers the read
-- that follows the word presented in this cycle, unless another walk waits
-- with a read of the last read's word, and otherwise the oldest waiting
-- read of that word ahead of the oldest waiting read.
procedure Enter();
var pick: SlotOrNone; match: SlotOrNone; oldest: SlotOrNone;
begin
  for s: Slot do
    if s < count & cmd[s].port = QUEUED then return; end;
  end;

  pick := IN_FLIGHT;
  for s: Slot do
    if pick = IN_FLIGHT & s < count & cmd[s].port = IDLE & NextRead(s) != WORDS &
       cmd[s].phase = PUSH then
      pick := s;
    end;
  end;
  for s: Slot do
    if pick = IN_FLIGHT & s < count & cmd[s].port = IDLE & NextRead(s) != WORDS &
       cmd[s].phase = BACK then
      pick := s;
    end;
  end;

  if pick = IN_FLIGHT then
    match  := IN_FLIGHT;
    oldest := IN_FLIGHT;
    for s: Slot do
      if FrontWants(s) & presented != s then
        if oldest = IN_FLIGHT then oldest := s; end;
        if match = IN_FLIGHT & NextRead(s) = last & SAME_ARRAY_FIRST then match := s; end;
      end;
    end;
    if presented != IN_FLIGHT & FrontWants(presented) &
       (match = IN_FLIGHT | NextRead(presented) = last) then
      pick := presented;
    elsif match != IN_FLIGHT then
      pick := match;
    elsif oldest != IN_FLIGHT then
      pick := oldest;
    elsif presented != IN_FLIGHT & FrontWants(presented) then
      pick := presented;
    end;
    if pick != IN_FLIGHT then last := NextRead(pick); end;
  end;

  if pick != IN_FLIGHT then
    cmd[pick].pending := NextRead(pick);
    cmd[pick].port := QUEUED;
  end;
end;

-- One hazard check per cycle, on the read that waits in the port. It covers
-- every queued write, the write queued in this cycle with PUSH_IN_CHECK, and
-- a write still queued while the bank performs it in this cycle. A scrub
-- read-modify-write is not checked, because it writes back the word it read.
procedure Check();
var w: Word; hit: boolean;
begin
  for s: Slot do
    if s < count & cmd[s].port = QUEUED then
      w := cmd[s].pending;
      hit := false;
      if (cmd[s].phase = PUSH & PUSH_READ_WAITS) | (cmd[s].phase != PUSH & READ_WAITS) then
        for t: Slot do
          for i: OpIndex do
            if Queued(t, i) then
              if cmd[t].op[i].word = w & (!cmd[t].op[i].fresh | PUSH_IN_CHECK) then
                hit := true;
              end;
            end;
          end;
        end;
      end;
      if !hit then cmd[s].port := CHECKED; end;
    end;
  end;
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
  for w: Word do cmd[s].seen[w] := false; end;
  cmd[s].op[0] := main;
  cmd[s].op[1] := push;
  cmd[s].walking := false;
  if !isundefined(main.word) then
    cmd[s].op[0].fresh := true;
    Compare(s, main.word, passed);
  end;
  if isundefined(push.word) then
    undefine cmd[s].value;
    cmd[s].phase := DONE;
  else
    cmd[s].phase := PUSH;
  end;
end;

-- The push engine writes word 1 in full, lane 0 with the new value and lane
-- 1 as its read found it, standing for the header writes that it derives
-- from the words it reads.
procedure PushWrite(s: Slot; passed: SlotOrNone);
begin
  cmd[s].op[1].full := true;
  cmd[s].op[1].data[0] := cmd[s].value;
  cmd[s].op[1].data[1] := cmd[s].read[1][1];
  undefine cmd[s].op[1].lane;
  cmd[s].op[1].fresh := true;
  undefine cmd[s].read;
  undefine cmd[s].value;
  cmd[s].phase := DONE;
  Compare(s, 1, passed);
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

  -- The back takes a command only once no read of its walk is in the port
  -- or in flight. A command whose words are not all there (a copy, a stale
  -- walk, or a walk the front has not started) is walked again by the back.
  if b != IN_FLIGHT then
    older_done := OlderDone(b);
    if cmd[b].phase = FRONT & cmd[b].port = IDLE then
      if cmd[b].kind = K_COPY | cmd[b].stale |
         (!cmd[b].walking & NextRead(b) = 0) then
        if older_done | !ALONE_WAITS_OLDER then
          undefine cmd[b].read;
          undefine cmd[b].pending;
          for w: Word do cmd[b].seen[w] := false; end;
          cmd[b].stale := false;
          cmd[b].walking := false;
          cmd[b].phase := BACK;
        end;
      elsif ReadsDone(b) & (older_done | !BACK_WAITS_OLDER) then
        Decide(b, passed);
      end;
    elsif cmd[b].phase = BACK & ReadsDone(b) then
      Decide(b, passed);
    end;
  end;

  -- The push engine queues a header write after its reads, and its record
  -- reads take any number of cycles, so the cycle input decides when.
  if push_now then
    for s: Slot do
      if s < count & cmd[s].phase = PUSH & ReadsDone(s) then
        PushWrite(s, passed);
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

  -- oldest planner read offered
  for t: Slot do
    if !granted & t < count & cmd[t].port = PASSED then
      granted := true;
      cmd[t].answer := mem[cmd[t].pending];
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

  -- Scrub read of word 1. Word 0 takes only partial writes, which wait for
  -- any read-modify-write, so a scrub of word 0 could only delay them.
  if !granted & steal = SCRUB & isundefined(rmw.word) then
    w := 1;
    rmw.word  := w;
    rmw.scrub := true;
    rmw.data  := mem[w];
    rmw.ready := false;
  end;
end;

-- ===========================================================================
-- Responses, completion and arrival
-- ===========================================================================

-- A planner read's word is used LATENCY cycles after the bank grant, from
-- the cycle after its last one. The word of a stale walk is dropped, and the
-- walk then ends.
procedure Settle();
begin
  presented := IN_FLIGHT;
  for s: Slot do
    if s < count & cmd[s].port = FLIGHT then
      cmd[s].latency := cmd[s].latency - 1;
      if cmd[s].latency = 0 then
        if !cmd[s].stale then
          cmd[s].read[cmd[s].pending] := cmd[s].answer;
          if cmd[s].phase = FRONT then presented := s; end;
        end;
        undefine cmd[s].pending;
        undefine cmd[s].answer;
        cmd[s].port := IDLE;
      end;
    end;
  end;
end;

-- A walk ends once its last word is back, or once it is stale with no read
-- left in the port. Walks start oldest first while fewer than WALKS run.
procedure Walks();
var running: 0..IN_FLIGHT;
begin
  running := 0;
  for s: Slot do
    if s < count & cmd[s].walking then
      if cmd[s].port = IDLE & (cmd[s].stale | NextRead(s) = WORDS) then
        cmd[s].walking := false;
      else
        running := running + 1;
      end;
    end;
  end;

  for s: Slot do
    if s < count & !cmd[s].walking & cmd[s].phase = FRONT & cmd[s].kind != K_COPY &
       !cmd[s].stale & NextRead(s) = 0 & running < WALKS then
      cmd[s].walking := true;
      running := running + 1;
    end;
  end;
end;

-- A write queue registers the eligibility of its head, so a write is
-- performed no earlier than the cycle after it is queued.
procedure Age();
begin
  for s: Slot do
    for i: OpIndex do
      if Queued(s, i) then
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
      if presented != IN_FLIGHT then
        if presented = 0 then
          presented := IN_FLIGHT;
        else
          presented := presented - 1;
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
      x.walking := false;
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
  last := 0;
  presented := IN_FLIGHT;
end;

-- Every cycle picks whether a lookup takes the bank or the scrubber asks for a
-- word, whether the push engine has its write ready, and which command
-- arrives. A lookup and a scrub request in one cycle act as the lookup
-- alone, because the lookup wins the bank. A copy takes its target lane from
-- the value parameter.
ruleset steal: Steal; push_now: boolean; arrival: Arrival; value: Bit do
  rule "cycle"
    (arrival != NONE | value = 0) & (arrival = NONE | count < IN_FLIGHT) &
    (steal != SCRUB | SCRUBS) & (arrival != COPY_CMD | COPIES) &
    (!push_now | exists s: Slot do s < count & cmd[s].phase = PUSH & ReadsDone(s) end)
  ==>
  var passed: SlotOrNone;
  begin
    passed := Pass();
    Back(passed, push_now);
    Enter();
    if CHECK_BEFORE_BANK then
      Check();
      Bank(steal);
    else
      Bank(steal);
      Check();
    end;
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
