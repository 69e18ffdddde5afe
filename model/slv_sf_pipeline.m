-- Snoop filter pipeline

const
  HOST_COUNT: 2;
  LINE_COUNT: 2;
  SHARED_ENTRIES: 2;
  RWD_RESERVE: 1;
  EVICTION_RESERVE: 1;
  ENTRY_COUNT: 4;
  TABLE_COUNT: 1;
  DOWN_DEPTH: 2;

  -- Setting one of these false removes the rule it names. Every one is true
  -- in the checked model.
  EVICTION_WAITS_FOR_PASSED_ONLY: true;
  TABLE_RESERVED_BEFORE_FILTER: true;
  EVICTION_HOLDS_OLDER_ENTRIES: true;
  MARKED_WAY_OCCUPIED: true;

type
  Host: scalarset(HOST_COUNT);
  Line: scalarset(LINE_COUNT);
  Entry: scalarset(ENTRY_COUNT);

  CacheState: enum {INVALID, SHARED, EXCLUSIVE, MODIFIED};
  Op: enum {RDNC, RDS, RDE, WRBACK, EVICT};
  Pool: enum {POOL_SHARED, POOL_RWD, POOL_EVICTION};
  DownKind: enum {NDR_OK, DRS, BIINV};

  DownMessage: record
    kind: DownKind;
    data: boolean;
  end;

  DownQueue: record
    count: 0..DOWN_DEPTH;
    slot: array[0..DOWN_DEPTH-1] of DownMessage;
  end;

  HostLine: record
    state: CacheState;
    data: boolean;
    read: boolean;
    readOp: Op;
    writeBack: boolean;
    heldInvalidate: boolean;
  end;

  PortSlot: record
    valid: boolean;
    op: Op;
    line: Line;
    data: boolean;
  end;

  HostSet: array[Host] of boolean;

  FilterWay: record
    tag: Line;
    owned: boolean;
    sharers: HostSet;
    marked: boolean;
  end;

  Stage: enum {FREE, WAITING, READY, FILTER_READ, FILTER_DECIDE,
               EVICTION_WAIT, EVICTION_ENTRY_WAIT, EVICTING, INVALIDATING,
               MEMORY, ISSUED, NDR_WAIT};

  TrackerEntry: record
    stage: Stage;
    op: Op;
    pool: Pool;
    host: Host;
    line: Line;
    data: boolean;
    link: boolean;
    count: 0..ENTRY_COUNT;
    successor: Entry;
    woken: boolean;
    held: boolean;
    watched: boolean;
    tableReserved: boolean;
    passed: boolean;
    requester: Entry;
    older: array[Entry] of boolean;
  end;

  TableEntry: record
    valid: boolean;
    reserved: boolean;
    line: Line;
    pending: HostSet;
    earlierOwner: Host;
    waiter: Entry;
  end;

  -- Decided set on its way to the RAM
  PendingWrite: record
    valid: boolean;
    way: FilterWay;
  end;

var
  collide: boolean;
  hosts: array[Host] of array[Line] of HostLine;
  requestPort: array[Host] of PortSlot;
  writePort: array[Host] of array[Line] of PortSlot;
  down: array[Host] of array[Line] of DownQueue;

  memoryData: array[Line] of boolean;
  way: FilterWay;
  readData: FilterWay;
  pendingWrite: PendingWrite;
  entries: array[Entry] of TrackerEntry;
  table: array[0..TABLE_COUNT-1] of TableEntry;

-- Hashes and pools

function SameHash(a: Line; b: Line): boolean;
begin
  return collide | a = b;
end;

function PoolUse(p: Pool): 0..ENTRY_COUNT;
var n: 0..ENTRY_COUNT;
begin
  n := 0;
  for e: Entry do
    if entries[e].stage != FREE then
      if entries[e].pool = p then n := n + 1; endif;
    endif;
  end;
  return n;
end;

function TableFree(): boolean;
begin
  return exists t: 0..TABLE_COUNT-1 do !table[t].valid & !table[t].reserved end;
end;

-- Filter helpers

function WayValidIn(w: FilterWay): boolean;
begin
  return exists g: Host do w.sharers[g] end;
end;

function WayOccupiedIn(w: FilterWay): boolean;
begin
  return WayValidIn(w) | (MARKED_WAY_OCCUPIED & w.marked);
end;

function HoldsIn(w: FilterWay; l: Line): boolean;
begin
  return !isundefined(w.tag) & w.tag = l;
end;

-- Call only on an owned way
function OwnerIn(w: FilterWay): Host;
var owner: Host;
begin
  for g: Host do
    if w.sharers[g] then owner := g; endif;
  end;
  return owner;
end;

procedure EmptyIn(var w: FilterWay);
begin
  undefine w.tag;
  w.owned := false;
  w.marked := false;
  for g: Host do w.sharers[g] := false; end;
end;

function NoneSet(s: HostSet): boolean;
begin
  return forall g: Host do !s[g] end;
end;

-- Table lookups

function TablePending(h: Host; l: Line): boolean;
begin
  return exists t: 0..TABLE_COUNT-1 do
           table[t].valid & table[t].line = l & table[t].pending[h]
         end;
end;

function TableNamesOwner(h: Host; l: Line): boolean;
begin
  return exists t: 0..TABLE_COUNT-1 do
           table[t].valid & table[t].line = l
           & !isundefined(table[t].earlierOwner) & table[t].earlierOwner = h
         end;
end;

function EvictionActive(l: Line): boolean;
begin
  return exists e: Entry do
           entries[e].stage != FREE & entries[e].op = EVICT & entries[e].line = l
         end;
end;

-- Channel helpers

procedure PushDown(h: Host; l: Line; kind: DownKind);
begin
  alias q: down[h][l] do
    assert q.count < DOWN_DEPTH "device-to-host queue overflow";
    q.slot[q.count].kind := kind;
    undefine q.slot[q.count].data;
    q.count := q.count + 1;
  end;
end;

procedure PushData(h: Host; l: Line; data: boolean);
begin
  alias q: down[h][l] do
    assert q.count < DOWN_DEPTH "device-to-host queue overflow";
    q.slot[q.count].kind := DRS;
    q.slot[q.count].data := data;
    q.count := q.count + 1;
  end;
end;

procedure PopDown(h: Host; l: Line);
begin
  alias q: down[h][l] do
    for i := 0 to DOWN_DEPTH - 2 do
      q.slot[i] := q.slot[i + 1];
    end;
    undefine q.slot[DOWN_DEPTH - 1];
    q.count := q.count - 1;
  end;
end;

procedure SendInvalidates(l: Line; s: HostSet);
begin
  for g: Host do
    if s[g] then PushDown(g, l, BIINV); endif;
  end;
end;

-- Tracker helpers

function Active(e: Entry): boolean;
begin
  return entries[e].stage != FREE & !entries[e].woken;
end;

function IsRead(e: Entry): boolean;
begin
  return entries[e].op != WRBACK & entries[e].op != EVICT;
end;

function HasSuccessor(e: Entry): boolean;
begin
  return !isundefined(entries[e].successor);
end;

-- A WrBack can hold a read until it issues
function Lowerable(e: Entry): boolean;
begin
  return entries[e].stage != ISSUED;
end;

function EvictionRecordHit(l: Line): boolean;
begin
  return exists v: Entry do
           entries[v].stage != FREE & entries[v].op = EVICT & SameHash(entries[v].line, l)
         end;
end;

function EvictionWaits(): boolean;
begin
  return exists f: Entry do Active(f) & entries[f].watched end;
end;

function Blocked(e: Entry): boolean;
begin
  return entries[e].link | entries[e].count > 0 | entries[e].held;
end;

procedure ReleaseTable(e: Entry);
begin
  if entries[e].tableReserved then
    for t: 0..TABLE_COUNT-1 do
      if table[t].reserved & table[t].waiter = e then
        undefine table[t];
        table[t].valid := false;
        table[t].reserved := false;
      endif;
    end;
    entries[e].tableReserved := false;
  endif;
end;

procedure ClearEntry(e: Entry);
begin
  undefine entries[e];
  entries[e].stage := FREE;
  for f: Entry do
    if entries[f].stage != FREE then entries[f].older[e] := false; endif;
  end;
end;

-- Release the entries that the eviction held or waited for
procedure RetireEviction(v: Entry);
begin
  for f: Entry do
    if entries[f].stage != FREE & f != v then
      entries[f].held := false;
      entries[f].watched := false;
    endif;
  end;
  ClearEntry(v);
end;

-- Wake the successor, clearing its link or lowering its WrBack count
procedure Wake(e: Entry);
var next: Entry;
begin
  assert !entries[e].woken "second wake from one entry";
  entries[e].woken := true;
  if HasSuccessor(e) then
    next := entries[e].successor;
    assert entries[next].stage != FREE "wake sent to a free entry";
    if entries[e].op = WRBACK then
      assert entries[next].count > 0 "WrBack wake to an entry it does not hold";
      entries[next].count := entries[next].count - 1;
    else
      assert entries[next].link "wake to an entry with no link";
      entries[next].link := false;
    endif;
  endif;
end;

-- Compare the key with the live entries that are not woken
procedure Allocate(e: Entry; op: Op; pool: Pool; h: Host; l: Line; data: boolean);
begin
  entries[e].stage := WAITING;
  entries[e].op := op;
  entries[e].pool := pool;
  entries[e].host := h;
  entries[e].line := l;
  if op = WRBACK then
    entries[e].data := data;
  else
    undefine entries[e].data;
  endif;
  entries[e].count := 0;
  undefine entries[e].successor;
  entries[e].woken := false;
  entries[e].tableReserved := false;
  entries[e].passed := false;
  undefine entries[e].requester;
  for f: Entry do
    entries[e].older[f] := f != e & Active(f) & entries[f].op != EVICT
                           & SameHash(entries[f].line, l);
  end;

  -- Block a request until its link stage, and hold it behind a live eviction of its key
  entries[e].link := op != WRBACK
      & (EvictionRecordHit(l) | exists f: Entry do entries[e].older[f] end);
  entries[e].held := op != WRBACK & EvictionRecordHit(l);

  -- An eviction that has not looked up waits for a WrBack of its key
  entries[e].watched := op = WRBACK
      & exists v: Entry do
          entries[v].stage = WAITING & entries[v].op = EVICT & SameHash(entries[v].line, l)
        end;
end;

-- Link the request allocated in this clock. Its older set is the allocate
-- compare, less the entries freed since.
procedure LinkStage(n: Entry);
var tail: Entry;
var issued: Entry;
var front: Entry;
var target: Entry;
var tails: 0..ENTRY_COUNT;
var issues: 0..ENTRY_COUNT;
var fronts: 0..ENTRY_COUNT;
var opens: 0..ENTRY_COUNT;
begin
  tails := 0;
  issues := 0;
  fronts := 0;
  opens := 0;

  -- Find the tail, the issued entry, the front and the open WrBacks
  for f: Entry do
    if entries[n].older[f] & Active(f) then
      if IsRead(f) then
        if !HasSuccessor(f) then
          tail := f;
          tails := tails + 1;
        endif;
        if !Lowerable(f) & HasSuccessor(f) then
          issued := f;
          issues := issues + 1;
        endif;
        if Lowerable(f) & !entries[f].link then
          front := f;
          fronts := fronts + 1;
        endif;
      elsif entries[f].op = WRBACK & !HasSuccessor(f) then
        opens := opens + 1;
      endif;
    endif;
  end;

  if entries[n].op != WRBACK then
    -- Link behind the tail and the open WrBacks
    assert tails <= 1 "two tails of one key";
    entries[n].link := tails = 1;
    entries[n].count := opens;
    if tails = 1 then entries[tail].successor := n; endif;
    for f: Entry do
      if entries[n].older[f] & Active(f) & entries[f].op = WRBACK & !HasSuccessor(f) then
        entries[f].successor := n;
      endif;
    end;
  else
    -- Hold the successor of the issued entry, or else the front
    assert issues <= 1 "two issued entries of one key with successors";
    assert fronts <= 1 "two unissued entries of one key with clear links";
    assert issues + fronts <= 1 "WrBack holds two entries";
    if issues = 1 then
      target := entries[issued].successor;
    elsif fronts = 1 then
      target := front;
    endif;
    if issues + fronts = 1 then
      entries[target].count := entries[target].count + 1;
      entries[n].successor := target;
    endif;
  endif;

  -- Keep the age of the requests only, which the checks use
  for f: Entry do
    entries[n].older[f] := entries[n].older[f] & entries[n].op != WRBACK & IsRead(f);
  end;
end;

-- Data bookkeeping

procedure MakeStale(l: Line; writer: Host);
begin
  memoryData[l] := false;
  for g: Host do
    if g != writer & hosts[g][l].state != INVALID then
      hosts[g][l].data := false;
    endif;
    if writePort[g][l].valid then writePort[g][l].data := false; endif;
    for i := 0 to DOWN_DEPTH - 1 do
      if i < down[g][l].count then
        if down[g][l].slot[i].kind = DRS & !isundefined(down[g][l].slot[i].data) then
          down[g][l].slot[i].data := false;
        endif;
      endif;
    end;
  end;
  for e: Entry do
    if entries[e].stage != FREE & !isundefined(entries[e].data) then
      if entries[e].line = l then entries[e].data := false; endif;
    endif;
  end;
end;

-- Filter decide for a request

procedure DecideRequest(e: Entry; var next: FilterWay; var write: boolean;
                        var stall: boolean);
var owner: Host;
var evictor: Entry;
var pending: HostSet;
var found: boolean;
begin
  alias r: entries[e] do
  write := false;
  stall := false;
  for g: Host do pending[g] := false; end;

  -- Take a table entry inside the stage when none was reserved
  if !r.tableReserved then
    if !TableFree() then
      stall := true;
      return;
    endif;
    found := false;
    for t: 0..TABLE_COUNT-1 do
      if !found & !table[t].valid & !table[t].reserved then
        table[t].reserved := true;
        table[t].waiter := e;
        found := true;
      endif;
    end;
    r.tableReserved := true;
  endif;

  if WayOccupiedIn(next) & HoldsIn(next, r.line) then
    if next.marked then
      ReleaseTable(e);
      r.stage := EVICTION_WAIT;
      return;
    endif;

    if next.owned then owner := OwnerIn(next); endif;
    for t: 0..TABLE_COUNT-1 do
      if table[t].reserved & table[t].waiter = e then
        undefine table[t].earlierOwner;
        switch r.op
        case RDNC:
          if next.owned & owner != r.host then
            pending[owner] := true;
            table[t].earlierOwner := owner;
          endif;
        case RDS:
          if next.owned & owner != r.host then
            pending[owner] := true;
            table[t].earlierOwner := owner;
            next.sharers[owner] := false;
          endif;
          next.owned := false;
          next.sharers[r.host] := true;
          write := true;
        case RDE:
          for g: Host do
            if g != r.host & next.sharers[g] then pending[g] := true; endif;
            next.sharers[g] := (g = r.host);
          end;
          if next.owned & owner != r.host then
            table[t].earlierOwner := owner;
          endif;
          next.owned := true;
          write := true;
        endswitch;
        if !NoneSet(pending) then
          table[t].valid := true;
          table[t].reserved := false;
          table[t].line := r.line;
          table[t].pending := pending;
          r.tableReserved := false;
        endif;
      endif;
    end;
    SendInvalidates(r.line, pending);
    if NoneSet(pending) then
      ReleaseTable(e);
      r.stage := MEMORY;
    else
      r.stage := INVALIDATING;
    endif;
    r.passed := true;
    return;
  endif;

  -- Miss by an uncached read
  if r.op = RDNC then
    ReleaseTable(e);
    r.stage := MEMORY;
    r.passed := true;
    return;
  endif;

  -- Miss with a free way
  if !WayOccupiedIn(next) then
    EmptyIn(next);
    next.tag := r.line;
    next.sharers[r.host] := true;
    next.owned := (r.op = RDE);
    write := true;
    ReleaseTable(e);
    r.stage := MEMORY;
    r.passed := true;
    return;
  endif;

  -- Abandon the lookup while the victim is taken
  if next.marked then
    ReleaseTable(e);
    r.stage := EVICTION_WAIT;
    return;
  endif;

  -- Abandon the lookup when the eviction reserve is empty
  if PoolUse(POOL_EVICTION) >= EVICTION_RESERVE then
    ReleaseTable(e);
    r.stage := EVICTION_ENTRY_WAIT;
    return;
  endif;

  -- Start an eviction, handing it the requester's table entry
  found := false;
  for f: Entry do
    if !found & entries[f].stage = FREE then
      evictor := f;
      found := true;
    endif;
  end;
  assert found "no free tracker entry for the eviction";
  entries[evictor].stage := WAITING;
  entries[evictor].op := EVICT;
  entries[evictor].pool := POOL_EVICTION;
  entries[evictor].line := next.tag;
  entries[evictor].link := false;
  entries[evictor].count := 0;
  entries[evictor].woken := false;
  entries[evictor].held := false;
  entries[evictor].watched := false;
  entries[evictor].passed := false;
  entries[evictor].requester := e;
  entries[evictor].tableReserved := true;
  for f: Entry do entries[evictor].older[f] := false; end;
  for t: 0..TABLE_COUNT-1 do
    if table[t].reserved & table[t].waiter = e then
      table[t].waiter := evictor;
    endif;
  end;
  r.tableReserved := false;

  -- Wait for the passed entries and WrBacks of the victim's key, and hold the
  -- others except the requester. A WrBack is never held, because the eviction
  -- may be waiting on it.
  for f: Entry do
    if f != evictor & f != e & Active(f) & SameHash(entries[f].line, next.tag) then
      if entries[f].passed | entries[f].op = WRBACK | !EVICTION_WAITS_FOR_PASSED_ONLY then
        entries[f].watched := true;
      endif;
      if !entries[f].passed & entries[f].op != WRBACK & EVICTION_HOLDS_OLDER_ENTRIES then
        entries[f].held := true;
      endif;
    endif;
  end;

  next.marked := true;
  write := true;
  r.stage := EVICTING;
  end;
end;

-- Filter decide for an eviction

procedure DecideEviction(e: Entry; var next: FilterWay; var write: boolean);
var pending: HostSet;
var requester: Entry;
begin
  alias v: entries[e] do
  requester := v.requester;
  for g: Host do pending[g] := false; end;
  for t: 0..TABLE_COUNT-1 do
    if table[t].reserved & table[t].waiter = e then
      undefine table[t].earlierOwner;

      -- Move the victim's holders into the table
      if HoldsIn(next, v.line) then
        pending := next.sharers;
        if next.owned then table[t].earlierOwner := OwnerIn(next); endif;
      endif;
      table[t].line := v.line;
      table[t].pending := pending;
      if !NoneSet(pending) then
        table[t].valid := true;
        table[t].reserved := false;
        v.tableReserved := false;
      endif;
    endif;
  end;

  -- Write the requester's record into the freed way
  EmptyIn(next);
  next.tag := entries[requester].line;
  next.sharers[entries[requester].host] := true;
  next.owned := (entries[requester].op = RDE);
  write := true;
  entries[requester].stage := MEMORY;
  entries[requester].passed := true;

  SendInvalidates(v.line, pending);
  v.passed := true;
  if NoneSet(pending) then
    ReleaseTable(e);
    RetireEviction(e);
  else
    v.stage := INVALIDATING;
  endif;
  end;
end;

-- Filter decide for a WrBack

procedure DecideWriteBack(e: Entry; var next: FilterWay; var write: boolean);
begin
  alias w: entries[e] do
  write := false;
  w.passed := true;
  if HoldsIn(next, w.line) & next.owned & next.sharers[w.host] then
    next.sharers[w.host] := false;
    next.owned := false;
    if !next.marked then EmptyIn(next); endif;
    write := true;
    w.stage := MEMORY;
  elsif TableNamesOwner(w.host, w.line) then
    w.stage := MEMORY;
  else
    error "WrBack refused with an access error";
  endif;
  end;
end;

-- Device taking one BIAck

procedure TakeAck(h: Host; l: Line);
var matches: 0..TABLE_COUNT;
begin
  matches := 0;
  for t: 0..TABLE_COUNT-1 do
    if table[t].valid then
      if table[t].line = l & table[t].pending[h] then
        matches := matches + 1;
        table[t].pending[h] := false;
      endif;
    endif;
  end;
  assert matches = 1 "BIAck does not match exactly one back-invalidate";
end;

-- Memory completing one entry

procedure Complete(e: Entry);
begin
  alias r: entries[e] do
  if r.op = WRBACK then
    memoryData[r.line] := r.data;
    Wake(e);
    r.stage := NDR_WAIT;
  else
    if r.op = RDNC then
      PushDown(r.host, r.line, DRS);
    else
      PushData(r.host, r.line, r.data);
    endif;
    Wake(e);
    ClearEntry(e);
  endif;
  end;
end;

-- Tracker entry moving on between clocks

procedure Advance(e: Entry);
var found: boolean;
begin
  alias r: entries[e] do
  switch r.stage
  case WAITING:
    if r.op = WRBACK then
      r.stage := READY;
    elsif r.op = EVICT then
      if !EvictionWaits() then r.stage := READY; endif;
    elsif !Blocked(e) then
      if !TABLE_RESERVED_BEFORE_FILTER then
        r.stage := READY;
      elsif TableFree() then
        found := false;
        for t: 0..TABLE_COUNT-1 do
          if !found & !table[t].valid & !table[t].reserved then
            table[t].reserved := true;
            table[t].waiter := e;
            found := true;
          endif;
        end;
        r.tableReserved := true;
        r.stage := READY;
      endif;
    endif;
  case EVICTION_WAIT:
    if !EvictionActive(r.line) then r.stage := WAITING; endif;
  case EVICTION_ENTRY_WAIT:
    if PoolUse(POOL_EVICTION) < EVICTION_RESERVE then r.stage := WAITING; endif;

  -- Issue a read, which takes the line's value at issue
  case MEMORY:
    if r.op != WRBACK & !Blocked(e) then
      assert memoryData[r.line] "memory read returned stale data";
      assert !exists w: Entry do
                Active(w) & entries[w].op = WRBACK & SameHash(entries[w].line, r.line)
              end "read issued ahead of a WrBack of its key";
      r.data := memoryData[r.line];
      r.stage := ISSUED;
    endif;
  case NDR_WAIT:
    PushDown(r.host, r.line, NDR_OK);
    ClearEntry(e);
  else
  endswitch;
  end;
end;

-- Filter port arbiter

-- A loaded lookup goes to the filter even when a WrBack or an eviction has
-- held its entry since, as the lookup register does.
function Pickable(e: Entry): boolean;
begin
  return entries[e].stage = READY;
end;

function WriteClass(e: Entry): boolean;
begin
  return entries[e].op = WRBACK | entries[e].op = EVICT;
end;

-- A WrBack or an eviction always wins the filter port.
function MayPick(e: Entry): boolean;
begin
  return Pickable(e)
       & (WriteClass(e) | !exists f: Entry do Pickable(f) & WriteClass(f) end);
end;

function MayStall(): boolean;
begin
  return exists e: Entry do
           entries[e].stage = FILTER_DECIDE & !entries[e].tableReserved
           & entries[e].op != WRBACK & entries[e].op != EVICT
         end;
end;

-- One clock of the coherence path

procedure Clock(grantHost: Host; grantLine: Line; grantWrite: boolean; grantValid: boolean;
                memoryEntry: Entry; memoryValid: boolean;
                pick: Entry; pickValid: boolean);
var next: FilterWay;
var write: boolean;
var stall: boolean;
var writeNow: PendingWrite;
var decided: Entry;
var decidedValid: boolean;
var slot: Entry;
var found: boolean;
var pool: Pool;
var waiter: Entry;
begin
  -- Retire finished back-invalidates
  for t: 0..TABLE_COUNT-1 do
    if table[t].valid then
      if NoneSet(table[t].pending) then
        waiter := table[t].waiter;
        undefine table[t];
        table[t].valid := false;
        table[t].reserved := false;
        if entries[waiter].op = EVICT then
          entries[waiter].tableReserved := false;
          RetireEviction(waiter);
        else
          entries[waiter].stage := MEMORY;
        endif;
      endif;
    endif;
  end;

  -- Complete one memory access
  if memoryValid then
    Complete(memoryEntry);
  endif;

  -- Allocate the granted message after this clock's wakes
  if grantValid then
    found := false;
    for f: Entry do
      if !found & entries[f].stage = FREE then
        slot := f;
        found := true;
      endif;
    end;
    assert found "no free tracker entry for a grant";
    if grantWrite then
      if PoolUse(POOL_SHARED) < SHARED_ENTRIES then
        pool := POOL_SHARED;
      else
        pool := POOL_RWD;
      endif;
      Allocate(slot, WRBACK, pool, grantHost, grantLine,
               writePort[grantHost][grantLine].data);
      undefine writePort[grantHost][grantLine];
      writePort[grantHost][grantLine].valid := false;
    else
      Allocate(slot, requestPort[grantHost].op, POOL_SHARED, grantHost,
               requestPort[grantHost].line, false);
      undefine requestPort[grantHost];
      requestPort[grantHost].valid := false;
    endif;
  endif;

  -- Write the set decided last cycle
  writeNow := pendingWrite;
  if writeNow.valid then
    way := writeNow.way;
  endif;
  undefine pendingWrite;
  pendingWrite.valid := false;

  -- Decide the set read last cycle, bypassing a pending write
  decidedValid := false;
  stall := false;
  for e: Entry do
    if entries[e].stage = FILTER_DECIDE then
      decided := e;
      decidedValid := true;
    endif;
  end;
  if decidedValid then
    if writeNow.valid then
      next := writeNow.way;
    else
      next := readData;
    endif;
    write := false;
    switch entries[decided].op
    case WRBACK:
      DecideWriteBack(decided, next, write);
    case EVICT:
      DecideEviction(decided, next, write);
    else
      DecideRequest(decided, next, write, stall);
    endswitch;
    if stall then
      readData := next;
    else
      undefine readData;
      if entries[decided].stage = FILTER_DECIDE then
        error "decide left its entry in the stage";
      endif;
    endif;
    if write then
      pendingWrite.valid := true;
      pendingWrite.way := next;
    endif;
  endif;

  -- Read one set when the port is free
  if pickValid & !writeNow.valid & !stall then
    readData := way;
    entries[pick].stage := FILTER_DECIDE;
  endif;

  -- Link the granted request ahead of any issue. The link stage and the wake
  -- delivery of the RTL each take a cycle, and a completion in that cycle
  -- still finds its pointer set, so folding both into this clock gives the
  -- same links.
  if grantValid then
    LinkStage(slot);
  endif;

  -- Move waiting entries on
  for e: Entry do
    if !(pickValid & e = pick) then
      Advance(e);
    endif;
  end;
end;

-- Host receiving one device-to-host message

procedure HostReceive(h: Host; l: Line);
var message: DownMessage;
begin
  message := down[h][l].slot[0];
  PopDown(h, l);
  alias c: hosts[h][l] do
  switch message.kind
  case DRS:
    assert c.read "DRS with no read outstanding";
    switch c.readOp
    case RDS:
      assert message.data "RdS returned stale data";
      c.state := SHARED;
      c.data := true;
    case RDE:
      assert message.data "RdE returned stale data";
      c.state := EXCLUSIVE;
      c.data := true;
    else
    endswitch;
    c.read := false;
    undefine c.readOp;
  case NDR_OK:
    assert c.writeBack "NDR with no WrBack outstanding";
    c.writeBack := false;
    if c.heldInvalidate then
      c.heldInvalidate := false;
      TakeAck(h, l);
    endif;
  case BIINV:
    assert !c.heldInvalidate "second BIInv for one line";
    if c.writeBack then
      c.heldInvalidate := true;
    elsif c.state = MODIFIED then
      assert !writePort[h][l].valid "RWD slot busy for the WrBack";
      writePort[h][l].valid := true;
      writePort[h][l].data := c.data;
      c.writeBack := true;
      c.state := INVALID;
      undefine c.data;
      c.heldInvalidate := true;
    else
      c.state := INVALID;
      undefine c.data;
      TakeAck(h, l);
    endif;
  endswitch;
  end;
end;

-- A host starts a transaction only when it has none outstanding.
function HostIdle(h: Host): boolean;
begin
  return !requestPort[h].valid
       & forall k: Line do !hosts[h][k].read & !hosts[h][k].writeBack end;
end;

procedure SendRead(h: Host; l: Line; op: Op);
begin
  requestPort[h].valid := true;
  requestPort[h].op := op;
  requestPort[h].line := l;
  undefine requestPort[h].data;
  hosts[h][l].read := true;
  hosts[h][l].readOp := op;
end;

procedure Reset();
begin
  for h: Host do
    for l: Line do
      undefine hosts[h][l];
      hosts[h][l].state := INVALID;
      hosts[h][l].read := false;
      hosts[h][l].writeBack := false;
      hosts[h][l].heldInvalidate := false;
      undefine down[h][l];
      down[h][l].count := 0;
    end;
    undefine requestPort[h];
    requestPort[h].valid := false;
    for l: Line do
      undefine writePort[h][l];
      writePort[h][l].valid := false;
    end;
  end;
  for l: Line do memoryData[l] := true; end;
  EmptyIn(way);
  undefine readData;
  undefine pendingWrite;
  pendingWrite.valid := false;
  for e: Entry do
    undefine entries[e];
    entries[e].stage := FREE;
  end;

  for t: 0..TABLE_COUNT-1 do
    undefine table[t];
    table[t].valid := false;
    table[t].reserved := false;
  end;
end;

startstate "lines on two hashes"
begin
  collide := false;
  Reset();
end;

startstate "both lines on one hash"
begin
  collide := true;
  Reset();
end;

-- Host rules

ruleset h: Host; l: Line do

  rule "host sends RdNC"
    hosts[h][l].state = INVALID & HostIdle(h)
  ==>
  begin
    SendRead(h, l, RDNC);
  end;

  rule "host sends RdS"
    hosts[h][l].state = INVALID & HostIdle(h)
  ==>
  begin
    SendRead(h, l, RDS);
  end;

  rule "host sends RdE"
    (hosts[h][l].state = INVALID | hosts[h][l].state = SHARED) & HostIdle(h)
  ==>
  begin
    SendRead(h, l, RDE);
  end;

  rule "host sends WrBack"
    (hosts[h][l].state = EXCLUSIVE | hosts[h][l].state = MODIFIED) & HostIdle(h)
  ==>
  begin
    writePort[h][l].valid := true;
    writePort[h][l].data := hosts[h][l].data;
    hosts[h][l].writeBack := true;
    hosts[h][l].state := INVALID;
    undefine hosts[h][l].data;
  end;

  rule "host drops a clean line"
    (hosts[h][l].state = SHARED | hosts[h][l].state = EXCLUSIVE) & !hosts[h][l].read
  ==>
  begin
    hosts[h][l].state := INVALID;
    undefine hosts[h][l].data;
  end;

  rule "host stores"
    hosts[h][l].state = EXCLUSIVE
  ==>
  begin
    hosts[h][l].state := MODIFIED;
    hosts[h][l].data := true;
    MakeStale(l, h);
  end;

  rule "host receives"
    down[h][l].count > 0
  ==>
  begin
    HostReceive(h, l);
  end;

end;

-- Clock with the grant, memory and arbiter choices of the cycle

function GrantOk(h: Host; l: Line; write: boolean): boolean;
begin
  if write then
    return writePort[h][l].valid
         & (PoolUse(POOL_SHARED) < SHARED_ENTRIES | PoolUse(POOL_RWD) < RWD_RESERVE);
  else
    return requestPort[h].valid & requestPort[h].line = l
         & PoolUse(POOL_SHARED) < SHARED_ENTRIES;
  endif;
end;

function MemoryOk(e: Entry): boolean;
begin
  return entries[e].stage = ISSUED | (entries[e].stage = MEMORY & entries[e].op = WRBACK);
end;

function PickOk(e: Entry): boolean;
begin
  return MayPick(e) & !pendingWrite.valid;
end;

function IdleOk(): boolean;
begin
  return (forall e: Entry do !MayPick(e) end) | pendingWrite.valid | MayStall();
end;

ruleset h: Host; l: Line; write: boolean; m: Entry; p: Entry do
  rule "clock with grant, memory and read"
    GrantOk(h, l, write) & MemoryOk(m) & PickOk(p)
  ==> begin Clock(h, l, write, true, m, true, p, true); end;
end;

ruleset h: Host; l: Line; write: boolean; m: Entry do
  rule "clock with grant and memory"
    GrantOk(h, l, write) & MemoryOk(m) & IdleOk()
  ==> var p: Entry; begin undefine p; Clock(h, l, write, true, m, true, p, false); end;
end;

ruleset h: Host; l: Line; write: boolean; p: Entry do
  rule "clock with grant and read"
    GrantOk(h, l, write) & PickOk(p)
  ==> var m: Entry; begin undefine m; Clock(h, l, write, true, m, false, p, true); end;
end;

ruleset h: Host; l: Line; write: boolean do
  rule "clock with grant"
    GrantOk(h, l, write) & IdleOk()
  ==> var m: Entry; var p: Entry;
  begin undefine m; undefine p; Clock(h, l, write, true, m, false, p, false); end;
end;

ruleset m: Entry; p: Entry do
  rule "clock with memory and read"
    MemoryOk(m) & PickOk(p)
  ==> var h: Host; var l: Line;
  begin undefine h; undefine l; Clock(h, l, false, false, m, true, p, true); end;
end;

ruleset m: Entry do
  rule "clock with memory"
    MemoryOk(m) & IdleOk()
  ==> var h: Host; var l: Line; var p: Entry;
  begin undefine h; undefine l; undefine p; Clock(h, l, false, false, m, true, p, false); end;
end;

ruleset p: Entry do
  rule "clock with read"
    PickOk(p)
  ==> var h: Host; var l: Line; var m: Entry;
  begin undefine h; undefine l; undefine m; Clock(h, l, false, false, m, false, p, true); end;
end;

rule "clock"
  IdleOk()
==> var h: Host; var l: Line; var m: Entry; var p: Entry;
begin undefine h; undefine l; undefine m; undefine p; Clock(h, l, false, false, m, false, p, false); end;

-- Checks

invariant "single owner or only sharers"
  forall l: Line do
    forall g: Host do
      (hosts[g][l].state = EXCLUSIVE | hosts[g][l].state = MODIFIED)
      -> forall k: Host do k != g -> hosts[k][l].state = INVALID end
    end
  end;

invariant "cached copies hold the last written value"
  forall g: Host do
    forall l: Line do
      hosts[g][l].state != INVALID -> hosts[g][l].data
    end
  end;

invariant "filter inclusion"
  forall g: Host do
    forall l: Line do
      hosts[g][l].state != INVALID
      -> ((HoldsIn(way, l) & way.sharers[g])
          | (pendingWrite.valid & HoldsIn(pendingWrite.way, l)
             & pendingWrite.way.sharers[g])
          | TablePending(g, l))
    end
  end;

-- A lookup takes effect only after every older read of its line.
invariant "per-line order"
  forall e: Entry do
    entries[e].stage = FILTER_DECIDE & IsRead(e)
    -> forall f: Entry do
         (entries[f].stage != FREE & entries[e].older[f] & IsRead(f)
          & entries[f].line = entries[e].line)
         -> entries[f].woken
       end
  end;

invariant "one wake per entry"
  forall e: Entry do
    entries[e].stage != FREE & entries[e].woken -> entries[e].op = WRBACK
  end;

-- Successor chain

function Precedes(f: Entry; e: Entry): boolean;
begin
  return Active(f) & IsRead(f) & HasSuccessor(f) & entries[f].successor = e;
end;

function HoldingWrBacks(e: Entry): 0..ENTRY_COUNT;
var n: 0..ENTRY_COUNT;
begin
  n := 0;
  for f: Entry do
    if Active(f) & entries[f].op = WRBACK & HasSuccessor(f) then
      if entries[f].successor = e then n := n + 1; endif;
    endif;
  end;
  return n;
end;

invariant "at most one predecessor, older and of the same key"
  forall e: Entry do
    forall f: Entry do
      Precedes(f, e)
      -> (entries[e].stage != FREE & IsRead(e) & entries[e].older[f]
          & forall g: Entry do g != f -> !Precedes(g, e) end)
    end
  end;

invariant "chain skips no live entry of its key"
  forall e: Entry do
    forall f: Entry do
      Precedes(f, e)
      -> forall g: Entry do
           !(Active(g) & IsRead(g) & entries[e].older[g] & entries[g].older[f])
         end
    end
  end;

-- An entry waits on its link only while a predecessor will wake it.
invariant "link set only behind a waiting predecessor"
  forall e: Entry do
    (entries[e].stage != FREE & IsRead(e))
    -> (entries[e].link = exists f: Entry do Precedes(f, e) end)
  end;

invariant "request waits while an older request of its key waits"
  forall e: Entry do
    forall f: Entry do
      (Active(e) & IsRead(e) & Active(f) & IsRead(f) & entries[e].older[f])
      -> entries[e].link
    end
  end;

invariant "WrBack count matches the WrBacks that hold the entry"
  forall e: Entry do
    entries[e].stage != FREE -> entries[e].count = HoldingWrBacks(e)
  end;

invariant "held only while an eviction is live"
  forall e: Entry do
    (entries[e].stage != FREE & (entries[e].held | entries[e].watched))
    -> exists v: Entry do entries[v].stage != FREE & entries[v].op = EVICT end
  end;

liveness "every transaction completes"
  forall g: Host do
    forall l: Line do
      !hosts[g][l].read & !hosts[g][l].writeBack & down[g][l].count = 0
    end
  end
  & forall e: Entry do entries[e].stage = FREE end;

-- Races the model must reach

cover "WrBack crosses a back-invalidate"
  exists g: Host do
    exists l: Line do hosts[g][l].heldInvalidate end
  end;

cover "read of a set with a write pending takes the bypass"
  pendingWrite.valid & exists e: Entry do entries[e].stage = FILTER_DECIDE end;

cover "eviction of a line on the requester's hash"
  collide & exists e: Entry do entries[e].stage = INVALIDATING & entries[e].op = EVICT end;

cover "table full of dirty owners with a request waiting"
  (forall t: 0..TABLE_COUNT-1 do
     table[t].valid & !isundefined(table[t].earlierOwner)
     & hosts[table[t].earlierOwner][table[t].line].state = MODIFIED
   end)
  & exists e: Entry do
      entries[e].stage = WAITING & !Blocked(e) & IsRead(e)
    end;

cover "WrBack takes the RWD reserve"
  exists e: Entry do entries[e].stage != FREE & entries[e].pool = POOL_RWD end;

cover "WrBack holds the successor of an issued read"
  exists w: Entry do
    exists f: Entry do
      Active(w) & entries[w].op = WRBACK & HasSuccessor(w)
      & entries[f].stage = ISSUED & IsRead(f) & HasSuccessor(f)
      & entries[f].successor = entries[w].successor
    end
  end;

cover "WrBack left open behind an issued read"
  exists w: Entry do
    exists f: Entry do
      Active(w) & entries[w].op = WRBACK & !HasSuccessor(w)
      & entries[f].stage = ISSUED & IsRead(f) & !HasSuccessor(f)
      & SameHash(entries[f].line, entries[w].line)
    end
  end;
