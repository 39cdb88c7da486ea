-- Request side set-aside, tracking table and reorder pipeline, one rule per clock cycle

const
  NumEntries: 3;
  NumLines: 1;
  MaxAllocs: 4;
  Flights: 2;
  ReadyDepth: 3;

type
  EntryT: 0..NumEntries-1;
  LineT: 0..NumLines-1;
  GenT: 0..MaxAllocs;
  SeqT: 0..MaxAllocs;
  FlightT: 0..Flights-1;
  FlightPick: 0..Flights;      -- Flights means no head this cycle
  ReadyPosT: 0..ReadyDepth-1;
  ReadyLenT: 0..ReadyDepth;
  EntryState: enum {Free, Held, Waiting, Receiving, Done};

  Flight: record
    valid: boolean;
    index: EntryT;
    gen: GenT;
    seq: SeqT;
  end;

  Stage: record
    valid: boolean;
    index: EntryT;
    gen: GenT;
    seq: SeqT;
  end;

var
  -- table flops
  state: array [EntryT] of EntryState;
  head_flag: array [EntryT] of boolean;
  is_tail: array [EntryT] of boolean;
  complete: array [EntryT] of boolean;
  seq_of: array [EntryT] of SeqT;          -- ghost
  line_of: array [EntryT] of LineT;
  sent: array [EntryT] of boolean;         -- valid-sent bit of a write on the network
  -- set-aside FIFO of one entry
  aside_valid: boolean;
  aside_entry: EntryT;
  -- register files, read data registered one cycle after the read
  gen_rf: array [EntryT] of GenT;
  due_rf: array [EntryT] of boolean;       -- issue epoch file, true once the timeout has passed
  next_rf: array [EntryT] of EntryT;
  tail_rf: EntryT;
  list_valid: boolean;
  -- allocation
  never_used: 0..NumEntries;
  free_fifo: array [EntryT] of EntryT;
  free_gen: array [EntryT] of GenT;
  free_len: 0..NumEntries;
  allocs: 0..MaxAllocs;
  append: Stage;                            -- stage A1
  append_tail_read: EntryT;                 -- tail_rf read data for A1
  last_append: Stage;                       -- A1 of the previous cycle, for the tail bypass
  last_alloc: Stage;                        -- A0 of the previous cycle, for the generation bypass
  -- response path
  flight: array [FlightT] of Flight;
  head_stage: Stage;                        -- R1, generation read data below
  head_gen_read: GenT;
  receiving_valid: boolean;
  receiving_index: EntryT;
  -- completion path
  complete_stage: Stage;                    -- C1
  -- ready queue and delivery
  ready: array [ReadyPosT] of EntryT;
  ready_len: ReadyLenT;
  next_stage: Stage;                        -- D1, next_rf read data below
  next_read: EntryT;
  sweep_ptr: EntryT;
  sweep_stage: Stage;                       -- S1, epoch read data below
  sweep_due_read: boolean;
  delivered_seq: SeqT;

-- Ghost check as a write goes onto the network
procedure check_send(e: EntryT);
begin
  for o: EntryT do
    if o != e & state[o] != Free & state[o] != Done & line_of[o] = line_of[e]
       & seq_of[o] < seq_of[e] then
      error "write sent while an older write to its line is outstanding";
    endif;
  endfor;
end;

function gen_for_head(): GenT;
begin
  -- the allocation in the previous cycle wrote gen_rf while R0 read it
  if last_alloc.valid & last_alloc.index = head_stage.index then
    return last_alloc.gen;
  endif;
  return head_gen_read;
end;

ruleset do_alloc: boolean; alloc_line: LineT; pick: FlightPick; tail_event: 0..2; age: boolean;
        take: boolean; lose: boolean do
  rule "clock"
    (do_alloc -> (allocs < MaxAllocs & (never_used < NumEntries | free_len > 0)))
    & (!do_alloc -> alloc_line = 0)
    & (age -> ((state[sweep_ptr] = Held | state[sweep_ptr] = Waiting) & !due_rf[sweep_ptr]))
    & (pick < Flights -> (flight[pick].valid & !receiving_valid & !head_stage.valid))
    & (tail_event > 0 -> receiving_valid)
    & (take -> ready_len > 0)
    & (lose -> pick < Flights)
  ==>
  var new_entry: EntryT;
  var new_gen: GenT;
  var accept: boolean;
  var sweep_fire: boolean;
  var completion: Stage;
  var tail_now: EntryT;
  var list_empty: boolean;
  var removed: Stage;
  var push_c: boolean;
  var push_d: boolean;
  var push_entry_c: EntryT;
  var push_entry_d: EntryT;
  var n_state: array [EntryT] of EntryState;
  var n_head_flag: array [EntryT] of boolean;
  var n_is_tail: array [EntryT] of boolean;
  var n_complete: array [EntryT] of boolean;
  var n_list_valid: boolean;
  var old_gen_rf: array [EntryT] of GenT;
  var old_tail_rf: EntryT;
  var old_due_rf: array [EntryT] of boolean;
  var n_sent: array [EntryT] of boolean;
  var release: boolean;
  var release_entry: EntryT;
  var hazard: boolean;
  var sweep_due: boolean;
  var epoch_write: boolean;
  var epoch_index: EntryT;
  var visit: EntryT;
  begin
    visit := sweep_ptr;
    old_due_rf := due_rf;
    n_sent := sent;
    old_gen_rf := gen_rf;
    if !isundefined(tail_rf) then old_tail_rf := tail_rf; else undefine old_tail_rf; endif;
    n_state := state;
    n_head_flag := head_flag;
    n_is_tail := is_tail;
    n_complete := complete;
    n_list_valid := list_valid;
    undefine completion;
    completion.valid := false;
    undefine removed;
    removed.valid := false;
    push_c := false;
    push_d := false;

    -- D0: delivery of the ready queue head frees its entry
    if take then
      removed.valid := true;
      removed.index := ready[0];
      if seq_of[ready[0]] <= delivered_seq then
        error "per-ID order broken";
      endif;
      delivered_seq := seq_of[ready[0]];
      for p: ReadyPosT do
        if p + 1 < ready_len then ready[p] := ready[p + 1]; else undefine ready[p]; endif;
      endfor;
      ready_len := ready_len - 1;
      n_state[removed.index] := Free;
      n_head_flag[removed.index] := false;
      undefine line_of[removed.index];
      due_rf[removed.index] := false;
      n_complete[removed.index] := false;
      n_is_tail[removed.index] := false;
      if is_tail[removed.index] then
        n_list_valid := false;
      endif;
    endif;

    -- D1: the successor becomes head; a burst completing now is pushed by C1 instead
    if next_stage.valid then
      n_head_flag[next_read] := true;
      if complete[next_read] then
        push_d := true;
        push_entry_d := next_read;
      endif;
    endif;

    -- R1: head check against the registered generation read
    accept := false;
    if head_stage.valid then
      if gen_for_head() = head_stage.gen & state[head_stage.index] = Waiting then
        if seq_of[head_stage.index] != head_stage.seq then
          error "response head accepted by an entry that did not issue it";
        endif;
        accept := true;
        n_state[head_stage.index] := Receiving;
        receiving_valid := true;
        receiving_index := head_stage.index;
      endif;
    endif;

    -- response tail: 1 completes, 2 is poisoned
    if tail_event = 1 then
      if state[receiving_index] != Receiving then
        error "response tail without its head";
      endif;
      n_state[receiving_index] := Done;
      completion.valid := true;
      completion.index := receiving_index;
      receiving_valid := false;
    elsif tail_event = 2 then
      n_state[receiving_index] := Waiting;
      receiving_valid := false;
    endif;

    -- S1: sweep decision on the epoch read last cycle. It skips set-aside and receiving entries
    -- and yields to a response completion, keeping its place.
    sweep_due := sweep_stage.valid & sweep_due_read & state[sweep_stage.index] = Waiting
                 & !(accept & head_stage.index = sweep_stage.index);
    sweep_fire := sweep_due & !completion.valid;
    if sweep_fire then
      if !due_rf[sweep_stage.index] then
        error "entry timed out before its timeout had passed since it was sent";
      endif;
      n_state[sweep_stage.index] := Done;
      completion.valid := true;
      completion.index := sweep_stage.index;
    endif;

    -- C1: completion reaches the burst state and clears the valid-sent bit
    if complete_stage.valid then
      n_complete[complete_stage.index] := true;
      n_sent[complete_stage.index] := false;
      if head_flag[complete_stage.index]
         | (next_stage.valid & next_read = complete_stage.index) then
        push_c := true;
        push_entry_c := complete_stage.index;
      endif;
    endif;

    -- A1: list append with bypass of a removal in the same cycle
    if append.valid then
      if last_append.valid then
        tail_now := last_append.index;
      elsif list_valid then
        tail_now := append_tail_read;
      endif;
      list_empty := !list_valid | (removed.valid & is_tail[tail_now] & removed.index = tail_now);
      if list_empty then
        n_head_flag[append.index] := true;
      else
        next_rf[tail_now] := append.index;
        n_is_tail[tail_now] := false;
      endif;
      n_is_tail[append.index] := true;
      tail_rf := append.index;
      n_list_valid := true;
    endif;
    last_append := append;

    -- ready queue pushes
    if push_c & push_d then
      error "burst pushed twice";
    endif;
    if push_c | push_d then
      if ready_len = ReadyDepth then
        error "ready queue overflow";
      endif;
      ready[ready_len] := push_c ? push_entry_c : push_entry_d;
      ready_len := ready_len + 1;
    endif;

    -- D0 to D1: read the successor when the removed entry was not the tail
    undefine next_stage;
    next_stage.valid := false;
    if removed.valid & !is_tail[removed.index] then
      next_stage.valid := true;
      next_stage.index := removed.index;
      next_read := next_rf[removed.index];
    else
      undefine next_read;
    endif;

    -- C0 to C1
    complete_stage := completion;

    -- R0 to R1: a head picked from the network
    undefine head_stage;
    head_stage.valid := false;
    undefine head_gen_read;
    if pick < Flights then
      if !lose then
        head_stage.valid := true;
        head_stage.index := flight[pick].index;
        head_stage.gen := flight[pick].gen;
        head_stage.seq := flight[pick].seq;
        head_gen_read := old_gen_rf[flight[pick].index];
      endif;
      undefine flight[pick];
      flight[pick].valid := false;
    endif;

    -- Release of the set-aside head once no sent write has its line. It takes the packet
    -- queue and the epoch file's write port, so no line is allocated in that cycle.
    release := aside_valid;
    if aside_valid then
      release_entry := aside_entry;
      for e: EntryT do
        if sent[e] & line_of[e] = line_of[aside_entry] then
          release := false;
        endif;
      endfor;
    else
      undefine release_entry;
    endif;
    epoch_write := false;
    undefine epoch_index;
    if release then
      n_state[release_entry] := Waiting;
      n_sent[release_entry] := true;
      due_rf[release_entry] := false;
      epoch_write := true;
      epoch_index := release_entry;
      check_send(release_entry);
      for f: FlightT do
        if !flight[f].valid & !isundefined(release_entry) then
          flight[f].valid := true;
          flight[f].index := release_entry;
          flight[f].gen := gen_rf[release_entry];
          flight[f].seq := seq_of[release_entry];
          undefine release_entry;
        endif;
      endfor;
      aside_valid := false;
      undefine aside_entry;
    endif;

    -- A0: allocation writes the generation and epoch files and reads the list tail. A write whose
    -- line matches a sent write or the set-aside one is set aside, or waits while the FIFO is full.
    undefine append;
    append.valid := false;
    undefine last_alloc;
    last_alloc.valid := false;
    hazard := false;
    for e: EntryT do
      if sent[e] & line_of[e] = alloc_line then
        hazard := true;
      endif;
    endfor;
    if aside_valid & line_of[aside_entry] = alloc_line then
      hazard := true;
    endif;
    if do_alloc & !release & !(hazard & aside_valid) then
      if free_len > 0 then
        new_entry := free_fifo[0];
        new_gen := free_gen[0];
        for p: EntryT do
          if p + 1 < free_len then
            free_fifo[p] := free_fifo[p + 1];
            free_gen[p] := free_gen[p + 1];
          else
            undefine free_fifo[p];
            undefine free_gen[p];
          endif;
        endfor;
        free_len := free_len - 1;
      else
        new_entry := never_used;
        new_gen := 0;
        never_used := never_used + 1;
      endif;
      if state[new_entry] != Free then
        error "tag given twice while live";
      endif;
      allocs := allocs + 1;
      gen_rf[new_entry] := new_gen;
      due_rf[new_entry] := false;
      epoch_write := true;
      epoch_index := new_entry;
      last_alloc.valid := true;
      last_alloc.index := new_entry;
      last_alloc.gen := new_gen;
      seq_of[new_entry] := allocs;
      line_of[new_entry] := alloc_line;
      append.valid := true;
      append.index := new_entry;
      if list_valid then append_tail_read := old_tail_rf; else undefine append_tail_read; endif;
      if hazard then
        n_state[new_entry] := Held;
        aside_valid := true;
        aside_entry := new_entry;
      else
        n_state[new_entry] := Waiting;
        n_sent[new_entry] := true;
        check_send(new_entry);
        for f: FlightT do
          if !flight[f].valid & !isundefined(new_entry) then
            flight[f].valid := true;
            flight[f].index := new_entry;
            flight[f].gen := new_gen;
            flight[f].seq := allocs;
            undefine new_entry;
          endif;
        endfor;
      endif;
    endif;

    -- S0: the sweep reads one epoch per cycle. A write to the same entry in this cycle makes the
    -- read stale, so that visit is skipped. A blocked decision is held and read again.
    if sweep_due & completion.valid & !sweep_fire then
      -- keep S1 and the pointer
    else
      sweep_stage.valid := !(epoch_write & epoch_index = sweep_ptr);
      sweep_stage.index := sweep_ptr;
      sweep_due_read := old_due_rf[sweep_ptr];
      if !sweep_stage.valid then
        undefine sweep_stage.index;
        undefine sweep_due_read;
      endif;
      sweep_ptr := (sweep_ptr + 1) % NumEntries;
    endif;

    -- Time passes for the entry the sweep reads now. Only the sweep reads the epoch file, so
    -- aging an entry just before its visit is as general as aging it at any time.
    if age then
      due_rf[visit] := true;
    endif;

    -- the free FIFO push is registered, so a freed entry is allocated one cycle later at the earliest
    if removed.valid then
      free_fifo[free_len] := removed.index;
      free_gen[free_len] := gen_rf[removed.index] + 1;
      free_len := free_len + 1;
    endif;

    state := n_state;
    sent := n_sent;
    head_flag := n_head_flag;
    is_tail := n_is_tail;
    complete := n_complete;
    list_valid := n_list_valid;
  end;
endruleset;

rule "all work retired"
  allocs = MaxAllocs & ready_len = 0 & !append.valid & !complete_stage.valid & !next_stage.valid
  & !aside_valid
  & forall e: EntryT do state[e] = Free | state[e] = Waiting endforall
  & forall f: FlightT do !flight[f].valid endforall
  & !head_stage.valid
  & forall e: EntryT do state[e] = Free endforall
==>
begin
end;

startstate
begin
  for e: EntryT do
    state[e] := Free;
    head_flag[e] := false;
    is_tail[e] := false;
    complete[e] := false;
    seq_of[e] := 0;
    gen_rf[e] := 0;
    due_rf[e] := false;
    sent[e] := false;
  endfor;
  undefine line_of;
  aside_valid := false;
  undefine aside_entry;
  undefine sweep_stage;
  sweep_stage.valid := false;
  undefine sweep_due_read;
  undefine next_rf;
  undefine tail_rf;
  list_valid := false;
  never_used := 0;
  undefine free_fifo;
  undefine free_gen;
  free_len := 0;
  allocs := 0;
  undefine append;
  append.valid := false;
  undefine append_tail_read;
  undefine last_append;
  last_append.valid := false;
  undefine last_alloc;
  last_alloc.valid := false;
  for f: FlightT do
    undefine flight[f];
    flight[f].valid := false;
  endfor;
  undefine head_stage;
  head_stage.valid := false;
  undefine head_gen_read;
  receiving_valid := false;
  undefine receiving_index;
  undefine complete_stage;
  complete_stage.valid := false;
  undefine ready;
  ready_len := 0;
  undefine next_stage;
  next_stage.valid := false;
  undefine next_read;
  sweep_ptr := 0;
  delivered_seq := 0;
end;

invariant "a burst is queued once"
  forall p: ReadyPosT do forall q: ReadyPosT do (p < q & q < ready_len) -> ready[p] != ready[q] endforall endforall;

invariant "a receiving entry is never timed out"
  receiving_valid -> state[receiving_index] = Receiving;

invariant "a complete head burst is queued"
  forall e: EntryT do
    (complete[e] & head_flag[e]) -> exists p: ReadyPosT do p < ready_len & ready[p] = e endexists
  endforall;

invariant "a live list has a head"
  list_valid -> (next_stage.valid | exists e: EntryT do head_flag[e] endexists);

invariant "a set-aside entry is held"
  forall e: EntryT do
    (state[e] = Held) = (aside_valid & aside_entry = e)
  endforall;

invariant "a free or set-aside entry has no valid-sent bit"
  forall e: EntryT do
    sent[e] -> (state[e] != Free & state[e] != Held)
  endforall;

liveness "all work can retire"
  allocs = MaxAllocs & forall e: EntryT do state[e] = Free endforall;
