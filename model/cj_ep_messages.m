-- Endpoint ordering protocol at message level: set-aside writes, tags, timeouts, reordering network, target

const
  NumIds: 2;
  NumLines: 1;
  NumEntries: 3;
  MaxRequests: 3;
  NetSlots: 2;
  TargetSlots: 2;
  SetAsideDepth: 1;

type
  IdT: scalarset(NumIds);
  LineT: 0..NumLines-1;
  EntryT: scalarset(NumEntries);
  DirT: 0..1;                  -- 0 read, 1 write
  GenT: 0..MaxRequests;        -- large enough that a generation never wraps within the request budget
  IncT: 0..1;
  SeqT: 0..MaxRequests;        -- ghost request number, 0 for none
  CountT: 0..MaxRequests;
  SlotT: 0..NetSlots-1;
  TargetT: 0..TargetSlots-1;
  HeldPosT: 0..TargetSlots-1;
  HeldLenT: 0..TargetSlots;
  QueuePosT: 0..NumEntries-1;
  QueueLenT: 0..NumEntries;
  AsidePosT: 0..SetAsideDepth-1;
  AsideLenT: 0..SetAsideDepth;

  EntryState: enum {Free, Held, Waiting, Receiving, Done};
  MsgKind: enum {ReqMsg, RespMsg};
  RespT: enum {Okay, Slverr};
  TargetState: enum {TargetHeld, TargetIssued};

  EntryRec: record
    state: EntryState;
    gen: GenT;
    id: IdT;
    line: LineT;
    dir: DirT;
    seq: SeqT;
    resp: RespT;
    exec: CountT;              -- read: memory write count seen; write: its own position in the line's history
    floor: CountT;             -- read: write count already acknowledged when the read was issued
  end;

  MsgRec: record
    valid: boolean;
    kind: MsgKind;
    dir: DirT;
    index: EntryT;
    gen: GenT;
    inc: IncT;
    id: IdT;
    line: LineT;
    seq: SeqT;
    alive: boolean;            -- request: age still below the lifetime
    head_seen: boolean;        -- response: head accepted, body still to come
    exec: CountT;
  end;

  TargetRec: record
    valid: boolean;
    state: TargetState;
    req: MsgRec;
  end;

var
  entry: array [EntryT] of EntryRec;
  queue: array [IdT] of array [DirT] of array [QueuePosT] of EntryT;
  queue_len: array [IdT] of array [DirT] of QueueLenT;
  aside: array [AsidePosT] of EntryT;
  aside_len: AsideLenT;
  net: array [SlotT] of MsgRec;
  target: array [TargetT] of TargetRec;
  held: array [HeldPosT] of TargetT;
  held_len: HeldLenT;
  memory_writes: array [LineT] of CountT;
  acked_writes: array [LineT] of CountT;
  last_write_seq: array [IdT] of array [LineT] of SeqT;
  newest_landed: array [LineT] of SeqT;
  given_up: array [SeqT] of CountT;     -- requests issued when the initiator gave this one up, 0 while live
  issued: CountT;
  incarnation: IncT;
  resets: 0..1;
  receiving: boolean;

-- Sent writes not yet completed
function sent_write(id: IdT; line: LineT): boolean;
begin
  for e: EntryT do
    if (entry[e].state = Waiting | entry[e].state = Receiving) & entry[e].dir = 1
       & entry[e].id = id & entry[e].line = line then
      return true;
    endif;
  endfor;
  return false;
end;

function set_aside(id: IdT; line: LineT): boolean;
begin
  for p: AsidePosT do
    if p < aside_len & entry[aside[p]].id = id & entry[aside[p]].line = line then
      return true;
    endif;
  endfor;
  return false;
end;

function free_slot(): boolean;
begin
  for s: SlotT do
    if !net[s].valid then return true; endif;
  endfor;
  return false;
end;

procedure send(m: MsgRec);
var placed: boolean;
begin
  placed := false;
  for s: SlotT do
    if !placed & !net[s].valid then
      net[s] := m;
      placed := true;
    endif;
  endfor;
  assert placed "network slot lost";
end;

procedure clear_msg(s: SlotT);
begin
  undefine net[s];
  net[s].valid := false;
end;

procedure send_request(e: EntryT);
var m: MsgRec;
begin
  undefine m;
  m.valid := true;
  m.kind := ReqMsg;
  m.dir := entry[e].dir;
  m.index := e;
  m.gen := entry[e].gen;
  m.inc := incarnation;
  m.id := entry[e].id;
  m.line := entry[e].line;
  m.seq := entry[e].seq;
  m.alive := true;
  m.head_seen := false;
  send(m);
end;

-- The timeout exceeds lifetime plus cable time, so an entry can time out only once no copy of
-- its request can still be executed: none in the network or held at the target with its age
-- below the lifetime
function request_alive(seq: SeqT): boolean;
begin
  for s: SlotT do
    if net[s].valid & net[s].kind = ReqMsg & net[s].seq = seq & net[s].alive then
      return true;
    endif;
  endfor;
  for t: TargetT do
    if target[t].valid & target[t].state = TargetHeld & target[t].req.seq = seq
       & target[t].req.alive then
      return true;
    endif;
  endfor;
  return false;
end;

procedure free_entry(e: EntryT);
var gen: GenT;
begin
  gen := entry[e].gen;
  undefine entry[e];
  entry[e].state := Free;
  entry[e].gen := gen + 1;
end;

procedure complete(e: EntryT; resp: RespT; exec: CountT);
begin
  entry[e].state := Done;
  entry[e].resp := resp;
  entry[e].exec := exec;
end;

procedure allocate(e: EntryT; id: IdT; line: LineT; dir: DirT);
begin
  issued := issued + 1;
  entry[e].id := id;
  entry[e].line := line;
  entry[e].dir := dir;
  entry[e].seq := issued;
  if dir = 0 then
    entry[e].floor := acked_writes[line];
  endif;
  queue[id][dir][queue_len[id][dir]] := e;
  queue_len[id][dir] := queue_len[id][dir] + 1;
end;

function memory_write_on(line: LineT): boolean;
begin
  for t: TargetT do
    if target[t].valid & target[t].state = TargetIssued & target[t].req.dir = 1
       & target[t].req.line = line then
      return true;
    endif;
  endfor;
  return false;
end;

function target_write_on(line: LineT): boolean;
begin
  for t: TargetT do
    if target[t].valid & target[t].req.dir = 1 & target[t].req.line = line then
      return true;
    endif;
  endfor;
  return false;
end;

-- The request goes onto the memory port
procedure memory_issue(t: TargetT);
begin
  if given_up[target[t].req.seq] != 0 then
    error "a request reaches the memory port after its initiator gave it up";
  endif;
  target[t].state := TargetIssued;
end;

procedure free_target(t: TargetT);
begin
  undefine target[t];
  target[t].valid := false;
end;

-- Cluster issues a read or write of one line. Each takes its entry in issue order.
ruleset id: IdT; line: LineT; dir: DirT; e: EntryT do
  rule "issue and send"
    issued < MaxRequests & entry[e].state = Free & free_slot()
    & (dir = 0 | !(sent_write(id, line) | set_aside(id, line)))
  ==>
  begin
    allocate(e, id, line, dir);
    entry[e].state := Waiting;
    send_request(e);
  end;

  rule "issue and set aside"
    issued < MaxRequests & entry[e].state = Free & dir = 1 & aside_len < SetAsideDepth
    & (sent_write(id, line) | set_aside(id, line))
  ==>
  begin
    allocate(e, id, line, dir);
    entry[e].state := Held;
    aside[aside_len] := e;
    aside_len := aside_len + 1;
  end;
endruleset;

-- The set-aside head is sent once no sent write matches it. Its timeout starts now.
rule "release"
  aside_len > 0 & free_slot() & !sent_write(entry[aside[0]].id, entry[aside[0]].line)
==>
var e: EntryT;
begin
  e := aside[0];
  entry[e].state := Waiting;
  send_request(e);
  for p: AsidePosT do
    if p + 1 < aside_len then aside[p] := aside[p + 1]; else undefine aside[p]; endif;
  endfor;
  aside_len := aside_len - 1;
end;

-- Network: ages, drops and delivers in any order
ruleset s: SlotT do
  rule "request outlives its lifetime"
    net[s].valid & net[s].kind = ReqMsg & net[s].alive
  ==>
  begin
    net[s].alive := false;
  end;

  -- A dropped request is covered by expiry and the target's drop below
  rule "response dropped on a disabled port"
    net[s].valid & net[s].kind = RespMsg & !net[s].head_seen
  ==>
  begin
    clear_msg(s);
  end;

  rule "target drops an expired request"
    net[s].valid & net[s].kind = ReqMsg & !net[s].alive
  ==>
  begin
    clear_msg(s);
  end;

  -- A write whose line has a write on the memory port or held here joins the held list
  rule "target takes a request"
    net[s].valid & net[s].kind = ReqMsg & net[s].alive
    & exists t: TargetT do !target[t].valid endexists
  ==>
  var placed: boolean;
  var busy: boolean;
  begin
    placed := false;
    busy := net[s].dir = 1 & target_write_on(net[s].line);
    for t: TargetT do
      if !placed & !target[t].valid then
        placed := true;
        target[t].valid := true;
        target[t].req := net[s];
        if busy then
          target[t].state := TargetHeld;
          held[held_len] := t;
          held_len := held_len + 1;
        else
          memory_issue(t);
        endif;
      endif;
    endfor;
    clear_msg(s);
  end;
endruleset;

-- Held writes keep aging
ruleset t: TargetT do
  rule "held write outlives its lifetime"
    target[t].valid & target[t].state = TargetHeld & target[t].req.alive
  ==>
  begin
    target[t].req.alive := false;
  end;
endruleset;

rule "target issues its held head"
  held_len > 0 & !memory_write_on(target[held[0]].req.line) & target[held[0]].req.alive
==>
var t: TargetT;
begin
  t := held[0];
  for p: HeldPosT do
    if p + 1 < held_len then held[p] := held[p + 1]; else undefine held[p]; endif;
  endfor;
  held_len := held_len - 1;
  memory_issue(t);
end;

rule "target drops its expired held head"
  held_len > 0 & !memory_write_on(target[held[0]].req.line) & !target[held[0]].req.alive
==>
var t: TargetT;
begin
  t := held[0];
  for p: HeldPosT do
    if p + 1 < held_len then held[p] := held[p + 1]; else undefine held[p]; endif;
  endfor;
  held_len := held_len - 1;
  free_target(t);
end;

-- Memory port, out of order between requests on the port
ruleset t: TargetT do
  rule "memory completes"
    target[t].valid & target[t].state = TargetIssued & free_slot()
  ==>
  var m: MsgRec;
  var line: LineT;
  begin
    m := target[t].req;
    line := m.line;
    if m.dir = 1 then
      if m.seq <= last_write_seq[m.id][line] then
        error "older write from one ID lands after a newer one";
      endif;
      if given_up[m.seq] != 0 & newest_landed[line] > given_up[m.seq] then
        error "a timed-out write lands after a newer write to its line";
      endif;
      last_write_seq[m.id][line] := m.seq;
      if m.seq > newest_landed[line] then
        newest_landed[line] := m.seq;
      endif;
      memory_writes[line] := memory_writes[line] + 1;
    endif;
    m.kind := RespMsg;
    m.exec := memory_writes[line];
    m.head_seen := false;
    m.alive := false;
    send(m);
    free_target(t);
  end;
endruleset;

-- Initiator accepts a response head
ruleset s: SlotT do
  rule "response head"
    net[s].valid & net[s].kind = RespMsg & !net[s].head_seen & !receiving
  ==>
  var e: EntryT;
  begin
    e := net[s].index;
    if net[s].inc = incarnation & net[s].gen = entry[e].gen & entry[e].state = Waiting then
      if entry[e].seq != net[s].seq | entry[e].dir != net[s].dir then
        error "response reached an entry that did not issue it";
      endif;
      if net[s].dir = 1 then
        complete(e, Okay, net[s].exec);
        clear_msg(s);
      else
        entry[e].state := Receiving;
        net[s].head_seen := true;
        receiving := true;
      endif;
    else
      -- late or stale: dropped and counted
      if entry[e].state = Held & net[s].inc = incarnation & net[s].gen = entry[e].gen then
        error "response for a write that was never sent";
      endif;
      clear_msg(s);
    endif;
  end;

  rule "response body"
    net[s].valid & net[s].head_seen
  ==>
  var e: EntryT;
  begin
    e := net[s].index;
    if entry[e].state != Receiving | entry[e].seq != net[s].seq then
      error "response body split from its head";
    endif;
    complete(e, Okay, net[s].exec);
    receiving := false;
    clear_msg(s);
  end;

  rule "response body poisoned"
    net[s].valid & net[s].head_seen
  ==>
  var e: EntryT;
  begin
    e := net[s].index;
    if entry[e].state != Receiving then
      error "poisoned body without a receiving entry";
    endif;
    entry[e].state := Waiting;
    receiving := false;
    clear_msg(s);
  end;
endruleset;

-- Sweep times out a sent entry. A set-aside entry is skipped.
ruleset e: EntryT do
  rule "timeout"
    entry[e].state = Waiting & !request_alive(entry[e].seq)
  ==>
  begin
    complete(e, Slverr, 0);
    given_up[entry[e].seq] := issued;
  end;
endruleset;

-- AXI response from the head of each ID list
ruleset id: IdT; dir: DirT do
  rule "deliver"
    queue_len[id][dir] > 0 & entry[queue[id][dir][0]].state = Done
  ==>
  var e: EntryT;
  begin
    e := queue[id][dir][0];
    if entry[e].resp = Okay then
      if dir = 0 & entry[e].exec < entry[e].floor then
        error "read returned data older than an acknowledged write";
      endif;
      if dir = 1 & entry[e].exec > acked_writes[entry[e].line] then
        acked_writes[entry[e].line] := entry[e].exec;
      endif;
    endif;
    for p: QueuePosT do
      if p + 1 < queue_len[id][dir] then
        queue[id][dir][p] := queue[id][dir][p + 1];
      else
        undefine queue[id][dir][p];
      endif;
    endfor;
    queue_len[id][dir] := queue_len[id][dir] - 1;
    free_entry(e);
  end;
endruleset;

-- Initiator reset under traffic. Software waits one lifetime before ENABLE, so every old request
-- in the network or held at the target is past its lifetime.
rule "initiator reset"
  resets = 0
==>
begin
  resets := 1;
  incarnation := 1 - incarnation;
  for e: EntryT do
    if entry[e].state != Free & given_up[entry[e].seq] = 0 then
      given_up[entry[e].seq] := issued;
    endif;
    undefine entry[e];
    entry[e].state := Free;
    entry[e].gen := 0;
  endfor;
  undefine queue;
  for id: IdT do
    for dir: DirT do
      queue_len[id][dir] := 0;
    endfor;
  endfor;
  undefine aside;
  aside_len := 0;
  for s: SlotT do
    if net[s].valid then
      if net[s].head_seen then
        clear_msg(s);
      elsif net[s].kind = ReqMsg then
        net[s].alive := false;
      endif;
    endif;
  endfor;
  for t: TargetT do
    if target[t].valid & target[t].state = TargetHeld then
      target[t].req.alive := false;
    endif;
  endfor;
  receiving := false;
end;

rule "all work retired"
  issued = MaxRequests & aside_len = 0 & held_len = 0
  & forall s: SlotT do !net[s].valid endforall
  & forall t: TargetT do !target[t].valid endforall
  & forall e: EntryT do entry[e].state = Free endforall
==>
begin
end;

startstate
begin
  for e: EntryT do
    undefine entry[e];
    entry[e].state := Free;
    entry[e].gen := 0;
  endfor;
  undefine queue;
  for id: IdT do
    for dir: DirT do
      queue_len[id][dir] := 0;
    endfor;
    for line: LineT do
      last_write_seq[id][line] := 0;
    endfor;
  endfor;
  undefine aside;
  aside_len := 0;
  for s: SlotT do
    undefine net[s];
    net[s].valid := false;
  endfor;
  for t: TargetT do
    undefine target[t];
    target[t].valid := false;
  endfor;
  undefine held;
  held_len := 0;
  for line: LineT do
    memory_writes[line] := 0;
    acked_writes[line] := 0;
    newest_landed[line] := 0;
  endfor;
  for q: SeqT do
    given_up[q] := 0;
  endfor;
  issued := 0;
  incarnation := 0;
  resets := 0;
  receiving := false;
end;

invariant "a tag is live in one entry only"
  forall a: EntryT do forall b: EntryT do
    (a != b & entry[a].state != Free & entry[b].state != Free) -> entry[a].seq != entry[b].seq
  endforall endforall;

invariant "one response in reception at a time"
  receiving = exists e: EntryT do entry[e].state = Receiving endexists;

invariant "an entry is held exactly while its write is set aside"
  forall e: EntryT do
    (entry[e].state = Held)
    = (exists p: AsidePosT do p < aside_len & aside[p] = e endexists)
  endforall;

invariant "one write per line on the memory port"
  forall a: TargetT do forall b: TargetT do
    (a != b & target[a].valid & target[b].valid & target[a].state = TargetIssued
     & target[b].state = TargetIssued & target[a].req.dir = 1 & target[b].req.dir = 1)
    -> target[a].req.line != target[b].req.line
  endforall endforall;

invariant "a held target write is on the held list"
  forall t: TargetT do
    (target[t].valid & target[t].state = TargetHeld)
    = (exists p: HeldPosT do p < held_len & held[p] = t endexists)
  endforall;
