Cluj-DFR test plan
==================

Tests are self-checking SystemVerilog testbenches run under Verilator with assertions on. Expected values
come from reference models written from the interface specification, never from the RTL. Each test lives
in its own folder with a ``test.f`` file list and an optional ``run.args`` (one line of plusargs per run), and
``make test TESTS="<folders>"`` builds and runs them. A run passes when the simulation exits 0, prints
``TEST PASSED`` and reports no error or assertion failure. Every run starts from random initial state with
a fixed seed and has a cycle watchdog, so a hang fails.

Unit tests
----------

Only the hardest units get a testbench of their own. The common cells have small tests as well
(common_arb, common_fifo, common_mem, common_skid).

===============  ===============================  ==================================================================
Folder           Unit                             Checks
===============  ===============================  ==================================================================
bellow_mem       cj_bellow_mem                    every read returns the last data written to its slot, against a
                                                  plain array model. Same-bank conflict every cycle, avoid honoured,
                                                  forwarding from the bellow, one write and one read per cycle
input_port       cj_input_port                    per-VC order and packet integrity, credits returned once per
                                                  flit, reserved-plus-pool and class caps, head rewrite, drops for
                                                  disabled ports, discard while link is down, poisoned tails, bank
                                                  stress with one VC blocked and another streaming
alloc            cj_vc_alloc, cj_switch_alloc     one grant per output VC and per (row, output), no grant without
                                                  credit, column slot or against avoid, held VCs never offered,
                                                  the row-starvation case of the design review, liveness bound
crossbar         cj_crossbar                      flits leave each output in grant order, nothing lost or
                                                  duplicated, column buffers never overflow
credit_mgr       cj_credit_mgr                    counts stay between 0 and B, several draws in one cycle never
                                                  overdraw, class caps, credits while asleep, hold at initial
                                                  counts while link is down
ugal             cj_ugal, cj_progressive,         every estimate against the formula two cycles later, saturation
                 cj_ep_route                      and penalty, each re-evaluation (candidate, tie, divert) and each
                                                  source decision (mode, same group, N < 3, drops, UGAL-L compare,
                                                  progressive mark), intermediate never source or destination and
                                                  drawn about evenly, with 2, 3, 9, 17 and 129 groups
===============  ===============================  ==================================================================

Router and endpoint tests
-------------------------

router_level runs one cj_router with link models on every port (programmable cable delay, credit lane,
sleep protocol checks) and a reference route model. It checks that no flit is lost or duplicated, that
credits stay in bounds, that VCs never decrease, that each packet leaves on the port the route model gives,
zero-load latency for every hop type, the wake bound (idle times 4 and 6 so far), hot spots, drops to
disabled ports and link restart with poisoned tails. The progressive scenario sends marked heads over local
links at zero load with the minimal and the other global port each awake or asleep, and the scoreboard decides
every re-evaluation from the sleep penalty. It checks the port, VC and rewritten head, the hop latency (9
cycles, or the wake bound plus one for a sleeping port) and the diversion events, and it ends with runs of
back-to-back heads. Random runs with marked heads accept the minimal port or any eligible global port. Idle
times 1 and 2 with heads arriving around the timer's expiry are still to be added. router_full is the same testbench at
the product size, run by ``make test-product``.

track_reorder drives the tracking table and reorder buffer from an AXI master model and a network model
that returns responses in random order, late, with wrong incarnation or generation, or poisoned. An AXI
reference model decides every response.

endpoint_level joins three cj_endpoint instances through a network model that plays the router, with AXI
master and memory models and a reference model that decides every response. Its scenarios cover random
bursts of every type, the cross-write storm, interleaved-VC ejection, a table full with one ID, timeouts,
stale incarnations, decode errors and resets under traffic.

ep_target_netif drives the target side and network interface with request packets and a memory model that
answers out of order with random backpressure and error codes. It checks lifetime drops, the same-line write
hold at the memory port, per-VC ejection reassembly and flit-by-flit injection across classes.

Group test
----------

The group test (being written, not in the repository yet) builds one group of four cj_dfr instances, each with two terminals, three local
ports and two global ports, and eight behavioral remote groups that sink, source and forward Valiant transit.
Cluster AXI masters run random traffic with random backpressure against target memory models, and one
transaction-level reference model decides every AXI response. It measures at least 75% accepted throughput
for uniform random traffic and at least 40% for group shift under UGAL-L. It also runs reset under traffic
with long cables, reset of one node alone, and an access in the first cycle after each reset ends.

Formal
------

Formal runs are not built yet. They will prove, at small sizes, credit conservation on one port with two VCs,
the bellow's ordering, and tag uniqueness with response reservation in the tracking table. Each property is
also written as concurrent SVA and run in simulation.

Second-review cases
-------------------

=====  ====================================  ==================================================================  ===============
Id     Case                                  Test                                                                Folder
=====  ====================================  ==================================================================  ===============
R1     stale response after reset            a response with the previous incarnation arrives for an entry with  track_reorder
                                             the same index and generation, and must be dropped and counted
R2     link restart overflow                 link-up falls with flits buffered and in the crossbar, then rises   input_port,
                                             only after both ends report ready. Credits must restart at their    credit_mgr,
                                             initial counts and no flit from before may appear                   router_level
R3     cut packet holding VCs                link-up falls mid-packet on several VCs, with and without buffered   input_port
                                             body flits. Each gets one poisoned tail and later packets on the
                                             same output VC must pass
R4     timed-out write at the memory port    two writes to one line arrive while the memory stalls the first.    ep_target_netif
                                             The second must not be issued until the first completes
R5     age missing the wake wait             a head waits in a column buffer for a sleeping output, and its age  router_level
                                             on the link must include the wait
=====  ====================================  ==================================================================  ===============

Cover points
------------

Each cover point must be hit by at least one test run.

=================  ========================================================================================
Area               Cover point
=================  ========================================================================================
bellow             write held in the bellow, bellow held for two cycles, avoid asserted, read forwarded from
                   the bellow, same-bank conflict in 16 consecutive cycles
input port         pool full, each class at its cap, poisoned tail with and without buffered flits, packet
                   dropped for a disabled port, link-up falling with a flit on the pins
allocators         speculative grant made final, speculative grant cancelled, second-flit offer cancelled,
                   grant refused for avoid, four inputs of one row bidding for one output
crossbar           one output granted by all eight rows in one cycle, column buffer full
credits            last credit spent in the cycle sleep request rises, several VCs drawing in one cycle,
                   credit returned while asleep
power              sleep cancelled before acknowledge, head arriving in each phase of the handshake, idle time 0
routing            every route step, each drop cause, progressive re-route at a router whose global port is
                   asleep, Valiant with N = 3
tracking table     table full with one ID, response head in the sweep's cycle, each late-response cause,
                   same-line write hold, generation wrap
reorder            multi-line bursts of several IDs completing out of order, R backpressure with B ready
target             lifetime drop, target table full, memory SLVERR and DECERR, out-of-order memory answers
AXI                INCR, WRAP and FIXED, narrow and unaligned bursts, WRAP touching one line twice, exclusive
                   access, each DECERR cause
registers          each PSLVERR cause, ``INT_STATUS`` clear meeting an event, access in the first cycle after reset
=================  ========================================================================================
