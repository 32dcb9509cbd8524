-- Iloilo-HBMC alert recovery: controller and stack as communicating processes

const
  NUM_BANKS     : 2;
  NUM_LINES     : 2;
  NUM_READS     : 2;
  NUM_WRITES    : 1;
  NUM_ENTRIES   : 3;
  MAX_VERSION   : 1;
  FLIGHT_DEPTH  : 3;
  WINDOW_DEPTH  : 3;

  -- a count is only compared with its limit, so 1 reaches both outcomes
  LINK_RETRIES  : 1;
  WPE_RETRIES   : 1;
  -- the consecutive-alert limit, 2 or (with two faults) never reached
  FATAL_ALERTS  : 2;
  REFRESH_LIMIT : 2;
  REFRESH_BANK  : 0;
  MAX_TICKS     : 1;

  -- fault budget of one run
  MAX_FAULTS      : 2;

  -- false reproduces the plan as first written
  REFRESH_HOLD_FIX   : true;
  POISON_WRITE_FIX   : true;
  CLEAR_WRITE_ALERTS : true;

type
  BankId    : 0 .. NUM_BANKS - 1;
  LineId    : 0 .. NUM_LINES - 1;
  EntryId   : 0 .. NUM_ENTRIES - 1;
  LinkId    : 0 .. NUM_ENTRIES;
  Version   : 0 .. MAX_VERSION;
  RetryCount: 0 .. 3;
  ReadSeq   : 0 .. NUM_READS;
  FlightIdx : 0 .. FLIGHT_DEPTH - 1;
  FlightCnt : 0 .. FLIGHT_DEPTH;
  OwedIdx   : 0 .. WINDOW_DEPTH - 1;
  OwedCnt   : 0 .. WINDOW_DEPTH;
  RefCount  : 0 .. REFRESH_LIMIT + 1;

  Word : record
    ver     : Version;
    poison  : boolean;
    damaged : boolean;
  end;

  Opcode    : enum { OP_ACT, OP_PRE, OP_PREA, OP_RD, OP_WR, OP_REF, OP_MRW };
  BeatKind  : enum { BEAT_GOOD, BEAT_BAD, BEAT_NONE };
  EntryState: enum { E_FREE, E_MERGE, E_MERGE_FLIGHT, E_PEND, E_FLIGHT, E_READY };
  Mode      : enum { M_RUN, M_CLEAR, M_PREA, M_REPLAY, M_FATAL };
  Fault     : enum { F_NONE, F_PARITY, F_LINK_BAD, F_LINK_LOST, F_WPE };

  Command : record
    op        : Opcode;
    bank      : BankId;
    entry     : EntryId;
    data      : Word;
    badParity : boolean;
    recovery  : boolean;
    replay    : boolean;
    covered   : boolean;
    executed  : boolean;
    alert     : boolean;
    wpe       : boolean;
    beat      : BeatKind;
    beatWord  : Word;
    beatSeen  : boolean;
  end;

  Entry : record
    state   : EntryState;
    line    : LineId;
    link    : LinkId;
    data    : Word;
    expect  : Version;
    retries : RetryCount;
    wpeRetries : RetryCount;
    faulty  : boolean;
    seq     : ReadSeq;
    result  : Word;
  end;

  OwedItem : record
    op    : Opcode;
    entry : EntryId;
  end;

var
  -- controller
  mode          : Mode;
  entries       : array [EntryId] of Entry;
  youngest      : array [LineId] of LinkId;
  ctrlOpen      : array [BankId] of boolean;
  refCount      : array [BankId] of RefCount;
  flight        : array [FlightIdx] of Command;
  flightCount   : FlightCnt;
  owed          : array [OwedIdx] of OwedItem;
  owedCount     : OwedCnt;
  alertRun      : 0 .. FATAL_ALERTS;
  readsIn       : ReadSeq;
  readsOut      : ReadSeq;
  writesIn      : 0 .. NUM_WRITES;

  -- stack
  stackErr      : boolean;
  stackOpen     : array [BankId] of boolean;
  stackMem      : array [LineId] of Word;
  stackDebt     : array [BankId] of RefCount;

  -- reference memory and fault budget
  lastVersion   : array [LineId] of Version;
  faultsLeft    : 0 .. MAX_FAULTS;
  ticksLeft     : 0 .. MAX_TICKS;

-- helpers

function isWriteEntry(e : EntryId) : boolean;
begin
  return e >= NUM_READS;
end;

function lineBank(l : LineId) : BankId;
begin
  return l;
end;

function windowed(op : Opcode) : boolean;
begin
  return op = OP_RD | op = OP_WR | op = OP_REF;
end;

function windowUsed() : OwedCnt;
var n : OwedCnt;
begin
  n := owedCount;
  for i : FlightIdx do
    if i < flightCount then
      if windowed(flight[i].op) & !flight[i].covered then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function canIssue(op : Opcode) : boolean;
begin
  if flightCount = FLIGHT_DEPTH then
    return false;
  end;
  if windowed(op) & windowUsed() >= WINDOW_DEPTH then
    return false;
  end;
  return true;
end;

function eligible(e : EntryId) : boolean;
begin
  return (entries[e].state = E_PEND | entries[e].state = E_MERGE)
       & entries[e].link = NUM_ENTRIES;
end;

function refInFlight(b : BankId) : RefCount;
var n : RefCount;
begin
  n := 0;
  for i : FlightIdx do
    if i < flightCount then
      if flight[i].op = OP_REF & flight[i].bank = b & !flight[i].covered then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function refUnexecuted(b : BankId) : RefCount;
var n : RefCount;
begin
  n := 0;
  for i : FlightIdx do
    if i < flightCount then
      if flight[i].op = OP_REF & flight[i].bank = b
         & !flight[i].covered & !flight[i].executed then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function recoveryInFlight() : boolean;
begin
  return exists i : FlightIdx do
    i < flightCount & flight[i].recovery
  end;
end;

function refreshAllowed(b : BankId) : boolean;
begin
  if refCount[b] = 0 then
    return false;
  end;
  switch mode
  case M_RUN:
    return true;
  case M_REPLAY:
    return refCount[b] >= REFRESH_LIMIT - 1;
  case M_CLEAR, M_PREA:
    return !REFRESH_HOLD_FIX & refCount[b] >= REFRESH_LIMIT - 1;
  else
    return false;
  end;
end;

-- entries of one kind fill from the lowest index
function lowestFree(e : EntryId) : boolean;
begin
  return entries[e].state = E_FREE
       & forall k : EntryId do
           (k < e & isWriteEntry(k) = isWriteEntry(e)) -> entries[k].state != E_FREE
         end;
end;

-- stack takes each command in issue order
procedure stackTake(var c : Command; beat : BeatKind; wpe : boolean);
begin
  if stackErr then
    if c.op = OP_MRW then
      if c.badParity then
        c.alert := CLEAR_WRITE_ALERTS;
      else
        stackErr := false;
        c.executed := true;
      end;
    end;
  elsif c.badParity then
    c.alert := true;
    stackErr := true;
  else
    c.executed := true;
    switch c.op
    case OP_ACT:
      if stackOpen[c.bank] then
        error "activate to an open bank";
      end;
      stackOpen[c.bank] := true;
    case OP_PRE:
      stackOpen[c.bank] := false;
    case OP_PREA:
      for k : BankId do
        stackOpen[k] := false;
      end;
    case OP_RD:
      if !stackOpen[c.bank] then
        error "read to a closed bank";
      end;
      c.beat := beat;
      if beat != BEAT_NONE then
        c.beatWord := stackMem[entries[c.entry].line];
      end;
      if beat != BEAT_GOOD & !entries[c.entry].faulty then
        entries[c.entry].faulty := true;
        faultsLeft := faultsLeft - 1;
      end;
    case OP_WR:
      if !stackOpen[c.bank] then
        error "write to a closed bank";
      end;
      stackMem[entries[c.entry].line] := c.data;
      if wpe then
        stackMem[entries[c.entry].line].damaged := true;
        c.wpe := true;
        if !entries[c.entry].faulty then
          entries[c.entry].faulty := true;
          faultsLeft := faultsLeft - 1;
        end;
      end;
    case OP_REF:
      if stackOpen[c.bank] then
        error "refresh to an open bank";
      end;
      if stackDebt[c.bank] > 0 then
        stackDebt[c.bank] := stackDebt[c.bank] - 1;
      end;
    else
    end;
  end;

  -- a dropped read has no beat on the bus
  if c.op = OP_RD & !c.executed then
    c.beat := BEAT_NONE;
  end;
end;

function columnOp(e : EntryId) : Opcode;
begin
  if isWriteEntry(e) & entries[e].state = E_PEND then
    return OP_WR;
  end;
  return OP_RD;
end;

-- replay needs its row open first
function replayOp() : Opcode;
begin
  if !ctrlOpen[lineBank(entries[owed[0].entry].line)] then
    return OP_ACT;
  end;
  return owed[0].op;
end;

-- after its first link or write-parity fault an entry may fail again for free
function faultFits(op : Opcode; e : EntryId; f : Fault) : boolean;
begin
  switch f
  case F_NONE:
    return true;
  case F_PARITY:
    return faultsLeft > 0 & op != OP_ACT
         & (!stackErr | op = OP_MRW);
  case F_LINK_BAD, F_LINK_LOST:
    return op = OP_RD & !stackErr & (faultsLeft > 0 | entries[e].faulty);
  case F_WPE:
    return op = OP_WR & !stackErr & (faultsLeft > 0 | entries[e].faulty);
  end;
end;

-- command issue

procedure issue(op : Opcode; b : BankId; e : EntryId; f : Fault;
                recovery : boolean; replay : boolean);
var beat : BeatKind;
begin
  assert flightCount < FLIGHT_DEPTH "command path overflow";
  alias c : flight[flightCount] do
    undefine c;
    c.op        := op;
    c.bank      := b;
    c.badParity := f = F_PARITY;
    c.recovery  := recovery;
    c.replay    := replay;
    c.covered   := false;
    c.executed  := false;
    c.alert     := false;
    c.wpe       := false;
    c.beatSeen  := false;
    if op = OP_RD | op = OP_WR then
      c.entry := e;
    end;
    if op = OP_WR then
      c.data := entries[e].data;
    end;
  end;
  if f = F_PARITY then
    faultsLeft := faultsLeft - 1;
  end;
  switch f
  case F_LINK_BAD:
    beat := BEAT_BAD;
  case F_LINK_LOST:
    beat := BEAT_NONE;
  else
    beat := BEAT_GOOD;
  end;
  stackTake(flight[flightCount], beat, f = F_WPE);
  flightCount := flightCount + 1;

  -- controller bank state follows what was issued
  switch op
  case OP_ACT:
    ctrlOpen[b] := true;
  case OP_PRE:
    ctrlOpen[b] := false;
  case OP_PREA:
    for k : BankId do
      ctrlOpen[k] := false;
    end;
  case OP_REF:
    refCount[b] := refCount[b] - 1;
  else
  end;
end;

procedure popFlight();
begin
  for i : FlightIdx do
    if i + 1 < flightCount then
      flight[i] := flight[i + 1];
    end;
  end;
  flightCount := flightCount - 1;
  undefine flight[flightCount];
end;

procedure pushOwed(op : Opcode; e : EntryId);
begin
  assert owedCount < WINDOW_DEPTH "window overflow";
  owed[owedCount].op := op;
  owed[owedCount].entry := e;
  owedCount := owedCount + 1;
end;

procedure popOwed();
begin
  for i : OwedIdx do
    if i + 1 < owedCount then
      owed[i] := owed[i + 1];
    end;
  end;
  owedCount := owedCount - 1;
  undefine owed[owedCount];
end;

-- chain and retirement

procedure clearChain(e : EntryId);
begin
  for k : EntryId do
    if entries[k].state != E_FREE then
      if entries[k].link = e then
        entries[k].link := NUM_ENTRIES;
      end;
    end;
  end;
  for l : LineId do
    if youngest[l] = e then
      youngest[l] := NUM_ENTRIES;
    end;
  end;
end;

procedure freeEntry(e : EntryId);
begin
  undefine entries[e];
  entries[e].state := E_FREE;
end;

procedure retireRead(e : EntryId; w : Word);
begin
  assert entries[e].state = E_FLIGHT "read retired twice";
  entries[e].result := w;
  entries[e].state := E_READY;
  clearChain(e);
end;

procedure confirmWrite(e : EntryId);
var l : LineId;
begin
  l := entries[e].line;
  assert stackMem[l].ver = entries[e].data.ver
       & stackMem[l].poison = entries[e].data.poison
       "write confirmed but the stack holds other data";
  clearChain(e);
  freeEntry(e);
end;

-- merge read result for a partial write
procedure mergeResult(e : EntryId; w : Word);
begin
  cover "merge read ends uncorrectable" w.poison;
  if w.poison then
    if POISON_WRITE_FIX then
      entries[e].data.ver := 0;
      entries[e].data.poison := true;
      entries[e].data.damaged := false;
      entries[e].state := E_PEND;
    else
      clearChain(e);
      freeEntry(e);
    end;
  else
    assert w.ver = entries[e].expect "merge read returned stale data";
    entries[e].data.poison := false;
    entries[e].data.damaged := false;
    entries[e].state := E_PEND;
  end;
end;

procedure deliverRead(e : EntryId; w : Word);
begin
  if isWriteEntry(e) then
    assert entries[e].state = E_MERGE_FLIGHT "merge data for an idle entry";
    mergeResult(e, w);
  else
    retireRead(e, w);
  end;
end;

procedure linkRetry(e : EntryId);
begin
  entries[e].retries := entries[e].retries + 1;
  if isWriteEntry(e) then
    entries[e].state := E_MERGE;
  else
    entries[e].state := E_PEND;
  end;
end;

function poisonWord() : Word;
var w : Word;
begin
  w.ver := 0;
  w.poison := true;
  w.damaged := false;
  return w;
end;

-- ECC outcome of a beat, eccFixes chooses for damaged words
function decode(w : Word; linkBad : boolean; eccFixes : boolean) : Word;
var r : Word;
begin
  if w.poison then
    return poisonWord();
  end;
  if (w.damaged | linkBad) & !eccFixes then
    return poisonWord();
  end;
  r.ver := w.ver;
  r.poison := false;
  r.damaged := false;
  return r;
end;

-- alert handling

procedure takeAlert(fatal : boolean);
var replayed : array [OwedIdx] of OwedItem;
    nReplayed : OwedCnt;
    fresh : array [OwedIdx] of OwedItem;
    nFresh : OwedCnt;
begin
  undefine replayed;
  undefine fresh;
  nReplayed := 0;
  nFresh := 0;

  -- mark the failing command and all later ones
  for i : FlightIdx do
    if i < flightCount then
      if !flight[i].covered then
        flight[i].covered := true;
        switch flight[i].op
        case OP_RD, OP_WR:
          if flight[i].op = OP_RD then
            assert !flight[i].beatSeen | flight[i].beat = BEAT_NONE
              "data beat from a command the stack dropped";
          end;
          if flight[i].replay then
            replayed[nReplayed].op := flight[i].op;
            replayed[nReplayed].entry := flight[i].entry;
            nReplayed := nReplayed + 1;
          else
            fresh[nFresh].op := flight[i].op;
            fresh[nFresh].entry := flight[i].entry;
            nFresh := nFresh + 1;
          end;
        case OP_REF:
          cover "refresh dropped by an alert" true;
          -- handed back to the refresh manager
          refCount[flight[i].bank] := refCount[flight[i].bank] + 1;
        else
        end;
      end;
    end;
  end;

  -- replayed entries are older than the ones still owed
  for i : OwedIdx do
    if i < owedCount then
      fresh[nFresh] := owed[i];
      nFresh := nFresh + 1;
    end;
  end;
  undefine owed;
  owedCount := 0;
  for i : OwedIdx do
    if i < nReplayed then
      pushOwed(replayed[i].op, replayed[i].entry);
    end;
  end;
  for i : OwedIdx do
    if i < nFresh then
      pushOwed(fresh[i].op, fresh[i].entry);
    end;
  end;

  alertRun := alertRun + 1;
  if fatal then
    mode := M_FATAL;
  else
    mode := M_CLEAR;
  end;
end;

procedure finishRecovery();
begin
  if mode = M_RUN & owedCount = 0 & !recoveryInFlight() then
    alertRun := 0;
  end;
end;

procedure startReset();
begin
  undefine entries;
  undefine flight;
  undefine owed;
  for e : EntryId do
    entries[e].state := E_FREE;
  end;
  for l : LineId do
    youngest[l] := NUM_ENTRIES;
    lastVersion[l] := 0;
    stackMem[l].ver := 0;
    stackMem[l].poison := false;
    stackMem[l].damaged := false;
  end;
  for b : BankId do
    ctrlOpen[b] := false;
    stackOpen[b] := false;
    refCount[b] := 0;
    stackDebt[b] := 0;
  end;
  mode := M_RUN;
  flightCount := 0;
  owedCount := 0;
  alertRun := 0;
  readsIn := 0;
  readsOut := 0;
  writesIn := 0;
  stackErr := false;
  faultsLeft := MAX_FAULTS;
  ticksLeft := MAX_TICKS;
end;

startstate "reset"
begin
  startReset();
end;

-- AXI master

ruleset e : EntryId; l : LineId do
  rule "enqueue read"
    !isWriteEntry(e) & lowestFree(e)
    & readsIn < NUM_READS & mode != M_FATAL
  ==>
  begin
    undefine entries[e];
    entries[e].state := E_PEND;
    entries[e].line := l;
    entries[e].link := youngest[l];
    entries[e].expect := lastVersion[l];
    entries[e].retries := 0;
    entries[e].faulty := false;
    entries[e].seq := readsIn;
    youngest[l] := e;
    readsIn := readsIn + 1;
  end;
end;

ruleset e : EntryId; l : LineId; partial : boolean do
  rule "enqueue write"
    isWriteEntry(e) & lowestFree(e)
    & writesIn < NUM_WRITES & mode != M_FATAL
  ==>
  begin
    undefine entries[e];
    entries[e].line := l;
    entries[e].link := youngest[l];
    entries[e].retries := 0;
    entries[e].faulty := false;
    entries[e].wpeRetries := 0;
    entries[e].expect := lastVersion[l];
    entries[e].data.ver := writesIn + 1;
    entries[e].data.poison := false;
    entries[e].data.damaged := false;
    if partial then
      entries[e].state := E_MERGE;
    else
      entries[e].state := E_PEND;
    end;
    youngest[l] := e;
    lastVersion[l] := writesIn + 1;
    writesIn := writesIn + 1;
  end;
end;

rule "R channel"
  exists e : EntryId do
    !isWriteEntry(e) & entries[e].state = E_READY & entries[e].seq = readsOut
  end
==>
begin
  for e : EntryId do
    if !isWriteEntry(e) & entries[e].state = E_READY then
      if entries[e].seq = readsOut then
        assert entries[e].result.poison
             | entries[e].result.ver = entries[e].expect
             "read returned neither the last write nor poison";
        freeEntry(e);
      end;
    end;
  end;
  readsOut := readsOut + 1;
end;

-- scheduler, frozen outside M_RUN

ruleset e : EntryId; f : Fault do
  rule "activate"
    mode = M_RUN & eligible(e) & !ctrlOpen[lineBank(entries[e].line)]
    & !(lineBank(entries[e].line) = REFRESH_BANK
        & refCount[REFRESH_BANK] >= REFRESH_LIMIT - 1)
    & canIssue(OP_ACT) & faultFits(OP_ACT, 0, f)
  ==>
  begin
    issue(OP_ACT, lineBank(entries[e].line), e, f, false, false);
  end;

  rule "column command"
    mode = M_RUN & eligible(e) & ctrlOpen[lineBank(entries[e].line)]
    & canIssue(OP_RD) & faultFits(columnOp(e), e, f)
  ==>
  begin
    issue(columnOp(e), lineBank(entries[e].line), e, f, false, false);
    if entries[e].state = E_MERGE then
      entries[e].state := E_MERGE_FLIGHT;
    else
      entries[e].state := E_FLIGHT;
    end;
  end;
end;

ruleset b : BankId; f : Fault do
  rule "precharge"
    ctrlOpen[b] & canIssue(OP_PRE) & faultFits(OP_PRE, 0, f)
    & (mode = M_RUN | refreshAllowed(b))
    & refCount[b] > 0
  ==>
  begin
    issue(OP_PRE, b, 0, f, false, false);
  end;

  rule "refresh"
    !ctrlOpen[b] & refreshAllowed(b) & canIssue(OP_REF)
    & faultFits(OP_REF, 0, f)
  ==>
  begin
    issue(OP_REF, b, 0, f, false, false);
  end;

  -- one refresh interval of bank b
  rule "refresh tick"
    b = REFRESH_BANK & ticksLeft > 0 & mode != M_FATAL
    & refCount[b] + refInFlight(b) < REFRESH_LIMIT
  ==>
  begin
    ticksLeft := ticksLeft - 1;
    refCount[b] := refCount[b] + 1;
    stackDebt[b] := stackDebt[b] + 1;
  end;
end;

-- retry engine

ruleset f : Fault do
  rule "clearing write"
    mode = M_CLEAR & canIssue(OP_MRW) & faultFits(OP_MRW, 0, f)
  ==>
  begin
    issue(OP_MRW, 0, 0, f, true, false);
    mode := M_PREA;
  end;

  rule "precharge all"
    mode = M_PREA & canIssue(OP_PREA) & faultFits(OP_PREA, 0, f)
  ==>
  begin
    issue(OP_PREA, 0, 0, f, true, false);
    mode := M_REPLAY;
  end;

  rule "replay"
    mode = M_REPLAY & owedCount > 0 & flightCount < FLIGHT_DEPTH
    & faultFits(replayOp(), owed[0].entry, f)
  ==>
  var e : EntryId;
      b : BankId;
  begin
    e := owed[0].entry;
    b := lineBank(entries[e].line);
    if !ctrlOpen[b] then
      issue(OP_ACT, b, e, f, true, false);
    else
      cover "replay with a younger command owed" owedCount > 1;
      issue(owed[0].op, b, e, f, true, true);
      popOwed();
    end;
  end;
end;

rule "replay done"
  mode = M_REPLAY & owedCount = 0
==>
begin
  mode := M_RUN;
  finishRecovery();
end;

-- fatal: SLVERR for every outstanding read, writes are abandoned
ruleset e : EntryId do
  rule "fatal answer"
    mode = M_FATAL & entries[e].state != E_FREE & entries[e].state != E_READY
  ==>
  begin
    if isWriteEntry(e) then
      clearChain(e);
      freeEntry(e);
    else
      entries[e].result := poisonWord();
      entries[e].state := E_READY;
      clearChain(e);
    end;
  end;
end;

-- a finished run starts over, so only a stuck state is a deadlock
rule "run complete"
  flightCount = 0 & owedCount = 0
  & (mode = M_FATAL
     | (mode = M_RUN & readsIn = NUM_READS & writesIn = NUM_WRITES
        & ticksLeft = 0 & refCount[REFRESH_BANK] = 0))
  & forall e : EntryId do entries[e].state = E_FREE end
==>
begin
  assert readsOut = readsIn "read without a response";
  startReset();
end;

rule "fatal drops owed"
  mode = M_FATAL & owedCount > 0
==>
begin
  undefine owed;
  owedCount := 0;
end;

-- stack takes the oldest command it has not seen

-- read beat, taken just before the alert horizon of its command

ruleset i : FlightIdx; eccFixes : boolean do
  rule "read beat"
    i = 0 & i < flightCount & flight[i].op = OP_RD
    & !flight[i].beatSeen
  ==>
  var e : EntryId;
  begin
    flight[i].beatSeen := true;
    e := flight[i].entry;
    if mode = M_FATAL then
      -- reads were already answered
    else
    switch flight[i].beat
    case BEAT_GOOD:
      deliverRead(e, decode(flight[i].beatWord, false, eccFixes));
    case BEAT_BAD:
      if entries[e].retries < LINK_RETRIES then
        linkRetry(e);
      else
        deliverRead(e, decode(flight[i].beatWord, true, eccFixes));
      end;
    case BEAT_NONE:
      -- held until the alert horizon
    end;
    end;
  end;
end;

-- alert horizon of the oldest command

-- the limit register is chosen at the second consecutive alert: 2 makes
-- it fatal, 3 does not
ruleset fatal : boolean do
rule "command status"
  flightCount > 0
  & (flight[0].op != OP_RD | flight[0].beatSeen)
  & (fatal -> (flight[0].alert & !flight[0].covered & mode != M_FATAL
               & alertRun + 1 = FATAL_ALERTS))
==>
var e : EntryId;
begin
  alias c : flight[0] do
    if mode = M_FATAL then
      -- only the repeated clearing write and stale returns arrive here
    elsif c.alert then
      if c.covered then
        error "second alert while the stack drops commands";
      end;
      cover "recovery restarted" mode != M_RUN;
      takeAlert(fatal);
    elsif c.covered then
      if c.executed & c.op != OP_MRW then
        error "command marked owed was executed by the stack";
      end;
    else
      switch c.op
      case OP_RD:
        e := c.entry;
        if c.beat = BEAT_NONE then
          -- missing beat not covered by an alert is a link failure
          if entries[e].retries < LINK_RETRIES then
            linkRetry(e);
          else
            deliverRead(e, poisonWord());
          end;
        end;
      case OP_WR:
        e := c.entry;
        if !c.executed then
          error "write confirmed but never stored";
        end;
        cover "write-parity resends spent" c.wpe & entries[e].wpeRetries = WPE_RETRIES;
        if c.wpe & entries[e].wpeRetries < WPE_RETRIES then
          entries[e].wpeRetries := entries[e].wpeRetries + 1;
          entries[e].state := E_PEND;
        else
          confirmWrite(e);
        end;
      case OP_REF:
        if !c.executed then
          error "refresh counted done but never run";
        end;
      else
      end;
    end;
  end;
  popFlight();
  finishRecovery();
end;
end;

-- properties

invariant "one command per line in flight"
  mode = M_FATAL
  | forall l : LineId do
    forall j : EntryId do
      forall k : EntryId do
        (j != k
         & entries[j].state != E_FREE & entries[j].state != E_READY
         & entries[k].state != E_FREE & entries[k].state != E_READY
         & entries[j].line = l & entries[k].line = l)
        -> (entries[j].link != NUM_ENTRIES | entries[k].link != NUM_ENTRIES)
      end
    end
  end;

invariant "refresh debt within the postponement limit"
  forall b : BankId do
    stackDebt[b] <= REFRESH_LIMIT
  end;

invariant "refresh accounting"
  mode = M_FATAL
  | forall b : BankId do
      stackDebt[b] = refCount[b] + refUnexecuted(b)
    end;

invariant "bank state rebuilt after recovery"
  (mode = M_RUN & flightCount = 0 & !stackErr)
  -> forall b : BankId do ctrlOpen[b] = stackOpen[b] end;

invariant "one response per read"
  readsOut <= readsIn;

invariant "idle means answered"
  (forall e : EntryId do entries[e].state = E_FREE end)
  -> readsOut = readsIn;

cover "fatal"
  mode = M_FATAL;
