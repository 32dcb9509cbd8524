-- Iloilo-HBMC alert recovery: retry pipeline, one rule firing per clock cycle

const
  NUM_BANKS     : 2;
  NUM_LINES     : 2;
  NUM_READ_ENT  : 1;
  NUM_ENTRIES   : 2;
  MAX_READS     : 2;
  MAX_WRITES    : 1;
  WINDOW_DEPTH  : 4;

  -- latencies and timers in controller cycles
  RL            : 2;
  ALERT_LAT     : 2;
  WPE_LAT       : 2;
  HORIZON       : 3;
  T_RCD         : 3;
  T_RP          : 1;
  T_REFI        : 8;

  LINK_RETRIES  : 3;
  WPE_RETRIES   : 3;
  FATAL_ALERTS  : 2;
  REFRESH_LIMIT : 2;
  REFRESH_BANK  : 0;
  MAX_TICKS     : 2;

  MAX_FAULTS    : 2;

  -- false reproduces the plan as first written
  REFRESH_HOLD_FIX   : true;
  HAZARD_BYPASS      : true;
  CLEAR_WRITE_ALERTS : true;

type
  BankId    : 0 .. NUM_BANKS - 1;
  LineId    : 0 .. NUM_LINES - 1;
  EntryId   : 0 .. NUM_ENTRIES - 1;
  LinkId    : 0 .. NUM_ENTRIES;
  Version   : 0 .. MAX_WRITES;
  RetryCount: 0 .. 3;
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
  EntryState: enum { E_FREE, E_STAGED, E_PEND, E_FLIGHT, E_HELD, E_READY };
  Mode      : enum { M_RUN, M_CLEAR, M_PREA, M_REPLAY, M_FATAL };
  Request   : enum { REQ_NONE, REQ_READ, REQ_WRITE };
  PickId    : 0 .. 2 * NUM_ENTRIES + 2;
  ReqId     : 0 .. 2 * NUM_LINES;

  -- scheduler choice of the cycle
  Pick : record
    op    : Opcode;
    bank  : BankId;
    entry : EntryId;
  end;

  WinEntry : record
    op    : Opcode;
    bank  : BankId;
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
    retries : RetryCount;
    wpeRetries : RetryCount;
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

var
  -- controller
  mode        : Mode;
  entries     : array [EntryId] of Entry;
  window      : array [WinIdx] of WinEntry;
  winCount    : WinCnt;
  ctrlOpen    : array [BankId] of boolean;
  ctrlTimer   : array [BankId] of Timer;
  refCount    : RefCount;
  refiTimer   : 0 .. T_REFI;
  tagLine     : array [1 .. RL] of Tag;
  alertRun    : 0 .. FATAL_ALERTS;
  quietCycles : 0 .. HORIZON;
  readsIn     : 0 .. MAX_READS;
  readsOut    : 0 .. MAX_READS;
  writesIn    : 0 .. MAX_WRITES;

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

function isWriteEntry(e : EntryId) : boolean;
begin
  return e >= NUM_READ_ENT;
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
  return entries[e].line;
end;

function allTimersDone() : boolean;
begin
  return forall b : BankId do ctrlTimer[b] = 0 end;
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

function decode(w : Word; linkBad : boolean; eccFixes : boolean) : Word;
var r : Word;
begin
  if w.poison | ((w.damaged | linkBad) & !eccFixes) then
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

-- oldest owed entry
function owedHead() : WinCnt;
var i : WinCnt;
begin
  i := 0;
  while i < winCount do
    if window[i].owed then
      return i;
    end;
    i := i + 1;
  end;
  return WINDOW_DEPTH;
end;

-- command of the retry engine this cycle, OP_NONE while it waits
function engineCommand() : Pick;
var p : Pick;
    h : WinCnt;
    e : EntryId;
begin
  undefine p;
  p.op := OP_NONE;
  switch mode
  case M_CLEAR:
    p.op := OP_MRW;
  case M_PREA:
    if allTimersDone() then
      p.op := OP_PREA;
    end;
  case M_REPLAY:
    h := owedHead();
    if h < WINDOW_DEPTH then
      e := window[h].entry;
      if ctrlTimer[bankOf(e)] = 0 then
        p.bank := bankOf(e);
        p.entry := e;
        if ctrlOpen[bankOf(e)] then
          p.op := window[h].op;
        else
          p.op := OP_ACT;
        end;
      end;
    end;
  else
  end;
  return p;
end;

-- a scheduler or refresh choice is legal in the controller's own view
function pickLegal(p : Pick) : boolean;
begin
  switch p.op
  case OP_NONE:
    return true;
  case OP_ACT:
    return mode = M_RUN & eligible(p.entry) & bankOf(p.entry) = p.bank
         & !ctrlOpen[p.bank] & ctrlTimer[p.bank] = 0
         & !(p.bank = REFRESH_BANK & urgent());
  case OP_RD:
    return mode = M_RUN & eligible(p.entry) & bankOf(p.entry) = p.bank
         & !isWriteEntry(p.entry)
         & ctrlOpen[p.bank] & ctrlTimer[p.bank] = 0;
  case OP_WR:
    return mode = M_RUN & eligible(p.entry) & bankOf(p.entry) = p.bank
         & isWriteEntry(p.entry)
         & ctrlOpen[p.bank] & ctrlTimer[p.bank] = 0;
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

procedure linkFailure(e : EntryId; w : Word; haveData : boolean; eccFixes : boolean);
begin
  if entries[e].retries < LINK_RETRIES then
    entries[e].retries := entries[e].retries + 1;
    entries[e].state := E_PEND;
  elsif haveData then
    retireRead(e, decode(w, true, eccFixes));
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

procedure cycle(p : Pick; f : Fault; req : Request; reqLine : LineId;
                eccFixes : boolean; tick : boolean);
var c : Pick;
    alertNow : boolean;
    wpeNow : Tag;
    beatNow : Beat;
    tagNow : Tag;
    e : EntryId;
    w : WinCnt;
    k : WinCnt;
    executed : boolean;
begin
  -- enqueue, second stage
  for x : EntryId do
    if entries[x].state = E_STAGED then
      entries[x].state := E_PEND;
    end;
  end;

  -- enqueue, first stage: allocate and compare with the queues at the clock edge
  if req != REQ_NONE then
    e := firstFree(req = REQ_WRITE);
    undefine entries[e];
    entries[e].state := E_STAGED;
    entries[e].line := reqLine;
    entries[e].link := NUM_ENTRIES;
    for x : EntryId do
      if x != e & active(x) then
        if entries[x].line = reqLine then
          entries[e].link := x;
        end;
      end;
    end;
    entries[e].retries := 0;
    entries[e].wpeRetries := 0;
    if req = REQ_WRITE then
      writesIn := writesIn + 1;
      entries[e].data.ver := writesIn;
      entries[e].data.poison := false;
      entries[e].data.damaged := false;
      lastVersion[reqLine] := writesIn;
    else
      entries[e].expect := lastVersion[reqLine];
      readsIn := readsIn + 1;
    end;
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

  -- issue stage: retry engine first, then refresh and scheduler
  c := engineCommand();
  if c.op = OP_NONE then
    c := p;
  end;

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
      assert window[w].owed "second command for one entry in the window";
      window[w].owed := false;
      window[w].age := 0;
      window[w].ghostExecuted := executed;
    elsif windowed(c.op) then
      assert winCount < WINDOW_DEPTH "window overflow";
      window[winCount].op := c.op;
      window[winCount].bank := c.bank;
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
        if window[k].op = OP_REF then
          -- owed again, its timer cancelled
          refCount := refCount + 1;
          ctrlTimer[window[k].bank] := 0;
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
    if alertRun = FATAL_ALERTS then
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
        retireRead(e, decode(beatNow.word, false, eccFixes));
      else
        linkFailure(e, beatNow.word, true, eccFixes);
      end;
    end;
  end;

  -- write-parity error
  if wpeNow.valid & mode != M_FATAL then
    e := wpeNow.entry;
    w := windowIndexOf(e);
    if w < WINDOW_DEPTH then
      if !window[w].owed then
        if entries[e].wpeRetries < WPE_RETRIES then
          entries[e].wpeRetries := entries[e].wpeRetries + 1;
          entries[e].state := E_PEND;
          removeWindow(w);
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
            linkFailure(e, poisonWord(), false, eccFixes);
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

  -- recovery ends once nothing is owed
  if mode = M_REPLAY & owedHead() = WINDOW_DEPTH then
    mode := M_RUN;
  end;
  if mode != M_RUN then
    quietCycles := 0;
  elsif quietCycles < HORIZON then
    quietCycles := quietCycles + 1;
  else
    alertRun := 0;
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
  for b : BankId do
    if ctrlTimer[b] > 0 then
      ctrlTimer[b] := ctrlTimer[b] - 1;
    end;
  end;
  if refiTimer > 0 then
    refiTimer := refiTimer - 1;
  end;
  if tick then
    refiTimer := T_REFI;
    ticksLeft := ticksLeft - 1;
    refCount := refCount + 1;
    stackDebt := stackDebt + 1;
  end;
end;

function requestFits(req : ReqId) : boolean;
begin
  switch reqKind(req)
  case REQ_NONE:
    return true;
  case REQ_READ:
    return mode != M_FATAL & readsIn < MAX_READS
         & exists x : EntryId do
             !isWriteEntry(x) & entries[x].state = E_FREE
           end;
  case REQ_WRITE:
    return mode != M_FATAL & writesIn < MAX_WRITES
         & exists x : EntryId do
             isWriteEntry(x) & entries[x].state = E_FREE
           end;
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
    lastVersion[l] := 0;
    stackMem[l].ver := 0;
    stackMem[l].poison := false;
    stackMem[l].damaged := false;
  end;
  for b : BankId do
    ctrlOpen[b] := false;
    ctrlTimer[b] := 0;
    stackOpen[b] := false;
  end;
  mode := M_RUN;
  winCount := 0;
  refCount := 0;
  refiTimer := 0;
  alertRun := 0;
  quietCycles := 0;
  readsIn := 0;
  readsOut := 0;
  writesIn := 0;
  stackErr := false;
  stackDebt := 0;
  faultsLeft := MAX_FAULTS;
  ticksLeft := MAX_TICKS;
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
  if choice = 0 then
    p.op := OP_NONE;
  elsif choice <= NUM_ENTRIES then
    p.op := OP_ACT;
    p.entry := choice - 1;
  elsif choice <= 2 * NUM_ENTRIES then
    p.entry := choice - 1 - NUM_ENTRIES;
    if isWriteEntry(p.entry) then
      p.op := OP_WR;
    else
      p.op := OP_RD;
    end;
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

function choiceLegal(choice : PickId; f : Fault; req : ReqId;
                     eccFixes : boolean; tick : boolean) : boolean;
var eng : Pick;
    p : Pick;
    actual : Opcode;
begin
  if tick & !(ticksLeft > 0 & refiTimer = 0 & mode != M_FATAL) then
    return false;
  end;
  if eccFixes & !(beatPipe[1].valid | tagLine[1].valid) then
    return false;
  end;
  if !requestFits(req) then
    return false;
  end;
  eng := engineCommand();
  if eng.op != OP_NONE then
    if choice != 0 then
      return false;
    end;
    actual := eng.op;
  else
    p := makePick(choice);
    if choice != 0 & p.op = OP_NONE then
      return false;
    end;
    if !pickLegal(p) then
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

ruleset choice : PickId; f : Fault; req : ReqId; eccFixes : boolean;
        tick : boolean do
  rule "cycle"
    choiceLegal(choice, f, req, eccFixes, tick)
  ==>
  begin
    cycle(makePick(choice), f, reqKind(req), reqLine(req), eccFixes, tick);
  end;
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
