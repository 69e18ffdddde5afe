-- Back-invalidate protocol

const
  HOST_COUNT: 3;
  LINE_COUNT: 2;
  DOWN_DEPTH: 3;
  CHAIN_DEPTH: 4;

  -- Setting one of these false removes the rule it names and shows its
  -- counterexample. Every one is true in the checked model.
  HOST_WAITS_FOR_WRBACK: true;
  TABLE_WRBACK_KEEPS_FILTER: true;
  LOOKUP_MATCHES_EVICTION: true;
  MARKED_WAY_OCCUPIED: true;

type
  Host: scalarset(HOST_COUNT);
  Line: scalarset(LINE_COUNT);

  CacheState: enum {INVALID, SHARED, EXCLUSIVE, MODIFIED};
  ReadOp: enum {NO_READ, RDNC, RDS, RDE};
  WriteOp: enum {NO_WRITE, WRNC, WRBACK};
  DownKind: enum {NDR_OK, NDR_ERROR, DRS, BIINV};

  -- Data is tracked as current (equal to the last written value) or stale.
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
    read: ReadOp;
    write: WriteOp;
    heldInvalidate: boolean;
    recorded: boolean;
  end;

  HostSet: array[Host] of boolean;

  FilterWay: record
    tag: Line;
    owned: boolean;
    sharers: HostSet;
    marked: boolean;
  end;

  ReadStage: enum {READ_FREE, READ_WAITING, READ_EVICTION_WAIT, READ_EVICTING,
                   READ_INVALIDATING, READ_MEMORY};
  ReadEntry: record
    stage: ReadStage;
    op: ReadOp;
    pending: HostSet;
    earlierOwner: Host;
  end;

  WriteStage: enum {WRITE_FREE, WRITE_CHECK};
  WriteEntry: record
    stage: WriteStage;
    data: boolean;
  end;

  EvictionStage: enum {EVICTION_FREE, EVICTION_WAITING, EVICTION_INVALIDATING};
  Eviction: record
    stage: EvictionStage;
    victim: Line;
    requester: Host;
    requesterLine: Line;
    requesterOp: ReadOp;
    waitFor: HostSet;
    pending: HostSet;
    earlierOwner: Host;
  end;

  ChainSlot: record
    isEviction: boolean;
    host: Host;
  end;
  Chain: record
    count: 0..CHAIN_DEPTH;
    slot: array[0..CHAIN_DEPTH-1] of ChainSlot;
  end;

var
  hosts: array[Host] of array[Line] of HostLine;
  down: array[Host] of array[Line] of DownQueue;

  memoryData: array[Line] of boolean;
  way: FilterWay;
  readEntry: array[Host] of array[Line] of ReadEntry;
  writeEntry: array[Host] of array[Line] of WriteEntry;
  eviction: Eviction;
  chain: array[Line] of Chain;

-- Filter helpers

function WayValid(): boolean;
begin
  return exists g: Host do way.sharers[g] end;
end;

function WayOccupied(): boolean;
begin
  return WayValid() | (MARKED_WAY_OCCUPIED & way.marked);
end;

function WayHolds(l: Line): boolean;
begin
  return !isundefined(way.tag) & way.tag = l;
end;

-- Call only on an owned way
function WayOwner(): Host;
var owner: Host;
begin
  for g: Host do
    if way.sharers[g] then owner := g; endif;
  end;
  return owner;
end;

procedure EmptyWay();
begin
  undefine way.tag;
  way.owned := false;
  way.marked := false;
  for g: Host do way.sharers[g] := false; end;
end;

function NoneSet(s: HostSet): boolean;
begin
  return forall g: Host do !s[g] end;
end;

-- Back-invalidate table lookups

function TablePending(h: Host; l: Line): boolean;
begin
  return (exists g: Host do
            readEntry[g][l].stage = READ_INVALIDATING & readEntry[g][l].pending[h]
          end)
       | (eviction.stage = EVICTION_INVALIDATING & eviction.victim = l
          & eviction.pending[h]);
end;

function TableNamesOwner(h: Host; l: Line): boolean;
begin
  return (exists g: Host do
            readEntry[g][l].stage = READ_INVALIDATING
            & !isundefined(readEntry[g][l].earlierOwner)
            & readEntry[g][l].earlierOwner = h
          end)
       | (eviction.stage = EVICTION_INVALIDATING & eviction.victim = l
          & !isundefined(eviction.earlierOwner) & eviction.earlierOwner = h);
end;

function EvictingInTable(l: Line): boolean;
begin
  return eviction.stage = EVICTION_INVALIDATING & eviction.victim = l;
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
    if s[g] then
      PushDown(g, l, BIINV);
    endif;
  end;
end;

-- Tracker chain helpers

procedure ChainAppendRead(l: Line; h: Host);
begin
  alias c: chain[l] do
    assert c.count < CHAIN_DEPTH "line chain overflow";
    c.slot[c.count].isEviction := false;
    c.slot[c.count].host := h;
    c.count := c.count + 1;
  end;
end;

procedure ChainAppendEviction(l: Line);
begin
  alias c: chain[l] do
    assert c.count < CHAIN_DEPTH "line chain overflow";
    c.slot[c.count].isEviction := true;
    undefine c.slot[c.count].host;
    c.count := c.count + 1;
  end;
end;

function ReadIndex(l: Line; h: Host): 0..CHAIN_DEPTH;
var index: 0..CHAIN_DEPTH;
begin
  index := CHAIN_DEPTH;
  for i := 0 to CHAIN_DEPTH - 1 do
    if i < chain[l].count then
      if !chain[l].slot[i].isEviction then
        if chain[l].slot[i].host = h then
          index := i;
        endif;
      endif;
    endif;
  end;
  return index;
end;

function EvictionIndex(l: Line): 0..CHAIN_DEPTH;
var index: 0..CHAIN_DEPTH;
begin
  index := CHAIN_DEPTH;
  for i := 0 to CHAIN_DEPTH - 1 do
    if i < chain[l].count then
      if chain[l].slot[i].isEviction then
        index := i;
      endif;
    endif;
  end;
  return index;
end;

procedure ChainRemove(l: Line; index: 0..CHAIN_DEPTH);
begin
  assert index < CHAIN_DEPTH "entry missing from its chain";
  alias c: chain[l] do
    for i := 0 to CHAIN_DEPTH - 2 do
      if i >= index then
        c.slot[i] := c.slot[i + 1];
      endif;
    end;
    undefine c.slot[CHAIN_DEPTH - 1];
    c.count := c.count - 1;
  end;
end;

-- A request looks up the filter only when nothing older is left on its line.
function AtHead(h: Host; l: Line): boolean;
begin
  return ReadIndex(l, h) = 0;
end;

function WriteBackActive(l: Line): boolean;
begin
  return exists g: Host do writeEntry[g][l].stage != WRITE_FREE end;
end;

procedure FreeRead(h: Host; l: Line);
begin
  ChainRemove(l, ReadIndex(l, h));
  undefine readEntry[h][l];
  readEntry[h][l].stage := READ_FREE;
  if eviction.stage != EVICTION_FREE then
    if eviction.victim = l then
      eviction.waitFor[h] := false;
    endif;
  endif;
end;

procedure FreeEviction();
begin
  ChainRemove(eviction.victim, EvictionIndex(eviction.victim));
  undefine eviction;
  eviction.stage := EVICTION_FREE;
end;

-- Data bookkeeping

procedure MakeStale(l: Line; writer: Host);
begin
  memoryData[l] := false;
  for g: Host do
    if g != writer & hosts[g][l].state != INVALID then
      hosts[g][l].data := false;
    endif;
    if writeEntry[g][l].stage != WRITE_FREE then
      writeEntry[g][l].data := false;
    endif;
    for i := 0 to DOWN_DEPTH - 1 do
      if i < down[g][l].count then
        if down[g][l].slot[i].kind = DRS & !isundefined(down[g][l].slot[i].data) then
          down[g][l].slot[i].data := false;
        endif;
      endif;
    end;
  end;
end;

-- Filter lookup of one request

procedure Lookup(h: Host; l: Line);
var owner: Host;
begin
  alias e: readEntry[h][l] do

  -- Wait for an eviction of this line that has left the filter
  if LOOKUP_MATCHES_EVICTION & EvictingInTable(l) then
    e.stage := READ_EVICTION_WAIT;
    return;
  endif;

  -- Hit
  if WayOccupied() & WayHolds(l) then
    if way.marked then
      e.stage := READ_EVICTION_WAIT;
      return;
    endif;

    if way.owned then
      owner := WayOwner();
    endif;
    for g: Host do e.pending[g] := false; end;
    undefine e.earlierOwner;

    -- The requester is never invalidated. A record naming it is a clean
    -- copy that it dropped silently.
    switch e.op
    case RDNC:
      if way.owned & owner != h then
        e.pending[owner] := true;
        e.earlierOwner := owner;
      endif;
    case RDS:
      if way.owned & owner != h then
        e.pending[owner] := true;
        e.earlierOwner := owner;
        way.sharers[owner] := false;
      endif;
      way.owned := false;
      way.sharers[h] := true;
      hosts[h][l].recorded := true;
    case RDE:
      for g: Host do
        if g != h & way.sharers[g] then
          e.pending[g] := true;
        endif;
        way.sharers[g] := (g = h);
      end;
      if way.owned & owner != h then
        e.earlierOwner := owner;
      endif;
      way.owned := true;
      hosts[h][l].recorded := true;
    endswitch;

    SendInvalidates(l, e.pending);
    if NoneSet(e.pending) then
      undefine e.pending;
      undefine e.earlierOwner;
      e.stage := READ_MEMORY;
    else
      e.stage := READ_INVALIDATING;
    endif;
    return;
  endif;

  -- Miss by an uncached read
  if e.op = RDNC then
    e.stage := READ_MEMORY;
    return;
  endif;

  -- Miss with a free way
  if !WayOccupied() then
    EmptyWay();
    way.tag := l;
    way.sharers[h] := true;
    way.owned := (e.op = RDE);
    hosts[h][l].recorded := true;
    e.stage := READ_MEMORY;
    return;
  endif;

  -- Abandon the lookup while the victim is taken
  if way.marked | eviction.stage != EVICTION_FREE then
    e.stage := READ_EVICTION_WAIT;
    return;
  endif;

  -- Start an eviction
  way.marked := true;
  eviction.stage := EVICTION_WAITING;
  eviction.victim := way.tag;
  eviction.requester := h;
  eviction.requesterLine := l;
  eviction.requesterOp := e.op;
  for g: Host do
    eviction.waitFor[g] := readEntry[g][way.tag].stage = READ_INVALIDATING
                         | readEntry[g][way.tag].stage = READ_MEMORY;
  end;
  undefine eviction.pending;
  undefine eviction.earlierOwner;
  ChainAppendEviction(way.tag);
  e.stage := READ_EVICTING;
  end;
end;

-- Eviction reaching the head of its victim's chain

procedure Evict();
begin
  for g: Host do eviction.pending[g] := false; end;
  undefine eviction.earlierOwner;

  -- Move the victim's holders into the table
  if WayHolds(eviction.victim) then
    for g: Host do eviction.pending[g] := way.sharers[g]; end;
    if way.owned then
      eviction.earlierOwner := WayOwner();
    endif;
  endif;

  -- Write the requester's record into the freed way
  EmptyWay();
  way.tag := eviction.requesterLine;
  way.sharers[eviction.requester] := true;
  way.owned := (eviction.requesterOp = RDE);
  hosts[eviction.requester][eviction.requesterLine].recorded := true;
  readEntry[eviction.requester][eviction.requesterLine].stage := READ_MEMORY;

  SendInvalidates(eviction.victim, eviction.pending);
  if NoneSet(eviction.pending) then
    FreeEviction();
  else
    eviction.stage := EVICTION_INVALIDATING;
  endif;
end;

-- Device taking one BIAck

procedure TakeAck(h: Host; l: Line);
var matches: 0..HOST_COUNT + 1;
begin
  matches := 0;
  for g: Host do
    if readEntry[g][l].stage = READ_INVALIDATING then
      if readEntry[g][l].pending[h] then
        matches := matches + 1;
        readEntry[g][l].pending[h] := false;
        if NoneSet(readEntry[g][l].pending) then
          undefine readEntry[g][l].pending;
          undefine readEntry[g][l].earlierOwner;
          readEntry[g][l].stage := READ_MEMORY;
        endif;
      endif;
    endif;
  end;
  if eviction.stage = EVICTION_INVALIDATING then
    if eviction.victim = l & eviction.pending[h] then
      matches := matches + 1;
      eviction.pending[h] := false;
      if NoneSet(eviction.pending) then
        FreeEviction();
      endif;
    endif;
  endif;
  assert matches = 1 "BIAck does not match exactly one back-invalidate";
end;

-- Allocate on sending. A WrBack waiting in RWD behaves as one waiting in
-- its tracker entry, because only allocated WrBacks hold back memory reads
-- and the host rules keep a read from meeting an unallocated one.
procedure SendWriteBack(h: Host; l: Line; data: boolean);
begin
  assert writeEntry[h][l].stage = WRITE_FREE "second WrBack of one host and line";
  writeEntry[h][l].stage := WRITE_CHECK;
  writeEntry[h][l].data := data;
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
    assert c.read != NO_READ "DRS with no read outstanding";
    switch c.read
    case RDS:
      assert message.data "RdS returned stale data";
      c.state := SHARED;
      c.data := message.data;
    case RDE:
      assert message.data "RdE returned stale data";
      c.state := EXCLUSIVE;
      c.data := message.data;
    case RDNC:
    endswitch;
    c.read := NO_READ;
    c.recorded := false;
  case NDR_OK:
    assert c.write = WRBACK "NDR completion with no WrBack outstanding";
    c.write := NO_WRITE;
    if c.heldInvalidate then
      c.heldInvalidate := false;
      TakeAck(h, l);
    endif;
  case NDR_ERROR:
    assert c.write != WRBACK "WrBack refused with an access error";
    assert c.write = WRNC "access error with no write outstanding";
    c.write := NO_WRITE;
  case BIINV:
    assert !c.heldInvalidate "second BIInv for one line";
    assert !(c.read != NO_READ & c.recorded)
      "BIInv overtook the response to a read the filter already records";
    if c.write = WRBACK then
      c.heldInvalidate := true;
    elsif c.state = MODIFIED then
      SendWriteBack(h, l, c.data);
      c.write := WRBACK;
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
  return forall k: Line do
           hosts[h][k].read = NO_READ & hosts[h][k].write = NO_WRITE
         end;
end;

function MayRequest(h: Host; l: Line): boolean;
begin
  return HostIdle(h)
       | (!HOST_WAITS_FOR_WRBACK & hosts[h][l].read = NO_READ
          & hosts[h][l].write = WRBACK);
end;

-- Allocate on sending, because a read that waits in REQ is the same as one
-- sent later.
procedure SendRead(h: Host; l: Line; op: ReadOp);
begin
  assert readEntry[h][l].stage = READ_FREE "second read of one host and line";
  hosts[h][l].read := op;
  readEntry[h][l].stage := READ_WAITING;
  readEntry[h][l].op := op;
  ChainAppendRead(l, h);
end;

startstate
begin
  for h: Host do
    for l: Line do
      undefine hosts[h][l];
      hosts[h][l].state := INVALID;
      hosts[h][l].read := NO_READ;
      hosts[h][l].write := NO_WRITE;
      hosts[h][l].heldInvalidate := false;
      hosts[h][l].recorded := false;
      undefine down[h][l];
      down[h][l].count := 0;
      undefine readEntry[h][l];
      readEntry[h][l].stage := READ_FREE;
      undefine writeEntry[h][l];
      writeEntry[h][l].stage := WRITE_FREE;
    end;
  end;
  for l: Line do
    memoryData[l] := true;
    undefine chain[l];
    chain[l].count := 0;
  end;
  EmptyWay();
  undefine eviction;
  eviction.stage := EVICTION_FREE;
end;

-- Host rules

ruleset h: Host; l: Line do

  rule "host sends RdNC"
    hosts[h][l].state = INVALID & MayRequest(h, l)
  ==>
  begin
    SendRead(h, l, RDNC);
  end;

  rule "host sends RdS"
    hosts[h][l].state = INVALID & MayRequest(h, l)
  ==>
  begin
    SendRead(h, l, RDS);
  end;

  rule "host sends RdE"
    (hosts[h][l].state = INVALID | hosts[h][l].state = SHARED) & MayRequest(h, l)
  ==>
  begin
    SendRead(h, l, RDE);
  end;

  -- Refuse at the decoder, which finds the block shared-coherent. The
  -- refusal touches no coherence state, so its NDR is received at once.
  rule "host sends WrNC"
    hosts[h][l].state = INVALID & HostIdle(h) & down[h][l].count = 0
  ==>
  var before: boolean;
  begin
    before := memoryData[l];
    hosts[h][l].write := WRNC;
    PushDown(h, l, NDR_ERROR);
    HostReceive(h, l);
    assert memoryData[l] = before & hosts[h][l].write = NO_WRITE "WrNC not refused";
  end;

  rule "host sends WrBack"
    (hosts[h][l].state = EXCLUSIVE | hosts[h][l].state = MODIFIED) & HostIdle(h)
  ==>
  begin
    SendWriteBack(h, l, hosts[h][l].data);
    hosts[h][l].write := WRBACK;
    hosts[h][l].state := INVALID;
    undefine hosts[h][l].data;
  end;

  rule "host drops a clean line"
    hosts[h][l].state = EXCLUSIVE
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

-- Device rules

ruleset h: Host; l: Line do

  rule "device looks up the filter"
    readEntry[h][l].stage = READ_WAITING & AtHead(h, l)
  ==>
  begin
    Lookup(h, l);
  end;

  rule "device retries a lookup"
    readEntry[h][l].stage = READ_EVICTION_WAIT & eviction.stage = EVICTION_FREE
  ==>
  begin
    readEntry[h][l].stage := READ_WAITING;
  end;

  rule "device reads memory"
    readEntry[h][l].stage = READ_MEMORY & !WriteBackActive(l)
  ==>
  begin
    assert memoryData[l] "memory read returned stale data";
    if readEntry[h][l].op = RDNC then
      PushDown(h, l, DRS);
    else
      PushData(h, l, memoryData[l]);
    endif;
    FreeRead(h, l);
  end;

  rule "device checks a WrBack"
    writeEntry[h][l].stage = WRITE_CHECK
  ==>
  var owner: Host;
  begin
    if WayHolds(l) & way.owned & way.sharers[h] then
      way.sharers[h] := false;
      way.owned := false;
      if !way.marked then
        EmptyWay();
      endif;
      memoryData[l] := writeEntry[h][l].data;
      PushDown(h, l, NDR_OK);
    elsif TableNamesOwner(h, l) then
      if !TABLE_WRBACK_KEEPS_FILTER & WayHolds(l) & way.owned then
        owner := WayOwner();
        way.sharers[owner] := false;
        way.owned := false;
        if !way.marked then
          EmptyWay();
        endif;
      endif;
      memoryData[l] := writeEntry[h][l].data;
      PushDown(h, l, NDR_OK);
    else
      PushDown(h, l, NDR_ERROR);
    endif;
    undefine writeEntry[h][l];
    writeEntry[h][l].stage := WRITE_FREE;
  end;

end;

rule "device starts an eviction"
  eviction.stage = EVICTION_WAITING & NoneSet(eviction.waitFor)
==>
begin
  Evict();
end;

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
      -> ((WayHolds(l) & way.sharers[g]) | TablePending(g, l))
    end
  end;

-- Quiescence must stay reachable from every state.
liveness "every transaction completes"
  forall g: Host do
    forall l: Line do
      hosts[g][l].read = NO_READ & hosts[g][l].write = NO_WRITE
      & down[g][l].count = 0
    end
  end
  & eviction.stage = EVICTION_FREE;

-- Races the model must reach

cover "WrBack crosses a back-invalidate"
  exists g: Host do
    exists l: Line do
      hosts[g][l].heldInvalidate & hosts[g][l].write = WRBACK
    end
  end;

cover "WrBack legal only through the table"
  exists g: Host do
    exists l: Line do
      writeEntry[g][l].stage = WRITE_CHECK & TableNamesOwner(g, l)
      & !(WayHolds(l) & way.owned & way.sharers[g])
    end
  end;

cover "eviction during an ownership request invalidates a modified owner"
  eviction.stage = EVICTION_INVALIDATING & !isundefined(eviction.earlierOwner)
  & eviction.requesterOp = RDE
  & hosts[eviction.earlierOwner][eviction.victim].state = MODIFIED;

cover "older request of the victim meets an eviction in the table"
  eviction.stage = EVICTION_INVALIDATING
  & exists g: Host do
      readEntry[g][eviction.victim].stage = READ_WAITING & AtHead(g, eviction.victim)
    end;

cover "marked way emptied by a WrBack"
  way.marked & !WayValid();
