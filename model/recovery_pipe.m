-- Iloilo-HBMC alert recovery: retry pipeline, one rule firing per clock cycle

const
  NUM_BANKS     : 2;
  NUM_LINES     : 3;
  NUM_READ_ENT  : 2;
  NUM_ENTRIES   : 3;
  MAX_READS     : 2;
  MAX_WRITES    : 1;
  WINDOW_DEPTH  : 4;

  -- latencies and timers in controller cycles
  RL            : 2;
  ALERT_LAT     : 3;
  WPE_LAT       : 2;
  HORIZON       : 3;
  T_RCD         : 3;
  T_RP          : 1;

  -- a count is only compared with its limit, so 1 reaches both outcomes
  LINK_RETRIES  : 1;
  WPE_RETRIES   : 1;
  -- the consecutive-alert limit, 2 or (with two faults) never reached
  FATAL_ALERTS  : 2;
  REFRESH_LIMIT : 2;
  REFRESH_BANK  : 0;
  MAX_TICKS     : 1;

  MAX_FAULTS    : 2;

  -- false reproduces the plan as first written
  REFRESH_HOLD_FIX   : true;
  HAZARD_BYPASS      : true;
  CLEAR_WRITE_ALERTS : true;

  -- false reproduces the engine that requested in the cycle a write-parity
  -- error is marked
  WPE_HOLD_FIX       : true;

type
  BankId    : 0 .. NUM_BANKS - 1;
  LineId    : 0 .. NUM_LINES - 1;
  EntryId   : 0 .. NUM_ENTRIES - 1;
  LinkId    : 0 .. NUM_ENTRIES;
  Version   : 0 .. MAX_WRITES;
  LinkCount : 0 .. LINK_RETRIES;
  WpeCount  : 0 .. WPE_RETRIES;
  Age       : 0 .. HORIZON;
  WinIdx    : 0 .. WINDOW_DEPTH - 1;
  WinCnt    : 0 .. WINDOW_DEPTH;
  Timer     : 0 .. T_RCD;
  RefCount  : 0 .. REFRESH_LIMIT + 2;

  Word : record
    ver     : Version;
    poison  : boolean;
    damaged : boolean;
  end;

  Opcode    : enum { OP_NONE, OP_ACT, OP_PRE, OP_PREA, OP_RD, OP_WR, OP_REF, OP_MRW };
  Fault     : enum { F_NONE, F_PARITY, F_LINK_BAD, F_LINK_LOST, F_WPE };
  EntryState: enum { E_FREE, E_NEW, E_STAGED, E_PEND, E_FLIGHT, E_HELD, E_READY };
  Mode      : enum { M_RUN, M_CLEAR, M_PREA, M_REPLAY, M_FATAL };
  Request   : enum { REQ_NONE, REQ_READ, REQ_WRITE };
  Source    : enum { S_NONE, S_REPLAY, S_OPEN, S_AHEAD, S_FAR, S_OTHER };
  PickId    : 0 .. 2 * NUM_ENTRIES + 2;
  ReqId     : 0 .. 2 * NUM_LINES;

  -- one command of the cycle and where it came from
  Pick : record
    op     : Opcode;
    bank   : BankId;
    entry  : EntryId;
    source : Source;
  end;

  WinEntry : record
    op    : Opcode;
    entry : EntryId;
    age   : Age;
    owed  : boolean;
    ghostExecuted : boolean;
  end;

  Entry : record
    state   : EntryState;
    line    : LineId;
    link    : LinkId;
    data    : Word;
    expect  : Version;
    retries : LinkCount;
    wpeRetries : WpeCount;
    result  : Word;
  end;

  Beat : record
    valid    : boolean;
    word     : Word;
    parityOk : boolean;
  end;

  Tag : record
    valid : boolean;
    entry : EntryId;
  end;

  -- registered pick of the retry engine
  Slot : record
    valid : boolean;
    entry : EntryId;
  end;

var
  -- controller
  mode        : Mode;
  entries     : array [EntryId] of Entry;
  youngest    : array [LineId] of LinkId;
  window      : array [WinIdx] of WinEntry;
  winCount    : WinCnt;
  ctrlOpen    : array [BankId] of boolean;
  bankSeen    : array [BankId] of boolean;
  ctrlTimer   : array [BankId] of Timer;
  refCount    : RefCount;
  tagLine     : array [1 .. RL] of Tag;
  alertRun    : 0 .. FATAL_ALERTS;
  quietCycles : 0 .. HORIZON;
  readsIn     : 0 .. MAX_READS;
  readsOut    : 0 .. MAX_READS;
  writesIn    : 0 .. MAX_WRITES;
  firstLineUsed : boolean;

  -- retry engine picks and look-ahead
  current     : Slot;
  next        : Slot;
  nextAhead   : boolean;
  check       : Slot;
  far         : Slot;
  scanned     : array [EntryId] of boolean;
  markPending : boolean;
  replayLast  : boolean;
  -- The engine request follows from the rest of the state. It is kept in it
  -- so that the guards of the cycle rule do not each work it out again.
  engine      : Pick;

  -- stack
  stackErr    : boolean;
  stackOpen   : array [BankId] of boolean;
  stackMem    : array [LineId] of Word;
  stackDebt   : RefCount;
  alertPipe   : array [1 .. ALERT_LAT] of boolean;
  wpePipe     : array [1 .. WPE_LAT] of Tag;
  beatPipe    : array [1 .. RL] of Beat;

  -- reference memory and fault budget
  lastVersion : array [LineId] of Version;
  faultsLeft  : 0 .. MAX_FAULTS;
  ticksLeft   : 0 .. MAX_TICKS;

-- helpers

-- request choices: none, then a read and a write per line
function reqKind(r : ReqId) : Request;
begin
  if r = 0 then
    return REQ_NONE;
  elsif r <= NUM_LINES then
    return REQ_READ;
  end;
  return REQ_WRITE;
end;

function reqLine(r : ReqId) : LineId;
begin
  if r = 0 then
    return 0;
  elsif r <= NUM_LINES then
    return r - 1;
  end;
  return r - 1 - NUM_LINES;
end;

-- lines 0 and 2 share bank 0 and its only row
function lineBank(l : LineId) : BankId;
begin
  return l % NUM_BANKS;
end;

function isWriteEntry(e : EntryId) : boolean;
begin
  return e >= NUM_READ_ENT;
end;

function columnOp(e : EntryId) : Opcode;
begin
  if isWriteEntry(e) then
    return OP_WR;
  end;
  return OP_RD;
end;

function windowed(op : Opcode) : boolean;
begin
  return op = OP_RD | op = OP_WR | op = OP_REF;
end;

function active(e : EntryId) : boolean;
begin
  return entries[e].state != E_FREE & entries[e].state != E_READY;
end;

function eligible(e : EntryId) : boolean;
begin
  return entries[e].state = E_PEND & entries[e].link = NUM_ENTRIES;
end;

function bankOf(e : EntryId) : BankId;
begin
  return lineBank(entries[e].line);
end;

function allTimersDone() : boolean;
begin
  return forall b : BankId do ctrlTimer[b] = 0 end;
end;

function actLegal(b : BankId) : boolean;
begin
  return !ctrlOpen[b] & ctrlTimer[b] = 0;
end;

function colLegal(b : BankId) : boolean;
begin
  return ctrlOpen[b] & ctrlTimer[b] = 0;
end;

function urgent() : boolean;
begin
  return refCount >= REFRESH_LIMIT - 1;
end;

function poisonWord() : Word;
var w : Word;
begin
  w.ver := 0;
  w.poison := true;
  w.damaged := false;
  return w;
end;

-- ECC always corrects here: an uncorrectable result is only poison, which
-- every check accepts
function decode(w : Word) : Word;
var r : Word;
begin
  if w.poison then
    return poisonWord();
  end;
  r.ver := w.ver;
  r.poison := false;
  r.damaged := false;
  return r;
end;

-- refresh may go in this mode
function refreshMode() : boolean;
begin
  switch mode
  case M_RUN:
    return true;
  case M_REPLAY:
    return urgent();
  case M_CLEAR, M_PREA:
    return !REFRESH_HOLD_FIX & urgent();
  else
    return false;
  end;
end;

-- window lookups

function windowIndexOf(e : EntryId) : WinCnt;
begin
  for i : WinIdx do
    if i < winCount then
      if window[i].op != OP_REF & window[i].entry = e then
        return i;
      end;
    end;
  end;
  return WINDOW_DEPTH;
end;

function owedAt(i : WinIdx) : boolean;
begin
  return i < winCount & window[i].op != OP_REF & window[i].owed;
end;

function isOwed(e : EntryId) : boolean;
var w : WinCnt;
begin
  w := windowIndexOf(e);
  return w < WINDOW_DEPTH & window[w].owed;
end;

-- oldest owed column command, leaving out one entry when skip is valid
function firstOwed(skip : Slot) : Slot;
var s : Slot;
begin
  undefine s;
  s.valid := false;
  for i : WinIdx do
    if !s.valid & owedAt(i) then
      if !(skip.valid & window[i].entry = skip.entry) then
        s.valid := true;
        s.entry := window[i].entry;
      end;
    end;
  end;
  return s;
end;

function noSlot() : Slot;
var s : Slot;
begin
  undefine s;
  s.valid := false;
  return s;
end;

function inSlot(s : Slot; e : EntryId) : boolean;
begin
  return s.valid & s.entry = e;
end;

-- look-ahead stage one: oldest owed column command not yet looked at
function scanPick() : Slot;
var s : Slot;
    e : EntryId;
begin
  undefine s;
  s.valid := false;
  for i : WinIdx do
    if !s.valid & owedAt(i) then
      e := window[i].entry;
      if !scanned[e] & !inSlot(current, e) & !inSlot(next, e)
         & !inSlot(check, e) & !inSlot(far, e) then
        s.valid := true;
        s.entry := e;
      end;
    end;
  end;
  return s;
end;

-- look-ahead stage two: an older owed column command needs the same bank
function checkClash() : boolean;
var w : WinCnt;
begin
  if !check.valid then
    return false;
  end;
  w := windowIndexOf(check.entry);
  return exists i : WinIdx do
    i < w & owedAt(i) & bankOf(window[i].entry) = bankOf(check.entry)
  end;
end;

-- look-ahead stage three: its bank is open or it is no longer owed
function farDrop() : boolean;
begin
  return !isOwed(far.entry) | bankSeen[bankOf(far.entry)];
end;

-- request of the retry engine this cycle, S_NONE when it has none
function engineRequest() : Pick;
var p : Pick;
    cb : BankId;
    nb : BankId;
    fb : BankId;
    waiting : boolean;
begin
  undefine p;
  p.op := OP_NONE;
  p.source := S_NONE;
  switch mode
  case M_CLEAR:
    p.op := OP_MRW;
    p.source := S_OTHER;
  case M_PREA:
    p.op := OP_PREA;
    p.source := S_OTHER;
  case M_REPLAY, M_RUN:
    if current.valid & !markPending & !(WPE_HOLD_FIX & wpePipe[1].valid) then
      cb := bankOf(current.entry);
      waiting := bankSeen[cb] & !colLegal(cb);
      if next.valid & nextAhead then
        nb := bankOf(next.entry);
      end;
      if waiting & next.valid & nextAhead & nb != cb & !bankSeen[nb] & actLegal(nb) then
        p.op := OP_ACT;
        p.bank := nb;
        p.source := S_AHEAD;
      elsif mode = M_REPLAY & waiting & far.valid & !farDrop()
            & actLegal(bankOf(far.entry)) then
        fb := bankOf(far.entry);
        p.op := OP_ACT;
        p.bank := fb;
        p.source := S_FAR;
      elsif bankSeen[cb] then
        p.op := columnOp(current.entry);
        p.bank := cb;
        p.entry := current.entry;
        p.source := S_REPLAY;
      else
        p.op := OP_ACT;
        p.bank := cb;
        p.source := S_OPEN;
      end;
    end;
  else
  end;
  return p;
end;

-- the issue stage grants a request only when it is legal
function requestLegal(p : Pick) : boolean;
begin
  switch p.op
  case OP_MRW:
    return true;
  case OP_PREA:
    return allTimersDone();
  case OP_ACT:
    return actLegal(p.bank);
  case OP_RD, OP_WR:
    return colLegal(p.bank);
  else
    return false;
  end;
end;

-- a scheduler or refresh choice, with the retry engine holding the pickers or not
function pickLegal(p : Pick; held : boolean) : boolean;
begin
  switch p.op
  case OP_NONE:
    return true;
  case OP_ACT:
    return !held & eligible(p.entry) & actLegal(p.bank)
         & !(p.bank = REFRESH_BANK & urgent());
  case OP_RD:
    return !held & eligible(p.entry) & !isWriteEntry(p.entry) & colLegal(p.bank);
  case OP_WR:
    return !held & eligible(p.entry) & isWriteEntry(p.entry) & colLegal(p.bank);
  case OP_PRE:
    return p.bank = REFRESH_BANK & refCount > 0 & refreshMode()
         & ctrlOpen[p.bank] & ctrlTimer[p.bank] = 0;
  case OP_REF:
    return p.bank = REFRESH_BANK & refCount > 0 & refreshMode()
         & !ctrlOpen[p.bank] & ctrlTimer[p.bank] = 0;
  else
    return false;
  end;
end;

function faultFits(op : Opcode; f : Fault) : boolean;
begin
  if f = F_NONE then
    return true;
  end;
  if faultsLeft = 0 then
    return false;
  end;
  if stackErr then
    return f = F_PARITY & op = OP_MRW;
  end;
  switch f
  case F_PARITY:
    return op != OP_NONE & op != OP_ACT;
  case F_LINK_BAD, F_LINK_LOST:
    return op = OP_RD;
  case F_WPE:
    return op = OP_WR;
  else
    return false;
  end;
end;

-- window and queues

procedure removeWindow(i : WinIdx);
begin
  for k : WinIdx do
    if k >= i & k + 1 < winCount then
      window[k] := window[k + 1];
    end;
  end;
  winCount := winCount - 1;
  undefine window[winCount];
end;

procedure clearChain(e : EntryId);
begin
  for k : EntryId do
    -- without the bypass a link registered this cycle survives the retirement
    if active(k) & (HAZARD_BYPASS | entries[k].state != E_STAGED) then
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
  entries[e].result := w;
  entries[e].state := E_READY;
  clearChain(e);
end;

procedure linkFailure(e : EntryId; w : Word; haveData : boolean);
begin
  if entries[e].retries < LINK_RETRIES then
    entries[e].retries := entries[e].retries + 1;
    entries[e].state := E_PEND;
  elsif haveData then
    retireRead(e, decode(w));
  else
    retireRead(e, poisonWord());
  end;
end;

function firstFree(write : boolean) : EntryId;
begin
  for x : EntryId do
    if entries[x].state = E_FREE & isWriteEntry(x) = write then
      return x;
    end;
  end;
  error "no free entry";
end;

-- one clock cycle

procedure cycle(p : Pick; f : Fault; fatal : boolean);
var c : Pick;
    alertNow : boolean;
    wpeNow : Tag;
    beatNow : Beat;
    tagNow : Tag;
    e : EntryId;
    w : WinCnt;
    k : WinCnt;
    executed : boolean;
    startMode : Mode;
    openBefore : array [BankId] of boolean;
    replayPick : Slot;
    secondPick : Slot;
    scan : Slot;
    clash : boolean;
    drop : boolean;
    granted : boolean;
    farFree : boolean;
    wpeMarked : boolean;
    aheadNew : boolean;
    currentBefore : boolean;
begin
  -- enqueue: the compare cycle, then pending
  for x : EntryId do
    if entries[x].state = E_STAGED then
      entries[x].state := E_PEND;
    elsif entries[x].state = E_NEW then
      entries[x].state := E_STAGED;
    end;
  end;

  -- state at the clock edge, read by the registered stages of the engine
  startMode := mode;
  openBefore := ctrlOpen;
  currentBefore := current.valid;
  replayPick := firstOwed(noSlot());
  secondPick := firstOwed(current);
  scan := scanPick();
  clash := checkClash();
  cover "look-ahead skips a command behind an older one to its bank" clash;
  cover "three owed column commands"
    forall x : EntryId do isOwed(x) end;
  if far.valid then
    drop := farDrop();
  else
    drop := false;
  end;

  -- returns of this cycle
  alertNow := alertPipe[1];
  wpeNow := wpePipe[1];
  beatNow := beatPipe[1];
  tagNow := tagLine[1];
  for i : 1 .. ALERT_LAT - 1 do
    alertPipe[i] := alertPipe[i + 1];
  end;
  alertPipe[ALERT_LAT] := false;
  for i : 1 .. WPE_LAT - 1 do
    wpePipe[i] := wpePipe[i + 1];
  end;
  undefine wpePipe[WPE_LAT];
  wpePipe[WPE_LAT].valid := false;
  for i : 1 .. RL - 1 do
    beatPipe[i] := beatPipe[i + 1];
    tagLine[i] := tagLine[i + 1];
  end;
  undefine beatPipe[RL];
  beatPipe[RL].valid := false;
  undefine tagLine[RL];
  tagLine[RL].valid := false;

  -- issue stage: the retry engine first, then refresh and scheduler
  c := p;
  if !alertNow then
    if engine.op != OP_NONE & requestLegal(engine) then
      c := engine;
    end;
  end;
  granted := c.source != S_NONE & c.source != S_OTHER;
  cover "replays back to back" replayLast & c.source = S_REPLAY;
  cover "activate for the second pick" c.source = S_AHEAD;
  cover "activate from the look-ahead pipeline" c.source = S_FAR;
  cover "write-parity resend in normal issue" c.source = S_REPLAY & mode = M_RUN;
  cover "recovery restarted in replay" alertNow & mode = M_REPLAY;
  cover "urgent refresh during the replay" c.op = OP_REF & mode = M_REPLAY;
  replayLast := c.source = S_REPLAY;

  if c.op != OP_NONE then
    -- stack executes in the same cycle
    executed := false;
    if stackErr then
      if c.op = OP_MRW then
        if f != F_PARITY then
          stackErr := false;
          executed := true;
        elsif CLEAR_WRITE_ALERTS then
          alertPipe[ALERT_LAT] := true;
        end;
      end;
    elsif f = F_PARITY then
      stackErr := true;
      alertPipe[ALERT_LAT] := true;
    else
      executed := true;
      switch c.op
      case OP_ACT:
        if stackOpen[c.bank] then
          error "activate to an open bank";
        end;
        stackOpen[c.bank] := true;
      case OP_PRE:
        stackOpen[c.bank] := false;
      case OP_PREA:
        for b : BankId do
          stackOpen[b] := false;
        end;
      case OP_RD:
        if !stackOpen[c.bank] then
          error "read to a closed bank";
        end;
        if f != F_LINK_LOST then
          beatPipe[RL].valid := true;
          beatPipe[RL].word := stackMem[entries[c.entry].line];
          beatPipe[RL].parityOk := f != F_LINK_BAD;
        end;
      case OP_WR:
        if !stackOpen[c.bank] then
          error "write to a closed bank";
        end;
        stackMem[entries[c.entry].line] := entries[c.entry].data;
        if f = F_WPE then
          stackMem[entries[c.entry].line].damaged := true;
          wpePipe[WPE_LAT].valid := true;
          wpePipe[WPE_LAT].entry := c.entry;
        end;
      case OP_REF:
        if stackOpen[c.bank] then
          error "refresh to an open bank";
        end;
        if stackDebt > 0 then
          stackDebt := stackDebt - 1;
        end;
      else
      end;
    end;
    if f != F_NONE then
      faultsLeft := faultsLeft - 1;
    end;

    -- controller view and window
    switch c.op
    case OP_ACT:
      ctrlOpen[c.bank] := true;
      ctrlTimer[c.bank] := T_RCD;
    case OP_PRE:
      ctrlOpen[c.bank] := false;
      ctrlTimer[c.bank] := T_RP;
    case OP_PREA:
      for b : BankId do
        ctrlOpen[b] := false;
        ctrlTimer[b] := T_RP;
      end;
      mode := M_REPLAY;
    case OP_MRW:
      mode := M_PREA;
    case OP_REF:
      refCount := refCount - 1;
      ctrlTimer[c.bank] := T_RP;
    case OP_RD, OP_WR:
      entries[c.entry].state := E_FLIGHT;
      tagLine[RL].valid := c.op = OP_RD;
      if c.op = OP_RD then
        tagLine[RL].entry := c.entry;
      end;
    else
    end;

    -- a replay keeps its window place, so owed entries stay in issue order
    w := WINDOW_DEPTH;
    if c.op = OP_RD | c.op = OP_WR then
      w := windowIndexOf(c.entry);
    end;
    if w < WINDOW_DEPTH then
      assert c.source = S_REPLAY "scheduler command for an entry in the window";
      assert window[w].owed "replay of a command that is not owed";
      assert !exists i : WinIdx do i < w & owedAt(i) end
        "replay out of window order";
      window[w].owed := false;
      window[w].age := 0;
      window[w].ghostExecuted := executed;
    elsif windowed(c.op) then
      assert c.source != S_REPLAY "replay without a window entry";
      assert winCount < WINDOW_DEPTH "window overflow";
      window[winCount].op := c.op;
      if c.op != OP_REF then
        window[winCount].entry := c.entry;
      end;
      window[winCount].age := 0;
      window[winCount].owed := false;
      window[winCount].ghostExecuted := executed;
      winCount := winCount + 1;
    end;
  end;

  -- alert marks the failing command and everything after it
  if alertNow & mode != M_FATAL then
    k := 0;
    while k < winCount do
      if !window[k].owed & window[k].age <= ALERT_LAT then
        if window[k].ghostExecuted then
          error "command marked owed was executed by the stack";
        end;
        if window[k].op = OP_REF then
          cover "refresh dropped by an alert" true;
          -- owed again, its timer cancelled
          refCount := refCount + 1;
          ctrlTimer[REFRESH_BANK] := 0;
          removeWindow(k);
        else
          window[k].owed := true;
          undefine window[k].age;
          k := k + 1;
        end;
      else
        k := k + 1;
      end;
    end;
    alertRun := alertRun + 1;
    quietCycles := 0;
    if fatal then
      mode := M_FATAL;
    else
      mode := M_CLEAR;
    end;
  end;

  -- read tag line at RL
  if tagNow.valid & mode != M_FATAL then
    e := tagNow.entry;
    w := windowIndexOf(e);
    assert w < WINDOW_DEPTH "read tag without a window entry";
    if window[w].owed then
      assert !beatNow.valid "beat for a dropped read";
    elsif !beatNow.valid then
      -- held until the alert horizon
      entries[e].state := E_HELD;
    else
      -- a read that returned data cannot be covered by an alert
      removeWindow(w);
      if beatNow.parityOk then
        retireRead(e, decode(beatNow.word));
      else
        linkFailure(e, beatNow.word, true);
      end;
    end;
  end;

  -- write-parity error: the write is owed again and the engine resends it
  wpeMarked := false;
  if wpeNow.valid & mode != M_FATAL then
    e := wpeNow.entry;
    w := windowIndexOf(e);
    if w < WINDOW_DEPTH then
      if !window[w].owed then
        if entries[e].wpeRetries < WPE_RETRIES then
          entries[e].wpeRetries := entries[e].wpeRetries + 1;
          window[w].owed := true;
          undefine window[w].age;
          wpeMarked := true;
          if c.source = S_REPLAY then
            if windowIndexOf(c.entry) > w then
              error "replay granted ahead of an older write owed again";
            end;
          end;
        end;
      end;
    end;
  end;

  -- window ageing, commands past the horizon are done
  k := 0;
  while k < winCount do
    if !window[k].owed then
      if window[k].age = HORIZON then
        switch window[k].op
        case OP_REF:
          if !window[k].ghostExecuted then
            error "refresh counted done but never run";
          end;
        case OP_WR:
          e := window[k].entry;
          if !window[k].ghostExecuted then
            error "write confirmed but never stored";
          end;
          assert stackMem[entries[e].line].ver = entries[e].data.ver
            "write confirmed but the stack holds other data";
          clearChain(e);
          freeEntry(e);
        case OP_RD:
          e := window[k].entry;
          if entries[e].state = E_HELD then
            linkFailure(e, poisonWord(), false);
          end;
        else
        end;
        removeWindow(k);
      else
        window[k].age := window[k].age + 1;
        k := k + 1;
      end;
    else
      k := k + 1;
    end;
  end;

  -- engine picks: the grant moves the second pick up
  aheadNew := false;
  if granted & c.source = S_REPLAY then
    current := secondPick;
  else
    aheadNew := current.valid & secondPick.valid & replayPick.valid
              & replayPick.entry = current.entry;
    current := replayPick;
  end;
  next := secondPick;
  nextAhead := aheadNew;
  if !next.valid then
    nextAhead := false;
  end;

  -- look-ahead pipeline
  if startMode != M_REPLAY | alertNow | markPending | wpeMarked then
    if startMode != M_REPLAY then
      for x : EntryId do
        scanned[x] := false;
      end;
    end;
    check := noSlot();
    far := noSlot();
  else
    farFree := !far.valid | drop | (granted & c.source = S_FAR);
    if far.valid & (drop | (granted & c.source = S_FAR)) then
      scanned[far.entry] := true;
    end;
    if check.valid & clash then
      scanned[check.entry] := true;
    end;
    if check.valid & !clash & farFree then
      far := check;
      check := scan;
    elsif !check.valid | clash then
      if farFree then
        far := noSlot();
      end;
      check := scan;
    elsif farFree then
      far := noSlot();
    end;
  end;
  markPending := wpeMarked;

  -- recovery ends once nothing is owed
  if mode = M_REPLAY & startMode = M_REPLAY & !replayPick.valid & !currentBefore then
    mode := M_RUN;
  end;
  if mode != M_RUN then
    quietCycles := 0;
  elsif alertRun = 0 then
    quietCycles := 0;
  elsif quietCycles < HORIZON then
    quietCycles := quietCycles + 1;
  else
    alertRun := 0;
    quietCycles := 0;
  end;

  -- fatal: SLVERR for every outstanding read, writes abandoned
  if mode = M_FATAL then
    for x : EntryId do
      if active(x) then
        if isWriteEntry(x) then
          freeEntry(x);
        else
          entries[x].result := poisonWord();
          entries[x].state := E_READY;
        end;
      end;
    end;
    undefine window;
    winCount := 0;
    for l : LineId do
      youngest[l] := NUM_ENTRIES;
    end;
    current := noSlot();
    next := noSlot();
    nextAhead := false;
    check := noSlot();
    far := noSlot();
    for x : EntryId do
      scanned[x] := false;
    end;
    markPending := false;
    replayLast := false;
  end;

  -- R channel
  for x : EntryId do
    if !isWriteEntry(x) & entries[x].state = E_READY then
      assert entries[x].result.poison
           | entries[x].result.ver = entries[x].expect
           "read returned neither the last write nor poison";
      freeEntry(x);
      readsOut := readsOut + 1;
    end;
  end;

  -- timers and refresh interval
  bankSeen := openBefore;
  for b : BankId do
    if ctrlTimer[b] > 0 then
      ctrlTimer[b] := ctrlTimer[b] - 1;
    end;
  end;
  engine := engineRequest();
end;

-- a request is allocated and compared with the queues at the clock edge
procedure enqueue(req : Request; line : LineId);
var e : EntryId;
begin
  e := firstFree(req = REQ_WRITE);
  undefine entries[e];
  entries[e].state := E_NEW;
  entries[e].line := line;
  entries[e].link := youngest[line];
  youngest[line] := e;
  if line = 0 then
    firstLineUsed := true;
  end;
  entries[e].retries := 0;
  if req = REQ_WRITE then
    entries[e].wpeRetries := 0;
    writesIn := writesIn + 1;
    entries[e].data.ver := writesIn;
    entries[e].data.poison := false;
    entries[e].data.damaged := false;
    lastVersion[line] := writesIn;
  else
    entries[e].expect := lastVersion[line];
    readsIn := readsIn + 1;
  end;
end;

function requestFits(req : ReqId) : boolean;
var l : LineId;
begin
  if req = 0 then
    return false;
  end;
  -- one request per cycle
  if exists x : EntryId do entries[x].state = E_NEW end then
    return false;
  end;
  l := reqLine(req);
  -- lines 0 and 2 are alike, so line 2 waits until line 0 has been used
  if l = 2 & !firstLineUsed then
    return false;
  end;
  if mode = M_FATAL then
    return false;
  end;
  if reqKind(req) = REQ_READ then
    return readsIn < MAX_READS
         & exists x : EntryId do
             !isWriteEntry(x) & entries[x].state = E_FREE
           end;
  end;
  return writesIn < MAX_WRITES
       & exists x : EntryId do
           isWriteEntry(x) & entries[x].state = E_FREE
         end;
end;

procedure startReset();
begin
  undefine entries;
  undefine window;
  undefine tagLine;
  undefine wpePipe;
  undefine beatPipe;
  for x : EntryId do
    entries[x].state := E_FREE;
    scanned[x] := false;
  end;
  for i : 1 .. RL do
    tagLine[i].valid := false;
    beatPipe[i].valid := false;
  end;
  for i : 1 .. WPE_LAT do
    wpePipe[i].valid := false;
  end;
  for i : 1 .. ALERT_LAT do
    alertPipe[i] := false;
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
    bankSeen[b] := false;
    ctrlTimer[b] := 0;
    stackOpen[b] := false;
  end;
  current := noSlot();
  next := noSlot();
  nextAhead := false;
  check := noSlot();
  far := noSlot();
  markPending := false;
  replayLast := false;
  mode := M_RUN;
  winCount := 0;
  refCount := 0;
  alertRun := 0;
  quietCycles := 0;
  readsIn := 0;
  readsOut := 0;
  writesIn := 0;
  firstLineUsed := false;
  stackErr := false;
  stackDebt := 0;
  faultsLeft := MAX_FAULTS;
  ticksLeft := MAX_TICKS;
  engine := engineRequest();
end;

startstate "reset"
begin
  startReset();
end;

-- scheduler choices: idle, activate or column command for an entry,
-- precharge or refresh of the refresh bank
function makePick(choice : PickId) : Pick;
var p : Pick;
begin
  undefine p;
  p.source := S_NONE;
  if choice = 0 then
    p.op := OP_NONE;
  elsif choice <= NUM_ENTRIES then
    p.op := OP_ACT;
    p.entry := choice - 1;
  elsif choice <= 2 * NUM_ENTRIES then
    p.entry := choice - 1 - NUM_ENTRIES;
    p.op := columnOp(p.entry);
  elsif choice = 2 * NUM_ENTRIES + 1 then
    p.op := OP_PRE;
    p.bank := REFRESH_BANK;
  else
    p.op := OP_REF;
    p.bank := REFRESH_BANK;
  end;
  if p.op = OP_ACT | p.op = OP_RD | p.op = OP_WR then
    if entries[p.entry].state = E_FREE then
      p.op := OP_NONE;
      undefine p.entry;
    else
      p.bank := bankOf(p.entry);
    end;
  end;
  return p;
end;

function choiceLegal(choice : PickId; f : Fault) : boolean;
var p : Pick;
    actual : Opcode;
begin
  -- the engine and the pickers send nothing in the cycle the alert is taken
  if alertPipe[1] then
    if choice = 0 then
      return f = F_NONE;
    end;
    p := makePick(choice);
    return !REFRESH_HOLD_FIX & (p.op = OP_PRE | p.op = OP_REF)
         & pickLegal(p, true) & faultFits(p.op, f);
  end;

  if engine.op != OP_NONE & requestLegal(engine) then
    if choice != 0 then
      return false;
    end;
    actual := engine.op;
  else
    p := makePick(choice);
    if choice != 0 & p.op = OP_NONE then
      return false;
    end;
    -- no refresh from the pin alert on, and no picks while the engine requests
    if REFRESH_HOLD_FIX & alertPipe[2] & (p.op = OP_PRE | p.op = OP_REF) then
      return false;
    end;
    if windowed(p.op) & winCount = WINDOW_DEPTH then
      return false;
    end;
    if !pickLegal(p, mode != M_RUN | engine.op != OP_NONE) then
      return false;
    end;
    actual := p.op;
  end;
  return faultFits(actual, f);
end;

function quiescent() : boolean;
begin
  return (forall x : EntryId do entries[x].state = E_FREE end)
       & winCount = 0
       & (forall i : 1 .. RL do !tagLine[i].valid & !beatPipe[i].valid end)
       & (forall i : 1 .. ALERT_LAT do !alertPipe[i] end)
       & (forall i : 1 .. WPE_LAT do !wpePipe[i].valid end)
       & (mode = M_FATAL
          | (mode = M_RUN & readsIn = MAX_READS & writesIn = MAX_WRITES
             & ticksLeft = 0 & refCount = 0 & !stackErr));
end;

-- the limit register is chosen at the second consecutive alert: 2 makes
-- it fatal, 3 does not
ruleset choice : PickId; f : Fault; fatal : boolean do
  rule "cycle"
    (fatal -> (alertPipe[1] & mode != M_FATAL & alertRun + 1 = FATAL_ALERTS))
    & choiceLegal(choice, f)
  ==>
  begin
    cycle(makePick(choice), f, fatal);
  end;
end;

-- AXI request, taken at the start of the next cycle
ruleset req : ReqId do
  rule "request"
    requestFits(req)
  ==>
  begin
    enqueue(reqKind(req), reqLine(req));
  end;
end;

-- refresh interval
rule "refresh tick"
  ticksLeft > 0 & mode != M_FATAL
==>
begin
  ticksLeft := ticksLeft - 1;
  refCount := refCount + 1;
  stackDebt := stackDebt + 1;
  engine := engineRequest();
end;

-- a finished run starts over, so only a stuck state is a deadlock
rule "run complete"
  quiescent()
==>
begin
  assert readsOut = readsIn "read without a response";
  startReset();
end;

-- properties

invariant "one command per line in flight"
  mode = M_FATAL
  | forall j : EntryId do
      forall k : EntryId do
        (j != k & active(j) & active(k))
        -> (entries[j].line != entries[k].line
            | entries[j].link != NUM_ENTRIES | entries[k].link != NUM_ENTRIES)
      end
    end;

invariant "refresh debt within the postponement limit"
  stackDebt <= REFRESH_LIMIT + 1;

invariant "bank state rebuilt after recovery"
  (mode = M_RUN & !stackErr & winCount = 0)
  -> forall b : BankId do ctrlOpen[b] = stackOpen[b] end;

invariant "one response per read"
  readsOut <= readsIn;

cover "fatal"
  mode = M_FATAL;
