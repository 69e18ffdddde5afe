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

  -- Setting one of these false removes the rule it names and shows its
  -- counterexample. Every one is true in the checked model.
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
               MEMORY, NDR_WAIT};

  TrackerEntry: record
    stage: Stage;
    op: Op;
    pool: Pool;
    host: Host;
    line: Line;
    data: boolean;
    blockers: 0..ENTRY_COUNT;
    woken: boolean;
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

function IssuedToMemory(e: Entry): boolean;
begin
  return entries[e].stage = NDR_WAIT;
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

-- Broadcast an entry's class and hash once
procedure Wake(e: Entry);
begin
  assert !entries[e].woken "second broadcast from one entry";
  entries[e].woken := true;
  for f: Entry do
    if f != e & entries[f].stage != FREE & !entries[f].woken then
      if SameHash(entries[f].line, entries[e].line) & entries[f].blockers > 0 then
        entries[f].blockers := entries[f].blockers - 1;
      endif;
    endif;
  end;
end;

procedure Allocate(e: Entry; op: Op; pool: Pool; h: Host; l: Line; data: boolean);
var count: 0..ENTRY_COUNT;
begin
  count := 0;
  for f: Entry do
    if Active(f) & SameHash(entries[f].line, l) then
      count := count + 1;
    endif;
  end;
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
  entries[e].woken := false;
  entries[e].tableReserved := false;
  entries[e].passed := false;
  undefine entries[e].requester;
  for f: Entry do entries[e].older[f] := Active(f) & SameHash(entries[f].line, l); end;

  -- A WrBack waits for nothing and holds back every entry of its hash that
  -- has not issued to memory.
  if op = WRBACK then
    entries[e].blockers := 0;
    for f: Entry do entries[e].older[f] := false; end;
    for f: Entry do
      if Active(f) & SameHash(entries[f].line, l) & entries[f].op != WRBACK
         & !IssuedToMemory(f) then
        entries[f].blockers := entries[f].blockers + 1;
        entries[f].older[e] := true;
      endif;
    end;
  else
    entries[e].blockers := count;
  endif;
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
    if entries[e].stage != FREE & entries[e].op = WRBACK then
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
  Allocate(evictor, EVICT, POOL_EVICTION, r.host, next.tag, false);
  undefine entries[evictor].host;
  entries[evictor].requester := e;
  entries[evictor].tableReserved := true;
  for t: 0..TABLE_COUNT-1 do
    if table[t].reserved & table[t].waiter = e then
      table[t].waiter := evictor;
    endif;
  end;
  r.tableReserved := false;

  -- The eviction waits only for older entries of its hash past the filter.
  if EVICTION_WAITS_FOR_PASSED_ONLY then
    entries[evictor].blockers := 0;
    for f: Entry do
      entries[evictor].older[f] := false;
      if f != evictor & f != e & Active(f) & SameHash(entries[f].line, next.tag)
         & entries[f].passed then
        entries[evictor].blockers := entries[evictor].blockers + 1;
        entries[evictor].older[f] := true;
      endif;
    end;
  endif;

  -- Hold every older entry of the victim's hash that has not passed the
  -- filter, so that none reads the victim before its holders are gone and
  -- the eviction's broadcast lowers only counts that include it. A WrBack
  -- is never held, because the eviction may be waiting on it.
  if EVICTION_HOLDS_OLDER_ENTRIES then
    for f: Entry do
      if f != evictor & f != e & Active(f) & SameHash(entries[f].line, next.tag)
         & !entries[f].passed & entries[f].op != WRBACK then
        entries[f].blockers := entries[f].blockers + 1;
        entries[f].older[evictor] := true;
      endif;
    end;
  endif;

  next.marked := true;
  write := true;
  r.stage := EVICTING;
  r.passed := true;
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

  SendInvalidates(v.line, pending);
  v.passed := true;
  if NoneSet(pending) then
    ReleaseTable(e);
    Wake(e);
    ClearEntry(e);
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
    assert memoryData[r.line] "memory read returned stale data";
    if r.op = RDNC then
      PushDown(r.host, r.line, DRS);
    else
      PushData(r.host, r.line, memoryData[r.line]);
    endif;
    Wake(e);
    ClearEntry(e);
  endif;
  end;
end;

-- Tracker entry joining the filter queue

procedure Advance(e: Entry);
var found: boolean;
begin
  alias r: entries[e] do
  switch r.stage
  case WAITING:
    if r.blockers = 0 then
      if r.op = WRBACK | r.op = EVICT | !TABLE_RESERVED_BEFORE_FILTER then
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
  case NDR_WAIT:
    PushDown(r.host, r.line, NDR_OK);
    ClearEntry(e);
  else
  endswitch;
  end;
end;

-- Filter port arbiter

function Pickable(e: Entry): boolean;
begin
  return entries[e].stage = READY & entries[e].blockers = 0;
end;

-- A WrBack always wins the filter port.
function MayPick(e: Entry): boolean;
begin
  return Pickable(e)
       & (entries[e].op = WRBACK
          | !exists f: Entry do Pickable(f) & entries[f].op = WRBACK end);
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
          Wake(waiter);
          ClearEntry(waiter);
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

  -- Allocate the granted message after this cycle's broadcasts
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
  return entries[e].stage = MEMORY & entries[e].blockers = 0;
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
    entries[e].stage = FILTER_DECIDE & entries[e].op != WRBACK & entries[e].op != EVICT
    -> forall f: Entry do
         (entries[f].stage != FREE & entries[f].older[e] = false & entries[e].older[f]
          & entries[f].op != WRBACK & entries[f].op != EVICT
          & entries[f].line = entries[e].line)
         -> entries[f].woken
       end
  end;

invariant "one broadcast per entry"
  forall e: Entry do
    entries[e].stage != FREE & entries[e].woken -> entries[e].op = WRBACK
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
      entries[e].stage = WAITING & entries[e].blockers = 0
      & entries[e].op != WRBACK & entries[e].op != EVICT
    end;

cover "WrBack takes the RWD reserve"
  exists e: Entry do entries[e].stage != FREE & entries[e].pool = POOL_RWD end;
