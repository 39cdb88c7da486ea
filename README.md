# Cluj-DFR

Cluj-DFR is a 32-port dragonfly router subsystem for an HPC accelerator node, written in SystemVerilog. One
384 MHz clock drives a virtual cut-through router with 256-bit flits and six virtual channels per port, eight
AXI endpoint engines that restore AXI order through 512-entry tracking tables, and a management loopback port.

```
            APB4                      eight cluster AXI4 slave ports      eight cluster memory AXI4 master ports
              |                                   |                                   ^
        +-----v-----+      +----------------------v-----------------------------------+---------+
        |  cj_regs  |      | cj_endpoint x 8:  request side, tracking table, reorder buffer,   |
        +-----+-----+      |                   target side, network interface                  |
              | config     +-----------------------------+-------------------------------------+
              v                                          | ports 0..7 (terminals)
        +------------------------------------------------v-----------------------------------+
        | cj_router: input ports (two-bank buffer with bellow), lookahead route computation, |
        | VC and switch allocators, 8 x 8 tiled crossbar of 4x4 subswitches with column      |
        | buffers, credit managers, link guards, output ports                                 |
        +--------------------+----------------------------------------------+-----------------+
                             | ports 8..30 (local and global links)         | port 31 loopback
                             v                                              +--> back to port 31
```

## Features

- Virtual cut-through at packet level: a head leaves only with credits for its whole packet, three flits are
  reserved per VC in every receiving buffer, and a packet's flits never interleave with another's on a link.
- Minimal, Valiant, UGAL-L and progressive routing per message class, with lookahead route tables written
  over APB.
- Input buffers of 64 and 512 flits in two single-port banks with a bellow, one write and one read a cycle.
- Endpoints that split AXI4 bursts into line packets, reserve response space at issue, return responses in
  issue order per ID, hold same-line writes, time out into SLVERR and drop late responses.
- Link sleep and wake with a programmable idle time and a UGAL penalty for sleeping ports, clock gates in
  every router region and endpoint section, and link restart with filler flits for cut packets.
- APB4 register block with event counters and interrupts, and a C header (`sw/cj_dfr_regs.h`).

The specification is `doc/interface.rst`, the design is explained in `doc/microarchitecture.rst`, the review
findings and their tests are in `doc/design_review.rst`, and the test plan, with the build system, is
`doc/test_plan.rst`.

## Build and test

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, GNU make and ccache. The test
command, which `.ci/run` calls after installing the packages it needs, is

```
make lint test elab coverage mutants formal gatecheck
```

`make synth` (Yosys, OpenROAD repair_design and OpenSTA on the ASAP7 platform) and `make model` (Murphi
models of the endpoint ordering protocol) run outside CI.

## Measured results

| Figure | Requirement | Measured | Make target |
|---|---|---|---|
| Zero-load hop, receive pins to transmit pins | at most 10 cycles | 8 cycles after the receive cycle for all 16 hop types (9 counting the receive cycle as cycle 1) | `make test TESTS=router_level` (latency) |
| Zero-load hop with a progressive re-evaluation | at most 10 cycles | 9 cycles after the receive cycle (10 counting it) | `make test TESTS=router_level` (progressive) |
| Flit for a sleeping port | wake latency + 6 | wake latency + 3 at latencies 8, 30, 64 and 200, wake latency + 4 at 4 | `make test TESTS=router_level` (wake, expiry) |
| Zero-load hop at a transit router of the group | at most 10 cycles | 9 cycles, receive pins to transmit pins | `make test TESTS=group_level` (remote) |
| Zero-load hop with a progressive re-evaluation in the group | at most 10 cycles | 10 cycles | `make test TESTS=group_level` (zeroload) |
| Flit for a sleeping port in the group, head on the receive pins in cycle 1 | on the pins by cycle 7 + wake latency | wake latency + 7 at latencies 4, 40 and 100, + 5 at 16 | `make test TESTS=group_level` (wake) |
| Accepted throughput, uniform random, minimal routing | at least 75% | 66.6% (missed; 38.7% with wormhole switching) | `make test TESTS=group_level` (uniform +mode=0) |
| Accepted throughput, uniform random, Valiant | reported against its topology bound of 50% | 34.8% | `make test TESTS=group_level` (uniform +mode=1) |
| Accepted throughput, uniform random, UGAL-L | at least 75% | 50.8% (missed; 40.4% with wormhole switching) | `make test TESTS=group_level` (uniform +mode=2) |
| Accepted throughput, uniform random, progressive | at least 75% | 50.6% (missed; 43.2% with wormhole switching) | `make test TESTS=group_level` (uniform +mode=3) |
| Accepted throughput, group shift, UGAL-L | at least 40% | 11.2% (missed; 16.2% with wormhole switching and remote groups that did not route by the mode) | `make test TESTS=group_level` (shift +mode=2) |
| Accepted throughput, group shift, minimal routing | at most 12.5% | 7.9% | `make test TESTS=group_level` (shift +mode=0) |
| Accepted throughput of one router, 8 ports at full rate, all six VCs | none for one router (reported) | 0.815 flits per port per cycle (0.698 with wormhole switching) | `make test TESTS=router_level` (throughput) |
| Accepted throughput of one router, one VC per class | none for one router (reported) | 0.715 flits per port per cycle (0.492 with wormhole switching) | `make test TESTS=router_level` (throughput +vcs=09) |
| Bellow read rate, same bank every cycle | one read per cycle | 1.000 per cycle | `make test TESTS=bellow_mem` |
| Endpoint line rate, one-line bursts (half reads, 16 IDs) at full load with a 400-cycle response path | 0.8 lines per cycle per master, and at least 0.8 of the terminal link bound of the traffic | 0.254 lines per cycle per master (0.8 missed, above the bound of 0.254), 99.8% of the bound, 164 lines in flight per master on average (peak 197), mean latency 647 cycles | `make test TESTS=endpoint_level` (throughput) |
| Setup slack, whole cj_router (4,220,556 cells from Yosys, 4,875,237 after repair_design of every module) | no negative slack at 2,604 ps | missed by 79 ps: 150 of 769,812 endpoints fail (total -4,925 ps), in the crossbar's sequence registers, and the worst path of both failing kinds starts at the receive pins (`rx_flit_i`, 1,042 ps outside the block); next worst +47 ps | `make synth SYN_TOP=cj_router SYN_FILES=rtl/router.f` |
| Register-to-register slack, VC allocation with all 32 credit managers and their clock gates (cj_syn_alloc) | no negative slack at 2,604 ps | met, worst +72 ps on the credit managers' pool counts, the clock enables at the gates +981 ps | `make synth SYN_TOP=cj_syn_alloc SYN_FILES=syn/slices.f` |
| Setup slack, one crossbar output, link guard and output port (cj_syn_drain) | no negative slack at 2,604 ps | met on every register and pin path, worst +58 ps (`idle_time_i` into the output port's clock enable) | `make synth SYN_TOP=cj_syn_drain SYN_FILES=syn/slices.f` |
| Setup slack, endpoint injection into its terminal's input port (cj_syn_inject) | no negative slack at 2,604 ps | met register to register, transmit flops to the receive register +2,137 ps, input port credits to the endpoint +1,457 ps, measured before the input port's timing changes | `make synth SYN_TOP=cj_syn_inject SYN_FILES=syn/slices.f` |
| Setup slack, cj_ugal and one input port (cj_syn_progressive) | no negative slack at 2,604 ps | met register to register, worst +840 ps inside the route computation, +1,479 ps into the re-evaluation table; the head report leaves the port at 907 ps; pass-throughs from `port_down_i` miss the 520 ps unit budget by up to 261 ps, though in the router that input comes from link guard flops | `make synth SYN_TOP=cj_syn_progressive SYN_FILES=syn/slices.f` |
| Setup slack, cj_endpoint (307,976 cells after repair_design) | no negative slack at 2,604 ps | met, worst +240 ps from `estimate_i` into injection staging, every AXI output from a flop, one pass-through left (`cfg_i` to `slv_resp_o`, +1,512 ps) | `make synth SYN_TOP=cj_endpoint SYN_FILES=rtl/endpoint.f` |
| Setup slack, endpoint request side alone (cj_ep_request, 155,520 cells after repair_design) | no negative slack at 2,604 ps | met, worst +465 ps (`req_ready_i` to `event_request_o`, an event that cj_endpoint registers), every other path +731 ps or more, the signature searches end in flops at +1,202 ps (decide register) and +1,263 ps (set-aside head) | `make synth SYN_TOP=cj_ep_request SYN_FILES=rtl/endpoint.f` |
| Setup slack, endpoint target side alone (cj_ep_target, 65,023 cells after repair_design) | no negative slack at 2,604 ps | met into and out of registers, worst +748 ps (`drop_o`), register to register +807 ps (held head to the free flags). The pass-through from `mst_resp_i` to `req_ready_o` misses the slice's 520 ps budget by 35 ps (by 27 ps before the held writes), and in cj_endpoint it ends in the network interface | `make synth SYN_TOP=cj_ep_target SYN_FILES=rtl/endpoint.f` |
| Setup slack across cj_endpoint and cj_regs (cj_syn_counters, 387,781 cells after repair_design) | no negative slack at 2,604 ps | met, worst +241 ps from `estimate_i` into injection staging, cj_regs registers +264 ps or more, no pass-through, measured before the last change to WREADY | `make synth SYN_TOP=cj_syn_counters SYN_FILES=syn/slices.f` |
| Credit conservation, one port with two VCs under the cut-through rule | proof | proved, unbounded (abc pdr), with a planted fault that is caught | `make formal` |
| Bellow ordering (8 slots) | proof | proved, unbounded (abc pdr), with planted faults that are caught | `make formal` |
| Tag uniqueness with response reservation (16-entry tracking table) | proof | no counterexample to depth 12 (abc bmc3), with a planted fault that is caught | `make formal` |
| Mutants (deliberate one-line test bugs) | every mutant killed or proved equivalent, at most two waived | 27 of 30 killed, M014 and M028 proved equivalent, M023 waived with its reason | `make mutants`, `make formal` |
| Line and branch coverage of the RTL | at least 90% each | 100% of 2,236 lines and 100% of 910 branches in `rtl/`, 72 of 74 cover points hit, the other two excluded with their reason (group_level is built without coverage) | `make coverage` |
| Flop bits outside every clock gate that load every cycle | only the structures the specification lists | 20 bits (time base, reset synchronizer), both listed | `make gatecheck` |
| CI (`.ci/run`: lint, test, elab, coverage, mutants, formal, gatecheck) on a clean clone with an empty HOME | within half an hour on 8 cores | 42.5 minutes of wall time and 229 of CPU time, passed (aim missed, see known issues) | `.ci/run` |
| Endpoint ordering models | no error | 4,869,094 and 797,522 states, no error | `make model` |

## Known issues

Each line is a target missed or not measured, a failing test kept in the suite, or a weakness found while
testing or reading the RTL, with its reason.

- Accepted throughput misses its targets in the group: uniform random reaches 66.6% (minimal), 50.8% (UGAL-L) and 50.6% (progressive) against 75%, and group shift under UGAL-L 11.2% against 40%. This follows the wormhole build, whose allocator was tuned five ways, and the cut-through rebuild. UGAL-L and progressive accept less than minimal routing, so their decisions divert too much traffic, which has not been traced. The runs are listed in `dv/expected_fail.txt`.
- group_level quiet fails: in router 3 the congestion estimator loads its broadcast copy and re-evaluation table in the first cycle of the 5,000-cycle idle window, while every clock gate stays closed. The terminal's sleep request rises last, and the estimate of every port, terminals included, follows the sleep levels of two cycles before, so its second stage loads one cycle after the window opens. Either the estimate should ignore terminal and loopback ports or the window should open two cycles after the last sleep request changes, which is a change to the specification and the UGAL reference model that has not been made. The run is listed in `dv/expected_fail.txt`.
- group_level linkreset fails: 8 of 169 timeouts have no lost, cut or discarded packet to account for them, which has not been traced. The run is listed in `dv/expected_fail.txt`.
- group_level twostall fails because in one of its three rounds a target table does not fill while its memory stalls, so the case of two routers with full target tables and responses queued behind requests (design review C3) is covered only by the allocator test. The run is listed in `dv/expected_fail.txt`.
- The group test is built without coverage, because Verilator 5.052 crashes in its coverage writer at the end of every run of the hierarchical build. Coverage therefore leaves out cj_dfr, and two cover points that only group scenarios reach (last credit spent as the sleep request rises, Valiant with three groups) are excluded with that reason.
- Verilator counts line coverage only for statements in always blocks, so continuous assignments count as branches (their ternary arms) or not at all.
- The group node's C++ is dominated by two functions of 4.1 and 3.9 MB (Verilator step of `make test TESTS=group_level`), the settle logic of the receive stages and the router's output-side logic. They were 4.5 and 4.4 MB while the router compared every receive register's head port with each output; the head report is now one-hot and the router ORs it.
- cj_router misses the clock by 79 ps (`make synth SYN_TOP=cj_router SYN_FILES=rtl/router.f`): 150 endpoints in the crossbar's sequence registers fail, on paths from the receive pins through the bank-avoid flag of the bellow and the switch grant. This is the best figure after two rounds of timing work (the RTL before the second round gave -319 ps with 1,343 endpoints failing, and the flow before per-module repair -946 ps). Taking the avoid decision from the receive register would cost a cycle on the progressive hop, which is at the 10-cycle limit.
- cj_dfr has not been timed whole. OpenSTA needed 16.4 GB for the router's 4.9 million repaired cells, and cj_dfr, at about 7.3 million, would need about 23 GB, more than this 24 GB machine has beside other jobs. The joins between router, endpoints and registers are timed in the cj_syn_counters, cj_syn_inject and cj_syn_drain slices, and cj_syn_inject was run before the input port's timing changes.
- The router's module-by-module repair leaves 59 slew violations in the top module of cj_router, and the joined netlist shows 4,432, because a child enters its parent's repair with the drive of a BUFx2. Neither has been traced.
- The switch allocator's path hint assumes that a tail at the front of its input leaves in that cycle. While the bellow holds that tail back (the same input receiving a write to its bank every cycle), another head of the same row picks the locked output every cycle and can wait until the tail leaves or it turns urgent after 15 cycles, instead of taking an idle output. Data and order are unaffected, and no test measures the loss.
- The credit managers mark a VC ready only when a three-flit packet fits, so a one-flit packet near a full pool waits for up to two slots it does not need.
- One VC alone on a global link can hold 3 + 370 flits against a 511-cycle credit loop, about 73% of the link, because of the class cap of three quarters of the pool.
- The AXI port checker sees only ID and code on B, so two write responses of one ID that swap places pass it unless one is a predicted DECERR. The reference models check the rest.
- A VC whose queue has run past the input port's four-flop window shows the head behind its open packet a cycle or more late, which leaves a gap on the link.
- The contract review of the cut-through units came while they were being written. Its findings were checked against the RTL afterwards, and each has a test (design review, C5 to C10).
- make pnr and the idle-power run (gate-level activity, report_power at the typical corner) are not set up.
- The tracking-table proof is bounded to 12 cycles from reset, because abc pdr did not finish it, so a full table and the timeout sweep are covered by simulation alone.
- The product-size unit and router tests (alloc_full, crossbar_full, router_full) run only in `make test-product`, outside CI.
- `make gatecheck` reads the flop models of the RAM wrappers and the latch model of the clock gate, so the macro and cell variants are not checked.
- The register files above 4,096 bits map to tiles of register-file macros in synthesis only, and no test runs that variant of cj_rf_1r1w.
- Verilator clears a flop with an asynchronous reset only on an edge of its reset net, so `group_node` starts the reset synchronizer at 1 and a power-up with the synchronizer at 0 is not simulated.
- A cluster's memory can be reached through its node ID and through terminal 15 of its router, and the group memory model does not treat the two addresses as one line when it checks same-line writes.
- An endpoint's network interface stays clocked while any of its injection credits is outstanding, so flits waiting in the router's terminal input keep that section's gate open.
- A head's age stays exact in a column buffer for 131,072 cycles, after which the 18-bit stamp difference wraps. Only a link that breaks its wake bound can hold a head that long.
- A configuration needs at least 256 tracking-table entries, because a burst with more lines than entries would deadlock. The product has 512.
- The switch allocator's liveness bound (64 cycles) is asserted and measured, not proved.
- Three mutants survive their tests. M014 and M028 are proved equivalent by `make formal`, M014 only at 4 ports and 2 VCs, and M028 holds only at 32 ports. M023 is waived: it is equivalent by reading, and its miter proved it until the reorder buffer gained an R output register, after which k-induction fails on that register with the FIFO's read data undriven in the miter model, not traced. SymbiYosys miters are used instead of eqy or mcy, because eqy fails on a changed reset value.
- CI took 42.5 minutes against its aim of half an hour. The group build takes 809 s of wall time and its longest run (tablefull) 978 s, which grew after the AXI port checker was bound on all 64 AXI ports of the group, and has not been split or shortened.
- cj_regs has 617 lines, of which about 520 are logic, close to the size at which a module is split.
- The cj_endpoint and cj_syn_counters figures of the timing table predate the set-aside FIFO and the held target writes, and cj_endpoint has not been synthesized whole since. The request side was synthesized alone. Its two searches of 512 signatures and the FIFO made it 155,520 cells after repair, about half the size of the whole endpoint before.
- How often a write is set aside for a fold collision alone is not measured. The 0.78% in the specification is computed for uniformly distributed lines.
- endpoint_level throughput with `+absolute` fails. The 0.8 lines per cycle per master asked for with the set-aside writes is more than one terminal link carries for half reads and half writes of whole lines (0.25 per master when every endpoint also serves as a target, 0.5 when its links carry nothing else). The plain run checks 0.8 of the bound instead. The run is listed in `dv/expected_fail.txt`.
- The age check of a released write in endpoint_level heldtimeout was not seen to fail, and no endpoint_level run fills the held store at the target.
