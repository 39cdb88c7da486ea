Endpoint ordering models
========================

The endpoint's ordering protocol was model-checked in Murphi before its RTL was written. There are
two models in ``model/``. ``cj_ep_messages.m`` looks at whole messages between one initiator and one
target and asks whether tags, timeouts and the reordering network can ever give a wrong answer.
``cj_ep_pipeline.m`` looks at the tracking table cycle by cycle, with the register-file read latency
and the bypasses that the RTL has, and asks whether the pipeline keeps the promises the message
model relies on. ``make model`` generates each verifier with rumur, compiles it with
``cc -O2 -mcx16`` and runs it with a limit of five minutes.

Message model
-------------

The model has two AXI IDs, one line, two tracking entries and a budget of three requests. A request
takes a free entry, joins its ID's list for its direction and enters a network of three slots, which
delivers in any order and may drop a packet at any time. A request also ages, and once it is older
than the lifetime the target drops it. The target holds two requests at a time, completes them in any
order and holds a write back while an older write to the same line is still on its memory port. A
read response arrives as a head and a body, so the sweep can act between the two, and the body may
come back poisoned. The initiator may be reset once, which changes the incarnation and leaves old
responses in the network. A message that the receiving state does not expect is an error.

The checks are these:

- A response is accepted only by the entry that issued its request, and its body completes the entry
  that accepted its head (ownership).
- A tag is live in one entry only.
- A read never returns data older than a write whose B response was already delivered, and writes
  from one ID to one line reach memory in issue order (data).
- Every state other than "all work retired" has a next step (deadlock).

Per-ID order is built into the model's lists here and checked in the pipeline model.

The model leaves out bursts (each request is one line), generation wrap (the generation counter is
wide enough for the whole request budget), the target table's capacity and the network's credits.
It started with two lines, which ran past five minutes, so it was cut to one line. One line is the
case in which requests collide.

Pipeline model
--------------

The model has three entries, one ID and direction, one-line bursts and five allocations, with two
responses in flight and a ready queue of three. One rule is one clock cycle. The stages are those of
``cj_ep_track`` and of ``cj_ep_check`` below it, which holds the response check and the sweep:

- A0 allocates from the free FIFO or the never-used counter, writes the generation file and reads
  the list tail. A1 appends the entry to its list.
- R0 reads the generation of a response head, and R1 checks it and marks the entry receiving.
- The sweep reads one entry's issue epoch per cycle and times it out the next cycle.
- C1 counts a completion against its burst and queues the burst once it is complete and heads its list.
- D0 frees a delivered entry, and D1 makes its successor the head of the list.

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

The last row was found while writing the model and became a rule of the RTL. The model checks per-ID
delivery order, tag uniqueness, that a burst is queued once, that a complete head burst is queued,
that a live list has a head, and deadlock.

Results
-------

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Time (two threads)
     - Result
   * - ``cj_ep_messages.m``
     - 4,869,094
     - 98 to 125 s
     - no error
   * - ``cj_ep_pipeline.m``
     - 797,522
     - 45 to 60 s
     - no error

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

One fault was found in simulation and not by the models, because the pipeline model has one-line
bursts. The response side frees the first line of a burst before the burst retires, so that index can
be allocated again while the burst is still being delivered. The RTL first cleared the burst's head
and complete flags at retire, which wiped the flags of the new owner and stalled its list. The flags
are now cleared when the line itself is freed.

Tests
-----

Each counterexample is a directed run of the ``track_reorder`` unit test (``dv/unit/track_reorder``):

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
