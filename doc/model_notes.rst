Endpoint ordering models
========================

The endpoint's ordering protocol was model-checked in Murphi before its RTL was written. There are
two models in ``model/``. ``cj_ep_messages.m`` looks at whole messages between one initiator and one
target and asks whether tags, timeouts, set-aside writes and the reordering network can ever give a
wrong answer. ``cj_ep_pipeline.m`` looks at the request side and the tracking table cycle by cycle,
with the register-file read latency and the bypasses that the RTL has, and asks whether the pipeline
keeps the promises the message model relies on. ``make model`` generates each verifier with rumur,
compiles it with ``cc -O2 -mcx16`` and runs it with a limit of five minutes.

Both models now include same-line write holds that stall only the held write. A write whose line
already has a write from its ID on the network takes its tracking entry in issue order and is set
aside in a FIFO, while reads, other lines and other IDs go on. The FIFO head is sent once no sent write
matches it. At the target a write to a line with a write on the memory port, or already held there,
takes its target entry and waits in a held list while other requests pass. These rules are modelled
ahead of their RTL. ``cj_ep_request`` and ``cj_ep_target`` still stall on their counting filters.

Message model
-------------

The model has two AXI IDs, one line, three tracking entries and a budget of three requests. A request
takes a free entry and joins its ID's list for its direction. A read, or a write that matches no sent
write and no set-aside write of its ID and line, enters a network of two slots, which delivers in any
order and may drop a response at any time. A matching write is set aside instead, in a FIFO of one,
and the release sends the head once no sent write matches it. A request ages, and once it is older
than the lifetime the target drops it.

The target holds two requests. A write whose line has a write on the memory port or in the held list
joins the held list, and the list head goes to the memory port once its line has no write there. A
held write keeps aging, and a head past the lifetime is dropped at that point without a memory access
or response. The memory port completes requests in any order. A read response arrives as a head and a
body, so the sweep can act between the two, and the body may come back poisoned. The initiator may be
reset once, which changes the incarnation, empties the FIFO and leaves old requests and responses in
the network and at the target. A message that the receiving state does not expect is an error.

A timeout may fire only once no live copy of the request is left in the network or the held list.
That is how the model states the rule that ``TIMEOUT`` exceeds the lifetime plus the worst path time.
A set-aside entry does not time out, because its timeout starts at its release.

The checks are these:

- A response is accepted only by the entry that issued its request, its body completes the entry
  that accepted its head, and a set-aside write never gets a response (ownership).
- A tag is live in one entry only, and an entry is held exactly while its write is set aside.
- A read never returns data older than a write whose B response was already delivered (data).
- Writes from one ID to one line reach memory in issue order, and at most one write per line is on
  the memory port (order).
- No request goes onto the memory port after its initiator gave it up, by timeout or reset, and a
  timed-out write never lands after a write to its line issued after the timeout (lifetime).
- Every state other than "all work retired" has a next step (deadlock).

Per-ID order is built into the model's lists here and checked in the pipeline model.

The model leaves out bursts (each request is one line), generation wrap (the generation counter is
wide enough for the whole request budget), the network's credits and signature collisions. With one
line and an ID compared exactly the signature is exact, and a false match would follow the same rules
as a true one. The set-aside FIFO holds one write, so the stall of the line stream behind a full FIFO
shows only as the cluster issuing something else. The target's data store and W channel order are not
modelled. It started with two lines, which ran past five minutes, so it was cut to one line. One line
is the case in which requests collide. Three entries are the fewest with which a request passes a
set-aside write, and the network and the target were cut to two slots each to stay within five
minutes. IDs and entries are scalarsets, so rumur reduces their symmetry.

Pipeline model
--------------

The model has three entries, one ID and direction, one line, one-line bursts and four allocations,
with two responses in flight, a ready queue of three and a set-aside FIFO of one. One rule is one
clock cycle. The stages are those of ``cj_ep_request``, ``cj_ep_track`` and of ``cj_ep_check`` below
it, which holds the response check and the sweep:

- A0 allocates from the free FIFO or the never-used counter, writes the generation and epoch files
  and reads the list tail. A write whose line matches a valid-sent bit or the set-aside write is set
  aside, and waits while the FIFO is full. Otherwise its valid-sent bit is set and it is sent.
- The set-aside head is released when no valid-sent bit matches its line. The release takes the
  packet queue and the epoch file's write port, so no line is allocated in that cycle. It sets the
  valid-sent bit and writes the epoch, which starts the timeout.
- A1 appends the entry to its list.
- R0 reads the generation of a response head, and R1 checks it and marks the entry receiving.
- S0 reads one entry's issue epoch per cycle and S1 times it out the next cycle. The sweep skips
  set-aside and receiving entries and holds its place while a response completion blocks it.
- C1 counts a completion against its burst, queues the burst once it is complete and heads its list,
  and clears the valid-sent bit.
- D0 frees a delivered entry, and D1 makes its successor the head of the list.

The epoch file holds one bit per entry, set once the timeout has passed since the last write. Time
passes for the entry that S0 reads in the same cycle, which is as general as any other time because
only the sweep reads the file.

The register files return old data when a read meets a write to the same address, as the
``cj_rf_1r1w`` wrapper does. Each bypass in the RTL is in the model, and the model finds a
counterexample when any one of them is removed:

.. list-table::
   :header-rows: 1

   * - Bypass or rule
     - Counterexample without it
   * - Generation written by A0 is forwarded to R1
     - A stale response reads the old generation in the cycle its entry is reallocated and is accepted.
   * - A head accepted in R1 stops the sweep on that entry
     - The sweep times out a receiving entry, and the body completes an entry that is already done.
   * - A1 treats a list whose tail retires in the same cycle as empty
     - The new entry links behind a freed tail and never becomes a head, so the list stalls.
   * - C1 queues a burst whose head flag D1 sets in the same cycle
     - Neither stage queues the burst, and its ID stalls.
   * - The free FIFO push is registered
     - An entry freed in a cycle is handed out again in that cycle while it is still live.
   * - S0 skips a visit whose epoch the release writes in the same cycle
     - The sweep reads the epoch of an entry that aged while set aside, and S1 times the write out in
       the cycle after its release.
   * - A0 sets the valid-sent bit in the allocation cycle
     - With the bit set a cycle later (when the packet leaves the packet queue), the next write to the
       line finds no match and is sent behind the first while the first is outstanding.

Each row was checked by taking it out of the model as it is now. The compare of a new write with the set-aside
write never decides anything here, because with a FIFO of one and the release first the head leaves in
the first cycle nothing matches it. It matters once the FIFO holds two writes or the release waits for
the packet queue, which the message model covers.

The model checks per-ID delivery order, tag uniqueness, that a burst is queued once, that a complete
head burst is queued, that a live list has a head, that a write is sent only once every older write to
its line has completed, that no write times out before its timeout has passed since it was sent, and
that a free or set-aside entry has no valid-sent bit. The clock rule can always fire, so the stuck
check of rumur cannot find a deadlock here. Instead a liveness property asks that from every state a
state with all allocations made and every entry free can still be reached.

Results
-------

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Time (two threads)
     - Result
   * - ``cj_ep_messages.m``
     - 2,825,679
     - 108 s
     - no error
   * - ``cj_ep_pipeline.m``
     - 242,454
     - 29 s
     - no error

The times are from one ``make model`` run on a shared machine with a load average near 30. Other runs
there took up to 160 s and 73 s.

Decisions
---------

These rules came out of the models and bind the RTL and the specification:

1. The endpoint timeout must exceed the request lifetime plus the worst cable time of a path. With
   the timeout allowed earlier, the message model finds an older write from one ID landing after a
   newer one to the same line (issue W1, time it out, issue W2, both reach memory out of order).
2. The target holds a write while an older write to its line is outstanding on the memory port.
   Without it the same reordering happens inside the target.
3. An entry whose response head was accepted is marked receiving and is skipped by the sweep, and a
   poisoned body returns it to waiting. Without the mark the model finds a response split between two
   owners in five steps.
4. After an endpoint reset, software waits one lifetime before setting ENABLE, so that no request from
   before the reset reaches memory. Old responses are dropped by the incarnation check.
5. A freed entry may be allocated again one cycle later at the earliest.

The set-aside writes added these:

6. A set-aside write's timeout and age start at its release. The sweep skips set-aside entries and the
   release writes the issue epoch. With the timeout counted from allocation and the age from the
   injection stamp, the message model finds a released write timed out while it is still live in the
   network, and it reaches the memory port after its initiator gave it up.
7. A write held at the target keeps aging, and the held head is dropped when it would issue if its age
   has reached ``LIFETIME``. Without it, a write held behind another cluster's write reaches the memory
   port after its initiator timed it out or was reset.
8. A new write is compared with the set-aside writes as well as with the sent ones. Without it, a third
   write of one ID to a line is sent while the second is still set aside and lands before it.
9. A release takes the epoch file's write port, no line is allocated in that cycle, and the sweep skips
   a visit whose epoch is written in the cycle it reads it (pipeline model, row above).
10. The valid-sent bit is set in the cycle a write takes its entry, or in the cycle of its release, and
    cleared by C1 of its completion (pipeline model, row above).

One fault was found in simulation and not by the models, because the pipeline model has one-line
bursts. The response side frees the first line of a burst before the burst retires, so that index can
be allocated again while the burst is still being delivered. The RTL first cleared the burst's head
and complete flags at retire, which wiped the flags of the new owner and stalled its list. The flags
are now cleared when the line itself is freed.

Tests
-----

Each counterexample of decisions 1 to 5 is a directed run of the ``track_reorder`` unit test
(``dv/unit/track_reorder``):

.. list-table::
   :header-rows: 1

   * - Counterexample
     - Run
   * - Sweep against a receiving entry (decision 3)
     - ``+ids=1 +race=40 +delay=300 +max_len=3`` puts response heads around the timeout with the table
       full of one ID.
   * - Write released before an older one timed out (decisions 1 and 2, initiator half)
     - ``+single_line=1 +ids=1 +lost=20`` checks that no write leaves while an older write from its ID to
       its line is outstanding.
   * - Free and reallocation in one cycle, list append against removal
     - ``+ids=1 +max_len=0 +delay=2`` cycles one-line bursts of one ID through the table.
   * - Completion against successor
     - ``+ids=8 +max_len=0 +delay=8``.
   * - Generation bypass
     - ``+ids=2 +late=25 +max_len=0 +delay=4`` returns stale responses just after reallocation.
   * - Reset with old responses in flight (decision 4)
     - ``+reset_at=3000 +late=10`` and ``+reset_at=400 +delay=300 +ids=2 +max_len=1``. In the second,
       old responses meet the new incarnation's low generations.

The lifetime check and the target's write hold are the target side's and are covered by its own tests.

The counterexamples of decisions 6 to 10 have no test yet, because the set-aside rules are not in the
RTL. Each is a short case for the tests that come with it:

.. list-table::
   :header-rows: 1

   * - Decision
     - Case
   * - 6
     - One ID writes W0 and W1 to one line. W1 is set aside, W0 is lost and times out, W1 is released
       and must not time out before ``TIMEOUT`` has passed since its release.
   * - 7
     - Cluster B's write to line L sits on the memory port. Cluster A's write to L is held behind it
       past ``LIFETIME``, and A times it out (or is reset). A's write must be dropped at issue and
       counted in ``LIFETIME_DROPS``, and never reach the memory port.
   * - 8
     - One ID writes W1, W2, W3 to one line. W2 is set aside and W1 times out. W3 arrives while W2
       still waits for the packet queue. W3 must be set aside behind W2, and memory must end with W3.
   * - 9
     - W1 is sent and W2 set aside. W2 waits past ``TIMEOUT`` and is released in the cycle the sweep
       reads its epoch. W2 must not time out in the next cycle.
   * - 10
     - Two writes of one ID to one line in consecutive cycles with the packet queue busy. The second
       must be set aside.
