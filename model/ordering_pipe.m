-- ===========================================================================
-- ordering_pipe.m    Planner pipeline and bank, cycle by cycle
-- ===========================================================================

-- ===========================================================================
-- Sizes and rule switches
-- ===========================================================================

const
  IN_FLIGHT         : 3;
  WORDS             : 2;

  -- Setting a switch to false drops that rule, and the model must then
  -- fail. The make fragment checks each of these variants.
  READ_WAITS        : true;
  RESTART_ON_WRITE  : true;
  ALONE_WAITS_OLDER : true;
  SAME_WORD_HOLD    : true;

-- ===========================================================================
-- Types
-- ===========================================================================

type
  Slot      : 0..IN_FLIGHT-1;
  Word      : 0..WORDS-1;
  Lane      : 0..1;
  Bit       : 0..1;
  Data      : array [Lane] of Bit;

  Kind      : enum { K_SET, K_COPY };
  Phase     : enum { READING, QUEUED, COMMITTED };
  Arrival   : enum { NONE, SET_W0, SET_W1, COPY_CMD };
  Scrub     : enum { NO_SCRUB, SCRUB_W0, SCRUB_W1 };

  -- A partial write changes one lane by read-modify-write at the bank, and a
  -- full write replaces the whole word.
  Write     : record
    word    : Word;
    full    : boolean;
    lane    : Lane;
    data    : Data;
    busy    : boolean;
  end;

  -- planner table entry
  Command   : record
    kind    : Kind;
    word    : Word;
    lane    : Lane;
    value   : Bit;
    source  : Lane;
    phase   : Phase;
    latency : 0..2;
    read    : array [Word] of Data;
    op      : Write;
  end;

  -- read-modify-write in flight
  Modify    : record
    word    : Word;
    scrub   : boolean;
    slot    : Slot;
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

-- ===========================================================================
-- Helpers
-- ===========================================================================

function Queued(s: Slot): boolean;
begin
  return s < count & !isundefined(cmd[s].op.word);
end;

function Tracked(s: Slot): boolean;
begin
  return cmd[s].kind = K_SET;
end;

-- Word that a command reads next, or WORDS when its reads are done. A set
-- reads its target word, and a copy reads the source word and then the
-- target word, which overflows the one-word read record.
function NextRead(s: Slot): 0..WORDS;
begin
  if cmd[s].kind = K_SET then
    if isundefined(cmd[s].read[cmd[s].word][0]) then return cmd[s].word; end;
    return WORDS;
  end;
  if isundefined(cmd[s].read[0][0]) then return 0; end;
  if isundefined(cmd[s].read[1][0]) then return 1; end;
  return WORDS;
end;

function RmwOn(w: Word): boolean;
begin
  return !isundefined(rmw.word) & rmw.word = w;
end;

-- The planner rule for both the pipeline (from the read record) and the
-- reference (from the arrays in sequence order).
procedure Plan(var op: Write; kind: Kind; word: Word; lane: Lane; value: Bit;
               source: Lane; image: array [Word] of Data);
begin
  undefine op;
  if kind = K_SET then
    if image[word][lane] != value then
      op.word := word;
      op.full := false;
      op.lane := lane;
      op.data[lane] := value;
      op.busy := false;
    end;
  else
    op.word := 1;
    op.full := true;
    op.data := image[1];
    op.data[lane] := image[0][source];
    op.busy := false;
  end;
end;

procedure ApplyWrite(var image: array [Word] of Data; op: Write);
begin
  if op.full then
    image[op.word] := op.data;
  else
    image[op.word][op.lane] := op.data[op.lane];
  end;
end;

-- ===========================================================================
-- Bank, one access per cycle
-- ===========================================================================

function OpEligible(s: Slot): boolean;
var w: Word;
begin
  if !Queued(s) then return false; end;
  if cmd[s].phase != COMMITTED then return false; end;
  if cmd[s].op.busy then return false; end;
  w := cmd[s].op.word;

  for t: Slot do
    if t < s & Queued(t) then
      if cmd[t].op.word = w then return false; end;
    end;
  end;

  if cmd[s].op.full then
    if SAME_WORD_HOLD & RmwOn(w) then return false; end;
  else
    if !isundefined(rmw.word) then return false; end;
  end;
  return true;
end;

function ReadEligible(s: Slot): boolean;
var w: Word;
begin
  if s >= count then return false; end;
  if cmd[s].phase != READING then return false; end;
  if cmd[s].latency > 0 then return false; end;
  if NextRead(s) = WORDS then return false; end;
  w := NextRead(s);

  -- a copy runs alone
  for t: Slot do
    if t < s then
      if cmd[t].kind = K_COPY & cmd[t].phase = READING then return false; end;
      if ALONE_WAITS_OLDER & cmd[s].kind = K_COPY & cmd[t].phase = READING then
        return false;
      end;
    end;
  end;

  -- reads wait on older queued or in-flight writes to the word
  if READ_WAITS then
    if RmwOn(w) then return false; end;
    for t: Slot do
      if t < s & Queued(t) then
        if cmd[t].op.word = w then return false; end;
      end;
    end;
  end;
  return true;
end;

procedure Bank(lookup: boolean; scrub: Scrub);
var granted: boolean; merged: Data; w: Word; s: Slot;
begin
  granted := lookup;

  -- write half of a read-modify-write, two cycles after its read half
  if !isundefined(rmw.word) & !rmw.ready then
    rmw.ready := true;
  elsif !granted & !isundefined(rmw.word) then
      w := rmw.word;
      if rmw.scrub then
        mem[w] := rmw.data;
      else
        s := rmw.slot;
        merged := rmw.data;
        merged[cmd[s].op.lane] := cmd[s].op.data[cmd[s].op.lane];
        mem[w] := merged;
        undefine cmd[s].op;
      end;
      undefine rmw;
      granted := true;
  end;

  -- oldest eligible command write
  for t: Slot do
    if !granted & OpEligible(t) then
      granted := true;
      w := cmd[t].op.word;
      if cmd[t].op.full then
        mem[w] := cmd[t].op.data;
        undefine cmd[t].op;
      else
        rmw.word  := w;
        rmw.scrub := false;
        rmw.slot  := t;
        rmw.data  := mem[w];
        rmw.ready := false;
        cmd[t].op.busy := true;
      end;
    end;
  end;

  -- oldest eligible planner read
  for t: Slot do
    if !granted & ReadEligible(t) then
      granted := true;
      w := NextRead(t);
      cmd[t].read[w] := mem[w];
      cmd[t].latency := 2;
    end;
  end;

  -- scrub read
  if !granted & scrub != NO_SCRUB & isundefined(rmw.word) then
    if scrub = SCRUB_W0 then w := 0; else w := 1; end;
    rmw.word  := w;
    rmw.scrub := true;
    rmw.data  := mem[w];
    rmw.ready := false;
  end;
end;

-- ===========================================================================
-- Planner
-- ===========================================================================

procedure Restart(s: Slot);
begin
  undefine cmd[s].read;
  undefine cmd[s].op;
  cmd[s].phase := READING;
  cmd[s].latency := 0;
end;

procedure Planner();
var w: Word; expected: Write;
begin
  -- queue the writes of commands whose reads are done
  for s: Slot do
    if s < count then
      if cmd[s].phase = READING & cmd[s].latency = 0 & NextRead(s) = WORDS then
        Plan(cmd[s].op, cmd[s].kind, cmd[s].word, cmd[s].lane, cmd[s].value,
             cmd[s].source, cmd[s].read);
        cmd[s].phase := QUEUED;
        if RESTART_ON_WRITE & !isundefined(cmd[s].op.word) then
          w := cmd[s].op.word;
          for t: Slot do
            if t > s & t < count then
              if Tracked(t) & !isundefined(cmd[t].read[w][0]) then Restart(t); end;
            end;
          end;
        end;
      end;
    end;
  end;

  -- commit in sequence order, checking the plan against the reference
  for s: Slot do
    if s < count then
      if cmd[s].phase = QUEUED & (s = 0 | cmd[s - 1].phase = COMMITTED) then
        Plan(expected, cmd[s].kind, cmd[s].word, cmd[s].lane, cmd[s].value,
             cmd[s].source, reference);
        if isundefined(expected.word) != isundefined(cmd[s].op.word) then
          error "command planned from stale data";
        end;
        if !isundefined(expected.word) then
          if expected.word != cmd[s].op.word | expected.full != cmd[s].op.full then
            error "command planned from stale data";
          end;
          if expected.full then
            if expected.data != cmd[s].op.data then
              error "command planned from stale data";
            end;
          elsif expected.lane != cmd[s].op.lane |
                expected.data[expected.lane] != cmd[s].op.data[expected.lane] then
            error "command planned from stale data";
          end;
          ApplyWrite(reference, expected);
        end;
        cmd[s].phase := COMMITTED;
      end;
    end;
  end;
end;

-- ===========================================================================
-- Completion and arrival
-- ===========================================================================

-- A planner read returns its word two cycles after the bank grant.
procedure Settle();
begin
  for s: Slot do
    if s < count then
      if cmd[s].latency > 0 then cmd[s].latency := cmd[s].latency - 1; end;
    end;
  end;
end;

procedure Retire();
begin
  if count > 0 then
    if cmd[0].phase = COMMITTED & isundefined(cmd[0].op.word) then
      for s: Slot do
        if s + 1 < count then cmd[s] := cmd[s + 1]; end;
      end;
      undefine cmd[count - 1];
      if !isundefined(rmw.word) then
        if !rmw.scrub then rmw.slot := rmw.slot - 1; end;
      end;
      count := count - 1;
    end;
  end;
end;

procedure Arrive(arrival: Arrival; lane: Lane; value: Bit);
begin
  if arrival != NONE & count < IN_FLIGHT then
    alias x: cmd[count] do
    undefine x;
    x.phase := READING;
    x.latency := 0;
    if arrival = COPY_CMD then
      x.kind   := K_COPY;
      x.lane   := lane;
      x.source := value;
    else
      x.kind  := K_SET;
      x.lane  := lane;
      x.value := value;
      if arrival = SET_W0 then x.word := 0; else x.word := 1; end;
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
end;

-- Every cycle picks whether a lookup takes the bank, whether the scrubber
-- asks for a word, and which command arrives. A copy takes its source lane
-- from the value parameter.
ruleset lookup: boolean; scrub: Scrub; arrival: Arrival; lane: Lane; value: Bit do
  rule "cycle"
    (arrival != NONE | (lane = 0 & value = 0)) & (arrival = NONE | count < IN_FLIGHT)
  ==>
  begin
    Planner();
    Bank(lookup, scrub);
    Settle();
    Retire();
    Arrive(arrival, lane, value);
  end;
end;

-- ===========================================================================
-- Properties
-- ===========================================================================

invariant "arrays match the reference once writes are performed"
  ((forall s: Slot do !Queued(s) end) & isundefined(rmw.word)) ->
    forall w: Word do mem[w] = reference[w] end;

invariant "committed in sequence order"
  forall s: Slot do
    (s > 0 & s < count & cmd[s].phase = COMMITTED) -> cmd[s - 1].phase = COMMITTED
  end;

liveness "every command completes"
  count = 0;
