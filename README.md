# Cluj-DFR

Cluj-DFR is a 32-port dragonfly router subsystem for an HPC accelerator node, written in SystemVerilog. One
384 MHz clock drives a router with 256-bit flits and six virtual channels per port, eight AXI endpoint engines
that restore AXI order through 512-entry tracking tables, and a management loopback port.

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
        | buffers, credit managers, output ports                                              |
        +--------------------+----------------------------------------------+-----------------+
                             | ports 8..30 (local and global links)         | port 31 loopback
                             v                                              +--> back to port 31
```

## What works

The router, the endpoints, the register block, the loopback and the top level are written in full at the
product size, with minimal, Valiant, UGAL-L and progressive routing and clock gates in every router region and
endpoint section. Each unit below has passed its own tests in `make test`. The four-node group test builds and
runs at the product size, but only part of its scenarios pass so far (see the known issues).

| Unit | Modules | Tests |
|---|---|---|
| Common cells | cj_pkg, cj_sram_sp, cj_rf_1r1w, cj_clock_gate, cj_reset_sync, cj_fifo, cj_skid, cj_rr_arb, cj_age_arb, cj_epoch_count | common_fifo, common_skid, common_arb, common_mem |
| Input port | cj_input_port, cj_input_receive, cj_input_list, cj_slot_pool, cj_bellow_mem, cj_route_compute | input_port, bellow_mem, router_level |
| Allocators | cj_vc_alloc, cj_switch_alloc, cj_sa_input_pick | alloc, alloc_full |
| Crossbar and outputs | cj_crossbar, cj_xbar_output, cj_column_buffer, cj_credit_mgr, cj_link_guard, cj_output_port, cj_power_mgr, cj_router | crossbar, crossbar_full, credit_mgr, router_smoke, router_level, router_full |
| Adaptive routing | cj_ugal, cj_progressive, cj_ep_route | ugal, ep_route, router_level |
| Endpoint | cj_endpoint, cj_ep_initiator, cj_ep_request, cj_ep_split, cj_ep_track, cj_ep_check, cj_ep_lines, cj_ep_reorder, cj_ep_ring, cj_ep_target, cj_ep_netif, cj_ep_inject, cj_ep_eject | track_reorder, ep_target_netif, netif_age, endpoint_level, endpoint_power |
| Top | cj_dfr, cj_regs, cj_regs_counters, cj_event_counter, cj_loopback | regs, loopback, group_level |

The specification is `doc/interface.rst`, the design is explained in `doc/microarchitecture.rst`, the review
findings and their tests are in `doc/design_review.rst`, and the test plan is `doc/test_plan.rst`. Software sees
the block through `sw/cj_dfr_regs.h`.

## Build and test

The tools are Verilator 5.052, slang, Yosys with read_slang, GNU make and ccache. The test command is

```
make lint test elab mutants formal
```

which `.ci/run` calls as `make -k -j$(nproc) lint test elab mutants formal`, after installing the distribution packages
it needs. `make lint` runs `verilator --lint-only -Wall` and slang on every build listed in `rtl/builds.txt`,
`make test` builds and runs every self-checking test under `dv/` from random initial state with assertions on,
`make elab` elaborates the builds in Yosys and fails on latches other than the clock-gate latch, logic loops and
bad drivers, and `make mutants` runs the deliberate test bugs of `dv/mutants.tsv` against their tests.
`make model` runs the Murphi models of the endpoint ordering protocol with rumur, outside CI.
`make formal` proves with SymbiYosys that the mutants that pass their tests (M014, M023 and M028) cannot be
told from the original design, as described in the test plan, section "Mutant equivalence proofs".

A test is a folder under `dv/` with a `test.f` file list and a `run.args` file that holds the plusargs of one
run per line (a test without `run.args` runs once with none). `make test TESTS="<folder> ..."` runs selected
tests. Tests whose `test.f` files are equal share one build, so a new scenario for an existing testbench costs no
extra compile, whether it is a line in `run.args` or a new folder with a copy of `test.f`. Every run is a job of
its own, so the runs of one test spread over the free cores once their build is done. Builds with the largest
file lists start first, because they take longest, and their runs are queued ahead of the others. The group
test's build therefore starts at once and its runs take the first free slots when it is done.

Every check script hands its work to make as a list of jobs. `JOBS` sets the number of job slots (the core count
by default). Under `make -j` the scripts take their slots from make instead, so in `.ci/run` the four targets
share the cores, and the long lint and elaboration of `cj_dfr` overlap with the test builds. Verilator's C++
compile runs in the same slots, so `BUILD_JOBS` is no longer used.

Tests compile their C++ at -O0, which cuts the build of the 512-flit ports from about twenty minutes to one.
The compiles go through ccache, with the cache in `$(BUILD)/ccache`, so a clean clone with an empty `HOME`
works. Verilator writes the model in files of about 4,000 statements (`--output-split`), so a mutant recompiles
only the few files its line changes and takes the rest from the cache. Three unit and router tests build at the product size,
which took 10 to 40 minutes to compile with optimized C++, so they are listed in `dv/product_tests.txt` and run
by `make test-product` instead of `make test`. The group test is at the product size too, but it builds the
node once as a Verilator hierarchical block (`dv/top/group_node.sv`, `dv/top/group_level/group.vlt`) and links
it four times. Its build took 4.4 to 7.4 minutes on this 8-core machine beside other jobs, so it runs in
`make test`.

A `test.f` can pass make variables to its own C++ compile with Verilator's `-MAKEFLAGS` option, which the
scripts hand to the model's make. The group test sets `-MAKEFLAGS OPT_FAST=-O1`, so the per-cycle code of the
model is compiled at -O1 and the rest stays at -O0, because its 26 runs cost far more CPU time than its build.
On router_level, built by hand with the same setting, the runs were four to six times faster (0.30 s of CPU
time instead of 1.65 s for the longest) and the cold build took 645 s of CPU time instead of about 450 s. The
group test itself has not yet been timed at -O1.

Each mutant is applied to a copy of the tree of its own, built and run with the lines of `run.args`. Once one of
its runs has failed, the runs not yet started are skipped. Runs listed in `dv/expected_fail.txt` fail on the unchanged tree, so a mutant skips them, and
the baseline of a test ignores them. Only a failing run kills a mutant, and the testbench's cycle watchdog counts as a failing run. A build error or the 1,200 s
wall-clock limit of a run is reported as `no-build` or `timeout` and fails `make mutants`, as an unlisted
survivor does. A mutant counts only if its test passed on the unchanged tree, and is reported as
`baseline-fail` otherwise. When `test` and `mutants` are goals of one make, as in `.ci/run`, the mutants run
inside make test's scheduler. Each one waits for make test's build of its configuration, so the compiler cache
holds the unchanged objects, and make test's own results of that test are the baseline. Nothing is then built
or run twice, and make test prints the mutant results after its own. `make mutants` alone first runs each test
on an unchanged copy of the tree, and so does a combined make for a mutant test that `TESTS` leaves out.

The model headers are included as text instead of through gcc's precompiled header, because gcc writes a
different precompiled header on every build and ccache would then miss on every file that uses it. On the
crossbar test this made a mutant rebuild take 29 s of CPU time instead of 229 s, at the price of about 70%
more CPU time for the first build of a configuration.

Every build, run, lint and elaboration job writes its wall and CPU time beside its log, and
`scripts/cpu_times.sh build` sums them per target and lists the largest items. When several checkouts share a
machine, `BUILD_LOCK=<file>` (for example `make test BUILD_LOCK=/tmp/group.lock`) makes every hierarchical build
wait on that file with flock, so that only one group test builds at a time.

`make synth` maps cj_dfr to the ASAP7 cells and memory macros of the OpenROAD flow's platform with Yosys and
times the hierarchical netlist with OpenSTA at the slow corner against the 2,604 ps clock. It runs outside CI.
`SYN_TOP` and `SYN_FILES` select another top and file list, for example
`make synth SYN_TOP=cj_router SYN_FILES=rtl/router.f`. The flow, its memory mapping and its timing budget are
described in the microarchitecture document, section "Synthesis and timing".

The whole cj_dfr has not finished one synthesis run on this machine, so we time the router and one endpoint
separately, both at the product size (`cj_pkg::DefaultCfg`), and the units on the likely long paths alone. A
unit timed alone gives every other port 40% of the cycle outside it, so a path that passes from one unit to
the next is judged against that budget and not against the real logic on the far side. The figures below
say which paths are of that kind.

## Measured results

| Figure | Requirement | Measured | Make target |
|---|---|---|---|
| Zero-load hop, receive pins to transmit pins | at most 10 cycles | 7 cycles after the receive cycle for all 15 hop types (8 cycles counting the receive cycle as cycle 1) | `make test TESTS=router_level` (latency scenario, 8-port build) |
| Zero-load hop with a progressive re-evaluation | at most 10 cycles | 8 cycles after the receive cycle (9 counting it), diverted or not | `make test TESTS=router_level` (progressive scenario, 8-port build) |
| Re-evaluated head kept on its sleeping port | wake latency + 6 | 13 cycles at a wake latency of 10, 26 at 30 | `make test TESTS=router_level` (progressive scenario) |
| Flit for a sleeping port | wake latency + 6 | wake latency + 3 worst case at every wake latency run: 11, 23, 33, 67 and 203 cycles at 8, 20, 30, 64 and 200 | `make test TESTS=router_level` (wake and expiry scenarios) |
| Zero-load hop at a transit router of the group, receive pins to transmit pins | at most 10 cycles | 8 cycles | `make test TESTS=group_level` (remote scenario, product-size nodes) |
| Accepted throughput, uniform random, minimal routing | at least 75% | 39.3% (missed), with the remote groups' requests at eight times the uniform rate, not measured since the correction | `make test TESTS=group_level` (uniform +mode=0) |
| Accepted throughput, uniform random, Valiant | at least 75% | 26.1% (missed), as above | `make test TESTS=group_level` (uniform +mode=1) |
| Accepted throughput, uniform random, UGAL-L | at least 75% | 40.0% (missed), as above | `make test TESTS=group_level` (uniform +mode=2) |
| Accepted throughput, uniform random, progressive | at least 75% | 41.0% (missed), as above | `make test TESTS=group_level` (uniform +mode=3) |
| Accepted throughput of one router, uniform random at full rate on all eight ports, all six VCs | at least 75% (the group's target) | 71.3% (missed) | `make test TESTS=router_level` (throughput scenario, 8-port build) |
| Accepted throughput of one router, as above with one VC per class | at least 75% (the group's target) | 56.1% (missed) | `make test TESTS=router_level` (throughput scenario with +vcs=09) |
| Zero-load hop with a progressive re-evaluation in the group | at most 10 cycles | 9 cycles | `make test TESTS=group_level` (zeroload) |
| Accepted throughput, group shift, UGAL-L | at least 40% | 2.4% (missed), with the earlier offered transit rate of the remote groups, not rerun since | `make test TESTS=group_level` (shift +mode=2) |
| Accepted throughput, group shift, minimal routing | bounded to 12.5% | 8.3% | `make test TESTS=group_level` (shift +mode=0) |
| Bellow read rate, same bank every cycle | one read per cycle | 1.000 per cycle | `make test TESTS=bellow_mem` |
| Bellow read rate, one VC streaming beside 440 blocked flits | one read per cycle | 0.999 to 1.000 per cycle | `make test TESTS=bellow_mem` |
| Setup slack at the slow corner, cj_router of main, unbuffered mapping (3,734,460 cells, 708,756 µm²) | no negative slack at 2,604 ps | WNS -7,791 ps, TNS -930,784,960 ps, see the known issues | `make synth SYN_TOP=cj_router SYN_FILES=rtl/router.f` on main, timed again alone because the first OpenSTA run ran out of memory |
| Setup slack at the slow corner, cj_endpoint (250,706 cells, 60,724 µm²) | no negative slack at 2,604 ps | met, worst slack +27 ps on the path from `slv_req_i` through the request split to `slv_resp_o`, which passes the unit in the 20% of the cycle left by both port budgets. Before the event outputs were registered, WNS was -207 ps (DECERR, TIMEOUT and LATE) | `make synth SYN_TOP=cj_endpoint SYN_FILES=rtl/endpoint.f` |
| Setup slack, cj_vc_alloc alone (103,859 cells, 11,496 µm²) | no negative slack at 2,604 ps | worst register to register -201 ps (-587 ps before the one-hot acquire). WNS -1,188 ps, TNS -319,252 ps, led by offer registers to `va_grant_o` | `make synth SYN_TOP=cj_vc_alloc SYN_FILES=rtl/router.f` |
| Setup slack, cj_switch_alloc alone (143,669 cells, 14,977 µm²) | no negative slack at 2,604 ps | WNS -1,218 ps (-1,706 ps before the row key compare), TNS -1,808,584 ps, all on paths from `can_send_i` through the row grant to `draw_o`, `release_o` and `sa_grant_o` | `make synth SYN_TOP=cj_switch_alloc SYN_FILES=rtl/router.f` |
| Setup slack, cj_sa_input_pick alone (3,005 cells, 299 µm²) | no negative slack at 2,604 ps | WNS -207 ps, TNS -2,429 ps, all from `cand_i` to the pick registers | `make synth SYN_TOP=cj_sa_input_pick SYN_FILES=rtl/router.f` |
| Setup slack, cj_xbar_output alone (81,814 cells, 12,642 µm²) | no negative slack at 2,604 ps | met, worst slack +261 ps. The column drain leaves its buffers at 771 ps | `make synth SYN_TOP=cj_xbar_output SYN_FILES=rtl/router.f` |
| Setup slack, cj_route_compute alone (6,301 cells, 620 µm²) | no negative slack at 2,604 ps | met, worst slack +549 ps | `make synth SYN_TOP=cj_route_compute SYN_FILES=rtl/router.f` |
| Mutants (deliberate one-line test bugs) | every mutant killed | 27 of 30 killed, 3 survivors listed below | `make mutants` |
| Surviving mutants proved equivalent | a new test or an equivalence proof for each survivor | M014, M023 and M028 proved (M014 at 4 ports and 2 VCs, M023 at 16 tracking entries), 5.5 minutes with the three counterexample checks | `make formal` |
| Endpoint ordering models | no error | 4,869,094 states (messages) and 797,522 states (pipeline), no error | `make model` |

## Known issues

Each line is a feature not built yet, a target not measured or missed, a failing test kept in the suite, or a
weakness found while testing.

- The four-node group test (group_level) builds one group of four product-size cj_dfr nodes and runs in
  `make test`. Its local, loopback, hot, apb, enable, errors, reset and interleave scenarios pass, with the
  reference model deciding every AXI response, so DR3 (group reset under traffic with 200-cycle cables and
  link flush, then an APB, AXI and link access in the first cycle after reset), DR7, DR8, the ENABLE race and
  the timeout, late-response, lifetime and route-drop counters are checked at the top. The runs listed in
  `dv/expected_fail.txt` fail for the reasons in the next lines.
- `group_level +scenario=remote`, `overwrite`, `quiet`, `progressive`, `lastcredit`, `light`, `wake` and
  `cancel` failed on the WAKES check, alone or beside the reasons given below, because the register block
  counted a fall of sleep request only when the acknowledge had been high in the cycle before. The register
  block now follows the cycle rule of the specification (Event counters) and the regs test checks its corner
  cases. The group test's link models are being brought to the same rule separately, and these runs have
  not been repeated since.
- `group_level +scenario=wake` also reads FLITS_IN of several ports below the reference (for example 115
  against 126 on terminal port 0 of router 0), which has not been traced. Its wake-bound measurement passes
  the testbench's own check, but it reports a worst head at wake latency + 7 cycles with a wake latency of 4
  and a one-cycle cable, against wake latency + 4 and + 5 at latencies 16, 40 and 100. The testbench counts
  from another reference point than router_level, and the two have not been reconciled with the requirement
  of wake latency + 6.
- A cluster's own memory can be addressed through its node ID and through terminal 15 of its router. The
  group memory model checks that no write reaches a memory line with an older write outstanding by the whole
  48-bit address, so it does not see two writes to one line outstanding together when they came through the
  two addresses. The specification holds a write at the target only behind an older write to "the same
  line" and does not say whether the two addresses are one line there. This alias also made
  `group_level +scenario=interleave` fail, the only scenario that mixes loopback and local traffic. The
  group reference matched a new write to outstanding reads by the whole line address, so a read through
  terminal 15 never took the data of a write through the node ID (ID 65 of master 4 read 0x05, written by ID
  50 of master 3 while the read was outstanding, where only 0x21 was allowed). The reference now matches
  them by memory line and lets writes of one ID through the two addresses race, and the run passes.
- The group quiet check (`group_level +scenario=quiet`) cannot run in the hierarchical build. Its probes are
  bound inside the node, which Verilator compiles as a separate model, so they never reach the testbench's
  package and the check fails with "no probe is bound". router_level's quiet scenario, with the same probes,
  passes for one router, and endpoint_power checks the endpoints.
- The latest group testbench changes have not been built or run at the product size: sleep counting at the
  node's pins, the quiet check through `group_node` ports, the reference fix for transit packets, zero sleep
  counts on terminal and loopback ports and the BELLOW_CONFLICTS bound. The pass and fail lists of the group
  test in these notes come from the runs before them.
- The WAKES counter reads one or two less than the link models count in the group test, which fails
  `group_level +scenario=remote`, `overwrite`, `quiet`, `progressive`, `lastcredit`, `light`, `wake` and
  `cancel` on that check alone or beside the reasons given below. The specification (Event counters) now
  counts a wake in cycle c when the sleep request is high in cycle c - 1 and low in cycle c while the
  acknowledge is high in cycle c, and the testbench counts exactly that from the levels on the node's pins.
  The register block counts a fall only when the acknowledge was already high in the cycle before, so it
  misses a wake whose acknowledge rises as the request falls. The WAKES error message gives the number of such
  wakes. These runs keep failing until the register block follows the specification.
- `group_level +scenario=wake` read FLITS_IN of terminal ports below the reference (for example 115 against
  126 on terminal port 0 of router 0). This was a testbench error. The reference expected a response for every
  request that reached a global port, including transit packets between two remote groups, and walked it from
  the terminal of our group that has the same router and terminal number as the packet's destination. It now
  expects a response only for requests to our own clusters. The corrected wake and cancel runs have not been
  run yet. The wake run measures as the specification (Latency and wake) does, with the head on the receive
  pins in cycle 1, and reports the cycle in which it is on the transmit pins. Its last figures, cycle wake
  latency + 7 at a latency of 4 and + 4 or + 5 at latencies 16, 40 and 100, are therefore 6, 3 and 4 cycles
  after the receive cycle. router_level's figure of wake latency + 3 counts cycles after the receive cycle, so
  the two agree at the longer latencies. The extra cycles at a latency of 4 have not been traced.
- The group quiet check (`group_level +scenario=quiet`) could not run in the hierarchical build, because its
  probes bind inside the node, which Verilator compiles as a separate model with its own copy of the probe
  package. `group_node` now takes the quiet window as an input and brings out its probe counts and the enable
  samples it saw high, but the new check has not been run yet, so the run stays listed.
- In the hierarchical build the nodes show an asynchronous reset assertion only from the next clock edge, so
  the group test leaves the first edge of each reset unchecked. `group_level +scenario=local +bursts=20
  +assert_in_reset`, which keeps the node assertions on from time zero, fails on assertions that see the
  random state of that first edge and is listed in `dv/expected_fail.txt`.
- The uniform-traffic figures of the group test (39.3% minimal, 26.1% Valiant, 40.0% UGAL-L, 41.0%
  progressive, against 75%) were measured while every remote group sent requests to our clusters at 64λ/9
  lines per cycle, which is the rate of all eight remote groups together. The test plan's own offered load of
  4λ per terminal needs 8λ/9 from each, so the remote groups offered about eight times too much (capped at one
  request per cycle each). In the minimal run each remote group then held about 2,100 flits that waited for
  credits on its global link into our group (stalled in 98% of cycles), the link ports of our routers carried
  only 0.35 to 0.45 flits per cycle, and our clusters got 0.01 flits per terminal per cycle of responses
  against 0.38 of requests arriving at their memories. The generator now sends 8λ/9 per remote group. The
  group test has not been run since the correction, because no group build could be made in time, so the
  four `uniform` runs stay in `dv/expected_fail.txt` until they are measured.
- One router alone saturates below the throughput target, and the limit is head-of-line blocking in the
  per-VC input queues. router_level's throughput scenario (all eight ports at full rate, outputs drawn evenly,
  links that never hold back) accepts 0.713 flits per port per cycle when packets use all six VCs and 0.561
  when they use one VC per class (`+vcs=09`). Run by hand with a single VC (`+vcs=01`) it accepts 0.401, and
  probes in a trial build of that run show each output VC held in only 16% to 19% of cycles while 0.8 heads on
  average wait at the front of an input for it. The outputs idle behind heads for other outputs, as in any
  FIFO-queued switch, and every packet also pays the cycle between its predecessor's tail grant and its own VC
  allocation. Under minimal routing the group puts each class on one or two VCs per link, close to the
  `+vcs=09` case. Group shift under minimal routing fits the same picture: the one global link toward group
  g + 1 carries 0.67 flits per cycle in each direction, which gives the measured 8.3% instead of the 12.5%
  bound. Trial builds that offered an ungranted or held head again, granted per output VC instead of per
  output, steered the switch pick away from the output that refused it, passed the VC grant straight into the
  switch pick, or added a second switch pick per input measured 0.704 to 0.734 with all VCs. The second offer,
  the direct VC grant and the second switch pick measured 0.562 to 0.574 with one VC per class. Changes to the
  allocators alone therefore do not remove the limit, and none of them is in the RTL. Both throughput runs of router_level are listed in `dv/expected_fail.txt`.
- Group shift under UGAL-L reaches 2.4% against 40%, below the 8.3% of minimal routing, which points at the
  decision or at the remote groups' transit. The `shift +mode=2` run is listed in `dv/expected_fail.txt`.
- The remote groups of the group test return a credit in only 80% of cycles, so each global link into a remote
  group carries at most 0.8 flits per cycle. Uniform traffic at full load needs about 0.89 there, which bounds
  the accepted throughput near 0.9 before anything in the group limits it.
- The accepted-throughput targets are missed. In the group test uniform random traffic reaches 39.3%
  (minimal), 26.1% (Valiant), 40.0% (UGAL-L) and 41.0% (progressive) against 75%, and group shift under UGAL-L
  reached 2.4% against 40% (next line). These are first measurements. Whether the uniform limit lies in the
  router, in the endpoints' injection or in the behavioral remote groups has not been analysed. The `uniform`
  and `shift +mode=2` runs are listed in `dv/expected_fail.txt`.
- Group shift under UGAL-L (`group_level +scenario=shift +mode=2`) measured 2.4%, below the 8.3% of minimal
  routing, because the remote groups added Valiant transit through our group at a rate taken from the
  offered load. That is about two flits a cycle on each of their links toward us, twice what a link drains,
  and a remote group sends from one queue. In a run of that test with the queues logged, each remote group
  held 2,774 flits toward us on average over the measured window, our global links were 85% busy, and our
  responses waited behind the transit. The remote groups now send through us one packet for each packet of
  ours that crosses a remote intermediate, as they would if every group carried our traffic. The run has not
  been repeated since, so no figure exists for it yet. By our count the 40% target cannot be reached in this
  test whatever the routing. Only response flits are counted, each of them costs a request flit out of the
  group, the link toward group g + 1 drains 0.8 flits a cycle at the remote groups' credit rate, and every
  detour brings one transit packet that leaves the group again. The best split between minimal and detour
  paths then gives about 31%. The requirement's figure fits one-way traffic, where Valiant routing is
  bounded to 50%. A second limit was seen with the old transit model at `+spread=20`. The remote queues
  stayed near 13 flits and the global links half busy, yet accepted throughput was 4.9% with about 20 bursts
  in flight per cluster, so requests wait inside the group, most likely at the source routers' terminal
  inputs. That has not been traced.
- Uniform random traffic under Valiant routing crosses two global links per packet, which in this group (two
  terminals and two global links per router) limits accepted throughput to about 50%. `uniform +mode=1` is
  therefore expected to miss the 75% target. This follows from the topology and has not been measured.
- In the group test the remote groups send a fixed share of their own traffic through random intermediates
  (`+spread`) instead of deciding by UGAL on their own link state, and the throughput counts the tested
  group's terminals only. The `light` run compares two phases that draw different random traffic, so it asks
  for a quarter fewer wakes with the high penalty rather than for any reduction. It measured 512 wakes with
  SLEEP_PENALTY 1023 against 554 with 0, so light UGAL-L traffic does not yet consolidate onto awake links as
  the requirements ask.
- The group test checks BELLOW_CONFLICTS only against the flits written into the input buffers, because it
  has no transaction-level reference. In its adaptive runs the per-port flit counts are left out of the final
  counter check, because the reference follows minimal routes.
  group's terminals only.
- Light UGAL-L traffic (`group_level +scenario=light`) woke 512 links with SLEEP_PENALTY 1023 against 554
  with 0, when the two phases drew different random traffic and the test asked for a quarter fewer wakes.
  That figure has no basis in the requirements or the specification. The phases now replay one schedule of
  bursts (same masters, targets and directions) and the test asks only for fewer wakes with the high
  penalty. The changed run has not been measured yet, and it still fails on the WAKES counter (above). The
  penalty can only steer requests, and only when exactly one of the two candidates is awake. Each decision
  weighs one randomly drawn detour port, most ports sleep under light load, and with both candidates asleep
  the packet goes minimally. Responses are routed by the remote group models and see no penalty. A large saving is therefore not expected from the specified decision.
- The group test does not check BELLOW_CONFLICTS, which has no transaction-level reference, nor the sleep
  counters of the ports inside the node while IDLE_TIME is not 0. In its adaptive runs the per-port flit counts
  are left out of the final counter check, because the reference follows minimal routes.
- No timing figure for cj_dfr exists yet. `make synth` runs end to end on single units (cj_credit_mgr alone
  gives 1,100 cells), but the first full cj_dfr run had not finished after 1.5 hours on a heavily loaded
  machine, so no path has been fixed. The likely long paths are the column drain (sequence match, 8:1 mux,
  link guard and the age add), the 32-input VC output pick into the switch grant and the credit draw, route
  computation's table chain, the progressive decision in the receive-register cycle, the endpoint's response
  head check and the target's memory-ready path into the ejection read.
- The 512-word register files map to tiles of fakeregfile_128x64 in synthesis only, and no test has run that
  variant of cj_rf_1r1w.
- make pnr, coverage, the idle-power run (gate-level activity, report_power at the typical corner) and the
  formal proofs that the requirements ask for (credit conservation on one port with two VCs, the bellow's
  ordering, tag uniqueness with response reservation) are not set up. `make formal` holds only the mutant
  proofs.
- cj_dfr has not been synthesized as a whole, and the router of this branch has no timing figure. Its
  mapping with the flow of this branch did not finish within the session on the loaded machine. The only
  router figure is from main's netlist, mapped before abc was given a driver and load, so it was not buffered.
  Its worst paths are single gates driving a few hundred loads, a 6.7 ns INVx1 in the slot-pool store of the
  deep input ports (-7,791 ps) and a 3.4 ns NOR2x1 in a column buffer's FIFO in front of the output port
  (-7,001 ps), so it says little about the logic depth. OpenSTA needed more than 12 GB for that netlist.
- The router's allocation stage still fails when its units are timed alone. In cj_vc_alloc the output pick
  misses by 201 ps from the offer registers, and its grant reaches `va_grant_o` 1,188 ps late against the
  unit budget, on its way into the switch grant. In cj_switch_alloc the path from `can_send_i` through the
  row grant to the credit draw misses by 1,218 ps against the 520 ps that a pass-through path gets alone.
  Two changes were tried on the VC path. Finding the largest age key from one-hot codes made it worse
  (-634 ps against -537 ps, at twice the area) and was taken back. Selecting the acquired output VC from the
  one-hot grant took the worst register-to-register slack from -587 ps to -201 ps. On the switch path the draws
  now come from the final row grants without the OR over all outputs (not timed before and after on the same
  flow), and comparing the row members' keys once per row took the worst slack from -1,706 ps to -1,218 ps.
  What is left needs a pipeline change to the allocation stages, for example a registered credit draw, which
  has not been made.
- abc maps each module on its own, so a register that fans out into many child instances is not buffered
  across the boundary. In the cj_vc_alloc run with the one-hot arbiters one rank register drove all 32 output
  arbiters through a single INVx1 (880 ps). The figures include such delays, which a flow with buffer repair
  would remove.
- The endpoint's event outputs now leave cj_endpoint from flops, so the counters in cj_regs_counters count
  each event one cycle after it happens. The path from these flops to the counter enables has not been
  timed, because cj_dfr has no timing figure yet.
- The column drain through the link guard and the age add, and the progressive decision in the receive
  cycle, have not been timed across their units. Alone, the column drain leaves cj_xbar_output at 771 ps and
  route computation meets with +549 ps. The endpoint run found no failing path in the response head check or
  in the target's memory-ready path into the ejection read.
- The register files above 4,096 bits map to tiles of fakeregfile_128x64 or fakeregfile_64x64 in synthesis
  only, and no test has run that variant of cj_rf_1r1w.
- make pnr, formal (SymbiYosys), coverage and the idle-power run (gate-level activity, report_power at the
  typical corner) are not set up.
- Ages are kept as differences of 16-bit time stamps (the router's output port and the endpoint's network
  interface), so a wait of more than 65,535 cycles in one router or one endpoint queue is undercharged and an
  expired request can still execute. A saturating scheme needs per-VC counts of buffered heads by stamp epoch,
  carried into the column buffers, and is not built.
- The quiet checks watch only the enables of the clock-gate, SRAM and register-file wrappers. Registers
  outside every gate in the router and at the top level were checked by reading the RTL, not by a test,
  except PREADY, the interrupt registers and the write strobe of cj_regs, whose load enables the regs test
  watches in an idle window.
- An endpoint's network interface stays clocked while any of its injection credits is outstanding, so flits
  that wait in the router's terminal input port (for a waking output, say) keep that section's gate open.
- cj_input_port (about 710 lines) and cj_ep_netif (about 790) are over the team's 600-line guide for one
  module. cj_ep_track is at 600 lines, and cj_regs has 615, of which about 520 are logic without comments
  and assertions.
- cj_ep_track (about 740 lines) and cj_ep_netif (about 790) are over the team's 600-line guide for one
- cj_input_port (about 710 lines) and cj_ep_track (about 740) are over the team's 600-line guide for one
- A head's age stays exact in a column buffer for up to 131,072 cycles, after which the 18-bit stamp
  difference wraps. Only a link that holds its sleep acknowledge that long past its wake bound can keep a head
  there so long, which breaks the link contract. No test holds a link asleep past its wake bound.
- In cj_regs the PREADY and interrupt registers load every cycle, although their values change only on an
  event, which the interface specification (Idle power) does not allow. The quiet checks watch only the
  enables of the clock-gate, SRAM and register-file wrappers, so they cannot see them. Registers outside every
  gate in the router and at the top level were checked by reading the RTL, not by a test.
- An endpoint's network interface stays clocked while any of its injection credits is outstanding, so flits
  that wait in the router's terminal input port (for a waking output, say) keep that section's gate open.
- cj_input_port (about 730 lines) and cj_ep_track (about 740) are over the team's 600-line guide for one
  module, and cj_regs sits just under it at 599.
- A configuration needs at least 256 tracking-table entries, because a burst with more lines than entries
  would deadlock. The product has 512.
- The switch allocator's liveness bound (64 cycles) is asserted and measured (worst seen 20), not proved.
- No test sends a flit that breaks the upstream credit rule, so the input port's credit-rule assertion has
  never been seen to fire.
- The input port unit test sends heads without the progressive mark, because its model does not follow the
  hold register of a re-evaluated head. Re-evaluation is checked in router_level's progressive scenarios.
- The product-size tests (alloc_full, crossbar_full, router_full) run only in `make test-product`, outside CI.
- Three of the 30 mutants (M014, M023 and M028) survive their tests and are listed in
  `dv/mutant_survivors.txt`, which keeps `make mutants` from failing on them. `make formal` proves all three
  equivalent to the original design, but M014 only on a 4-port, 2-VC switch allocator and M023 only on an
  initiator with 16 tracking entries whose RAM wrappers return free read data. The test plan argues why both
  carry to the product size, which was not run (a product-size M014 proof had not finished after 7 minutes).
  M028 holds only at 32 ports, so the mutant would be visible in a configuration of cj_regs with fewer ports.
  The requirements name eqy or mcy for these proofs. We use SymbiYosys miters instead, because eqy proves each
  partition from any matched state, which a changed reset value fails, and on the 8-port switch allocator it
  was still working through thousands of partitions after 10 minutes. `.ci/run` runs `make formal`.
- Three of the 30 mutants survive their tests and are listed in `dv/mutant_survivors.txt`, which keeps
  `make mutants` from failing on them. M014, M023 and M028 change a reset value or a bound that no reachable
  input reaches and are probably equivalent, but none has been proved so. M014 and M023 change a reset value
  that reaches a module output (pick_spec_o, next_write_word_o) which the user reads only with its valid flag,
  so a proof must cover the user too. An eqy run of M028 on cj_regs did not get through its partition step in
  15 minutes.
- M007 and M013 moved to new lines of cj_input_port when its receive stage became cj_input_receive, and
  M007 now names the receive valid `rx_valid`. Neither has been run again since.
- `.ci/run` took 35 minutes of wall time (187 minutes of CPU time) on this 8-core machine from a clean clone
  with an empty HOME, with another group-test build sharing the machine for its first half. That misses the
  ten-minute aim. Two later clean runs, before and after the mutants moved into make test and the group test
  moved to -O1, ran at a load of about 30 on the shared machine, and in both the group test's build was ended
  from outside the run, so neither timed the group test. Without it, both took 118 minutes of CPU time by
  `scripts/cpu_times.sh`. Before the change that was lint 3.5, elab 7.6 (4.3 for cj_dfr and 3.2 for cj_router),
  test builds 30, test runs 7 and mutants 70, of which 20 were their separate baseline. After it the test builds
  took 52 and the mutants 48, because ccache had already let make test reuse most of the baseline's builds, so
  that change saves wall time and duplicate runs but no CPU time to speak of. Three router_level mutants (M008,
  M013 and M016) took 36 minutes of CPU time in the first run, because most of their runs go on to the
  testbench's 200,000-cycle watchdog at -O0. The group test's build and 26 runs make up the rest of the 187
  minutes, so at -O0 they cost roughly 70 minutes, and they have not been timed at -O1.
