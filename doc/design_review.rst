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
     - The network interface interleaves flit by flit between VCs, each flit checking its own VC's credit,
       with separate staging per class.
     - ep_target_netif (VC 0 starved inside a packet while responses leave), endpoint_level (storm scenario:
       cross writes with memory stalls and small credit pools under a cycle watchdog)
   * - D2
     - high
     - Idle time 2. A flit sits in a column buffer, or a body arrives after its head has left, while the idle
       timer expires. Only a VC-allocation request woke the port, so the flit waits in a sleeping port
       forever.
     - The port is busy while an output VC is held, a flit for it is in the crossbar or transmit register,
       an allocation request names it or a receive register holds a head for it. The timer stays clear until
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
     - loopback (swap, VC and lookahead rule), group_level (loopback scenario, bulk reads and writes)
   * - D9
     - high
     - Inputs A and B share a row. B's packet owns output VC (X, v) and its body waits for the switch. A's
       older head also needs (X, v), wins the row stage on age every cycle and is cancelled by VC allocation
       every time. A held head could also block a response head behind it.
     - Non-speculative requests beat speculative ones at every stage, and a head whose output VC is held is
       offered neither to VC allocation nor speculatively to the switch.
     - alloc
   * - D10
     - high
     - About 10,000 always-clocked flops (credit and event counters, idle timers, configuration) against about
       3,600 data flops loaded per cycle at 50% load put idle power near 30% of load power.
     - Nothing is clocked without an event. Configuration registers load on APB writes, counters on
       increments, idle timers stop in sleep, sleep time comes from a time base and stamps, and column-buffer
       gates sit behind a parent gate per output.
     - router_smoke (router gate enables low while asleep), router_level (quiet scenario), endpoint_power.
       group_level (quiet scenario, with the load enables of every register outside the gates) and make
       gatecheck. The idle-power run has not been made.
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
       with a counting filter keyed by line hash.
     - ep_target_netif
   * - R5
     - medium
     - Age was counted only while a head sat in an input buffer. A request waiting in a column buffer for a
       waking link reaches the target young after its initiator has timed out.
     - The input port stamps each head at buffer write and the output port adds (time - stamp) at the
       transmit register. The timeout rule includes the fixed pipeline cycles of the longest path.
     - router_level (age check on every head, wake scenario)
