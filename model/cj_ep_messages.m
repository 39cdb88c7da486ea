-- Endpoint ordering protocol at message level: tags, timeouts, reordering network, target

const
  NumIds: 2;
  NumLines: 1;
  NumEntries: 2;
  MaxRequests: 3;
  NetSlots: 3;
  TargetSlots: 2;

type
  IdT: 0..NumIds-1;
  LineT: 0..NumLines-1;
  EntryT: 0..NumEntries-1;
  DirT: 0..1;                  -- 0 read, 1 write
  GenT: 0..MaxRequests;        -- large enough that a generation never wraps within the request budget
  IncT: 0..1;
  SeqT: 0..MaxRequests;        -- ghost request number, 0 for none
  CountT: 0..MaxRequests;
  SlotT: 0..NetSlots-1;
  TargetT: 0..TargetSlots-1;
  QueuePosT: 0..NumEntries-1;
  QueueLenT: 0..NumEntries;

  EntryState: enum {Free, Waiting, Receiving, Done};
  MsgKind: enum {ReqMsg, RespMsg};
  RespT: enum {Okay, Slverr};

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
    behind: boolean;           -- arrived while the other slot was busy
    req: MsgRec;
  end;

var
  entry: array [EntryT] of EntryRec;
  queue: array [IdT] of array [DirT] of array [QueuePosT] of EntryT;
  queue_len: array [IdT] of array [DirT] of QueueLenT;
  net: array [SlotT] of MsgRec;
  target: array [TargetT] of TargetRec;
  memory_writes: array [LineT] of CountT;
  acked_writes: array [LineT] of CountT;
  last_write_seq: array [IdT] of array [LineT] of SeqT;
  issued: CountT;
  incarnation: IncT;
  resets: 0..1;
  receiving: boolean;

function write_outstanding(id: IdT; line: LineT): boolean;
begin
  for e: EntryT do
    if entry[e].state != Free & entry[e].state != Done & entry[e].dir = 1
       & entry[e].id = id & entry[e].line = line then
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

function request_alive(seq: SeqT): boolean;
begin
  for s: SlotT do
    if net[s].valid & net[s].kind = ReqMsg & net[s].seq = seq & net[s].alive then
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

-- Cluster issues a read or write of one line
ruleset id: IdT; line: LineT; dir: DirT; e: EntryT do
  rule "issue"
    issued < MaxRequests & entry[e].state = Free & free_slot()
    & (dir = 0 | !write_outstanding(id, line))
  ==>
  var m: MsgRec;
  begin
    issued := issued + 1;
    entry[e].state := Waiting;
    entry[e].id := id;
    entry[e].line := line;
    entry[e].dir := dir;
    entry[e].seq := issued;
    entry[e].floor := acked_writes[line];
    queue[id][dir][queue_len[id][dir]] := e;
    queue_len[id][dir] := queue_len[id][dir] + 1;
    undefine m;
    m.valid := true;
    m.kind := ReqMsg;
    m.dir := dir;
    m.index := e;
    m.gen := entry[e].gen;
    m.inc := incarnation;
    m.id := id;
    m.line := line;
    m.seq := issued;
    m.alive := true;
    m.head_seen := false;
    send(m);
  end;
endruleset;

-- Network: ages, drops and delivers in any order
ruleset s: SlotT do
  rule "request outlives its lifetime"
    net[s].valid & net[s].kind = ReqMsg & net[s].alive
  ==>
  begin
    net[s].alive := false;
  end;

  rule "packet dropped on a disabled port"
    net[s].valid & !net[s].head_seen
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
endruleset;

ruleset s: SlotT; t: TargetT do
  rule "target takes a request"
    net[s].valid & net[s].kind = ReqMsg & net[s].alive & !target[t].valid
  ==>
  begin
    target[t].valid := true;
    target[t].behind := target[1 - t].valid;
    target[t].req := net[s];
    clear_msg(s);
  end;
endruleset;

-- Target memory port, out of order except same-line writes
ruleset t: TargetT do
  rule "memory completes"
    target[t].valid & free_slot()
    & !(target[t].req.dir = 1 & target[t].behind & target[1 - t].valid
        & target[1 - t].req.dir = 1 & target[1 - t].req.line = target[t].req.line)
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
      last_write_seq[m.id][line] := m.seq;
      memory_writes[line] := memory_writes[line] + 1;
    endif;
    m.kind := RespMsg;
    m.exec := memory_writes[line];
    m.head_seen := false;
    m.alive := false;
    send(m);
    undefine target[t];
    target[t].valid := false;
    if target[1 - t].valid then
      target[1 - t].behind := false;
    endif;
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

-- Sweep times out a waiting entry; the timeout exceeds lifetime plus cable time
ruleset e: EntryT do
  rule "timeout"
    entry[e].state = Waiting & !request_alive(entry[e].seq)
  ==>
  begin
    complete(e, Slverr, 0);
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

-- Initiator reset under traffic. Software waits one lifetime before ENABLE, so no old request reaches memory.
rule "initiator reset"
  resets = 0
==>
begin
  resets := 1;
  incarnation := 1 - incarnation;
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
  endfor;
  for s: SlotT do
    if net[s].valid then
      if net[s].head_seen then
        clear_msg(s);
      elsif net[s].kind = ReqMsg then
        net[s].alive := false;
      endif;
    endif;
  endfor;
  receiving := false;
end;

rule "all work retired"
  issued = MaxRequests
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
  for s: SlotT do
    undefine net[s];
    net[s].valid := false;
  endfor;
  for t: TargetT do
    undefine target[t];
    target[t].valid := false;
  endfor;
  for line: LineT do
    memory_writes[line] := 0;
    acked_writes[line] := 0;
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
