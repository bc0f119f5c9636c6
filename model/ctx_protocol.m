-- SA context protocol

const
  SA_COUNT: 2;
  WAY_COUNT: 1;
  MSHR_COUNT: 2;
  SLOT_COUNT: 3;
  PACKET_COUNT: 2;
  PACKET_LIMIT: 3;
  COMMAND_LIMIT: 2;
  SEQ_MODULUS: 2;
  INBOUND_SA: 1;
  LEASE_LENGTH: 2;
  LEASE_LIMIT: 3;
  LEASE_WRITES: 2;

type
  SaIndex: 0..SA_COUNT-1;
  SlotIndex: 0..SLOT_COUNT-1;
  SlotOrNone: 0..SLOT_COUNT;
  MshrIndex: 0..MSHR_COUNT-1;
  MshrOrNone: 0..MSHR_COUNT;
  PacketIndex: scalarset(PACKET_COUNT);
  PacketCount: 0..PACKET_COUNT;
  CommandSerial: 0..COMMAND_LIMIT;
  KeyValue: 1..COMMAND_LIMIT;
  SeqValue: 0..SEQ_MODULUS-1;
  LeaseCount: 0..LEASE_LIMIT;
  LeaseWrites: 0..LEASE_WRITES;

  ContextRecord: record
    valid: boolean;
    tenant: SaIndex;
    key: KeyValue;
    seq: SeqValue;
  end;

  LineState: enum { LINE_FREE, LINE_FILLING, LINE_VALID, LINE_LOCKED };
  Line: record
    state: LineState;
    sa: SaIndex;
    context: ContextRecord;
    dirty: boolean;
    deleted: boolean;
    version: boolean;
    pins: PacketCount;
  end;

  OldEntry: record
    used: boolean;
    slot: SlotIndex;
    tenant: SaIndex;
    key: KeyValue;
    pins: PacketCount;
  end;

  MshrState: enum { MSHR_FREE, MSHR_WAIT_WRITE, MSHR_READ, MSHR_LOCK };
  Mshr: record
    state: MshrState;
    sa: SaIndex;
    slot: SlotIndex;
    command: boolean;
  end;

  PacketState: enum { PACKET_FREE, PACKET_ADMITTED, PACKET_PARKED, PACKET_HELD, PACKET_QUEUED,
                      PACKET_DISPATCHED };
  Packet: record
    state: PacketState;
    sa: SaIndex;
    order: 0..PACKET_COUNT-1;
    mshr: MshrIndex;
    slot: SlotIndex;
    version: boolean;
    expectedKey: KeyValue;
    commandsSeen: CommandSerial;
  end;

  ReadRequest: record
    full: boolean;
    mshr: MshrIndex;
  end;
  ReadResponse: record
    full: boolean;
    mshr: MshrIndex;
    context: ContextRecord;
  end;
  WriteRequest: record
    full: boolean;
    context: ContextRecord;
  end;

  CommandOp: enum { OP_NONE, OP_ADD, OP_UPDATE, OP_DELETE, OP_FLUSH };
  CommandStep: enum { STEP_DRAIN_LOOKUPS, STEP_LOCK, STEP_WAIT_GRANT, STEP_WAIT_UNLOCK,
                      STEP_WAIT_OLD, STEP_WAIT_PINS, STEP_DROP, STEP_WAIT_TENANT, STEP_WAIT_WRITE };
  Command: record
    op: CommandOp;
    sa: SaIndex;
    step: CommandStep;
    lookupsToWait: PacketCount;
    serial: CommandSerial;
  end;

  CacheRequestKind: enum { REQUEST_NONE, REQUEST_LOCK, REQUEST_UNLOCK, REQUEST_FLUSH_LINE };
  UnlockAction: enum { ACTION_NONE, ACTION_INSTALL, ACTION_SWAP, ACTION_DELETE };
  CacheRequest: record
    kind: CacheRequestKind;
    sa: SaIndex;
    action: UnlockAction;
    key: KeyValue;
  end;
  CacheGrant: record
    full: boolean;
    valid: boolean;
  end;

var
  memory: array [SaIndex] of ContextRecord;
  spiValid: array [SaIndex] of boolean;
  lines: array [SlotIndex] of Line;
  oldEntry: OldEntry;
  mshrs: array [MshrIndex] of Mshr;
  packets: array [PacketIndex] of Packet;
  readRequests: array [SaIndex] of ReadRequest;
  readResponses: array [SaIndex] of ReadResponse;
  writeRequests: array [SaIndex] of WriteRequest;
  writeResponses: array [SaIndex] of boolean;
  writePending: array [SaIndex] of boolean;
  command: Command;
  commandsStarted: CommandSerial;
  packetsAdmitted: 0..PACKET_LIMIT;
  cacheRequest: CacheRequest;
  cacheGrant: CacheGrant;
  admissionStopped: array [SaIndex] of boolean;

  -- Outbound lease: numbers acknowledged and not yet issued, lease writes without a response,
  -- the scheduler's hold of a fill's packets and its lease-end wait
  leaseLeft: array [SaIndex] of LeaseCount;
  leaseWrites: array [SaIndex] of LeaseWrites;
  leaseHold: array [SaIndex] of boolean;
  leaseWait: array [SaIndex] of boolean;

  -- Ghost state: the newest value of each context and the last command that changed it
  truth: array [SaIndex] of ContextRecord;
  changedBy: array [SaIndex] of CommandSerial;

  -- Ghost state: lease writes up to the newest fill or SA_ADD lease still unanswered
  leaseAhead: array [SaIndex] of LeaseWrites;


-- Record helpers

procedure makeInvalid(var context: ContextRecord);
begin
  context.valid := false;
  undefine context.tenant;
  undefine context.key;
  undefine context.seq;
end;

function sameRecord(a: ContextRecord; b: ContextRecord): boolean;
begin
  if a.valid != b.valid then
    return false;
  endif;
  if !a.valid then
    return true;
  endif;
  return a.tenant = b.tenant & a.key = b.key & a.seq = b.seq;
end;


-- Cache searches

function lineOf(sa: SaIndex): SlotOrNone;
begin
  for slot: SlotIndex do
    if lines[slot].state != LINE_FREE & lines[slot].sa = sa then
      return slot;
    endif;
  endfor;
  return SLOT_COUNT;
end;

function mshrOf(sa: SaIndex): MshrOrNone;
begin
  for m: MshrIndex do
    if mshrs[m].state != MSHR_FREE & mshrs[m].sa = sa then
      return m;
    endif;
  endfor;
  return MSHR_COUNT;
end;

function freeMshr(): MshrOrNone;
begin
  for m: MshrIndex do
    if mshrs[m].state = MSHR_FREE then
      return m;
    endif;
  endfor;
  return MSHR_COUNT;
end;

function freeWay(): SlotOrNone;
begin
  for slot: SlotIndex do
    if slot < WAY_COUNT & lines[slot].state = LINE_FREE then
      return slot;
    endif;
  endfor;
  return SLOT_COUNT;
end;

-- A miss needs a free MSHR and either a free way or that MSHR's own overflow line.
function missMshr(): MshrOrNone;
begin
  for m: MshrIndex do
    if mshrs[m].state = MSHR_FREE & (freeWay() != SLOT_COUNT | lines[WAY_COUNT + m].state = LINE_FREE) then
      return m;
    endif;
  endfor;
  return MSHR_COUNT;
end;

function pinsOf(sa: SaIndex): PacketCount;
var slot: SlotOrNone;
begin
  slot := lineOf(sa);
  if slot = SLOT_COUNT then
    return 0;
  elsif lines[slot].state = LINE_FILLING then
    return 0;
  endif;
  return lines[slot].pins;
end;

function canTakeLookup(sa: SaIndex): boolean;
begin
  return mshrOf(sa) != MSHR_COUNT | lineOf(sa) != SLOT_COUNT | missMshr() != MSHR_COUNT;
end;


-- Packet helpers

procedure freePacket(p: PacketIndex);
begin
  undefine packets[p];
  packets[p].state := PACKET_FREE;
end;

procedure passLookup(p: PacketIndex);
begin
  for q: PacketIndex do
    if packets[q].state = PACKET_ADMITTED & packets[q].sa = packets[p].sa & packets[q].order > packets[p].order then
      packets[q].order := packets[q].order - 1;
    endif;
  endfor;
  undefine packets[p].order;
  if command.op != OP_NONE & command.sa = packets[p].sa & command.lookupsToWait > 0 then
    command.lookupsToWait := command.lookupsToWait - 1;
  endif;
end;

-- Pin the line and stamp its version; the ghost key is the one the packet must use. The packets
-- of an outbound SA whose fill lease is open wait on its hold.
procedure stampPacket(p: PacketIndex; slot: SlotIndex);
var sa: SaIndex;
begin
  sa := packets[p].sa;
  assert changedBy[sa] <= packets[p].commandsSeen "update or delete visible to a packet admitted before it";
  if leaseHold[sa] then
    packets[p].state := PACKET_HELD;
  else
    packets[p].state := PACKET_QUEUED;
  endif;
  packets[p].slot := slot;
  packets[p].version := lines[slot].version;
  packets[p].expectedKey := truth[sa].key;
  undefine packets[p].mshr;
  lines[slot].pins := lines[slot].pins + 1;
end;

-- Release every packet parked on an MSHR; a packet that finds no usable SA is dropped
procedure spliceMshr(m: MshrIndex);
var slot: SlotIndex;
begin
  slot := mshrs[m].slot;
  for p: PacketIndex do
    if packets[p].state = PACKET_PARKED & packets[p].mshr = m then
      if lines[slot].context.valid & !lines[slot].deleted then
        stampPacket(p, slot);
      else
        freePacket(p);
      endif;
    endif;
  endfor;
end;


-- Lease writes, answered by memory in the order they were sent

procedure writeLease(sa: SaIndex);
begin
  assert leaseWrites[sa] < LEASE_WRITES "more lease writes of one SA in flight than modelled";
  leaseWrites[sa] := leaseWrites[sa] + 1;
end;

-- A fill or SA_ADD of the outbound SA issues nothing until its lease write is answered
procedure startLease(sa: SaIndex);
begin
  if sa != INBOUND_SA then
    leaseLeft[sa] := 0;
    leaseHold[sa] := true;
    writeLease(sa);
    leaseAhead[sa] := leaseWrites[sa];
  endif;
end;


-- Cache actions

procedure freeLine(slot: SlotIndex);
begin
  undefine lines[slot];
  lines[slot].state := LINE_FREE;
end;

procedure freeMshrEntry(m: MshrIndex);
begin
  undefine mshrs[m];
  mshrs[m].state := MSHR_FREE;
end;

procedure writeBack(slot: SlotIndex);
var sa: SaIndex;
begin
  sa := lines[slot].sa;
  assert !writePending[sa] & !writeRequests[sa].full "second write-back of one SA in flight";
  writeRequests[sa].full := true;
  if lines[slot].deleted then
    makeInvalid(writeRequests[sa].context);
  else
    writeRequests[sa].context := lines[slot].context;
  endif;
  writePending[sa] := true;
end;

procedure evictLine(slot: SlotIndex);
begin
  assert leaseWrites[lines[slot].sa] = 0 "line evicted with its lease write open";
  leaseLeft[lines[slot].sa] := 0;
  if lines[slot].dirty then
    writeBack(slot);
  endif;
  freeLine(slot);
end;

procedure sendRead(m: MshrIndex);
var sa: SaIndex;
begin
  sa := mshrs[m].sa;
  assert !readRequests[sa].full & !readResponses[sa].full "second fill of one SA in flight";
  readRequests[sa].full := true;
  readRequests[sa].mshr := m;
end;

-- Allocate an MSHR and a line for a miss; a write-back of the same SA must land first
procedure startMiss(sa: SaIndex; forCommand: boolean);
var m: MshrIndex;
var slot: SlotIndex;
begin
  m := missMshr();
  if freeWay() != SLOT_COUNT then
    slot := freeWay();
  else
    slot := WAY_COUNT + m;
  endif;
  mshrs[m].sa := sa;
  mshrs[m].slot := slot;
  mshrs[m].command := forCommand;
  if writePending[sa] then
    mshrs[m].state := MSHR_WAIT_WRITE;
  else
    mshrs[m].state := MSHR_READ;
    sendRead(m);
  endif;
  undefine lines[slot];
  lines[slot].state := LINE_FILLING;
  lines[slot].sa := sa;
end;

procedure grantCommand(valid: boolean);
begin
  assert !cacheGrant.full "grant channel overflow";
  cacheGrant.full := true;
  cacheGrant.valid := valid;
end;


startstate
begin
  for sa: SaIndex do
    makeInvalid(memory[sa]);
    makeInvalid(truth[sa]);
    changedBy[sa] := 0;
    spiValid[sa] := false;
    readRequests[sa].full := false;
    undefine readRequests[sa].mshr;
    readResponses[sa].full := false;
    undefine readResponses[sa].mshr;
    undefine readResponses[sa].context;
    writeRequests[sa].full := false;
    undefine writeRequests[sa].context;
    writeResponses[sa] := false;
    writePending[sa] := false;
    admissionStopped[sa] := false;
    leaseLeft[sa] := 0;
    leaseWrites[sa] := 0;
    leaseHold[sa] := false;
    leaseWait[sa] := false;
    leaseAhead[sa] := 0;
  endfor;
  for slot: SlotIndex do
    freeLine(slot);
  endfor;
  for m: MshrIndex do
    freeMshrEntry(m);
  endfor;
  for p: PacketIndex do
    freePacket(p);
  endfor;
  undefine oldEntry;
  oldEntry.used := false;
  undefine command;
  command.op := OP_NONE;
  commandsStarted := 0;
  packetsAdmitted := 0;
  undefine cacheRequest;
  cacheRequest.kind := REQUEST_NONE;
  undefine cacheGrant;
  cacheGrant.full := false;
end;


-- Packets

ruleset p: PacketIndex; sa: SaIndex do
  rule "admit packet"
    packets[p].state = PACKET_FREE & !admissionStopped[sa] & packetsAdmitted < PACKET_LIMIT
  ==>
  var waiting: PacketCount;
  begin
    waiting := 0;
    for q: PacketIndex do
      if packets[q].state = PACKET_ADMITTED & packets[q].sa = sa then
        waiting := waiting + 1;
      endif;
    endfor;
    packetsAdmitted := packetsAdmitted + 1;
    packets[p].state := PACKET_ADMITTED;
    packets[p].sa := sa;
    packets[p].order := waiting;
    packets[p].commandsSeen := commandsStarted;
  end;
endruleset;

ruleset p: PacketIndex do
  rule "look up packet"
    packets[p].state = PACKET_ADMITTED & packets[p].order = 0 & canTakeLookup(packets[p].sa)
  ==>
  var sa: SaIndex;
  var m: MshrOrNone;
  var slot: SlotOrNone;
  begin
    sa := packets[p].sa;
    m := mshrOf(sa);
    slot := lineOf(sa);
    passLookup(p);

    -- Drop an inbound packet whose SPI is not installed
    if sa = INBOUND_SA & !spiValid[sa] then
      freePacket(p);

    -- Join a fill or a command lock
    elsif m != MSHR_COUNT then
      packets[p].state := PACKET_PARKED;
      packets[p].mshr := m;

    -- Hit
    elsif slot != SLOT_COUNT then
      assert lines[slot].state = LINE_VALID "line without MSHR is not valid";
      if lines[slot].context.valid & !lines[slot].deleted then
        stampPacket(p, slot);
      else
        freePacket(p);
      endif;

    -- Miss
    else
      startMiss(sa, false);
      packets[p].state := PACKET_PARKED;
      packets[p].mshr := mshrOf(sa);
    endif;
  end;

  rule "dispatch packet"
    packets[p].state = PACKET_QUEUED & !leaseWait[packets[p].sa]
  ==>
  var slot: SlotIndex;
  var sa: SaIndex;
  begin
    slot := packets[p].slot;
    sa := packets[p].sa;

    -- Check ownership of the context read at dispatch
    assert (lines[slot].state = LINE_VALID | lines[slot].state = LINE_LOCKED) & lines[slot].sa = sa
      "lane reads a line that no longer holds its SA";
    if packets[p].version = lines[slot].version then
      assert lines[slot].context.valid & lines[slot].context.tenant = sa "lane reads another tenant's context";
      assert lines[slot].context.key = packets[p].expectedKey "lane uses the wrong version's key";
    else
      assert oldEntry.used & oldEntry.slot = slot "old-version packet without an old-context entry";
      assert oldEntry.tenant = sa "lane reads another tenant's old context";
      assert oldEntry.key = packets[p].expectedKey "lane uses the wrong version's key";
    endif;

    -- Advance the sequence state within the acknowledged lease, renew at half the lease and
    -- take the tenant's outbound queue out of DRR at the lease end
    if !lines[slot].deleted then
      if sa != INBOUND_SA then
        assert leaseLeft[sa] > 0 "number past the acknowledged lease";
        assert leaseAhead[sa] = 0 "number issued before the lease of the newest fill or SA_ADD was answered";
        leaseLeft[sa] := leaseLeft[sa] - 1;
        if leaseWrites[sa] = 0 & leaseLeft[sa] <= LEASE_LENGTH / 2 then
          writeLease(sa);
        endif;
        if leaseLeft[sa] = 0 then
          leaseWait[sa] := true;
        endif;
      endif;
      lines[slot].context.seq := (lines[slot].context.seq + 1) % SEQ_MODULUS;
      lines[slot].dirty := true;
      truth[sa].seq := lines[slot].context.seq;
    endif;
    packets[p].state := PACKET_DISPATCHED;
  end;

  rule "commit packet"
    packets[p].state = PACKET_DISPATCHED
  ==>
  var slot: SlotIndex;
  begin
    slot := packets[p].slot;
    assert lines[slot].pins > 0 "pin count underflow";
    lines[slot].pins := lines[slot].pins - 1;
    if packets[p].version != lines[slot].version then
      assert oldEntry.used & oldEntry.pins > 0 "old-version count underflow";
      oldEntry.pins := oldEntry.pins - 1;
    endif;
    freePacket(p);
  end;
endruleset;


-- Victims and overflow lines

-- A write-back waits for the line's lease write, which a guard stands in for here
ruleset slot: SlotIndex do
  rule "evict unpinned line"
    lines[slot].state = LINE_VALID & lines[slot].pins = 0 & leaseWrites[lines[slot].sa] = 0
  ==>
  begin
    evictLine(slot);
  end;
endruleset;


-- Host memory, which may answer reads and writes in any order

ruleset sa: SaIndex do
  rule "memory serves read"
    readRequests[sa].full & !readResponses[sa].full
  ==>
  begin
    readResponses[sa].full := true;
    readResponses[sa].mshr := readRequests[sa].mshr;
    readResponses[sa].context := memory[sa];
    readRequests[sa].full := false;
    undefine readRequests[sa].mshr;
  end;

  rule "memory serves write"
    writeRequests[sa].full & !writeResponses[sa]
  ==>
  begin
    memory[sa] := writeRequests[sa].context;
    writeRequests[sa].full := false;
    undefine writeRequests[sa].context;
    writeResponses[sa] := true;
  end;

  -- The answer to the last open write ends the hold and the wait
  rule "memory answers lease write"
    leaseWrites[sa] > 0
  ==>
  begin
    leaseWrites[sa] := leaseWrites[sa] - 1;
    if leaseAhead[sa] > 0 then
      leaseAhead[sa] := leaseAhead[sa] - 1;
    endif;
    if leaseWrites[sa] = 0 then
      if lineOf(sa) = SLOT_COUNT then
        error "lease response for an SA with no line";
      endif;
      leaseLeft[sa] := leaseLeft[sa] + LEASE_LENGTH;
      leaseHold[sa] := false;
      leaseWait[sa] := false;
      for p: PacketIndex do
        if packets[p].state = PACKET_HELD & packets[p].sa = sa then
          packets[p].state := PACKET_QUEUED;
        endif;
      endfor;
    endif;
  end;

  rule "cache receives fill"
    readResponses[sa].full
  ==>
  var m: MshrIndex;
  var slot: SlotIndex;
  begin
    m := readResponses[sa].mshr;
    if mshrs[m].state != MSHR_READ | mshrs[m].sa != sa then
      error "fill data that no MSHR expects";
    endif;
    assert sameRecord(readResponses[sa].context, truth[sa]) "fill returns a stale record";

    -- Install the line
    slot := mshrs[m].slot;
    lines[slot].state := LINE_VALID;
    lines[slot].context := readResponses[sa].context;
    lines[slot].dirty := false;
    lines[slot].deleted := false;
    lines[slot].version := false;
    lines[slot].pins := 0;
    readResponses[sa].full := false;
    undefine readResponses[sa].mshr;
    undefine readResponses[sa].context;

    -- Lease the outbound number, release parked packets, then hand the line to a waiting command
    startLease(sa);
    spliceMshr(m);
    if mshrs[m].command then
      lines[slot].state := LINE_LOCKED;
      mshrs[m].state := MSHR_LOCK;
      grantCommand(lines[slot].context.valid);
    else
      freeMshrEntry(m);
    endif;
  end;

  rule "cache receives write response"
    writeResponses[sa]
  ==>
  begin
    if !writePending[sa] then
      error "write response that no write-back expects";
    endif;
    writeResponses[sa] := false;
    writePending[sa] := false;

    -- Start fills held behind this write-back
    for m: MshrIndex do
      if mshrs[m].state = MSHR_WAIT_WRITE & mshrs[m].sa = sa then
        mshrs[m].state := MSHR_READ;
        sendRead(m);
      endif;
    endfor;
  end;
endruleset;


-- Cache side of the command port

rule "cache takes lock request"
  cacheRequest.kind = REQUEST_LOCK &
  (mshrOf(cacheRequest.sa) != MSHR_COUNT |
   (lineOf(cacheRequest.sa) != SLOT_COUNT & freeMshr() != MSHR_COUNT) |
   missMshr() != MSHR_COUNT)
==>
var sa: SaIndex;
var m: MshrOrNone;
var slot: SlotOrNone;
begin
  sa := cacheRequest.sa;
  m := mshrOf(sa);
  slot := lineOf(sa);

  -- Wait behind a fill already in flight
  if m != MSHR_COUNT then
    if mshrs[m].command then
      error "lock request while the SA is already locked";
    endif;
    mshrs[m].command := true;

  -- Lock a resident line
  elsif slot != SLOT_COUNT then
    assert lines[slot].state = LINE_VALID "resident line is not valid";
    m := freeMshr();
    mshrs[m].state := MSHR_LOCK;
    mshrs[m].sa := sa;
    mshrs[m].slot := slot;
    mshrs[m].command := true;
    lines[slot].state := LINE_LOCKED;
    grantCommand(lines[slot].context.valid);

  -- Fetch the record first
  else
    startMiss(sa, true);
  endif;

  undefine cacheRequest;
  cacheRequest.kind := REQUEST_NONE;
end;

rule "cache takes unlock request"
  cacheRequest.kind = REQUEST_UNLOCK
==>
var sa: SaIndex;
var m: MshrOrNone;
var slot: SlotIndex;
begin
  sa := cacheRequest.sa;
  m := mshrOf(sa);
  if m = MSHR_COUNT then
    error "unlock request for an SA that is not locked";
  elsif mshrs[m].state != MSHR_LOCK then
    error "unlock request for an SA that is not locked";
  endif;
  slot := mshrs[m].slot;

  switch cacheRequest.action
  case ACTION_INSTALL:
    lines[slot].context.valid := true;
    lines[slot].context.tenant := sa;
    lines[slot].context.key := cacheRequest.key;
    lines[slot].context.seq := 0;
    lines[slot].dirty := true;
    truth[sa] := lines[slot].context;
    startLease(sa);
    if sa = INBOUND_SA then
      spiValid[sa] := true;
    endif;

  -- Keep the old crypto fields for packets that looked up before the swap
  case ACTION_SWAP:
    assert !oldEntry.used "old-context table full";
    oldEntry.used := true;
    oldEntry.slot := slot;
    oldEntry.tenant := lines[slot].context.tenant;
    oldEntry.key := lines[slot].context.key;
    oldEntry.pins := lines[slot].pins;
    lines[slot].context.key := cacheRequest.key;
    lines[slot].version := !lines[slot].version;
    lines[slot].dirty := true;
    truth[sa].key := cacheRequest.key;
    changedBy[sa] := command.serial;

  case ACTION_DELETE:
    lines[slot].deleted := true;
    lines[slot].dirty := true;
    makeInvalid(truth[sa]);
    spiValid[sa] := false;
    changedBy[sa] := command.serial;

  case ACTION_NONE:
  endswitch;

  lines[slot].state := LINE_VALID;
  spliceMshr(m);
  freeMshrEntry(m);
  undefine cacheRequest;
  cacheRequest.kind := REQUEST_NONE;
end;

rule "cache takes flush-line request"
  cacheRequest.kind = REQUEST_FLUSH_LINE & leaseWrites[cacheRequest.sa] = 0
==>
var slot: SlotOrNone;
begin
  slot := lineOf(cacheRequest.sa);
  if slot != SLOT_COUNT then
    if lines[slot].state = LINE_VALID & lines[slot].pins = 0 then
      evictLine(slot);
    elsif lines[slot].state != LINE_FILLING then
      error "flush of a pinned or locked line";
    endif;
  endif;
  undefine cacheRequest;
  cacheRequest.kind := REQUEST_NONE;
end;


-- Command manager, one command at a time in ring order

procedure sendCacheRequest(kind: CacheRequestKind; action: UnlockAction);
begin
  assert cacheRequest.kind = REQUEST_NONE "command channel overflow";
  cacheRequest.kind := kind;
  cacheRequest.sa := command.sa;
  cacheRequest.action := action;
  if action = ACTION_INSTALL | action = ACTION_SWAP then
    cacheRequest.key := command.serial;
  endif;
end;

procedure completeCommand();
begin
  undefine command;
  command.op := OP_NONE;
end;

ruleset op: CommandOp; sa: SaIndex do
  rule "start command"
    command.op = OP_NONE & op != OP_NONE & commandsStarted < COMMAND_LIMIT
  ==>
  var waiting: PacketCount;
  begin
    commandsStarted := commandsStarted + 1;

    -- Snapshot the SA's admitted packets that have not passed lookup
    waiting := 0;
    for p: PacketIndex do
      if packets[p].state = PACKET_ADMITTED & packets[p].sa = sa then
        waiting := waiting + 1;
      endif;
    endfor;

    command.op := op;
    command.sa := sa;
    command.serial := commandsStarted;
    command.lookupsToWait := waiting;
    if op = OP_ADD then
      command.step := STEP_LOCK;
    else
      command.step := STEP_DRAIN_LOOKUPS;
    endif;
    if op = OP_FLUSH then
      admissionStopped[sa] := true;
    endif;
  end;
endruleset;

rule "command waits for earlier lookups"
  command.op != OP_NONE & command.step = STEP_DRAIN_LOOKUPS & command.lookupsToWait = 0
==>
begin
  if command.op = OP_FLUSH then
    command.step := STEP_DROP;
  else
    command.step := STEP_LOCK;
  endif;
end;

rule "command requests lock"
  command.op != OP_NONE & command.step = STEP_LOCK & cacheRequest.kind = REQUEST_NONE
==>
begin
  sendCacheRequest(REQUEST_LOCK, ACTION_NONE);
  command.step := STEP_WAIT_GRANT;
end;

rule "command receives grant"
  cacheGrant.full
==>
var valid: boolean;
begin
  if command.op = OP_NONE then
    error "grant with no command";
  elsif command.step != STEP_WAIT_GRANT then
    error "grant that the command does not expect";
  endif;
  valid := cacheGrant.valid;
  undefine cacheGrant;
  cacheGrant.full := false;

  switch command.op
  case OP_ADD:
    if valid then
      sendCacheRequest(REQUEST_UNLOCK, ACTION_NONE);
    else
      sendCacheRequest(REQUEST_UNLOCK, ACTION_INSTALL);
    endif;
    command.step := STEP_WAIT_UNLOCK;
  case OP_UPDATE:
    if valid then
      sendCacheRequest(REQUEST_UNLOCK, ACTION_SWAP);
      command.step := STEP_WAIT_OLD;
    else
      sendCacheRequest(REQUEST_UNLOCK, ACTION_NONE);
      command.step := STEP_WAIT_UNLOCK;
    endif;
  case OP_DELETE:
    if valid then
      sendCacheRequest(REQUEST_UNLOCK, ACTION_DELETE);
      command.step := STEP_WAIT_PINS;
    else
      sendCacheRequest(REQUEST_UNLOCK, ACTION_NONE);
      command.step := STEP_WAIT_UNLOCK;
    endif;
  else
    error "grant for a command that never locks";
  endswitch;
end;

rule "command completes after unlock"
  command.op != OP_NONE & command.step = STEP_WAIT_UNLOCK & cacheRequest.kind = REQUEST_NONE
==>
begin
  completeCommand();
end;

-- Free the old-context entry once every old-version packet has committed
rule "update drains old version"
  command.op = OP_UPDATE & command.step = STEP_WAIT_OLD & cacheRequest.kind = REQUEST_NONE &
  oldEntry.used & oldEntry.pins = 0
==>
begin
  undefine oldEntry;
  oldEntry.used := false;
  completeCommand();
end;

rule "delete drains pins"
  command.op = OP_DELETE & command.step = STEP_WAIT_PINS & cacheRequest.kind = REQUEST_NONE &
  pinsOf(command.sa) = 0
==>
begin
  sendCacheRequest(REQUEST_FLUSH_LINE, ACTION_NONE);
  command.step := STEP_WAIT_WRITE;
end;

-- Held packets join the queue at their lease response, and the flush waits for them
rule "flush drops queued and parked packets"
  command.op = OP_FLUSH & command.step = STEP_DROP &
  !(exists p: PacketIndex do packets[p].state = PACKET_HELD & packets[p].sa = command.sa endexists)
==>
begin
  for p: PacketIndex do
    if packets[p].state != PACKET_FREE & packets[p].sa = command.sa then
      if packets[p].state = PACKET_QUEUED then
        assert packets[p].version = lines[packets[p].slot].version "old version alive during flush";
        lines[packets[p].slot].pins := lines[packets[p].slot].pins - 1;
        freePacket(p);
      elsif packets[p].state = PACKET_PARKED then
        freePacket(p);
      endif;
    endif;
  endfor;
  command.step := STEP_WAIT_TENANT;
end;

rule "flush waits for dispatched packets and fills"
  command.op = OP_FLUSH & command.step = STEP_WAIT_TENANT & cacheRequest.kind = REQUEST_NONE &
  mshrOf(command.sa) = MSHR_COUNT &
  !(exists p: PacketIndex do packets[p].state = PACKET_DISPATCHED & packets[p].sa = command.sa endexists)
==>
begin
  sendCacheRequest(REQUEST_FLUSH_LINE, ACTION_NONE);
  command.step := STEP_WAIT_WRITE;
end;

rule "command waits for write-back"
  command.op != OP_NONE & command.step = STEP_WAIT_WRITE & cacheRequest.kind = REQUEST_NONE &
  !writePending[command.sa]
==>
begin
  if command.op = OP_DELETE then
    assert !memory[command.sa].valid "delete completes before the invalid record is written";
  else
    assert lineOf(command.sa) = SLOT_COUNT "flush completes with a line still cached";
    admissionStopped[command.sa] := false;
  endif;
  completeCommand();
end;


-- Coherence

invariant "one line per SA"
  forall a: SlotIndex do forall b: SlotIndex do
    (a != b & lines[a].state != LINE_FREE & lines[b].state != LINE_FREE) -> lines[a].sa != lines[b].sa
  end end;

invariant "one MSHR per SA"
  forall a: MshrIndex do forall b: MshrIndex do
    (a != b & mshrs[a].state != MSHR_FREE & mshrs[b].state != MSHR_FREE) -> mshrs[a].sa != mshrs[b].sa
  end end;

function pinnedPackets(slot: SlotIndex; oldOnly: boolean): PacketCount;
var count: PacketCount;
begin
  count := 0;
  for p: PacketIndex do
    if (packets[p].state = PACKET_HELD | packets[p].state = PACKET_QUEUED | packets[p].state = PACKET_DISPATCHED) &
       packets[p].slot = slot then
      if !oldOnly | packets[p].version != lines[slot].version then
        count := count + 1;
      endif;
    endif;
  endfor;
  return count;
end;

invariant "pin count matches pinned packets"
  forall slot: SlotIndex do
    (lines[slot].state = LINE_VALID | lines[slot].state = LINE_LOCKED) -> lines[slot].pins = pinnedPackets(slot, false)
  end;

invariant "old-version count matches old-version packets"
  oldEntry.used -> oldEntry.pins = pinnedPackets(oldEntry.slot, true);

invariant "only the old entry's line has old-version packets"
  forall slot: SlotIndex do
    (lines[slot].state = LINE_VALID | lines[slot].state = LINE_LOCKED) & !(oldEntry.used & oldEntry.slot = slot) ->
      pinnedPackets(slot, true) = 0
  end;

invariant "memory holds the newest record of an uncached SA"
  forall sa: SaIndex do
    (lineOf(sa) = SLOT_COUNT | lines[lineOf(sa)].state = LINE_FILLING) & !writeRequests[sa].full ->
      sameRecord(memory[sa], truth[sa])
  end;

invariant "cached line holds the newest record"
  forall slot: SlotIndex do
    (lines[slot].state = LINE_VALID | lines[slot].state = LINE_LOCKED) & !lines[slot].deleted ->
      sameRecord(lines[slot].context, truth[lines[slot].sa])
  end;


invariant "held packets wait only for an open fill lease"
  forall p: PacketIndex do
    packets[p].state = PACKET_HELD -> leaseHold[packets[p].sa] & leaseWrites[packets[p].sa] > 0
  end;

invariant "no queued packet of an SA whose fill lease is open"
  forall p: PacketIndex do
    packets[p].state = PACKET_QUEUED -> !leaseHold[packets[p].sa]
  end;


-- Progress

-- Every run is finite, so a state with no enabled rule is a deadlock unless all work is done
rule "all work done"
  packetsAdmitted = PACKET_LIMIT & commandsStarted = COMMAND_LIMIT & command.op = OP_NONE &
  forall p: PacketIndex do packets[p].state = PACKET_FREE end
==>
begin
end;
