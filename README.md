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
runs at the product size, and 21 of its 26 scenarios pass (see the known issues).

| Unit | Modules | Tests |
|---|---|---|
| Common cells | cj_pkg, cj_sram_sp, cj_rf_1r1w, cj_clock_gate, cj_reset_sync, cj_fifo, cj_skid, cj_rr_arb, cj_age_arb, cj_epoch_count | common_fifo, common_skid, common_arb, common_mem |
| Input port | cj_input_port, cj_input_receive, cj_input_list, cj_slot_pool, cj_bellow_mem, cj_route_compute | input_port, bellow_mem, router_level |
| Allocators | cj_vc_alloc, cj_switch_alloc, cj_sa_input_pick | alloc, alloc_full |
| Crossbar and outputs | cj_crossbar, cj_xbar_output, cj_column_buffer, cj_credit_mgr, cj_link_guard, cj_output_port, cj_power_mgr, cj_router | crossbar, crossbar_full, credit_mgr, link_guard, router_smoke, router_level, router_full |
| Adaptive routing | cj_ugal, cj_progressive, cj_ep_route | ugal, ep_route, router_level |
| Endpoint | cj_endpoint, cj_ep_initiator, cj_ep_request, cj_ep_split, cj_ep_track, cj_ep_check, cj_ep_lines, cj_ep_reorder, cj_ep_ring, cj_ep_target, cj_ep_netif, cj_ep_inject, cj_ep_eject | track_reorder, ep_target_netif, netif_age, endpoint_level, endpoint_power |
| Top | cj_dfr, cj_regs, cj_regs_counters, cj_event_counter, cj_loopback | regs, loopback, group_level |

The specification is `doc/interface.rst`, the design is explained in `doc/microarchitecture.rst`, the review
findings and their tests are in `doc/design_review.rst`, and the test plan is `doc/test_plan.rst`. Software sees
the block through `sw/cj_dfr_regs.h`.

## Build and test

The tools are Verilator 5.052, slang, Yosys with read_slang, GNU make and ccache. The test command is

```
make lint test elab mutants formal gatecheck
```

which `.ci/run` calls as `make -k -j$(nproc) lint test elab mutants formal gatecheck`, after installing the distribution packages
it needs. `make lint` runs `verilator --lint-only -Wall` and slang on every build listed in `rtl/builds.txt`,
`make test` builds and runs every self-checking test under `dv/` from random initial state with assertions on,
`make elab` elaborates the builds in Yosys and fails on latches other than the clock-gate latch, logic loops and
bad drivers, and `make mutants` runs the deliberate test bugs of `dv/mutants.tsv` against their tests.
`make model` runs the Murphi models of the endpoint ordering protocol with rumur, outside CI.
`make gatecheck` elaborates cj_dfr in Yosys, follows the clock of every flop to a clock gate
or to `clk_i`, and fails on a flop on `clk_i` without a load enable that is not one of the structures the
specification lets stay clocked. It starts from the netlist that `make elab` keeps when that is up to date
(1.8 CPU minutes instead of 4.6 to 5.6), as the test plan describes in section "Clock gating structure".
`make formal` proves with SymbiYosys credit conservation on one port with two VCs, the bellow's ordering and
the tracking table's tag uniqueness with response reservation (test plan, section "Formal"), and that the mutants that pass their tests (M014, M023 and M028) cannot be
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
it four times. Its build took 4.4 to 7.4 minutes at -O0 on this 8-core machine beside other jobs, so it runs
in `make test`.

A `test.f` can pass make variables to its own C++ compile with Verilator's `-MAKEFLAGS` option, which the
scripts hand to the model's make. The group test sets `-MAKEFLAGS OPT_FAST=-O1`, so the per-cycle code of the
model is compiled at -O1 and the rest stays at -O0, because its 26 runs cost far more CPU time than its build.
On router_level, built by hand with the same setting, the runs were four to six times faster (0.30 s of CPU
time instead of 1.65 s for the longest) and the cold build took 645 s of CPU time instead of about 450 s. In a
full `.ci/run` the group test's build at -O1 took 34 minutes of CPU time and its longest run 83 s.

Each mutant is applied to a copy of the tree of its own, built and run with the lines of `run.args`. Once one of
its runs has failed, the runs not yet started are skipped and the runs in progress are stopped. Runs listed in `dv/expected_fail.txt` fail on the unchanged tree, so a mutant skips them, and
the baseline of a test ignores them. Only a failing run kills a mutant, and the testbench's cycle watchdog counts as a failing run. A build error or the 1,200 s
wall-clock limit of a run is reported as `no-build` or `timeout` and fails `make mutants`, as an unlisted
survivor does. A mutant counts only if its test passed on the unchanged tree, and is reported as
`baseline-fail` otherwise. When `test` and `mutants` are goals of one make, as in `.ci/run`, the mutants run
inside make test's scheduler. Each one waits for make test's build of its configuration, so the compiler cache
holds the unchanged objects, and make test's own results of that test are the baseline. Nothing is then built
or run twice, and make test prints the mutant results after its own. `make mutants` alone first runs each test
on an unchanged copy of the tree, and so does a combined make for a mutant test that `TESTS` leaves out.

Every split file includes the model headers through gcc's precompiled header. Without it each of the 144
files of router_level parses about 0.9 MB of headers again, which took 2.4 s of CPU time per file and most of
the build. Verilator's makefile compiles one precompiled header for the fast half of the model and one for the
slow half, with the same command when both halves use the same optimisation. The two compiles then have one
cache key, the cache keeps only one of the two headers, and the next build of that configuration misses on
every file of the other half, because ccache hashes the header that a file was compiled with. The scripts
therefore add a define of no other use (`CJ_SLOW_HALF`) to the slow half. Built this way on a machine shared
with other jobs, router_level took 252 s of CPU time instead of 555 s, and the rebuild for mutant M008
took 27 s with 142 of its 144 files from the cache. A mutant that changes the model's class layout (M013,
for example) still rebuilds every file.

Every build, run, lint and elaboration job writes its wall and CPU time beside its log, and
`scripts/cpu_times.sh build` sums them per target and lists the largest items. When several checkouts share a
machine, `BUILD_LOCK=<file>` (for example `make test BUILD_LOCK=/tmp/group.lock`) makes every hierarchical build
wait on that file with flock, so that only one group test builds at a time.

`make synth` maps cj_dfr to the ASAP7 cells and memory macros of the OpenROAD flow's platform with Yosys,
buffers and sizes the netlist with OpenROAD's repair_design and times it with OpenSTA at the slow corner
against the 2,604 ps clock. It runs outside CI.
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
| Zero-load hop, receive pins to transmit pins | at most 10 cycles | 8 cycles after the receive cycle for all 15 hop types (9 cycles counting the receive cycle as cycle 1) | `make test TESTS=router_level` (latency scenario, 8-port build) |
| Zero-load hop with a progressive re-evaluation | at most 10 cycles | 9 cycles after the receive cycle (10 counting it), diverted or not | `make test TESTS=router_level` (progressive scenario, 8-port build) |
| Re-evaluated head kept on its sleeping port | wake latency + 6 | 13 cycles at a wake latency of 10, 30 at 30 | `make test TESTS=router_level` (progressive scenario) |
| Flit for a sleeping port | wake latency + 6 | 8, 11, 23, 33, 67 and 203 cycles after the receive cycle at wake latencies 4, 8, 20, 30, 64 and 200, which is wake latency + 3, or the zero-load hop at a latency of 4 | `make test TESTS=router_level` (wake and expiry scenarios) |
| Zero-load hop at a transit router of the group, receive pins to transmit pins | at most 10 cycles | 9 cycles | `make test TESTS=group_level` (remote scenario, product-size nodes) |
| Zero-load hop with a progressive re-evaluation in the group | at most 10 cycles | 10 cycles | `make test TESTS=group_level` (zeroload) |
| Accepted throughput, uniform random, minimal routing | at least 75% | 38.7% (missed) | `make test TESTS=group_level` (uniform +mode=0) |
| Accepted throughput, uniform random, Valiant | at least 75% | 21.8% (missed) | `make test TESTS=group_level` (uniform +mode=1) |
| Accepted throughput, uniform random, UGAL-L | at least 75% | 40.4% (missed) | `make test TESTS=group_level` (uniform +mode=2) |
| Accepted throughput, uniform random, progressive | at least 75% | 43.2% (missed) | `make test TESTS=group_level` (uniform +mode=3) |
| Accepted throughput, group shift, UGAL-L | at least 40% | 16.2% (missed) | `make test TESTS=group_level` (shift +mode=2) |
| Accepted throughput, group shift, minimal routing | bounded to 12.5% | 6.2% | `make test TESTS=group_level` (shift +mode=0) |
| Accepted throughput of one router, uniform random at full rate on all eight ports, all six VCs | at least 75% (the group's target) | 69.8% (missed), 71.0% on the same seed before the VC grant was registered and the credit check moved to the input pick | `make test TESTS=router_level` (throughput scenario, 8-port build) |
| Accepted throughput of one router, as above with one VC per class | at least 75% (the group's target) | 49.2% (missed), 55.6% on the same seed before those changes | `make test TESTS=router_level` (throughput scenario with +vcs=09) |
| Flit for a sleeping port in the group, head on the receive pins in cycle 1 | on the transmit pins no later than cycle 7 + wake latency | cycle wake latency + 6 at a latency of 4 with a one-cycle cable, + 4 at 16 and 100, + 7 at 40 with a 200-cycle cable | `make test TESTS=group_level` (wake) |
| Link wakes under light UGAL-L traffic, one burst schedule replayed | fewer with SLEEP_PENALTY 1023 than with 0 | 471 against 517 | `make test TESTS=group_level` (light) |
| Bellow read rate, same bank every cycle | one read per cycle | 1.000 per cycle | `make test TESTS=bellow_mem` |
| Bellow read rate, one VC streaming beside 440 blocked flits | one read per cycle | 0.999 to 1.000 per cycle | `make test TESTS=bellow_mem` |
| Setup slack at the slow corner, cj_router (4,217,753 cells, 748,207 µm²) | no negative slack at 2,604 ps | WNS -946 ps, TNS -2,820,668 ps, 14,847 of 762,916 endpoints failing. The worst paths run from `link_up_i` through the credit managers' `can_send` into the switch input picks. The summary estimates 12,948 of the failing endpoints would pass with the cross-module nets buffered (worst -192 ps). Before the allocation stage changes: WNS -1,510 ps, TNS -31,252,676 ps, 33,405 endpoints failing | `make synth SYN_TOP=cj_router SYN_FILES=rtl/router.f`, its OpenSTA step run again alone after the first was stopped by the out-of-memory killer |
| Setup slack at the slow corner, cj_endpoint (250,412 cells, 289,494 after repair_design, 65,131 µm²) | no negative slack at 2,604 ps | met, 0 of 46,502 endpoints failing, worst +307 ps from `estimate_i` to the inject stage. No combinational path joins an AXI input to an AXI output | `make synth SYN_TOP=cj_endpoint SYN_FILES=rtl/endpoint.f` |
| Setup slack across cj_endpoint and cj_regs (cj_syn_counters, 367,123 cells) | no negative slack at 2,604 ps | met, 0 of 56,163 failing. Event flops to their counters +1,590 ps, configuration flops to the endpoint's route pick +369 ps | `make synth SYN_TOP=cj_syn_counters SYN_FILES=syn/slices.f`, path figures from an OpenSTA query on its netlist |
| Setup slack across cj_ugal and the progressive re-evaluation (cj_syn_progressive, port 8, 73,177 cells) | no negative slack at 2,604 ps | met, 0 of 8,580 failing. Table to the input list +1,174 ps, to `rx_head_port_o` +394 ps against the unit budget | `make synth SYN_TOP=cj_syn_progressive SYN_FILES=syn/slices.f` |
| Credit conservation (one port, 2 VCs, buffer of 6 to 14 flits): counts equal buffered flits plus credits on their way, stay within 0 to B, and the receiver never overflows | proof | proved, unbounded (abc pdr), with a planted fault that is caught | `make formal` |
| Bellow ordering (8 slots): every read returns the last write of its slot, and two VCs read in write order | proof | proved, unbounded (abc pdr), each with a planted fault that is caught | `make formal` |
| Tag uniqueness with response reservation (16-entry tracking table) | proof | no counterexample to depth 12 from reset (abc bmc3), with a planted fault that is caught | `make formal` |
| Setup slack, cj_vc_alloc alone (129,677 cells, 15,082 µm²) | no negative slack at 2,604 ps | register to register met, worst slack +935 ps (-201 ps before the VC grant was registered), and `va_grant_o` leaves a flop. WNS -146 ps, TNS -2,245 ps, all on the pass-through from `cand_i` to `request_port_o` | `make synth SYN_TOP=cj_vc_alloc SYN_FILES=rtl/router.f`, the register-to-register figure from an OpenSTA query on its netlist |
| Setup slack, cj_switch_alloc alone (124,742 cells, 13,249 µm²) | no negative slack at 2,604 ps | WNS -58 ps, TNS -10,643 ps, only on pass-through paths from `avoid_bank_i` to `release_o`, `draw_o` and `sa_grant_o`. `can_send_i` reaches the pick registers with 229 ps to spare. Before the credit check moved to the input pick, WNS was -1,218 ps from `can_send_i` to `draw_o` | `make synth SYN_TOP=cj_switch_alloc SYN_FILES=rtl/router.f` |
| Setup slack, cj_sa_input_pick alone (2,976 cells, 307 µm²) | no negative slack at 2,604 ps | met, worst slack +678 ps from `cand_i` to the pick registers (-207 ps before the VC order was taken from registers) | `make synth SYN_TOP=cj_sa_input_pick SYN_FILES=rtl/router.f` |
| Setup slack, cj_credit_mgr alone (4,136 cells, 461 µm²) | no negative slack at 2,604 ps | register endpoints met, worst slack +463 ps from `state_i`, and `draw_i` only selects among the precomputed ready bits. WNS -195 ps, only on the pass-through paths to the clock enable `active_o` | `make synth SYN_TOP=cj_credit_mgr SYN_FILES=rtl/router.f` |
| Setup slack, cj_xbar_output alone (90,963 cells, 13,743 µm²) | no negative slack at 2,604 ps | met, worst slack +220 ps. The whole-packet drain leaves its front registers at 645 ps | `make synth SYN_TOP=cj_xbar_output SYN_FILES=rtl/router.f` |
| Setup slack, cj_route_compute alone (6,258 cells, 627 µm²) | no negative slack at 2,604 ps | met, worst slack +537 ps | `make synth SYN_TOP=cj_route_compute SYN_FILES=rtl/router.f` |
| Setup slack, cj_input_port alone, 512-flit port 23 (46,368 cells, 14,792 µm²) | no negative slack at 2,604 ps | WNS -452 ps, only on the 5 pass-through paths from `reeval_i` to `rx_head_port_o`. `reeval_i` leaves cj_ugal flops in the router, where these paths pass. From `sa_grant_i`, the epoch counts take 837 ps (1,055 ps before the select on the pop) and the list window 312 ps (641 ps before) | `make synth SYN_TOP=cj_input_port SYN_FILES=rtl/router.f SYN_PARAMS=PortIndex=23` |
| Setup slack, cj_input_port alone, 64-flit port 8 (35,922 cells, 7,516 µm²) | no negative slack at 2,604 ps | WNS -502 ps, only on the same 5 pass-through paths | `make synth SYN_TOP=cj_input_port SYN_FILES=rtl/router.f SYN_PARAMS=PortIndex=8` |
| Setup slack, cj_output_port alone (1,348 cells, 208 µm²) | no negative slack at 2,604 ps | WNS -326 ps, only on the pass-through from `time_i` to the clock enable `active_o`, timed before the sleep and wake events were decoded in the cycle of the change. `time_i` leaves a flop in the router | `make synth SYN_TOP=cj_output_port SYN_FILES=rtl/router.f` |
| Setup slack, cj_link_guard alone (111 cells, 15 µm²) | no negative slack at 2,604 ps | met, worst slack +172 ps from `draw_valid_i` to the clock enable `active_o` | `make synth SYN_TOP=cj_link_guard SYN_FILES=rtl/router.f` |
| Setup slack, cj_column_buffer alone (11,137 cells, 1,689 µm²) | no negative slack at 2,604 ps | met, worst slack +336 ps | `make synth SYN_TOP=cj_column_buffer SYN_FILES=rtl/router.f` |
| Mutants (deliberate one-line test bugs) | every mutant killed | 27 of 30 killed, the other 3 proved equivalent (next row) | `make mutants` |
| Surviving mutants proved equivalent | a new test or an equivalence proof for each survivor | M014, M023 and M028 proved (M014 at 4 ports and 2 VCs, M023 at 16 tracking entries), with the three counterexample checks | `make formal` |
| Flop bits outside every clock gate that load in every cycle | only the structures listed in the specification, section "Idle power" | 20 bits, the time base and the reset synchronizer, both listed. The listed sleep-time base (32 bits) and 12,803 more bits outside the gates have a load enable | `make gatecheck` |
| Endpoint ordering models | no error | 4,869,094 states (messages) and 797,522 states (pipeline), no error | `make model` |

## Known issues

Each line is a feature not built yet, a target not measured or missed, a failing test kept in the suite, or a
weakness found while testing.

### Group test

- The four-node group test (group_level) runs 26 scenarios on one group of four product-size cj_dfr nodes,
  with the reference model deciding every AXI response and a routing checker on every link. 21 of them
  pass. The 5 runs listed in `dv/expected_fail.txt` are the throughput scenarios, which miss their
  targets (see below).
- Verilator has no X, so a flop with an asynchronous reset is cleared only by an edge on its reset net. When
  cj_reset_sync starts at 0 from random initial state, the first fall of `rst_ni` gives the synchronized
  reset no edge, and the flops behind it keep their random state until a clock edge reaches them (for a flop
  behind a clock gate that closes in reset, after the reset has ended). A reset synchronizer feeding a
  counter behind a cj_clock_gate shows this in flat and hierarchical builds alike, in about half of the
  seeds. `group_node` therefore starts the synchronizer at 1, as if `rst_ni` had been high before, and the
  group test checks the outputs and links from the first edge of every reset. A power-up with the
  synchronizer at 0, which in silicon holds every flop in reset from the start, is not simulated.
- In the hierarchical build each node's clock input starts at time zero from its own random value, so a
  clock gate whose latch starts open can clock its flops once before the reset is applied. The group test
  holds the node assertions off until `rst_ni` falls at time 1, also with `+assert_in_reset`.
- The quiet scenario's two gate openings were traced to their causes by reading the RTL and with
  router_smoke, not by a cycle trace of the group run. The output port registered the rise of the last
  link's sleep acknowledge as an event pulse, which took one more clock edge to clear, and a terminal output
  whose idle timer expired inside the window took two edges to raise its sleep request. Both are fixed, the
  specification counts a node quiet only once its terminal and loopback outputs have raised their sleep
  requests too, and the scenario now passes.
- A cluster's own memory can be addressed through its node ID and through terminal 15 of its router. The
  group memory model checks that no write reaches a memory line with an older write outstanding by the whole
  48-bit address, so it does not see two writes to one line outstanding together when they came through the
  two addresses. The specification holds a write at the target only behind an older write to "the same
  line" and does not say whether the two addresses are one line there.
- The group test checks BELLOW_CONFLICTS only against the flits written into the input buffers, because it
  has no transaction-level reference. In its adaptive runs the per-port flit counts are left out of the final
  counter check, because the reference follows minimal routes.
- The remote groups send a fixed share of their own traffic through random intermediates (`+spread`) instead
  of deciding by UGAL on their own link state, and responses to our clusters are routed by those models, so
  they never see our sleep penalty.
- The worst head that found its link asleep in the wake scenario left in cycle wake latency + 7 at a wake
  latency of 40 with a 200-cycle cable, which is exactly the specification's bound, and in cycle latency + 6
  at a latency of 4. router_level measures latency + 3 after the receive cycle at every latency above 4. The
  extra cycles in the group have not been traced. They are most likely waits behind another packet for the
  same output, which the zero-load bound does not cover.

### Throughput and routing

- The accepted-throughput targets are missed. Uniform random traffic in the group reaches 38.7% (minimal),
  21.8% (Valiant), 40.4% (UGAL-L) and 43.2% (progressive) against 75%, and group shift under UGAL-L reaches
  16.2% against 40%. These runs are listed in `dv/expected_fail.txt`. In these scenarios the masters and
  memories are always ready and the remote groups return a credit every cycle, so the models do not limit
  them. Before the VC grant was registered and the credit check moved to the input pick, the figures were
  50.1%, 24.4%, 49.5%, 49.8% and 19.6%.
- One router alone saturates below the throughput target, because of head-of-line blocking in the per-VC
  input queues. router_level's throughput scenario (all eight ports at full rate, outputs drawn evenly, links
  that never hold back) accepts 0.698 flits per port per cycle when packets use all six VCs and 0.492 when
  they use one VC per class (`+vcs=09`), which is how minimal routing loads the group's links. Both runs are
  listed in `dv/expected_fail.txt`. With a single VC it accepted 0.401 before the VC grant was registered,
  and probes in a trial build showed each output VC held in only 16% to 19% of cycles while 0.8 heads on
  average waited at the front of an input for it. Trial builds that offered an ungranted head again, granted
  per output VC, steered the switch pick away from a refusing output, passed the VC grant straight into the
  switch pick or added a second switch pick per input measured 0.704 to 0.734 with all VCs and 0.562 to
  0.574 with one VC per class, so allocator changes alone do not remove the limit. None of them is in the
  RTL. The input queues would have to stop blocking strictly in order.
- Registering the VC grant costs throughput. A packet now waits two cycles on its VC between its
  predecessor's tail grant and its own head grant, where it waited one, because the switch confirms a
  speculative head one cycle after the VC grant. With all six VCs in use other VCs of the input fill most of
  that gap (0.710 to 0.698 in router_level on the same seed), but with one VC per class an input has only
  two, and router_level fell from 0.556 to 0.492. Together with the credit check at the input pick, which
  cost nothing measurable in router_level, the group's uniform figures fell by 6.6 to 11.4 points and group
  shift from 19.6% to 16.2%. The two changes were not measured apart in the group. Allocating the next head
  of a VC while its predecessor's body is still being sent would remove the wait, and has not been built.
- Uniform random traffic under Valiant routing crosses two global links per packet, which in this group (two
  terminals and two global links per router) limits accepted throughput to about 50%, so `uniform +mode=1`
  cannot reach 75% by construction.
- Under group shift with UGAL-L, an estimate made while the remote groups still returned a credit in only 80%
  of cycles put the best reachable figure near 31%, because only response flits are counted and every detour
  brings one transit packet that leaves the group again. It has not been redone for a credit every cycle. In
  an earlier run with a lower transit share the remote queues stayed short while requests still waited inside
  the group, most likely at the source routers' terminal inputs, which has not been traced.
- Light UGAL-L traffic woke 471 links with SLEEP_PENALTY 1023 against 517 with 0 on one replayed burst
  schedule, a saving of 9%. The penalty steers a request only when exactly one of its two candidates is awake,
  each decision weighs one randomly drawn detour port, and most ports sleep under light load.

### Timing

- cj_dfr has not been synthesized as a whole. The router misses the clock by 946 ps (1,510 ps before the
  allocation stage changes), with 14,847 endpoints failing. The worst paths start at `link_up_i` (see the
  next item), pass the credit managers' `can_send` and end in the registers of the switch input picks, and the
  others end in the credit managers, the output and allocator clock-gate enables, the link guards, the input
  ports' epoch counts and the crossbar outputs. By the summary's estimate 17 of the 36 failing kinds, with
  12,948 endpoints, fail only because abc leaves a net that fans out into another module's instances
  unbuffered, and the worst would then be -192 ps. The microarchitecture document, section "Router timing",
  lists the failing paths of the run before the allocation stage changes by module. The router's synthesis
  and timing take 26 to 41 minutes, and OpenSTA needs up to 14 GB.
- The pool check of cj_credit_mgr uses `link_up_i` without a register, so `can_send` follows the link-up pin
  in the same cycle, and with the 1,042 ps input budget the router's worst paths start there, before and after
  the credit check moved to the input pick. False-pathing `link_up_i` on an earlier netlist, as an experiment,
  improved the worst slack by 654 ps but left the same 33,480 endpoints failing. Registering the link state
  in the credit manager has not been tried.
- The allocation stage was changed twice on each of its long paths. In cj_vc_alloc, finding the largest age
  key from one-hot codes made the output pick worse and was taken back, selecting the acquired output VC from
  the one-hot grant took it from -587 ps to -201 ps, and registering the VC grant with thermometer-coded ranks
  made every register-to-register path meet. The pass-through from `cand_i` to `request_port_o` still takes
  667 ps against the 520 ps a pass-through gets alone (-146 ps), and no attempt aimed at it. In
  cj_switch_alloc, comparing the row members' keys once per row took the credit path from -1,706 ps to
  -1,218 ps, and checking credits at the input pick, with the credit manager reserving for the VCs it flagged
  in the cycle before, made it meet. What is left (-58 ps) are pass-through paths from the bank check
  (`avoid_bank_i`) that end in an OR over the per-output grants. Applying the bank check only after the row
  order reached -41 ps but cost about 1% of router_level's throughput, so it was taken back. In the router
  both inputs come from flops, so these paths have to be timed across the units to know whether they fail.
- cj_credit_mgr alone misses by 217 ps from `depth_i` and `class_cap_i` to `active_o` and `can_send_o`. These
  inputs are per-port configuration, taken from the cj_regs flops through the role select in cj_router, so the
  unit budget of 1,042 ps outside overstates them. The paths were not changed.
- The router figures predate the repair_design step of the flow, which buffers the nets that abc leaves
  with one driver across module boundaries. At about 5 KB of OpenROAD memory per cell (1.4 GB for the
  endpoint's 289,000 cells), the router (4.2 million cells) would need about 24 GB and cj_dfr about 35 GB,
  so neither has been run through it on this 24 GB machine.
- abc maps every module against the whole clock and does not know which inputs arrive late, so it can fold
  a late select back into an adder. The epoch count of the input port took 725 ps after `sa_grant_i` in the
  router even after its counts were formed with and without the pop.
- The endpoint's event outputs leave from flops, so the counters count each event one cycle after it
  happens. The path across the units meets the clock with 1,590 ps to spare (cj_syn_counters).
- The register files above 4,096 bits map to tiles of fakeregfile_128x64 or fakeregfile_64x64 in synthesis
  only, and no test has run that variant of cj_rf_1r1w.
- The change that registered the VC grant and moved the credit check to the input pick alters the router
  pipeline, but it has not been put through a design review of its own.

### Power, structure and verification gaps

- make pnr, coverage and the idle-power run (gate-level activity, report_power at the typical corner) are not
  set up.
- The tracking-table proof is bounded to 12 cycles from reset, because abc pdr proved only 19 of its 24
  assertions in 15 minutes, so a full table and the timeout sweep are covered by simulation alone.
- The group quiet check watches the clock-gate, SRAM and register-file enables and the load enables of the
  registers outside every gate in cj_dfr, cj_endpoint, cj_event_counter, cj_loopback, cj_regs,
  cj_regs_counters and cj_ugal, which are all the modules that `make gatecheck` finds such registers in
  today. A register added outside the gates in another module would be caught by `make gatecheck` only if it
  had no load enable.
- `make gatecheck` reads the flop models of the RAM wrappers and the latch model of the clock gate, so the
  macro and cell variants are not checked.
- An endpoint's network interface stays clocked while any of its injection credits is outstanding, so flits
  that wait in the router's terminal input port (for a waking output, say) keep that section's gate open.
- The router's credit managers count every VC they flagged in the previous cycle as drawing, because the switch
  allocator reads the flags a cycle before the draw. A VC that is flagged but not picked holds one pool slot it
  does not use for that cycle. With a class cap below 3 or a downstream buffer below 12 flits, an idle port's
  flags alternate and keep its output clock gate open. No test runs such a configuration.
- cj_regs has 615 lines, of which about 520 are logic without comments and assertions.
- A head's age stays exact in a column buffer for up to 131,072 cycles, after which the 18-bit stamp
  difference wraps. Only a link that holds its sleep acknowledge that long past its wake bound can keep a head
  there so long, which breaks the link contract. No test holds a link asleep past its wake bound.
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
  was still working through thousands of partitions after 10 minutes.

### CI

- A clean `.ci/run` (empty HOME, 8-core machine, with one OpenSTA run beside it for its first two minutes)
  took 30 minutes of wall time and 153 minutes of CPU time, against the ten-minute aim, and passed. By
  `scripts/cpu_times.sh` the test builds took 79 CPU minutes, the test runs 34, the mutants 14, elaboration
  10 and lint 8, with `make formal` and `make gatecheck` beside them. The mutants fell from 34 CPU minutes,
  because their builds now take most files from the compiler cache with precompiled headers and a mutant
  stops its remaining runs at its first kill.
- The group test's build is the critical path. It took 26 minutes of wall time and 51 of CPU time at -O1,
  where the last clean run before the allocation stage changes took 15 and 34. The node's verilated C++ grew
  from 220 MB in 861 files to 305 MB in 1,212 files, and the verilation alone takes about 280 s in one
  process. One group of split files, with a single 4.4 MB function of the input ports' route and head logic,
  compiled for about 17 CPU minutes at -O1 in one process while every other compile had finished. Which RTL
  change made the model grow has not been traced.
- Verilated by itself with module inlining turned off (`-fno-inline`), the group node gave 166 MB in 1,292
  files before the allocation stage changes. That variant has not been built or run, so its effect on the
  group build and on the run times is not known.
