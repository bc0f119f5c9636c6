-- Dispatch, lanes and commit for one SA

const
  TAG_COUNT: 3;
  GENERATION_COUNT: 2;
  LANE_COUNT: 2;
  PACKET_LIMIT: 4;
  FOREIGN_LIMIT: 2;
  SEQ_LIMIT: 3;
  WINDOW_SIZE: 2;

type
  TagIndex: 0..TAG_COUNT-1;
  TagOrNone: 0..TAG_COUNT;
  Generation: 0..GENERATION_COUNT-1;
  LaneIndex: 0..LANE_COUNT-1;
  LaneOrNone: 0..LANE_COUNT;
  PacketNumber: 0..PACKET_LIMIT;
  SeqNumber: 0..SEQ_LIMIT;
  WireSeq: 1..SEQ_LIMIT;

  TagState: enum { TAG_FREE, TAG_LIVE };
  LaneProgress: enum { LANE_QUEUED, LANE_FIRST_CELL, LANE_DONE };

  Tag: record
    state: TagState;
    generation: Generation;
    foreign: boolean;
    successorValid: boolean;
    successor: TagIndex;
    predecessorDone: boolean;
    predecessorCommitted: boolean;
    doneForSuccessor: boolean;
    dropped: boolean;
    progress: LaneProgress;
    icvGood: boolean;
    seq: SeqNumber;
    released: boolean;
    sendStarted: boolean;
    number: PacketNumber;
  end;

  Lane: record
    busy: boolean;
    tag: TagIndex;
  end;

  EgressEntry: record
    tag: TagIndex;
    written: boolean;
    number: PacketNumber;
    seq: SeqNumber;
  end;

var
  inbound: boolean;
  tags: array [TagIndex] of Tag;
  lanes: array [LaneIndex] of Lane;

  -- SA slot state: order-chain tail, outbound sequence table, inbound window table
  tailValid: boolean;
  tailTag: TagIndex;
  tailGeneration: Generation;
  nextSeq: SeqNumber;
  expired: boolean;
  windowTop: SeqNumber;
  windowBits: array [0..WINDOW_SIZE-1] of boolean;

  -- Network egress: released packets in release order, and the one being sent
  egressQueue: array [0..PACKET_LIMIT-1] of EgressEntry;
  egressCount: PacketNumber;
  sending: boolean;
  sendingEntry: EgressEntry;

  -- Ghost state
  dispatched: PacketNumber;
  lastCommitted: PacketNumber;
  lastSent: PacketNumber;
  lastSentSeq: SeqNumber;
  accepted: array [WireSeq] of boolean;
  sentCount: PacketNumber;
  deliverable: PacketNumber;
  foreignDispatched: 0..FOREIGN_LIMIT;
  finished: boolean;


-- Window helpers

function windowBit(seq: WireSeq): 0..WINDOW_SIZE-1;
begin
  return seq % WINDOW_SIZE;
end;

function replayPasses(seq: WireSeq): boolean;
begin
  if seq > windowTop then
    return true;
  elsif seq + WINDOW_SIZE <= windowTop then
    return false;
  endif;
  return !windowBits[windowBit(seq)];
end;

procedure windowAccept(seq: WireSeq);
begin
  -- Clear the bits that the new top passes over
  while windowTop < seq do
    windowTop := windowTop + 1;
    windowBits[windowBit(windowTop)] := false;
  endwhile;
  windowBits[windowBit(seq)] := true;
end;


-- Tag helpers

function freeTag(): TagOrNone;
begin
  for t: TagIndex do
    if tags[t].state = TAG_FREE then
      return t;
    endif;
  endfor;
  return TAG_COUNT;
end;

function freeLane(): LaneOrNone;
begin
  for lane: LaneIndex do
    if !lanes[lane].busy then
      return lane;
    endif;
  endfor;
  return LANE_COUNT;
end;

procedure releaseTag(t: TagIndex);
var generation: Generation;
begin
  generation := tags[t].generation;
  undefine tags[t];
  tags[t].state := TAG_FREE;
  tags[t].generation := generation;
end;

-- The SA's chain head that commit may take this cycle
function commitReady(t: TagIndex): boolean;
begin
  if tags[t].state != TAG_LIVE then
    return false;
  elsif tags[t].foreign then
    return tags[t].progress = LANE_DONE;
  elsif !tags[t].predecessorDone | !tags[t].predecessorCommitted then
    return false;
  elsif tags[t].dropped then
    return true;
  elsif inbound then
    return tags[t].progress = LANE_DONE;
  endif;
  return tags[t].progress = LANE_DONE & tags[t].doneForSuccessor;
end;

function anyCommitReady(foreign: boolean): TagOrNone;
begin
  for t: TagIndex do
    if commitReady(t) & tags[t].foreign = foreign then
      return t;
    endif;
  endfor;
  return TAG_COUNT;
end;


procedure resetCommon();
begin
  for t: TagIndex do
    undefine tags[t];
    tags[t].state := TAG_FREE;
    tags[t].generation := 0;
  endfor;
  for lane: LaneIndex do
    lanes[lane].busy := false;
    undefine lanes[lane].tag;
  endfor;
  tailValid := false;
  undefine tailTag;
  undefine tailGeneration;
  nextSeq := 0;
  expired := false;
  undefine egressQueue;
  egressCount := 0;
  sending := false;
  undefine sendingEntry;
  dispatched := 0;
  lastCommitted := 0;
  lastSent := 0;
  lastSentSeq := 0;
  for seq: WireSeq do
    accepted[seq] := false;
  endfor;
  sentCount := 0;
  deliverable := 0;
  foreignDispatched := 0;
  finished := false;
end;

startstate "outbound SA"
begin
  resetCommon();
  inbound := false;
  undefine windowTop;
  undefine windowBits;
end;

startstate "inbound SA"
begin
  resetCommon();
  inbound := true;
  windowTop := 0;
  for i: 0..WINDOW_SIZE-1 do
    windowBits[i] := false;
  endfor;
end;


-- One clock cycle. The ruleset parameters are what the cycle sees at its inputs, and every
-- decision below reads the state at the clock edge, as the registers would.

ruleset arrive: boolean; foreignArrive: boolean; wireSeq: WireSeq; icvGood: boolean;
        laneStep0: boolean; laneStep1: boolean; takeForeign: boolean; egressStep: boolean do
  rule "clock"
    ((arrive | foreignArrive) -> (freeTag() != TAG_COUNT & freeLane() != LANE_COUNT)) &
    (arrive -> dispatched < PACKET_LIMIT) &
    (foreignArrive -> (foreignDispatched < FOREIGN_LIMIT & !arrive)) &
    ((!arrive | !inbound) -> (wireSeq = 1 & icvGood)) &
    (laneStep0 -> lanes[0].busy) &
    (laneStep1 -> lanes[1].busy) &
    (takeForeign -> anyCommitReady(true) != TAG_COUNT) &
    (egressStep -> (sending | egressCount > 0))
  ==>
  var commitTag: TagOrNone;
  var commitSuccessorValid: boolean;
  var commitSuccessor: TagIndex;
  var newTag: TagOrNone;
  var lane: LaneOrNone;
  var linkable: boolean;
  var linkTag: TagIndex;
  var linkDone: boolean;
  var drop: boolean;
  var pick: PacketNumber;
  var t: TagIndex;
  var laneDone: array [TagIndex] of boolean;
  var laneFirst: array [TagIndex] of boolean;
  var doneNow: array [TagIndex] of boolean;
  var successorValid: array [TagIndex] of boolean;
  var successor: array [TagIndex] of TagIndex;
  var releaseNow: array [TagIndex] of boolean;
  begin
    -- Sample the commit choice and the chain links
    if takeForeign then
      commitTag := anyCommitReady(true);
    else
      commitTag := anyCommitReady(false);
    endif;
    if commitTag != TAG_COUNT then
      commitSuccessorValid := tags[commitTag].successorValid;
      if commitSuccessorValid then
        commitSuccessor := tags[commitTag].successor;
      endif;
    endif;
    newTag := freeTag();
    lane := freeLane();
    linkable := tailValid;
    if linkable then
      linkable := tags[tailTag].state = TAG_LIVE & tags[tailTag].generation = tailGeneration;
    endif;
    if linkable then
      linkTag := tailTag;
      assert !tags[linkTag].foreign "order chain linked into another SA's tag";
      linkDone := tags[linkTag].doneForSuccessor;
    endif;

    -- Sample lane progress, releases and done events
    for r: TagIndex do
      laneDone[r] := false;
      laneFirst[r] := false;
      doneNow[r] := false;
      releaseNow[r] := false;
      successorValid[r] := false;
      if tags[r].state = TAG_LIVE then
        successorValid[r] := tags[r].successorValid;
        if successorValid[r] then
          successor[r] := tags[r].successor;
        endif;
        if !inbound & !tags[r].foreign & !tags[r].dropped then
          doneNow[r] := tags[r].released & !tags[r].doneForSuccessor &
                        (tags[r].progress = LANE_DONE | tags[r].sendStarted);
          releaseNow[r] := !tags[r].released & tags[r].predecessorDone & tags[r].progress != LANE_QUEUED;
        endif;
      endif;
    endfor;
    for l: LaneIndex do
      if (l = 0 & laneStep0) | (l = 1 & laneStep1) then
        t := lanes[l].tag;
        if tags[t].progress = LANE_QUEUED & !inbound & !tags[t].foreign then
          laneFirst[t] := true;
        else
          laneDone[t] := true;
          lanes[l].busy := false;
          undefine lanes[l].tag;
        endif;
      endif;
    endfor;

    -- Pass done events down the chains
    for r: TagIndex do
      if doneNow[r] then
        tags[r].doneForSuccessor := true;
        if successorValid[r] then
          tags[successor[r]].predecessorDone := true;
        endif;
      endif;
    endfor;

    -- Release outbound chain heads in order
    for r: TagIndex do
      if releaseNow[r] then
        tags[r].released := true;
        egressQueue[egressCount].tag := r;
        egressQueue[egressCount].written := tags[r].progress = LANE_DONE;
        egressQueue[egressCount].number := tags[r].number;
        egressQueue[egressCount].seq := tags[r].seq;
        egressCount := egressCount + 1;
      endif;
    endfor;

    -- Network egress: finish, or start a fully written packet first, else cut through
    if egressStep & sending then
      if sendingEntry.written then
        sending := false;
        undefine sendingEntry;
      endif;
    elsif egressStep then
      pick := 0;
      for i: 0..PACKET_LIMIT-1 do
        if i < egressCount & pick = 0 then
          if egressQueue[i].written then
            pick := i + 1;
          endif;
        endif;
      endfor;
      if pick = 0 then
        pick := 1;
      endif;
      sending := true;
      sendingEntry := egressQueue[pick - 1];
      for i: 0..PACKET_LIMIT-2 do
        if i >= pick - 1 & i + 1 < egressCount then
          egressQueue[i] := egressQueue[i + 1];
        endif;
      endfor;
      egressCount := egressCount - 1;
      undefine egressQueue[egressCount];
      if !sendingEntry.written then
        tags[sendingEntry.tag].sendStarted := true;
      endif;
      assert sendingEntry.number > lastSent "released order differs from dispatch order";
      assert sendingEntry.seq = lastSentSeq + 1 "outbound sequence numbers skip or repeat";
      lastSent := sendingEntry.number;
      lastSentSeq := sendingEntry.seq;
      sentCount := sentCount + 1;
    endif;

    -- Apply lane progress
    for r: TagIndex do
      if laneFirst[r] then
        tags[r].progress := LANE_FIRST_CELL;
      endif;
      if laneDone[r] then
        tags[r].progress := LANE_DONE;
        for i: 0..PACKET_LIMIT-1 do
          if i < egressCount then
            if egressQueue[i].tag = r then
              egressQueue[i].written := true;
            endif;
          endif;
        endfor;
        if sending then
          if sendingEntry.tag = r then
            sendingEntry.written := true;
          endif;
        endif;
      endif;
    endfor;

    -- Commit one tag
    if commitTag != TAG_COUNT then
      t := commitTag;
      if !tags[t].foreign then
        assert tags[t].number = lastCommitted + 1 "commit order differs from dispatch order";
        lastCommitted := tags[t].number;

        -- Re-check the window and accept only a verified packet
        if !tags[t].dropped then
          if !inbound then
            deliverable := deliverable + 1;
          elsif tags[t].icvGood & replayPasses(tags[t].seq) then
            assert !accepted[tags[t].seq] "replay window accepts a duplicate";
            accepted[tags[t].seq] := true;
            windowAccept(tags[t].seq);
          endif;
        endif;

        -- Outbound successors learnt of release already, so mark only the commit for them
        if commitSuccessorValid then
          tags[commitSuccessor].predecessorCommitted := true;
          if inbound | tags[t].dropped then
            tags[commitSuccessor].predecessorDone := true;
          endif;
        endif;

        -- Clear the tail that names this tag, because a generation number alone wraps
        if tailValid & tailTag = t then
          tailValid := false;
          undefine tailTag;
          undefine tailGeneration;
        endif;
      endif;
      releaseTag(t);
    endif;

    -- Dispatch into a free tag and lane
    if arrive | foreignArrive then
      tags[newTag].state := TAG_LIVE;
      tags[newTag].generation := (tags[newTag].generation + 1) % GENERATION_COUNT;
      tags[newTag].successorValid := false;
      tags[newTag].doneForSuccessor := false;
      tags[newTag].progress := LANE_QUEUED;
      tags[newTag].released := false;
      tags[newTag].sendStarted := false;
      tags[newTag].foreign := foreignArrive;
      drop := false;

      if foreignArrive then
        foreignDispatched := foreignDispatched + 1;
        tags[newTag].predecessorDone := true;
        tags[newTag].predecessorCommitted := true;
        tags[newTag].dropped := false;
      else
        dispatched := dispatched + 1;
        tags[newTag].number := dispatched;

        -- Run the replay pre-check, or take the next outbound sequence number
        if inbound then
          tags[newTag].seq := wireSeq;
          tags[newTag].icvGood := icvGood;
          drop := !replayPasses(wireSeq);
        elsif expired | nextSeq = SEQ_LIMIT then
          drop := true;
          expired := true;
        else
          nextSeq := nextSeq + 1;
          tags[newTag].seq := nextSeq;
        endif;
        tags[newTag].dropped := drop;
        if drop then
          tags[newTag].progress := LANE_DONE;
        endif;

        -- Link behind the SA's last tag; a commit of that tag in this cycle is bypassed
        if linkable then
          if commitTag = linkTag then
            tags[newTag].predecessorDone := true;
            tags[newTag].predecessorCommitted := true;
          else
            tags[newTag].predecessorDone := linkDone | doneNow[linkTag];
            tags[newTag].predecessorCommitted := false;
            tags[linkTag].successorValid := true;
            tags[linkTag].successor := newTag;
          endif;
        else
          tags[newTag].predecessorDone := true;
          tags[newTag].predecessorCommitted := true;
        endif;
        tailValid := true;
        tailTag := newTag;
        tailGeneration := tags[newTag].generation;
      endif;

      if !drop then
        lanes[lane].busy := true;
        lanes[lane].tag := newTag;
      endif;
    endif;
  end;
endruleset;


-- Finished runs toggle a flag, so that only a stuck run stutters

rule "all work done"
  dispatched = PACKET_LIMIT & foreignDispatched = FOREIGN_LIMIT & !sending & egressCount = 0 &
  forall t: TagIndex do tags[t].state = TAG_FREE end
==>
begin
  if !inbound then
    assert sentCount = deliverable "an outbound packet was neither sent nor dropped";
  endif;
  finished := !finished;
end;


-- Chain shape

invariant "a predecessor is done before its successor goes ahead"
  forall a: TagIndex do forall b: TagIndex do
    (tags[a].state = TAG_LIVE & tags[b].state = TAG_LIVE & !tags[a].foreign & !tags[b].foreign &
     tags[a].number < tags[b].number & tags[b].predecessorDone) ->
      (!inbound & !tags[a].dropped & tags[a].doneForSuccessor)
  end end;
