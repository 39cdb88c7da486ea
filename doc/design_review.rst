Cluj-DFR design review
======================

The plan was reviewed before design work by reviewers who had no part in it and worked from the requirements
and the plan alone. Each finding below came with a concrete failing case, and the plan was changed for every
one of them. A second pass over the changed plan found five more cases (R1 to R5), which are binding on the
RTL in the same way. The last column names the test folder that covers the case, or says that no test
covers it yet.

.. list-table::
   :header-rows: 1
   :widths: 5 8 37 32 18

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - D1
     - high
     - Endpoints write heavily to each other. A three-flit write request has sent its head and waits for VC 0
       credits. With whole-packet injection and round robin between classes no response flit can go, target
       tables and ejection buffers fill with requests, and the two classes wait on each other.
     - First fixed by interleaving flit by flit between VCs. Under cut-through a packet is injected only
       with credits for all its flits, so it never holds the link while it waits, and staging stays
       separate per class.
     - ep_target_netif (VC 0 starved inside a packet while responses leave), endpoint_level (storm scenario:
       cross writes with memory stalls and small credit pools under a cycle watchdog)
   * - D2
     - high
     - Idle time 2. A flit sits in a column buffer, or a body arrives after its head has left, while the idle
       timer expires. Only a VC-allocation request woke the port, so the flit waits in a sleeping port
       forever.
     - The port is busy while a packet is committed to it, a flit for it is in the crossbar or transmit
       register, an allocation request names it or a receive register holds a head for it. The timer stays clear until
       the handshake is back to both low.
     - router_level (expiry scenario, idle times 1 and 2)
   * - D3
     - high
     - Group reset under full load with 255-cycle cables. Flits and credits sent before the reset arrive
       after it, giving headless bodies, credit counts above B and old writes landing after new ones.
     - Every link port has a link-up input. While it is low the port discards what it receives and sends
       nothing, and the link layer raises it only once both directions are flushed.
     - group_level (reset scenario: two group resets under traffic with 200-cycle cables and link flush)
   * - D4
     - high
     - Table full with one ID. A response head passes its generation check, the sweep then times the entry
       out, frees and reallocates it, and the old data flits complete the new entry with OKAY.
     - An entry whose response head has been accepted is marked receiving and skipped by the sweep. A head
       accepted in the sweep's cycle wins.
     - track_reorder
   * - D5
     - medium
     - A write is delayed past its timeout and answered SLVERR. The next write of the same ID to the same line
       is released, lands first, and the old write then overwrites it.
     - The head's age counts all waiting from issue. The target executes a request only while its age is
       below ``LIFETIME``, and software sets ``TIMEOUT`` above lifetime plus the worst path time.
     - ep_target_netif (lifetime drop), group_level (overwrite scenario)
   * - D6
     - high
     - Read burst X of ID 1 covers lines e1 and e2, burst Y of ID 2 covers f1, and responses come e1, f1, e2.
       A shared ready queue of lines starts X and then finds e2 behind f1, so R either interleaves bursts or
       deadlocks.
     - A burst is ready only when all its lines are complete and its first line heads its ID list. R and B
       have separate ready queues, and R follows the list line to line until RLAST.
     - track_reorder
   * - D7
     - high
     - Two write requests for one cluster arrive on VC 0 and VC 1 and interleave on the terminal link. A
       per-class ejection queue pairs body flits with the wrong head. Responses on VCs 3 to 5 mix the same way.
     - Ejection reassembles per VC before handing whole requests to the target side and response flits to
       the reorder buffer.
     - ep_target_netif, endpoint_level (dr7 scenario)
   * - D8
     - high
     - Cluster k reads its own router's terminal 15. The loopback swaps the addresses but keeps lookahead 31,
       so the packet circles port 31, and about 59 outstanding loopback reads fill VC 0 of a channel that
       waits on itself.
     - The loopback sets the lookahead from the swapped destination, and an assertion checks that input 31
       never routes to port 31.
     - loopback (swap, VC and lookahead rule), group_level (loopback scenario, bulk reads and writes, and
       same-ID writes to one line through terminal 15 and the node ID)
   * - D9
     - high
     - Inputs A and B share a row. B's packet owns output VC (X, v) and its body waits for the switch. A's
       older head also needs (X, v), wins the row stage on age every cycle and is cancelled by VC allocation
       every time. A held head could also block a response head behind it.
     - Non-speculative requests beat speculative ones at every stage. Under cut-through no output VC is
       held, so the case is gone, and the liveness of allocated heads stays asserted.
     - alloc
   * - D10
     - high
     - About 10,000 always-clocked flops (credit and event counters, idle timers, configuration) against about
       3,600 data flops loaded per cycle at 50% load put idle power near 30% of load power.
     - Nothing is clocked without an event. Configuration registers load on APB writes, counters on
       increments, idle timers stop in sleep, sleep time comes from a time base and stamps, and column-buffer
       gates sit behind a parent gate per output.
     - router_smoke (router gate enables low while asleep), router_level (quiet scenario), endpoint_power
       (also with injection credits outstanding), group_level (quiet scenario, with the load enables of every
       register outside the gates, and a terminal input holding an endpoint's credits), make gatecheck, and
       make power (idle dynamic power of the eight-port router 1.52% of that at 50% load, gate-level).
   * - D11
     - high
     - A blocked class starves the other. With 13 request flits held in a 16-flit ejection buffer, read
       responses get one credit per terminal loop. On a global link a blocked VC holds 507 of 512 slots.
     - The ejection buffer gives each class a pool of at least one terminal credit loop, and on router ports
       each class may hold at most a programmable share of the pool, three quarters by default.
     - credit_mgr, input_port. The hot-spot rate test needs the group test.
   * - D12
     - high
     - The allocation stage chained a 6-way age pick, a 32-way age pick with round-robin tie and the pool
       check, about 3.5 ns against 2.6 ns. Moving route computation and UGAL into the terminal input made the
       source router 10 to 11 cycles.
     - Allocation is two registered stages. The endpoint makes the source route and UGAL decision before
       injection. A hop is 9 cycles, 10 with a progressive re-evaluation, because the VC grant is registered.
     - router_level (latency and progressive scenarios), group_level (zeroload scenario, the re-evaluated hop).
       The timing run at the slow corner has not been made.
   * - D13
     - medium
     - A VC blocked behind a waking output fills one bank while another VC streams through the other, so the
       port runs at half rate. A head arriving just after sleep request rose waited for the sleep to complete
       and missed wake latency plus 6.
     - Each VC's flits alternate banks, the bellow shifts a conflicting write by one cycle and the allocator
       avoids the bank the bellow needs. Sleep request may fall at any time and the wake bound runs from that
       fall.
     - bellow_mem, input_port (bank stress), router_level (wake bound), group_level (wake scenario, heads
       meeting every phase of the handshake at four wake latencies and cable delays)
   * - R1
     - high
     - A node is reset while a remote target still holds one of its requests. After the reset a new request
       takes the same entry with the same generation, and the old response completes it with stale data.
     - The tag carries an 8-bit incarnation that software changes after each reset. A response whose
       incarnation differs from the current one is dropped and counted late.
     - track_reorder (resets under traffic), endpoint_level (stale scenario)
   * - R2
     - high
     - A link comes back up while the far input port still holds flits from before, or flits for the port are
       still in the crossbar. The credit manager restarts with full counts and overflows the far buffer.
     - While link-up is low the input returns no credits and discards arrivals, flits drained toward the port
       are discarded and its credit counts are held at their initial values. ``link_ready`` reports an empty
       end, and the link layer raises link-up only when both ends are ready.
     - input_port, credit_mgr, router_level
   * - R3
     - high
     - A link goes down in the middle of a packet. The receiver holds a head whose tail never comes, so its
       output VC stays held downstream and blocks every later packet on it.
     - Every VC cut mid-packet gets a poisoned zero-data tail, which releases VCs like any tail. Endpoints
       discard poisoned packets, and an entry whose response ends poisoned goes back to waiting.
     - input_port
   * - R4
     - high
     - A write passes its lifetime check but waits at the memory port. Its initiator times out and sends a
       newer write to the same line, which is issued on the memory port next to it. The memory completes
       them out of order and the old data wins.
     - The target holds a write while an older write to the same line is outstanding on the memory port,
       first with a counting filter keyed by line hash and now with exact line compares (H7).
     - ep_target_netif
   * - R5
     - medium
     - Age was counted only while a head sat in an input buffer. A request waiting in a column buffer for a
       waking link reaches the target young after its initiator has timed out.
     - The input port stamps each head at buffer write and the output port adds (time - stamp) at the
       transmit register. The timeout rule includes the fixed pipeline cycles of the longest path.
     - router_level (age check on every head, wake scenario)

Cut-through revision
--------------------

The router moved from wormhole switching to virtual cut-through at packet level because the first build
missed its throughput targets. The revised plan was reviewed by one reviewer who had no part in it (C1 to
C4), and the unit contract that the RTL was built to was reviewed again before integration (C5 to C10).
The contract review came while the units were being written, so its fixes were checked against the RTL
afterwards.

.. list-table::
   :header-rows: 1
   :widths: 5 8 37 32 18

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - C1
     - high
     - Router U is reset after sending a three-flit write's head to R. R has granted the head, drawn three
       credits and sent it on. The data flits never come, so R's input and output stay in that packet and
       everything behind it hangs. On the transmit side, packets committed before the far end's reset go
       out after link-up against stale credits.
     - When link-up falls mid-packet the input completes the packet with filler flits, forwarded to the
       endpoint, which drops and counts it. The output's link guard discards what is committed to it while
       the link is down and keeps discarding after link-up until none is left, before its counts go live.
     - input_port (fillers), link_guard (also a packet whose last flit is in the transmit register as
       link-up falls), router_level (linkdown, filler), group_level (linkreset, every timeout matched by a
       counted loss, not yet run since the link guard fix)
   * - C2
     - high
     - The terminal credit manager sees one shared pool with a class share while the ejection buffer has a
       fixed pool per class. With the target table full it admits 33 request flits where the buffer holds 25.
     - On a terminal output the caps are fixed at 16 per class, so the credit manager is an exact model of
       the ejection buffer (three flits per VC and 16 per class).
     - credit_mgr (depth 50, caps 16), endpoint_level (arrival assertion), group_level (hot spot with a
       stalled memory)
   * - C3
     - high
     - Terminal input 0 of two routers each offers its oldest head, a request whose output VC has no credits
       because the far target table is full. The responses that would free it queue behind at the same
       inputs and are never offered.
     - An input offers only heads whose output VC is ready, from registered ready bits of the credit
       managers, and the output still checks before it draws.
     - alloc, group_level twostall (both target tables full for 1,000 cycles in each of three rounds)
   * - C4
     - medium
     - A timed-out write W1 is still at the memory when a newer write W2 to the same line arrives under
       another ID, and the memory finishes W1 last.
     - Already built: the target holds a write while an older write to the same line is outstanding.
     - ep_target_netif, group_level (overwrite)
   * - C5
     - high
     - A head is granted by the switch in cycle t while its input's pick for cycle t + 1 is made from
       candidates that still show it, so the same head is picked and granted again and the next flit of the
       VC leaves on its credits.
     - The input port pops in the grant cycle, so its send state and candidates are current in t + 1, and the
       switch input pick is formed with and without the VC it holds, the late head grant choosing between
       the two.
     - alloc (back-to-back packets, assertion that a granted VC is not picked again)
   * - C6
     - high
     - Link-up rises and the first flush cycle still shows the ready bits of the down state. A head drawn in
       that cycle is never counted, the guard goes live, and the packet leaves without credits.
     - No VC is ready while flushing (decoded from the guard's state, not registered), and the flush ends only
       in a cycle with nothing committed and no draw.
     - link_guard, credit_mgr
   * - C7
     - medium
     - If the input port popped a cycle after the grant, a three-flit packet would take five cycles at its
       input, which caps an input below 0.75 flits per cycle.
     - The pop is in the grant cycle, body flits follow from the send state, and the next head of a VC is a
       candidate while its predecessor's last flits leave. A three-flit packet takes three cycles.
     - input_port (back-to-back packets of one VC), router_level (throughput)
   * - C8
     - medium
     - The contract's stage list adds up to a hop of nine cycles after the receive cycle, ten if the guard
       registers the flit.
     - The allocation stages stay as they were, and the guard is a discard select in front of the transmit
       register, with no register on the flit path.
     - router_level (latency, progressive)
   * - C9
     - medium
     - A head is dropped at receive because its output is down, and link-up falls before its body arrives.
       Filler flits are queued for it with no head in front of them, and the VC never drains.
     - A dropped packet owes no flits, so no filler is made for it.
     - input_port (down-port drop with the link falling)
   * - C10
     - low
     - Column room read from a register that lags one grant lets a second head into a nearly full column.
     - The reservation count is updated in the grant cycle, so ``col_free`` is exact in the next one.
     - crossbar

Endpoint hold revision
----------------------

The group throughput runs were limited by the endpoints (H1), and the fix changed the architecture of the
same-line write rules at both ends of the network. The changed plan was reviewed by a reviewer who had no
part in it, from the requirements, the specification and the RTL it changed (H2 to H9).

.. list-table::
   :header-rows: 1
   :widths: 5 8 37 32 18

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - H1
     - high
     - Measured in the group runs: a write whose filter bucket was non-zero stopped the whole in-order line
       stream, reads and other IDs included, until that bucket's write completed. A master kept 18 to 23
       lines in flight at any latency.
     - The write takes its entry in order and is set aside in an 8-entry FIFO, so only it waits. The line
       stream stops for a hazard only when that FIFO is full.
     - track_reorder (one line, four IDs: requests sent past set-aside writes), endpoint_level (throughput
       run)
   * - H2
     - high
     - A write held at the target behind a write that the memory takes 70,000 cycles to answer is never
       checked against ``LIFETIME`` again. Its initiator times out, a read returns the old data, and then the
       held write reaches memory.
     - A held write keeps aging in its slot, and the oldest is dropped without a memory access or response
       once its age reaches ``LIFETIME``, counted in ``LIFETIME_DROPS``.
     - ep_target_netif (held_aged phase), endpoint_level (targetage run)
   * - H3
     - high
     - With the timeout and age counted from allocation, a write held longer than ``LIFETIME`` behind a slow
       older write is released already too old and dropped at the target, so a slow write becomes SLVERR.
       Counting the held time also needed a clock that runs while writes are held (a stopped wait clock let
       a late write land after a retry), and a release in the cycle of the held entry's own timeout sent a
       write whose entry had completed.
     - A set-aside entry is held in the tracking table, which the sweep and the response check skip, and its
       issue epoch is written at the release. Its timeout and age start there, and nothing is cancelled.
     - track_reorder (one line, one ID, lost writes: writes held for longer than the timeout are answered
       OKAY), endpoint_level (heldtimeout runs)
   * - H4
     - medium
     - The request side's clock gate closes when the split is idle and no packet waits, with a write set
       aside. The older write's response clears its valid bit in another section, and the set-aside write is
       never released.
     - The request side is busy while its FIFO holds a write, and a write completion wakes it.
     - track_reorder (ends of the one-line runs, where the last writes are set aside with the split idle)
   * - H5
     - medium
     - The ID was folded into the same bits as the line, so sixteen IDs writing slots 256 lines apart all had
       one signature, filled the FIFO and stalled the stream at one write per round trip.
     - The ID is compared exactly and only the line is folded, so false holds are only between writes of one
       ID. The specification gives the rate and a colliding pair.
     - not covered by a measurement of false holds. track_reorder runs with a 4-bit fold, so its random runs
       hold many writes falsely, and endpoint_level (setaside run) holds the colliding pair of the
       specification
   * - H6
     - medium
     - The throughput target of 0.8 lines per cycle for half reads and half writes of whole lines is above
       the terminal link's bound of about 0.5 lines per cycle, whatever the design does.
     - The run computes the link bound of its own traffic and must reach 0.8 of it.
     - endpoint_level (throughput run)
   * - H7
     - medium
     - A write held at the target has its data flits in the request stream, in front of the next packet, and
       nowhere to put them, so nothing can pass it.
     - Four held slots keep the head fields and data of held writes. A full set stops the request stream.
     - ep_target_netif (mixed phase: writes held and passed), endpoint_level (pass run, target part)
   * - H8
     - low
     - A new write has issued AW and its first W beat waits for WREADY. If the held head then issued AW
       and its beats went out as W came free, they would come before the new write's second beat, though
       AXI4 W data follow AW order.
     - A write issues only while no W beats of another write are still to come.
     - ep_target_netif (W beats checked in AW order), assertion ``a_w_not_mixed``
   * - H9
     - medium
     - If the valid-sent bit were set when a packet leaves the request side, two writes of one ID to one
       line could both sit in the packet queue and be sent back to back, and land in either order.
     - The bit is set in the cycle a write takes its entry for the packet queue, or leaves the FIFO, and a
       write that matches the write ahead of it is set aside.
     - track_reorder (every write sent is checked against older writes of its ID and line), assertions
       ``a_direct_clear`` and ``a_release_clear``
   * - H10
     - medium
     - A cluster writes one line of its own memory twice with one ID, once through its node ID and once
       through terminal 15 of its router. With the node field in the fold and in the target's compare, the
       two writes are different lines to both checks, so the second is sent at once and may land first.
     - The fold at the initiator and the line compare at the target use the line's offset in its node
       (address bits 31:6) and leave the node field out.
     - group_level (loopback run, the phase that writes one line under both names)

Back-to-back head revision
--------------------------

An input VC used to offer its next head only after the switch had taken the one in front, so one-flit
packets of one VC left at a third of the link rate. The change that offers the heads of a VC one per cycle
was reviewed before its RTL was written, and these are the faults found in it.

.. list-table::
   :header-rows: 1
   :widths: 5 8 37 32 18

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - B1
     - high
     - Two inputs each receive a one-flit head for the same output, and the older one wins it. The loser was
       offered live and counted, but with no follower behind it nothing rolled the count back. It was never
       offered again, and a later head of its VC drew credits and confirmed the loser's speculative switch
       pick, which then crossed without credits.
     - Every live offer that is not granted is refused in the next cycle, follower or not. The port sets its
       offered count back to the drawn count, so the failed head is the next one offered.
     - alloc (refusal case with an older rival, random phases against a port model that counts offered and
       drawn heads), assertions in cj_input_cand that a VC grant takes an offered head that has not drawn
   * - B2
     - high
     - A leader is live and loses while its follower is picked. If the pick in the refusal cycle read the
       first VC candidate from the count that still held the leader, the follower was offered without the
       follower mark and drew before the leader.
     - In the refusal cycle the port already shows the rolled-back position, so the pick sees the failed
       leader again. The refused follower reads the first candidate, never the second.
     - alloc (both refusal cases check draws in queue order), input_port (counts against a model queue)
   * - B3
     - medium
     - VC 0 and VC 3 alternate one-flit heads. Each VC alternates its own banks, so the buffer sees banks
       0, 0, 1, 1. At an 8-cycle hop every read meets a write of its own bank, the bellow cannot drain every
       second cycle, and avoid delays one head in four by a cycle in either phase.
     - While the bellow will hold a write, the arrival goes to the other bank when it has a free slot. A
       model of the bellow rules showed no slip over 100 heads for both phases and for 200 random VC mixes.
     - router_level (headrun +mixed, runs of eight heads at both relative bank phases, hop 8 for all)
   * - B4
     - low
     - A head that loses its VC decision was to be masked for a cycle after the refusal, so it lost three
       cycles where it lost two before.
     - The failed head is shown again in the refusal cycle, so it is picked in that cycle and loses two.
     - alloc (refusal cases check the cycle in which the failed head crosses)
   * - B5
     - medium
     - The allocator assertions on the offered head's ready bit and age compared the pick with the switch
       candidate, which differs from the VC candidate behind a drawn head, and would fail on correct picks.
     - The assertions read the candidate that the pick saw, and the switch pick selects the picked head
       from its own copy of the candidates.
     - alloc, input_port, router_smoke and router_level with assertions on

Routing operating point
-----------------------

This finding comes from the group test's own throughput runs, not from a reviewer.

.. list-table::
   :header-rows: 1
   :widths: 5 8 37 32 18

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - U1
     - medium
     - Uniform traffic under UGAL-L with ``UGAL_THRESHOLD`` at its reset value of 0. A few flits of
       difference between two estimates send 22 to 25% of source decisions through an intermediate group
       (17 to 21% in the remote group models), each doubling its global hops, so UGAL-L and progressive
       accept less than minimal routing.
     - The specification gives one operating point (threshold 32, sleep penalty 32), and every throughput
       run of both patterns and the remote group models program it. At that point group shift under UGAL-L
       misses its target (32.3% against 40%), because the saturated global link's queue waits in its
       router's input buffers, which no estimate counts. Counting those flits is an architecture change that
       has not been made.
     - group_level (uniform runs under UGAL-L and progressive pass, shift under UGAL-L listed as an
       expected failure)
