Cluj-DFR microarchitecture
==========================

The node is one router (cj_router), eight endpoints (cj_endpoint), the register block (cj_regs) and the
loopback register stage of port 31, all inside cj_dfr. The router is an input-queued virtual cut-through
router with per-VC credits, lookahead routing, separable allocation and a tiled crossbar whose column buffers
only ever hold flits that already own a downstream credit. It switches whole packets: a head leaves only with
credits for its whole packet, and its body follows it through the switch and onto the link with no other
flit in between. The endpoints turn AXI bursts into line-sized packets and
back, and they do the ordering work that the network leaves out.

Router units
------------

=================  =====================  ==================================================================
Unit               Module                 Job
=================  =====================  ==================================================================
input port         cj_input_port          shared buffer, per-VC lists, head rewrite
receive stage      cj_input_receive       receive register, drop decision, re-evaluation, head stamp
buffer memory      cj_bellow_mem          two single-port banks and a bellow, one write and one read a cycle
route computation  cj_route_compute       output port at the next router, two cycles
congestion         cj_ugal                per-port estimates, their broadcast and the re-evaluation table
re-evaluation      cj_progressive         progressive decision for the head in one receive register
VC allocator       cj_vc_alloc            one head per output and cycle, drawing its packet's credits
switch allocator   cj_switch_alloc        one flit per input each cycle, (row, output) paths held per packet
crossbar           cj_crossbar            8 x 8 tiles of 4x4 subswitches with column buffers
credit manager     cj_credit_mgr          per-VC credit counts and ready bits against the downstream buffer
link guard         cj_link_guard          output link state, committed packets, discards while the link is down
output port        cj_output_port         transmit register, age update, idle timer and sleep handshake
=================  =====================  ==================================================================

Ports 0 to 7 are terminals, 8 to 22 are local links, 23 to 30 are local or global links with 512-flit
buffers, and 31 is the loopback. Inside cj_dfr every port uses the link contract of the interface
specification, so the router does not treat the endpoints or the loopback specially.

Pipeline
--------

Cycle 1 is the head on the receive pins. On a minimal hop at zero load it is on the transmit pins in cycle 9.

=====  ================  ======================================================================================
Cycle  Stage             Work
=====  ================  ======================================================================================
1      link in           receive register (cj_input_receive)
2      buffer write      bank or bellow write, VC list append, head register load, route computation starts
3      VC input pick     each input offers one head whose output VC is ready, registered
4      VC output pick    VC grant and credit draw for the whole packet, grant registered. The switch input pick
                         takes the offered head speculatively
5      switch pick       switch grant, confirmed by the registered VC grant, column slots for the whole packet
6      buffer read       bank read, or forward from the bellow
7      row bus           row bus, column buffer write
8      column            drain select and read
9      link out          transmit register (cj_output_port)
=====  ================  ======================================================================================

Heads need no gap between them. An input offers a head of a VC in the cycle after the head in front of it,
so a run of one-flit heads arriving one per cycle keeps this hop for every head, and an input forwards up to
one flit per cycle whatever the packet lengths and VCs.

Body flits need no allocation. Once its head has the switch, a packet's input sends the rest of it on the
following cycles over the same (row, output) path, ahead of any new head. A body flit not yet received, or
one that a bank conflict holds back, leaves a cycle's gap and keeps the path. Route computation has two
stages and its result is needed only when the head leaves in cycle 6, so it is off the critical path. A
router that re-evaluates a progressive packet adds one cycle (see `Adaptive routing`_). The source router
costs no more than a transit router, because the endpoint makes the route and UGAL decision before injection
and hands over every head with its port already known.

Flow control
------------

Links switch whole packets (virtual cut-through). Every output port has a credit manager that counts, per VC,
the flits sent and not yet credited (``used[v]``) against a downstream buffer of B flits. Each VC owns 3
reserved flits, one packet of the largest size, and the rest, B - 18, is a shared pool. The flits a VC holds
beyond its reserve count against the pool, and each class may hold at most its cap of the pool (three quarters
by default), so a blocked class can't starve the other. B follows the port role: 64 for local and loopback,
512 for global and ``eject_depth`` (50) for terminal ports. The cap comes from ``class_cap_global`` on a
global port and from ``class_cap_local`` on local and loopback ports. On terminal ports the caps are 16 per
class, and the pool of 32 then never binds, so the credit manager models the ejection buffer exactly (3
reserved flits per VC and 16 flits per class).

The head of an L-flit packet may go on VC v only if, with ``used[v]`` raised by L, the pool use stays within
B - 18 and its class within its cap. The head draws all L credits, and the body flits need no further check.
The credit manager keeps a registered ready bit per VC that says whether a 3-flit packet would be allowed,
which is conservative for shorter packets. The VC allocator's output pick reads these bits and draws in the
same cycle, so the bits must be exact in the cycle after every draw. To close that loop at 2,604 ps, the
credit manager works out next cycle's ready bits for every draw the allocator could make (none, or any VC
with any length) and the draw only selects one of them. Each candidate needs only small numbers. A VC
holding n flits takes min(n, 3) more pool flits for another 3-flit packet, and an L-flit draw takes
max(n + L, 3) - max(n, 3). These are compared with the free pool and class room, which come from registers.

For example, take B = 64 (a pool of 46, caps of 34). VC 0 holds 33 flits, so it uses 30 pool flits, and a
3-flit packet more would use 33, within the cap, so VC 0 is ready. It draws a 3-flit packet. In the next
cycle it uses 33 pool flits, another packet would need 36, and its ready bit is low. VC 1 of the same class
holds nothing, so its packet fits in its reserve and it stays ready.

Buffer size and caps are registered inside the credit manager and reach the ready bits two cycles after
they change, so they must only change while the port is drained. The endpoint's injection credits use the
same unit with the link always up. Counts are kept only in the ``LinkUp`` state of the link guard (see
`Link restart`_). The counters and the ready bits load only on a draw, a credit or a change of the ready
bits or the configuration, so an idle output keeps its clock gate closed.

The draw itself is settled at the very end of the cycle, after the output pick, which is too late for a
clock gate's enable. So the credit manager's ``active_o`` leaves the draw out, and the VC allocator gives
every output a ``draw_valid_o`` flag taken from its requests ahead of the arbitration. An output with any
request always grants one, so the flag equals ``draw_o != 0``. The router opens the output's gate with it and
the link guard counts committed packets with it. A testbench that gates the credit manager on its own must
open the gate for every draw as well.

The reservation is one whole packet per VC, where the requirements give one flit, because a cut-through head
needs room for its whole packet before it leaves. With one reserved flit a VC would wait for pool space held
by packets of lower-ranked VCs, which brings back a cyclic dependency. The first build used wormhole switching
with an output VC held from VC grant to tail grant. Under minimal routing a link carries about one VC per
class, so every output acted as two single servers and one router saturated at 0.49 flits per port and cycle.

A flit enters a column buffer already owning its downstream slot, and column buffers always drain once the
link is up and awake. The column slots of a packet are reserved at its head's switch grant through
``col_free``. Credits come back one per cycle per port and are accepted while the port sleeps.

Link restart
~~~~~~~~~~~~

A packet is committed to an output when its head draws credits at the VC grant, and it stays committed until
its tail leaves cj_link_guard, sent or discarded. The guard registers ``link_up`` and keeps one of three
states, which the credit manager and the UGAL estimator also use.

=============  ===============================================  ==========================================
State          Entered                                          Output side
=============  ===============================================  ==========================================
``LinkDown``   in the cycle after ``link_up`` is seen low       counts held at 0, every VC ready, draws not
                                                                counted, every drained flit discarded
``LinkFlush``  after ``link_up`` is seen high, while packets    counts at 0, no VC ready, every drained
               committed before are left                        flit discarded
``LinkUp``     once no packet is committed at the start of a    counts live, flits sent
               cycle and none is committed in it
=============  ===============================================  ==========================================

Discarding in ``LinkDown`` includes the rest of a packet whose head was already on the link when it fell,
which the far end completes with filler flits. Each packet that loses a flit pulses ``drop_o`` once and
counts in ROUTE_DROPS. The state still shows ``LinkUp`` in the cycle that ``link_up`` falls, and the flit
handed to the output port in the cycle before is then sitting in the transmit register, which never sends it.
We count that flit's packet in this cycle and hold the drain for the cycle, so the next flit is discarded in
``LinkDown`` and two packets never need counting in one cycle. For example, if a one-flit read request
reaches the transmit register in the last cycle with the link up, it is counted although the guard drained
it as a normal flit. Packets never interleave at the drain, so one open-packet flag is enough to check the
framing. Because no VC is ready in ``LinkFlush``, nothing new is committed there, and the flush ends once the
packets of the down period and those cut by the fall have drained. Only then do counts go live, so nothing
drawn against the old far-end buffer reaches the new one. New heads for a down output are dropped at
the receive stage, so the committed count drains and ``link_ready`` can rise.

For example, an output sends the head of a 3-flit packet and link-up falls before its body drains. The
body is discarded without a drop, because the head was sent. Two more packets are drawn while the link is
down, and link-up rises while their flits are still on their way through the crossbar. The guard enters
``LinkFlush``, discards both when they drain (two drops), and is in ``LinkUp`` from the second cycle
after the last tail.

Input port and buffer
---------------------

The input port keeps a shared buffer in cj_bellow_mem, per-VC linked lists through a side array
(cj_rf_1r1w, holding the next pointer, tail bit and routing fields of each slot) and one free list per bank.
The flits of each VC alternate banks, so reading one VC alternates too. The exception is a cycle in which the
bellow will hold a write in the next cycle (see `Bellow`_). The arriving flit then goes to the other bank,
and the VC goes on alternating from there. A flit also goes to the other bank when its own bank is full. The
first five entries of every VC sit in flops (cj_input_list), and the first three of them are visible to the
port, so the next packets of a VC can be allocated while their predecessor's last flits are still leaving.
Five are needed because a re-evaluated head leaves a cycle later than others, and in a run of such heads the
fifth arrives before the first has left.

Toward the allocators the port shows four heads per VC (cj_input_cand). Each carries its length, its output
port (the head's lookahead), its output VC (input VC + 1 on a global port), an age rank, its bank and an
``allocated`` flag:

=================  ====================================================  ===============================
Output             Head                                                  ``allocated``
=================  ====================================================  ===============================
``cand_o[v]``      first head not yet granted by the switch              at least one head has drawn
``next_o[v]``      the head behind it                                    at least two heads have drawn
``va_cand_o[v]``   the first two heads after the committed ones          never
=================  ====================================================  ===============================

Two counts per VC keep the place. ``committed`` counts the heads, from the switch candidate on, that were
offered live to VC allocation (``va_offer_i``) and have not left, and ``drawn`` counts the first of them
whose VC grant came back (``va_grant_i``). Both go down when the switch grants a head of the VC. Heads draw
in queue order, so ``drawn`` never passes ``committed``, and both fit in two bits because every committed
head lies within the three visible entries. When a live offer is not granted, VC allocation reports it in
the next cycle (``va_refuse_i``). The port then sets ``committed`` back to ``drawn``, and in that same cycle
it already shows the failed head in ``va_cand_o[v][0]``, so the head is offered again at once.

``head_ports_o`` names the output of every visible head, which keeps those outputs awake while their heads
wait between offer and grant. The router ORs these flags over the inputs into each output's busy flag.

A switch grant (``sa_grant_i``) always takes the front flit of its VC. When it takes a head of two or three
flits, the port opens its send state for that VC and counts the flits still to leave, and the state closes
when the tail is granted. ``send_o`` carries that registered state together with the front flit of the VC in
send (present, tail and bank), and the switch allocator grants the body flits from it. A filler flit counts
as present. For the VC in send the switch candidate is the entry behind the flits still to leave, at window
position 1 or 2. For example, VC 2 holds a 3-flit packet A and a 1-flit packet B, and A's head is granted in
cycle t. In cycle t + 1 ``send_o`` shows A's first body flit and ``cand_o[2]`` shows B at position 2, so B can
win VC allocation while A's body and tail leave, and B's head can follow A's tail in the next cycle. B was
already offered to VC allocation in cycle t if it was visible then, behind A in ``va_cand_o[2]``. A head
that still waits in the linked list shows up once it has been fetched into the window, a few cycles later.

When a head leaves, the port rewrites its lookahead with the port at the next router, its VC sideband with
the output VC and its route state with the route computation's result. At buffer write the head's stamp is
loaded with the free-running time base, and the output port later turns it into age. A packet is dropped
whole at the receive stage when its output port is disabled or down (``port_down_i``, the link guard's
LinkDown state as registered by the router), or when its destination is invalid. Its flits are never
written, they are credited as they arrive, and ``drop_o`` pulses once for the packet.

When ``link_up`` falls the port stops writing and crediting. The receive stage keeps the number of flits
that the open packet of each VC still owes, and a packet cut by the fall is completed with that many filler
flits: poisoned, zero data, on the same VC, with the tail on the last. Fillers are queued behind any flits
the VC still holds, take no slot and return no credit, and they cross the switch like other flits, so the
downstream credits drawn for the packet are used up exactly.
A head for an output whose link is down is dropped whole at the receive stage, like one for a disabled
port.

Bellow
~~~~~~

cj_bellow_mem has two single-port banks and a one-entry bellow. This is the address bellow of the TFP
Micro-Supercomputer Chipset slides (Unbuffered Interleaved Cache, Effect of Address Bellow), used here for
a buffer instead of a cache. Each cycle follows three rules:

1. The read always gets its bank.
2. An occupied bellow writes into its bank whenever the read does not use that bank.
3. The incoming write goes to its bank if neither the read nor the bellow uses it, otherwise into the bellow
   (which is empty by then or has just drained).

The one case these rules can't resolve is a bellow that cannot drain because the read uses its bank, together
with an incoming write for that same bank. The port sees it coming one cycle ahead, since the next write is
already in its receive register, and asserts ``avoid_valid_o`` with that bank. The switch allocator then grants
this input nothing in that bank for the next read. A read of a slot whose data is still in the bellow is
forwarded from it, so every read returns the last data written to the slot.

Here VC A streams out while flits w1 to w5 arrive, with reads and writes in phase on the banks:

=====  =========  ===========  ===============  ===============  ============
Cycle  Write      Read         Bank 0           Bank 1           Bellow after
=====  =========  ===========  ===============  ===============  ============
1      w1 (0)     A1 (0)       read A1          idle             w1
2      w2 (1)     A2 (1)       write w1         read A2          w2
3      w3 (0)     A3 (0)       read A3          write w2         w3
4      w4 (0)     B1 (1)       write w3         read B1          w4
5      w5 (1)     A4 (0)       read A4          write w5         w4
6      none       A5 (1)       write w4         read A5          empty
=====  =========  ===========  ===============  ===============  ============

In cycle 3 the port knows that w4 needs bank 0 in cycle 4 while w3 will still sit in the bellow for bank 0.
It asserts avoid for bank 0, so the allocator grants VC B, whose front flit is in bank 1, instead of A's next
flit. In cycle 5 the bellow can't drain because A4 reads bank 0, but w5 goes straight to bank 1. Each write
that waits in the bellow pulses ``conflict_o``, which feeds ``BELLOW_CONFLICTS``.

Each bank holds half the buffer, 256 flits on ports 23 to 30 and 32 on the others.

The receive stage also steers by the bellow. While the bellow will hold a write in the next cycle, the
arriving flit goes to the other bank if that bank has a free slot, so avoid is raised only when one bank is
full. Without this, two VCs whose heads arrive alternately each alternate their own banks, which gives the
buffer the bank pattern 0, 0, 1, 1. At an 8-cycle hop each read then meets a write of its own bank, the
bellow fills on every second cycle and cannot drain, and every fourth head lost a cycle to avoid. One VC
streaming alone alternates anyway, and the steering never changes its banks.

Route computation
-----------------

cj_route_compute gives its result exactly two cycles after ``valid_i``. With ``here_i`` = 0 it computes the port
at the router reached through ``out_port_i``, which is what the input port needs for lookahead. With
``here_i`` = 1 it computes the port at this router, which is what the endpoint needs before injection. The
steps are the ones in the interface specification. The first stage finds the router R' and the target
group, and the second does the ``owner`` and ``localport`` lookups. The link offset (T - g' - 1) mod N is
formed with a compare and an add, because N is programmable and we can't afford a modulo.

Adaptive routing
----------------

Every decision compares congestion estimates of the deciding router's own outputs. cj_ugal sits in the
router and sums, per output and class, the credit manager's used counts of the class's three VCs, adds
``SLEEP_PENALTY`` while the port's sleep request or acknowledge is high and registers the result. A second
register stage does two jobs. It broadcasts the estimates to the eight endpoints, and it precomputes what the
input ports need for a re-evaluation: the far group of each global port and, per class, a pairwise order of
the global ports by estimate (lower port first on a tie) and the outcome of the UGAL compare for every pair of
a minimal port and a global port. The compare takes three times the minimal port's estimate (the minimal
cost) against five times the global port's estimate plus the threshold (the detour cost), so the table holds
2 x 32 x 8 such bits. Both stages load only
when a count, a sleep level or the configuration changes, so an idle router does not clock them. Every
decision therefore sees the counts of two cycles before.

Source decision
~~~~~~~~~~~~~~~

cj_ep_route in the network interface runs two route lookups per class side by side, the minimal one and one
toward an intermediate group. The intermediate group is drawn as the head enters the lookup. The endpoint's
32-bit LFSR gives 16 bits per class, we scale them to 0 to N - 3 with one multiply by N - 2 and a shift, and
two compare-and-increment steps skip the source and destination groups. Two cycles later both ports are
known, the two estimates are picked out of the broadcast, and the UGAL-L compare chooses one. The compare
takes two short adds and a 14-bit compare after two 32-way multiplexers, which fits the cycle that writes the
head into staging. The LFSR steps only when a head draws.

For example, a request from group 2 to group 6 with N = 9 might draw r = 4, which skips group 2 and lands on
group 5. If the minimal first port has estimate 40 and the port toward group 5 has 20, the packet goes through
group 5 as long as ``UGAL_THRESHOLD`` is below 20, because 120 > 100 + T.

A head sent with nonminimal set raises the interface's NONMINIMAL event. The interface sends one flit a
cycle, so one event line per endpoint counts every decision.

Progressive re-evaluation
~~~~~~~~~~~~~~~~~~~~~~~~~

The decision is made for the head in the receive register (cycle 2), because the head's output port goes
into the VC queue as the head is written. cj_progressive marks each global port eligible whose far group is
neither the source nor the destination group and picks the one that the precomputed order puts ahead of every
other eligible port. The head is diverted when the table's compare bit for its lookahead and that port is
set, so the cycle holds only selection and no arithmetic. A diverted head is written with the global port as
its output, so its body flits follow it and its output VC is one higher.

The lookahead for the next router has to be computed from the decided port, so the re-evaluated head cannot
start route computation in cycle 2. It waits one cycle in a hold register and starts in cycle 3. The hold
register also masks the head from the input pick for that one cycle, so it is never granted before its route
is written. Because there is one route computation unit per input, a head that arrives right behind a held
head must take the hold register too, and the one-cycle delay carries over a run of back-to-back heads until a
body flit or an idle cycle breaks it. While a head sits in the hold register the port reports it, with its
decided output, as the head that keeps that output awake, so a diverted head wakes a sleeping global port
exactly as any other head would. The router clears the progressive mark when it writes the route state,
except on the source router's hop from a terminal to a local port.

The report (``rx_head_ports_o``) is one-hot over the outputs, zero when no kept head is in the receive or
hold register. The port decodes the lookahead and the chosen global port ahead of the decision, and the
late divert bit only selects between the two, so the router forms each output's busy term as a plain OR of
32 bits with no port compare.

Allocation
----------

VC and switch allocation are separable and input first. Each has an input pick and an output pick, and
every pick is registered. No output VC is owned by a packet, so several packets of one output VC can be in the
crossbar at once, and a head waits only for credits, never for another packet to finish with its VC.

VC allocation (cycles 3 and 4)
   In the input pick each input offers one head, chosen among VCs whose VC candidate has its output VC
   ready, oldest first with round robin among equals. A VC whose head sits in the offer register is seen
   through ``va_cand_o[v][1]``, the head behind it, because the port counts the head under decision only at
   the end of that cycle. In the output pick each output port grants the oldest offer naming it whose output
   VC is still ready. The grant draws the packet's credits in the same cycle (``draw_o``, one-hot, with the
   length) and is registered toward the input port and the switch allocator (``va_grant_o``).

   An offer picked behind the head in the offer register is a follower. It is refused, and takes no part in
   the output pick, when the decision in front of it was not granted, so a head never draws before an earlier
   head of its VC. Every live offer that is not granted is reported in the next cycle (``va_refuse_o``), and
   in that cycle the pick reads ``va_cand_o[v][0]`` again, which the port has already rolled back to the
   failed head. For example, heads H3 and H4 of VC 0 are picked in cycles 5 and 6. H3 loses its output in
   cycle 6, so H4 is refused in cycle 7, H3 is picked again in cycle 7 and H4 follows it in cycle 8. A failed
   head loses two cycles, as it would if it had no follower.

Switch allocation (two cycles)
   An input that is sending a packet sends its next flit whenever that flit is present and its bank is not
   avoided. No pick or row arbitration is involved, and the (row, output) path stays with the packet until
   its tail. Otherwise the input picks one head: one that has drawn its credits (oldest first), else,
   speculatively, the head whose VC output pick runs in that cycle (``va_offer_o``). In the next cycle each
   (row, output) grants one of the row's four heads, non-speculative before speculative, then by age rank and
   round robin. A head grant is final only with room for the whole packet in the column buffer of (row,
   output), with the path free, with no packet of its own input still being sent, and, for a speculative
   head, with the registered VC grant of that cycle naming it.

An input offers only heads whose output VC is ready, so a request waiting for credits never hides a
response behind it at the input stage (the case of the design review where two terminal inputs hold requests
for full target tables in front of the responses that would free them). The router folds the registered VC
grant into the allocated flags toward the switch allocator, so a granted head that lost its speculative
chance is picked as a normal request in the next cycle. The grant belongs to the switch candidate, or to the
head behind it when the candidate has drawn already.

The bank-avoid flags of the input ports depend on the flit on the receive pins, so they are the last inputs
of the switch grant to settle. The row arbitration is worked out from the registered picks first, and the
avoid flags only mask the winners at the end. Every head asks for one output, so the grant to the input is
its row win ANDed with the column room and lock of that one path, which come from registers. The crossbar
grant of each (row, output) is formed in parallel from the same row win and that output's path state.

The tail and the next head of an input go on consecutive cycles. The head's pick is made while the tail is
still being sent, and the final grant only checks that the input has closed its packet, which it learns from
a register. Heads of one VC also go on consecutive cycles. The switch input pick is made in two copies, and
the copy used when the current pick is granted sees ``next_o`` for that VC, so the head behind a granted
one-flit head is picked in the same cycle, speculatively if its VC decision runs then.

The VC output pick keeps the age rank of each offer as a thermometer code, set up in the input pick. Bit l
is set when the rank is above l. A head is oldest at its output when no other request there has a bit set
that its own code lacks. For example, with ranks 5 and 9 the code of the rank-9 head has bits 5 to 8 set
where the rank-5 head has none, so only the rank-9 head survives. The target port and output VC are registered
one-hot in the same way, so the ready check and the draw are selects rather than decoders.

cj_age_arb is a common arbiter cell for N requesters (a parameter, 4 by default) with a combinational grant
and a registered round-robin pointer. No block of cj_dfr instantiates it today, and only the common_arb unit
test and the file lists of two formal mutant miters (switch allocator and initiator) read it.

=================  ====  ===============  =================================================================
Port               Dir   Width            Function
=================  ====  ===============  =================================================================
``clk_i``          in    1                clock of the round-robin pointer
``rst_ni``         in    1                asynchronous reset, active low, which sets the pointer to index 0
``req_i``          in    N                one request per requester
``nonspec_i``      in    N                the request is non-speculative
``rank_i``         in    N x RankWidth    age rank of each request (RankWidth, 4 by default)
``advance_i``      in    1                in a cycle with a grant, moves the pointer to the index after the
                                          winner. Without it the pointer stays, so unchanged requests keep
                                          their grant
``grant_o``        out   N                one-hot grant to a request with the largest key {nonspec, rank}, so
                                          a non-speculative request beats every speculative one and a
                                          larger rank beats a smaller. Among equal keys the first at or
                                          above the pointer wins, wrapping round to the lowest index
``grant_index_o``  out   clog2(N)         index of the granted request
``valid_o``        out   1                high when any request is present, and then one is granted
=================  ====  ===============  =================================================================

Crossbar
--------

The crossbar is an 8 x 8 array of 4x4 subswitches. Row r holds inputs 4r to 4r + 3 and column c outputs 4c
to 4c + 3. An input drives its row bus in cycle 7 and the flit is written into the column buffer of (row,
output), which holds ``column_depth`` (8) flits. Row bus and column registers load only with a flit.

A head grant reserves column slots for its whole packet (``length``). In the next cycle, while the grant
sits in the first stage of its column buffer, the head takes the output's next packet number, several heads
of one cycle numbered in row order. The flit reaches the column buffer one cycle after that, so the number
is ready when it is written. We number from the registered grant because the grant itself settles late in
cycle 5, behind the bank-avoid flags that the input ports form from the flit on the receive pins. A body
grant carries the next flit of the packet in progress from that row and reserves nothing. ``col_free`` is
high while the column has room for a 3-flit packet (at most 5 of 8 slots reserved), read from registers.
``pending_o`` is high while any slot for the output is reserved, which covers every flit in the crossbar.

The output sends the head whose number is next and then only flits of that row until the tail. When the
next flit of the open packet has not reached its column, the output idles for that cycle. It never sends
another flit between a head and its tail. For example, output 12 receives the head of a 3-flit packet from
input 13 (row 3) and a 1-flit packet from input 5 (row 1) in cycle 4, and a head from input 2 (row 0) in
cycle 5. The packets leave in the order 5, 13, 2, and if the second flit from input 13 is a cycle late, the
output idles for one cycle between the head and that flit.

The oldest flit of each column buffer sits in a front register, so the drain select is a number compare
and an 8-row AND-OR from registers, and the storage read mux stays off the path to the transmit register.
The output port takes ``out_flit_o`` whenever its ``ready_o`` is high.

Output port and power
---------------------

cj_output_port loads the transmit register only with valid flits. On a head it adds (time - stamp) to the
age, saturating, and clears the stamp. The stamp was taken when the head was written into the input buffer,
so the age covers the buffer, the allocators, the crossbar and any wait in a column buffer for a waking link.
A head that waited too long in its input VC arrives already marked with age 65,535 (see `Request ages`_).

The port is busy while a packet is committed to it and not yet sent, a flit for it is in the crossbar or the
transmit register, a head visible in an input window names it (including a head waiting for credits), or a
receive register holds a head for it. After ``IDLE_TIME``
cycles without being busy it raises ``sleep_req``. Any busy cycle drops the request at once, and the packet
is allocated and moved into the column buffers while the link wakes. The timer stays clear until request and
acknowledge are both low again. ``ready_o`` toward the crossbar is high only with the link up and both
handshake signals low. The link guard discards what the crossbar drains while the link is not up.

The idle timer keeps the time base value at which the port went idle and compares the difference with
``IDLE_TIME``, so it needs no clock while it waits. It clears in the cycle the request rises and stays clear
until request and acknowledge are both low again, which stops it for the whole sleep. The sleep and wake events
of the port are decoded in the cycle of the change and not registered, because a registered pulse would need
one more clock edge to clear.

We make the compare one cycle ahead, for the next cycle in case the port stays idle, and keep the result in
an expiry flag that runs on the free clock. The output gate's enable reads the flag instead of the time base,
which is a late net because it feeds all 64 ports. The flag changes only when the timer clears or expires,
so a quiet router does not load it. Because the flag was computed with the previous cycle's ``IDLE_TIME``,
the port also holds a copy of ``IDLE_TIME``. In the first cycle after a write the copy differs, the live
compare decides and the gate is open, so a write still takes effect in the cycle after it completes.

For example, with ``IDLE_TIME`` = 4 and the port idle from cycle c on, the timer arms in c, the flag is set at
the end of c + 2, and the request is decided in c + 3 and is high from c + 4. The output gate is open in c
and c + 3 and closed in c + 1 and c + 2.

Clock gating
~~~~~~~~~~~~

cj_power_mgr owns the router's clock gates, one cj_clock_gate per region. Each region reports its pending
work, and the gate is open in the cycles where some register of the region may change and closed otherwise.

==================  =====  ==================================================================================
Region              Gates  Open while
==================  =====  ==================================================================================
input port          32     a flit is on the receive pins with the link up (the one-cycle look-ahead), or the
                           port holds a flit, a pending credit, a filler flit, a route lookup, a bellow
                           write or a slot-pool refill, or ``link_up`` has just changed
allocator slice     32     input p has a candidate or a registered pick, or an offer or row request names
                           output p, or one of output p's VCs is released
column group        32     one of the output's column buffers has a grant in flight or a flit to pop
output port         32     a flit arrives from the crossbar or sits in the transmit register, a credit or draw
                           changes a count, the idle timer arms or clears, the sleep request or acknowledge
                           changes, the link state changes, or ``IDLE_TIME`` has just been written
status              1      a received-flit event, a link ready flag or the drained flag changes
==================  =====  ==================================================================================

Slice p of the allocators holds input p's VC and switch picks together with output p's VC grant arbiter, its
output VC ownership and the row arbiters of output p. The 256 column buffers keep a leaf gate each, enabled
while the buffer has a grant in flight or a flit to pop, behind the parent gate of their output. Every gate is
held open during reset, so a reset that is asserted from time zero without an edge still reaches the flops
behind it.

Inside a region the usual rules still hold. Pipeline and datapath registers load only with valid data,
credit counters only on a draw or a credit, crossbar row and column registers only on a grant, and SRAM chip
enables are low except on an access (an assertion in cj_input_port checks the bank enables). The only router
register outside every gate that loads in every cycle is the 18-bit time base. The estimates and the
re-evaluation table of cj_ugal and the expiry flags of the idle timers are outside the gates as well, but
they load only when their inputs change.
Idle timers and sleep time are both differences against
a time base, so nothing counts cycles per port. The interface specification lists the structures of the node
that stay clocked when it idles.

For example, after a burst of traffic on port 9 toward port 23, port 9's input gate closes once its last
credit has gone upstream, its allocator slice closes once its last flit has been granted, and port 23's
output gate closes when its transmit register empties. When port 23's idle timer expires the output gate opens
for one cycle to raise the request, once more when the acknowledge rises, and once per returned credit.

A link guard sits between the crossbar and each output port. While the link is down it takes flits from the
crossbar and discards them without charging the credit manager. When the link comes back up in the middle of
a packet that was granted while it was down, it keeps discarding that packet's remaining flits, so no
headless body and no uncounted flit reaches the new link.

Endpoint
--------

Each cj_endpoint has a request side facing the cluster's initiator port, a target side facing its memory
port and a network interface on terminal port k.

Request side and tracking table
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

cj_ep_request splits each burst into line requests and gives each a tracking-table entry before it is sent.
The table has 512 entries. Its index is the tag index, and each entry owns one slot of the reorder buffer,
so response space is reserved at issue and the response class always sinks. Entries come from a free FIFO,
and while the FIFO is empty after reset a never-used counter hands out fresh indices, so we don't need an
initialization sweep. Each allocation bumps the entry's 7-bit generation.

The split (cj_ep_split) takes AR and AW into one-entry slots and starts a burst from a slot in the next cycle.
A slot takes the next request while its burst starts, which keeps one burst every other cycle for single-line
reads. Before the last beat of a line WREADY waits for the line register to be empty, instead of for the line
being taken, so it does not follow the tracking table's ready in the same cycle. A write line costs two or
three flits on the link anyway, so this does not limit writes.

AWREADY, ARREADY and WREADY are flops. The split works out its slot and burst state for the next cycle
(``busy_next``, ``remaining_next`` and so on), loads its state registers from it, and loads each ready flop
with the value that state will give the flag. The flags rise and fall in the same cycles as flags decoded
from the state would, and the assertion ``a_ready_flags`` checks that they agree. For WREADY we work out
the beat counts of the first line of the next burst and of the line after the current one from registers,
and the W beat of the cycle only picks one of them, so WVALID does not wait for the line arithmetic. The only
gate between a flop and an initiator pin is the AND of AWREADY and ARREADY with ``CTRL.ENABLE`` (see
`Endpoint timing`_).

Per AXI ID and direction, entries form a linked list in issue order. The list gives the order in which
responses are returned and lets a burst be followed from line to line.

Same-line writes
~~~~~~~~~~~~~~~~

A line request waits one cycle in a decide register (cj_ep_request) between the split and the tracking
table. As a write enters, we check it for an older write of its ID to its line, and in the next cycle it takes
its entry either way. A clear write goes to the packet queue, and a write that may conflict is set aside in
a FIFO of 8 packets (cj_ep_hold), so only that write waits. An earlier version stopped the whole line stream
behind such a write until the older one completed, which held a master to 18 to 23 lines in flight at any
latency in the group runs.

The check works on signatures, the 8-bit AXI ID and a 16-bit XOR fold of the line address. Every tracking
entry has a valid bit and a signature in flops (512 x 25 bits). The valid bit is set when a write goes to the
packet queue, at allocation or at its release from the FIFO, and cleared when the tracking table reports
that the write completed (``complete_valid_o``, one cycle after the completion). Because a matching write
always goes into the FIFO, at most one valid entry has a given signature. A new write conflicts when its
signature matches a valid entry, a FIFO entry or the write in the decide register ahead of it, which takes its
entry in the cycle the new one loads. The last compare stands in for a bypass, since that write's valid bit or
FIFO entry appears only at the next edge. Set-aside writes only leave the FIFO, so a write found clear cannot
become a conflict while it waits in the decide register. A completion in that time can only leave it with a
stale conflict, which costs one trip through the FIFO.

Only the FIFO head leaves. Its check is registered, made in the cycle before on the signature that will be
the head (the current head, the one behind it if the head leaves now, or the write being pushed into an empty
FIFO). A head that leaves becomes a valid entry at the next edge, so we also compare it with the next head in
the cycle it leaves. A release takes the packet queue's push, and the tracking table's epoch file, so no line
is allocated in a release cycle. When the FIFO is full and the write in the decide register conflicts, the
stream stops there.

The two searches, for the stream head and the next FIFO head, are 512 parallel compares of 25 bits each,
each reduced by one OR tree. Both start from flops (the split's line register and the FIFO) and end in flops (the
decide register's conflict flag and the head's clear flag), so neither is on the allocation path. In a
synthesis of cj_ep_request alone (``make synth SYN_TOP=cj_ep_request SYN_FILES=rtl/endpoint.f``) they end
at +1,202 ps and +1,263 ps. They also make the request side large. It has 155,520 cells after repair, most
of them in the two searches and the 512 x 25 signature flops. Keeping the index of the one valid
entry that blocks a set-aside write, instead of searching again for the head, would remove the second
search.

A set-aside write is marked held in the tracking table (``held_q``). A held entry counts as not waiting for
the response check and for the timeout sweep, so it neither takes a response nor times out. At the release
its issue epoch is written and the flag clears, so its timeout starts then. The request side counts as busy
while the FIFO holds a write, which keeps its clock gate open, and a completion wakes it to clear its valid
bit.

Timeouts
~~~~~~~~

A sweep pointer visits one entry per cycle, 512 cycles for the whole table, and compares the entry's issue
epoch with an epoch counter. An entry found old enough completes with SLVERR and is freed. Held entries are
skipped, and a release writes the epoch like an allocation does, so a visit in the cycle of either write is
skipped too. That is where the
timeout window of TIMEOUT to TIMEOUT + 1024 cycles comes from.

The sweep and the response check sit together in cj_ep_check, below cj_ep_track, because they are the
two ways out of the waiting state and must settle their race in one place. When a response head is accepted
and its incarnation and generation match a waiting entry, the entry is marked receiving. The sweep skips receiving entries, so a response is never split between two owners. If the
head is accepted in the cycle the sweep visits its entry, the head wins. A packet that carries filler flits
puts its entry back to waiting, and it times out in the normal way.

Reorder buffer
~~~~~~~~~~~~~~

cj_ep_reorder writes response data into the entry's slot, two 256-bit words per line in a two-bank bellow
memory (cj_bellow_mem), at line rate. A burst becomes ready when all its lines are complete and its first line
heads its ID's list. Ready read bursts go on one queue and ready write bursts on another, so nothing searches
the table and R backpressure never holds B back. R returns one burst at a time, one beat per cycle, following
the list from line to line until RLAST. B carries the worst response of the burst's lines.

Both channels leave from flops. The oldest R beat waits in an output register with a three-entry FIFO behind
it, four beats in all, which is what the read pipeline counts against before it issues a beat. A beat that
finds the FIFO empty and the register free or draining goes straight into the register, so it is on the pins
in the cycle after its data leaves the memory. B answers wait in a two-entry cj_skid, whose output register
drives the pins.

Take read burst X of ID 1 over lines e1 and e2, and burst Y of ID 2 over line f1, with responses arriving
e1, f1, e2. Y becomes ready first and is returned. X becomes ready only when e2 completes, and is then returned
whole.

Target side
~~~~~~~~~~~

cj_ep_target takes a request packet from the network only when a target-table entry (64) is free, checks
its age against ``LIFETIME`` and issues it on the memory port with the entry index as AXI ID. The response
packet goes back to the request's source with its tag.

Every table entry keeps its line address, so a write in the decide register is compared exactly with every
entry in use that holds a write, issued or held. On a match it takes its entry and moves into cj_ep_held,
which keeps 4 slots of head and data (two 256-bit words each), and its data flits go into the slot as they
arrive instead of onto W. The next head can then be decided, so reads and writes to other lines pass it. The
slots are one FIFO over all lines. Its head is compared with the issued writes only (``held_line_hit``), and
once its line is free it takes AW ahead of the decide register. Its W beats are played out of the slot. A
write issues only while no W beats of another write are still to come (from the decide register or from a
slot), so W stays in AW order. Each slot counts its own age up from the head's age, saturating, and the head
is dropped and its entry freed once the count reaches ``LIFETIME``. A full set of slots stops the decide
register on the next write that needs one.

The memory may interleave read data of different IDs, so the first beat of every read is written into a
64 x 256 register file (cj_rf_1r1w) at its ID. The last beat reads it back in the cycle it is taken and
waits with it in one output register until the response packet is loaded. RREADY is low while that
register is full, and BREADY while a captured B waits in the same way. Both are flops that load the inverse
of the next full flag, and AR, AW and W leave from their request registers, so every output of the memory
port comes from a flop.

Network interface
~~~~~~~~~~~~~~~~~

The interface makes the source route and UGAL decision for every packet it injects in cj_ep_route, which
runs cj_route_compute with ``here_i`` = 1 and reads the registered congestion broadcast (see `Source
decision`_). Requests are injected on VC 0 and responses on VC 3. Each class has its own staging FIFO of
six flits behind the two-cycle route pipeline, and a packet leaves only when its tail is in staging and the
credit manager says a 3-flit packet fits on its VC (a registered ready bit, so 1- and 2-flit packets are
judged a little conservatively). The head draws the credits of the whole packet, and the remaining flits
follow on the next cycles with nothing in between. The classes take turns packet by packet, so a request
waiting for credits never holds a response back. Because a packet never holds the link while it
waits for credits, the class deadlock of the cross-write storm in the design review cannot arise. Six flits of staging keep the link busy with back-to-back
3-flit packets, because a packet waits in staging until its tail arrives.

On ejection the router's terminal credit manager models the 50-flit buffer exactly: 3 flits reserved per VC
and a pool of 16 per class, which is at least one terminal credit loop, so requests waiting for the target
side never slow a response. Each class has 25 slots (9 reserved and 16 pool). Packets arrive whole and one at
a time, so one set of assembly registers collects the open packet. Whole request packets go to the target
side and response flits to the reorder buffer. A packet cut by a link going down upstream arrives completed
by poisoned zero-data filler flits. Its slots and credits are returned as usual, nothing is handed on, and
the endpoint pulses ``cut_event_o``. A cut response never reaches the tracking table, so its entry stays
waiting and times out.

cj_ep_netif itself holds little more than the wait clock for request ages. The injection side (staging,
route decision, packet selection and the credit manager toward the router) is cj_ep_inject, and the
ejection side (slot memories, assembly, the queues toward the target and the reorder buffer, and credit
return) is cj_ep_eject.

Clock gating
~~~~~~~~~~~~

Every endpoint has five clock gates (cj_clock_gate), one for each section. A gate is enabled while its
section has work in flight and in every cycle in which a valid that starts new work is presented to it. The
valid is part of the enable in the cycle it is presented, so the edge that takes a transfer is never gated.
The rule we kept to is that a gate closes only in a cycle in which no flop of its section would change.
Gated state then always equals what it would be with the clock running, and every ready output, which is
computed from that state, is correct in the first cycle of a wake.

=================  ===============  ==========================================  ======================================
Section            Module           Busy while                                  Woken by
=================  ===============  ==========================================  ======================================
request side       cj_ep_request    a burst is being split, a line waits for    AWVALID, ARVALID, a write completion
                                    its entry, a write is set aside, a packet   from the tracking table
                                    waits for injection
tracking table     cj_ep_track      an entry is in use (the timeout sweep), a   allocation request, response flit in
                                    pipeline stage holds a valid, a ring        the reorder buffer's receive
                                    prefetch is moving                          register, ready pop, line read or
                                                                                free from the reorder buffer
reorder buffer     cj_ep_reorder    receive register, line walks, R read        response flit from the network
                                    pipeline, a data write in the last cycle    interface, data write, ready burst,
                                                                                RREADY with RVALID, BREADY with BVALID
target side        cj_ep_target     decide register, memory request             request flit from the network
                                    registers, a captured B or whole R, the     interface, BVALID or RVALID from the
                                    response emitter, a held write              memory
network interface  cj_ep_netif      staged or ejected flits, a credit count or  flit to inject from either class,
                                    ready bit to settle (not credits            received flit, returned credit
                                    outstanding)
=================  ===============  ==========================================  ======================================

A few cases needed thought:

* WVALID does not wake the request side. WREADY is high only while a burst is open, and an open burst keeps
  the section busy, so a W beat that leads its AW simply waits.
* The split, the reorder buffer and the target side raise their ready flags in the first cycle after reset,
  which takes one clock edge. Every gate is held open during reset and for one cycle after it, using one
  start flop on the free-running clock that cj_endpoint keeps and hands to the initiator. The ready flops of
  the split and the target side reset low and load their first value at that same edge, so they need no
  start flop of their own. The gates are open in reset for the same reason as the column-buffer gates, so
  that a reset held from time zero reaches the flops in simulation.
* The bellow of the reorder data memory can keep a write for one cycle after the last data flit, with
  nothing else pending. A write can only sit in the bellow if the cycle before had a write or a read. A read
  is still visible as ``meta_valid_q``, and we register the last write valid (``write_last_q``) for the other
  case.
* A stalled R or B channel (VALID high, READY low) does not hold the reorder buffer's clock. Its queues move
  only on the master's ready, which is part of the enable.
* The target side is not clocked while it only waits for the memory. BVALID and RVALID wake it, and the
  BREADY and RREADY flops were already correct when the gate closed.
* The link has no ready. A flit or credit that arrives at a gated network interface opens the gate in the
  cycle it is on the pins, so it is taken exactly as on an ungated interface. This lets the interface sleep
  with injection credits outstanding, for example while its flits wait in the router's terminal input behind
  a stalled memory. The credit manager's own ``active_o`` keeps the gate open for a class cap change or a ready
  bit that has not settled yet, and ``idle_o`` (which feeds ``STATUS.EP_DRAINED``) still waits for every
  credit.

The timeout sweep and its epoch counter run only while an entry is in use, because only then can anything time
out. The in-use count and the ring counts load only when they change.

The enables start at input pins (AXI valids, flit and credit valids) or at section state and end at the latch
of the gate, which closes at the rising edge, so they have most of a cycle. Assertions inside a gated section
sample on its gated clock and cannot see anything in a gated cycle. The endpoint_power test checks those
cycles from the outside.

Request ages
------------

A request's age grows by every cycle it waits in a router or an endpoint. Each place that holds heads
stamps a head with a free-running count as it comes in and adds (count - stamp) to the age as it leaves,
saturating at 65,535. In the router the count is the 18-bit time base. The input port stamps the head at
buffer write and the output port charges it at the transmit register. In the endpoint's network interface
the count is the wait clock, which runs only while a request waits there.

A plain difference would wrap after 65,536 cycles. We call bit 16 of the count the epoch, and every queue
that heads wait in keeps cj_epoch_count beside it. It counts the queue's heads by the parity of the epoch
they were stamped in. Heads leave a queue in the order they came, so when the epoch advances onto a parity
that still has heads counted, those heads are the oldest in the queue and were stamped at least 65,537
cycles ago. Their count moves to a stale count, and the next that many heads to leave are stale and get age
65,535. A head that is not stale has waited less than two epochs in the queue, which the 18-bit difference
covers with room to spare. Heads that are not stale come from the current epoch or the one before, older
ones first, so the counter knows the parity of the head that leaves without storing it.

The pop comes from the switch grant late in the cycle, so the counter only registers which of its three
counts the pop hit and takes it off in the next cycle. The stale flag and every count are read after that
correction, which gives the same flag in every cycle as an immediate update.

==============================  ==========================  ================================================
Queue                           Counted in                  A stale head
==============================  ==========================  ================================================
router input VC                 cj_input_port, per VC       gets age 65,535 as it is read after its grant
endpoint injection staging      cj_ep_inject                gets age 65,535 as it is sent
endpoint assembly               cj_ep_eject, one flag       keeps the mark in the ejection queue
endpoint queue to the target    cj_ep_eject                 gets age 65,535 at the target handshake
==============================  ==========================  ================================================

The held writes of the target side (cj_ep_held) use no stamp. Each of the four slots counts its write's age
up by one per cycle, saturating, which is cheaper than an epoch count for so few entries, and the slot's clock
runs anyway while it holds a write.

Assembly holds at most one packet, so a single flag does the job there. It is set when the epoch
advances onto the parity of the stamp of a head whose tail has not arrived. A stale head's time in the
later queues no longer matters, and for the others the queue to the target stamps by tail arrival for its
counts and keeps the head's own stamp for the charge.

For example, VC 2 of an input port receives head A at time 0x0F000 (epoch 0) and head B at 0x1F000 (epoch
1), and the output they need has no credit. When the time base reaches 0x20000 the epoch is 2, whose parity
has one head counted, so A is now stale. Both leave at 0x21000. A leaves with age 65,535, and B gets the
0x2000 cycles since its stamp.

After its grant a head still crosses the crossbar, and it waits there only while its output wakes. The
stamp covers that too, because the input wait of a head that is not stale is below 131,072 cycles and the
wake bound keeps the column buffer wait far below another 131,072. The counts load only when a head comes
or leaves or when the epoch advances with heads of the older parity counted, so they follow the idle-power
rules of the region they sit in.

Loopback and registers
----------------------

Port 31's output feeds its input through one register stage. On a head it swaps src and dst and sets the
lookahead from the new destination, which is the issuing terminal's port, so a packet never enters port 31
twice. Only terminals of the same router can reach it.

cj_regs decodes APB, holds the configuration and drives ``router_cfg_t`` to the router and endpoints. It
accepts routing-state writes only while ``ENABLE`` is 0 and the drained status is high. The access is checked
in its second cycle and written at the edge that completes it, together with PREADY. PREADY, the write
strobe and the interrupt registers load only when their value changes, like every other register of the
block. The event counters, the
sleep time base and the interrupt sources sit in cj_regs_counters below it. An endpoint reports route drops
with one bit per class, because its request and response staging can each drop a head in the same cycle.

cj_fifo and cj_skid keep their ready low in reset and in the first cycle after it, so no port built on them
takes a transfer while the logic behind it is in reset.

Synthesis and timing
--------------------

``make synth`` maps cj_dfr, or ``SYN_TOP`` from ``SYN_FILES``, to the ASAP7 cells of the flow's platform
with Yosys, buffers and sizes every module with OpenROAD's ``repair_design``, and times the whole hierarchy
with OpenSTA at the slow corner (RVT, SS) against the 2,604 ps clock. Yosys reads the RTL with read_slang
and ``SYNTHESIS`` defined, so the RAM wrappers and the clock gate pick their macro and cell versions.
read_slang writes one module per instance, and ``syn/dedup.py`` merges the copies that are identical once
their children are merged. The 1,731 module instances of cj_router come down to 98 distinct modules, and
the 2,428 of cj_dfr to 175. ``SYN_PARAMS`` sets top parameters of a unit timed alone, for example
``SYN_PARAMS=PortIndex=23`` for an input port with the 512-flit buffer.

=============================================  ============  ==================================================
Memory                                         Shape         Synthesized as
=============================================  ============  ==================================================
payload banks, ports 23 to 30                  256 x 256     fakeram7_256x256
payload banks, other ports                     32 x 256      fakeram7_64x256, lower half used
reorder data                                   256 x 256     fakeram7_256x256
cj_rf_1r1w arrays above 4,096 bits             512 x 9..37   fakeregfile_128x64 tiles, 4 per 64 bits of width
cj_rf_1r1w arrays above 4,096 bits             64 or fewer   fakeregfile_64x64 tiles, 1 per 64 bits of width
smaller register files, FIFOs, column buffers  any           flops
=============================================  ============  ==================================================

The register-file macro gives its read data for one cycle only, so the wrapper keeps a copy and holds the
word until the next read, as the flop model does. The 512-word arrays are the input lists and route files of
the deep ports and the tracking-table arrays of the endpoints.

Simulation takes the flop models unless ``CJ_RAM_MACROS`` is defined, which selects the macro variant with
our models of the four macros in ``dv/common/macros/``. The test plan describes the models and the tests
that run them.

Mapping
~~~~~~~

``syn/modules.py`` gives every distinct module its own Yosys run of ``syn/synth.tcl``, with the module's
children as black boxes of their ports. The runs are independent, so they go in parallel, the largest
first, up to ``SYN_JOBS`` at a time (default: all cores) and within ``SYN_MEMORY_GB`` of estimated memory
(default 12). Every module netlist is kept in ``SYN_CACHE`` (default ``synth_cache`` beside the build
folder) under a hash of the module's RTLIL text, its children's hashes, the script and the tool version.
Source locations are left out of the hash, and the names that read_slang numbers across the whole design
(``$procmux$9222``) and the port numbers are numbered afresh, so an edit in one module maps only that module
and its parents again. Several build folders can share one cache, and two runs can fill it at the same time.

abc is given the driving cell and load of the flow (BUFx2 and 3.9 fF), so it buffers and sizes inside each
module. Its choices depend on the names Yosys generates, which in one Yosys run for the whole design are
numbered across all modules. So the per-module netlist is not identical to the one a single run gives,
although the steps are the same. For cj_router the single run gave 4,222,344 cells and the per-module runs
4,217,415 (0.1% fewer). 12 of the 98 modules came out with the same cells, and the others differ by up to
4% (cj_sa_input_pick, 1,012 against 1,051 cells). The single run took 13 minutes on one core and 2.0 GB. The
per-module runs took 14 minutes with five at a time and 1.3 GB at most for one run, because cj_vc_alloc
alone takes that long. The machine was heavily loaded in both runs.

Buffering
~~~~~~~~~

OpenROAD holds about 5 KB per cell of a flat netlist, so the router (4.2 million cells) does not fit in one
run on a 24 GB machine. ``syn/repair.tcl`` repairs each distinct module in its own OpenROAD run instead,
children before parents, with the flow's settings: the cells and macros with their LEF views, the
platform's wire RC and ``dont_use`` list (the x1p, xp, SDF and ICG cells), one tie cell per load
(``repair_tie_fanout``) and ``repair_design -pre_placement``, which buffers by gain. The cells set no
fanout limit. Nothing is placed, so wires have no length and the wire RC does not enter the figures.

Each child enters its parent's run as a cell, so the parent's run buffers the nets that join child
instances as a flat run would (a credit manager's ``can_send`` into 197 loads of the switch allocator, for
example). The cell's Liberty view gives every input the capacitance it loads in the child's repaired
netlist and lets every output drive like a BUFx2, the cell the SDC puts on the far side of a port. Its LEF
view is a bare abstract with the child's pins. OpenSTA's ``write_timing_model`` gives exact arcs, but it
took half of every module run on the input ports and its time grows with the inputs times the module's
size, and the parent's repair only needs loads and drive. A few details keep the pieces consistent:

- Module inputs are driven by BUFx2 and outputs loaded with 3.9 fF, as in ``syn/cj_dfr.sdc``. The real load
  of an output is seen and buffered in the parent.
- ``repair_design`` does not buffer a net driven by a port before placement. So an input whose loads exceed
  3.9 fF gets a BUFx2 at the port, and the tree starts there. In the parent the input is then one light pin.
- A gated clock leaves a child on a ``*clk_o*`` pin, which the model shows as a data output. Those pins are
  declared clock sources, or the gated clock net would be buffered as data.
- The abstracts are CLASS CORE, because ``repair_design`` leaves the nets of block pins alone.

The repaired modules are joined under the original top, and ``syn/timing.tcl`` times the hierarchy with
OpenSTA alone, with the platform's Liberty files and none of the models. It fails when the cell count of
the joined netlist differs from the sum over the module runs. Repairs are cached like the mapping, keyed by
the module's mapped netlist and its children's repairs.

Clocks are ideal and only data pins are timed. The reset is false-pathed and recovery and removal checks are
off, because the reset tree is not buffered yet. Every input and output has 1,042 ps (40% of the cycle)
outside the block, which leaves 1,562 ps from a pin to the first flop and 520 ps for a path that passes
from an input straight to an output. The one exception is ``cfg_i`` of a router or endpoint timed alone.
It is driven by the cj_regs flops in cj_dfr, so we give it 350 ps: about 100 ps for the flop's clock to
output into a buffered load and 250 ps for the route from cj_regs to the farthest port of the router. The
layout constraints use the same figure.

Reports
~~~~~~~

Flops are named after the register bit they hold (``stage_group_q[3]_reg``), and the endpoints of one
register or port bus, over every bit and instance index, form a kind. The report lists the worst slack and
the failing count of every kind and the worst path of the 60 worst kinds, because a plain list of the worst
endpoints was filled by one wide bus. It also lists every pair of input and output buses joined by a
combinational path, with its worst slack. ``syn/summary.py`` prints the repair counts, the worst and total
negative slack, the failing endpoints, the 30 worst kinds with the modules where their worst paths start and
end, and those kinds grouped by start and end module with the pins of the worst path. It also lists the
nets in every parent that join child instances, with their fanout and worst slew before and after the
parent's repair. For the max-slew violations of the joined netlist it finds the pin that drives each
violating net, its leaf loads and their capacitance, and sorts the nets into those driven from a pin that
violates too, those that leave the driver's module and would be within the limit if a BUFx2 drove them (as
the parent's repair assumed), those that would not, and those that stay inside one module. It writes the
kinds and groups as a table to ``summary.md`` in the build folder.

The kinds mix every start point, so the paths that start at ``cfg_i`` get a section of their own. For
every kind that the ``cfg_i`` ports reach, it gives the worst slack of a path from ``cfg_i``, the number of
endpoints reached and the number failing, followed by the worst of those paths in full. A top without
``cfg_i`` ports (cj_dfr) says so in that section.

The summary fails when the report, a section, a count or the list of joining nets is missing, when a path or
a line of the ``cfg_i`` section cannot be parsed, when the ``cfg_i`` counts do not add up or its worst path
disagrees with its kinds, when the slew trace does not account for every violating pin or when OpenSTA
reported an error.

Every step writes its wall time and peak memory to ``times.txt`` in the build folder, and
``repair_modules.txt`` gives each module's cells, area, violations, run time and memory.
``SYN_TIMING_ONLY=1`` repeats the repair and timing on the netlist of an earlier run, which takes no time
for the modules found in the cache. ``SYN_LOCK`` names a lock file that the OpenSTA step takes with
``flock``, so the 15 GB of a whole-router run do not meet another large job (the wall time of that step in
``times.txt`` then includes the wait). To time a branch of the router
again with the modules of earlier runs::

   make synth SYN_TOP=cj_router SYN_FILES=rtl/router.f BUILD=/path/to/build SYN_CACHE=/path/to/cache \
     SYN_LOCK=/path/to/lock


Gate-level netlist
~~~~~~~~~~~~~~~~~~

``syn/netlist.sh OUT TOP FILE-LIST`` maps a design with the same module runs and cache and stops at the
joined netlist (``SYN_MAP_ONLY=1`` of ``syn/synth.sh``), without repair or timing. It writes ``TOP.v`` and
``cells.txt`` (cells and macros of the whole hierarchy) and fails when an instance is neither an ASAP7
cell, one of the four macros nor a module of the netlist. The top needs a configuration of its own, so
``dv/netlist/netlist_node.sv`` wraps cj_dfr at the eight-port size of ``cj_test_cfg_pkg::EightPortCfg`` with
packed ports. ``make netlist`` synthesizes it this way and simulates it (see the test plan).
``syn/cj_syn_router8.sv``, the eight-port router of ``make power``, does the same for cj_router alone (534,561
cells, 4 fakeram7_256x256, 12 fakeram7_64x256 and 24 fakeregfile_128x64), and the product-size router, whose
ports are packed already, needs no wrapper::

   syn/netlist.sh build/router_netlist cj_syn_router8 syn/slices.f
   syn/netlist.sh build/router_netlist cj_router rtl/router.f

Timing across units
~~~~~~~~~~~~~~~~~~~

A unit timed alone gives its ports the 40% budget whatever drives them. Where that says too little, we time
a slice of the design with the real logic on both sides. The slices are small wrappers in ``syn/``, listed
with the RTL in ``syn/slices.f``:

=======================  =====================================================================================
Wrapper                  Contents
=======================  =====================================================================================
``cj_syn_counters``      one cj_endpoint and cj_regs. The endpoint's event flops drive the counter inputs of
                         all eight terminals, so the shared sums and the interrupt logic see flops on every
                         input, and cj_regs drives the endpoint's ``cfg_i``.
``cj_syn_progressive``   cj_ugal and ``Ports`` input ports from ``FirstPort`` (default one port, port 8), with
                         the re-evaluation table of cj_ugal on ``reeval_i``.
``cj_syn_drain``         one crossbar output, its link guard and its output port, from the column buffers
                         through the packet drain into the transmit register.
``cj_syn_inject``        one cj_endpoint and the input port of its terminal (router port 0), joined as in
                         cj_dfr, so the endpoint's injection flops drive the input port's receive logic.
=======================  =====================================================================================

The counters and progressive slices meet the clock register to register with room to spare. Their figures
below come from the earlier flow, which repaired the flat netlist in one OpenROAD run, and the counters rows
were taken before the endpoint's cut-through change. They come from ``make synth SYN_FILES=syn/slices.f``
with ``SYN_TOP`` set to the wrapper, and the slack of the named paths from an OpenSTA query on its repaired
netlist:

===========================================================  ===========  ========  =========
Path                                                         Slice        Arrival   Slack
===========================================================  ===========  ========  =========
endpoint event flop to the route-drop sum register           counters     1,005 ps  +1,590 ps
endpoint event flop to its own counter                       counters     732 ps    +1,838 ps
cj_regs configuration flops to the endpoint's route pick     counters     2,216 ps  +369 ps
estimate flops to the re-evaluation table of cj_ugal         progressive  1,086 ps  +1,479 ps
cj_ugal table through cj_progressive to the input list       progressive  1,055 ps  +1,540 ps
cj_ugal table through cj_progressive to ``rx_head_ports_o``  progressive  907 ps    +655 ps
``link_up_i`` through the input port to ``active_o``         progressive  1,327 ps  +235 ps
===========================================================  ===========  ========  =========

On the same RTL the configuration path had +439 ps in the endpoint timed alone with ``cfg_i`` at the clock
edge, so in the slice the clock-to-output of the cj_regs flops and their buffering cost 70 ps. The slice has
no wires, so the route from cj_regs across the die is not in that figure, and the constraints allow 350 ps
for both. The worst path left in the counters slice starts at a pin that keeps its unit budget,
``sleep_ack_i`` into the sleep time base of cj_regs (+250 ps). Before the re-evaluation table held the compare
results, the two progressive paths reached the input list at 1,422 ps and the head report at 1,168 ps.

In the slice the table of cj_ugal feeds one input port, and in the router it feeds 23. With four ports
(``SYN_PARAMS=Ports=4``) the head report arrives at 939 ps and the input list at 1,092 ps, and a tree for 23
ports needs about one buffer stage more.

The slack of the two paths that leave the slice is taken against the output budget, which is far from what
the router puts behind them. ``rx_head_ports_o`` goes into a 32-input OR per output, then the busy input of
the output port and its clock enable (267 ps in cj_output_port timed alone), and one OR in the power manager
to the enable of the output clock gate. The ICG cell (ICGx1) wants its enable 55 to 155 ps before the clock,
depending on the slews. Adding up these pieces puts the enable near 1,400 ps, more than 1,000 ps before the
gate needs it. ``link_up_i`` comes from a pin of cj_dfr, and the input port's ``active_o`` meets only one OR
before the input clock gate, so that enable also arrives near 1,400 ps.

The counters, drain and injection slices were timed again with the per-module flow on the current RTL.
Every register endpoint meets the clock in all three. Only pass-throughs fail, judged against the 520 ps
unit budget:

=============  =================  ==============  ==========================  =====================================
Slice          Cells              Worst register  Register into the far unit  Failing pass-throughs
=============  =================  ==============  ==========================  =====================================
counters       333,112 / 395,301  +195 ps         event flop to route-drop    none
                                                  sum +1,395 ps
drain          81,885 / 92,569    +546 ps         transmit register +703 ps   ``time_i`` to ``events_o`` (-460 ps)
injection      303,682 / 353,992  +194 ps         input port +2,137 ps,       ``port_down_i`` to ``active_o``
                                                  credits back +1,457 ps      (-560 ps), ``avoid_valid_o`` (-508 ps),
                                                                              ``conflict_o`` (-286 ps) and
                                                                              ``avoid_bank_o`` (-210 ps)
=============  =================  ==============  ==========================  =====================================

Cells are given from Yosys and after repair. The slices have 60,814, 18,111 and 55,904 timed endpoints.
The injection path runs from the endpoint's ``tx_flit_o`` flops into the receive registers of the input
port, and the credits from the input port's ``credit_q`` into the endpoint's credit manager. The register
figures come from an OpenSTA query on each repaired netlist (``report_checks -through`` the joining pins). The worst register endpoint of the drain slice is the idle timer of the output port behind
``time_i``, and that of the injection slice is the endpoint's inject stage behind ``estimate_i``. In the
router ``port_down_i`` comes from link-state flops and the four outputs go to flops of the allocators and
the power manager, so those paths are timed whole only in the router run below.

Endpoint timing
~~~~~~~~~~~~~~~

Every AXI output of cj_endpoint leaves from a flop, AWREADY and ARREADY through the ENABLE gate below (see
`Request side and tracking table`_, `Reorder buffer`_ and `Target side`_). So do ``tx_flit_o``,
``rx_credit_o`` and the event outputs, and a cluster and its memory can be wired to the endpoint directly. ``drained_o`` is decoded from flops of the three sections
and depends on no input. The report of the endpoint lists one pair of buses that are still joined by a
combinational path:

===========================  ===========  ===========================================================
Path                         Slack        Reason
===========================  ===========  ===========================================================
``cfg_i`` to ``slv_resp_o``  +1,162 ps    AWREADY and ARREADY are ANDed with ``CTRL.ENABLE``, which
                                          comes straight from a cj_regs flop. A copy of ENABLE in the
                                          endpoint would make it act a cycle later than the register
                                          rules allow, and the gated request side would have to open
                                          its clock on every change of ENABLE to keep the copy true.
===========================  ===========  ===========================================================

The endpoint meets the clock at the slow corner with ``cfg_i`` arriving 350 ps into the cycle. The figures
below come from ``make synth SYN_TOP=cj_endpoint SYN_FILES=rtl/endpoint.f`` on the current RTL. We timed its
netlist a second time with ``SYN_TIMING_ONLY=1`` for the report's ``cfg_i`` section, and both timings gave
the same figures:

==========================  ==========  ============
Figure                      From Yosys  After repair
==========================  ==========  ============
cells                       400,444     468,979
area (cells and macros)     83,674 µm²  90,737 µm²
max slew violations         4,992       0
max capacitance violations  5           0
==========================  ==========  ============

None of the 73,219 timed endpoints fails, and the worst slack is +93 ps, on a path from ``cfg_i``. The next
kind is the injection staging, with +194 ps behind ``estimate_i``. ``estimate_i`` leaves the broadcast flops
of cj_ugal in cj_dfr, so its 1,042 ps budget is generous.

The ``cfg_i`` ports reach 9,686 endpoints in 92 kinds. The tightest are:

========================================================  =================  =========
Endpoint kind                                             Slack from cfg_i   Endpoints
========================================================  =================  =========
route registers of the Valiant pick (``u_detour/route``)  +93 ps             18
read data of the eject banks                              +815 ps            512
eject descriptor counts                                   +837 ps            5
eject pending flags                                       +856 ps            30
injection staging (``u_stage/mem_q``)                     +1,145 ps          180
``slv_resp_o``                                            +1,162 ps          2
target table (``u_target/table_q``)                       +1,221 ps          5,568
========================================================  =================  =========

The worst path starts at bit 1 of ``GROUP_COUNT`` and runs through the choice of the Valiant intermediate
group in the inject stage's route computation, reaching the flop at 2,492 ps. ``IDS`` give the next two starts
(+254 ps and +282 ps into the same flop). These registers are RWD and change only in a drained node, but we
time their paths in a single cycle like the rest. Of the fields that may be written under traffic,
``LIFETIME`` has the worst path (+815 ps, into the eject banks), followed by ``UGAL_THRESHOLD`` (+1,145 ps),
``CTRL.ENABLE`` (+1,162 ps), ``TIMEOUT`` (+1,360 ps) and ``MODE`` (+1,871 ps). These per-field figures come
from an OpenSTA query on the repaired netlist (``find_timing_paths -from`` the bits of each field).

Registering the AXI outputs was measured on an earlier RTL with ``cfg_i`` at the clock edge:

=========================  =================  ===================  ===========  ===============
Netlist                    Cells              Area                 Worst slack  ``slv_resp_o``
=========================  =================  ===================  ===========  ===============
decoded ready flags        267,285 / 308,736  64,265 / 68,464 µm²  +311 ps      +612 ps
registered AXI outputs     266,533 / 307,976  64,226 / 68,422 µm²  +240 ps      +1,420 ps
=========================  =================  ===================  ===========  ===============

Cells and area are given from Yosys and after repair. In both runs the worst path was ``estimate_i`` to
the inject stage and no endpoint failed. With the outputs registered, ``mst_req_o`` went from +1,376 ps to
+1,416 ps, and the paths from ``slv_req_i`` into the split's state registers got longer (worst +1,120 ps
before, +941 ps after, against 1,562 ps), because the W beat also steers the ready flops. The second run
left 16 pins up to 1.2 ps over the 320 ps slew limit on two RID bits of ``mst_resp_i``, input-port nets
that ``repair_design`` does not buffer. The current run leaves none.

Router timing
~~~~~~~~~~~~~

``make synth SYN_TOP=cj_router SYN_FILES=rtl/router.f`` maps and repairs the whole router with the
per-module flow. The figures are sums over the module runs, each module counted once per instance:

==========================  ===================  ===================
Figure                      From Yosys           After repair
==========================  ===================  ===================
cells                       4,218,028            4,871,908
area (cells and macros)     755,213 µm²          828,960 µm²
max slew violations         22,014               59 in the module runs, 4,432 in the joined netlist
max capacitance violations  93                   0
==========================  ===================  ===================

Numbering the heads from the first column-buffer stage saved 2,944 cells from Yosys and 3,872 after repair
against the RTL before it (4,220,556 and 4,875,237). On a machine shared with a CI run, mapping the whole
router from an empty cache took 4 minutes, the repairs 41 minutes (cj_crossbar and cj_vc_alloc about half an
hour each, because every row-bus bit fans out to 32 column buffers) and the OpenSTA step 16 minutes at a
peak of 16.4 GB (about 3.4 KB per cell), so that step runs under ``SYN_LOCK``. With the cache filled, the
change to the column buffers mapped and repaired again only cj_column_buffer, cj_xbar_output, cj_crossbar
and cj_router.

With the heads of a VC offered one per cycle, the router (4,337,743 cells from Yosys, 5,014,755 after repair)
misses on one output and meets on every register. 32 of its 773,636 endpoints fail, all of them
``wake_event_o``, worst -153 ps. That path starts at bit 646 of the re-evaluation table, one of the unbuffered
bits of `Buffering`_, and runs through an input's divert decision and its head report, the 64-way OR of the
busy flag and the output port's wake logic to the port, against the 1,042 ps the constraints leave outside.
cj_dfr leaves ``wake_event_o`` open, because cj_regs counts wakes from the handshake pins, so in the node the
path ends nowhere. Every register endpoint meets, the worst being the credit managers' pool counts (+16 ps),
and from ``cfg_i`` only ``wake_event_o`` fails (-56 ps), the next kind having +215 ps. The figures below, up
to the end of `Configuration paths`_, are from the run before that change, in which the router met the clock.

Before the change, the router met the clock at the slow corner with ``cfg_i`` arriving 350 ps into the cycle. None of its
768,596 timed endpoints failed. The worst kind is ``wake_event_o`` (+12 ps), on a path from ``cfg_i`` (see
`Configuration paths`_), and the next is the pool counts of the credit managers (+100 ps, from the link
guard's state). The paths from the receive pins through the bank-avoid flags and the grant end at flops that
the grant only loads or counts:

========================================================  ==========  ==========
Endpoint kind                                             Before      Now
========================================================  ==========  ==========
``next_seq_q`` of the crossbar outputs                    -79 ps      +1,680 ps
sequence numbers in the first column-buffer stage         -49 ps      removed
``wake_event_o``                                          +47 ps      +12 ps
pool counts of the credit managers                        +105 ps     +100 ps
column reservation counts (``reserved_q``)                            +269 ps
registers of the switch input picks                                   +276 ps
epoch counts of the input ports                                       +386 ps
first column-buffer stage (``stage1_select_q``)                       +449 ps
========================================================  ==========  ==========

The before figures are the ones recorded for the run on the RTL before the heads were numbered in the
column buffers, with ``cfg_i`` at the clock edge, and name only the first four kinds. The path to
``next_seq_q`` now starts at the flops of the first column-buffer stage and passes only the adder over the
eight rows, so most of the cycle is left. Right after that change ``wake_event_o`` had +47 ps from the
re-evaluation table, with ``cfg_i`` at the clock edge. Its worst path now starts at ``cfg_i``.

The figures under Now and in the table above come from the current RTL with ``cfg_i`` at 350 ps. We timed
its netlist a second time with ``SYN_TIMING_ONLY=1`` for the report's ``cfg_i`` section, and both timings
gave the same figures. The OpenSTA step peaked at 16.5 GB.

Before the change the router missed the clock by 79 ps. The total was -4,925 ps, and 150 of 769,812
endpoints failed, all in two kinds: the sequence numbers of the crossbar outputs (``next_seq_q``, -79 ps,
89 endpoints) and the sequence numbers in the first stage of the column buffers (-49 ps, 61). Both worst
paths started at ``rx_flit_i``, which the SDC gives 1,042 ps outside the block, passed the bank-avoid flag
that the input port forms for the bellow from the flit on the pins, and reached the sequence registers
through the switch grant. Taking the avoid decision from the receive register instead would cost a cycle
on the progressive hop, which is already at the 10-cycle limit. We number the heads a cycle after their
grant instead (see `Crossbar`_), which costs no cycle because the flit reaches its column buffer two cycles
after the grant. The next kinds in that run were ``wake_event_o`` (+47 ps, from the re-evaluation table of
cj_ugal through the head report and the busy flag) and the pool counts of the credit managers (+105 ps,
from the link guard's state).

The RTL before the round of timing changes ahead of that gave -319 ps and -75,483 ps, with 1,343 of
768,212 endpoints failing in 13 kinds: ``wake_event_o`` (-319 ps), the epoch counts and stale flags of the
input ports (-175 ps and -72 ps), the registers of the switch input picks (-78 to -89 ps) and the same two
crossbar kinds (-91 ps and -60 ps). The changes described under `Allocation timing`_, `Output side timing`_
and the input port removed all but the crossbar kinds.

Configuration paths
'''''''''''''''''''

``cfg_i`` reaches 144,458 of the router's endpoints in 98 kinds, and none fails. The tightest kinds from
``cfg_i`` are:

==================================================  =================  =========
Endpoint kind                                       Slack from cfg_i   Endpoints
==================================================  =================  =========
``wake_event_o``                                    +12 ps             32
``conflict_event_o``                                +249 ps            32
column reservation counts (``reserved_q``)          +328 ps            1,024
column clock gates of the power manager             +356 ps            32
registers of the switch input picks                 +368 ps            160
input list window (``window_q``)                    +417 ps            4,368
input list entries (``entry_o``)                    +436 ps            13,104
output clock gates of the power manager             +903 ps            32
==================================================  =================  =========

The worst path starts at bit 1 of ``GROUP_COUNT``, which the receive stage of an input port compares with the
destination group of the head in its receive register to decide a drop. It continues through the head report,
the OR over the inputs and the busy term of output port 29, and reaches ``wake_event_o`` at 1,550 ps, against
the 1,562 ps that the output budget leaves. cj_dfr leaves ``wake_event_o`` open, because cj_regs counts wakes
from the sleep handshake, so in the node this path ends at no flop. ``conflict_event_o`` feeds the bellow
conflict counters of cj_regs.

The fields behind the tightest paths are all RWD and change only in a drained node: ``GROUP_COUNT`` (+12 ps),
``PORT_CFG`` (+71 ps), ``ROUTER_COUNT`` (+107 ps) and ``IDS`` (+133 ps), each to ``wake_event_o``. Of the
fields that may be written under traffic, the router reads ``IDLE_TIME`` (worst +764 ps, to ``wake_event_o``),
``UGAL_THRESHOLD`` (+1,208 ps, into the re-evaluation table) and ``SLEEP_PENALTY`` (+1,318 ps, into the
estimates of cj_ugal). These per-field figures come from an OpenSTA query on the repaired netlist
(``find_timing_paths -from`` the bits of each field), which also gave the path through the table below.

Slew violations
'''''''''''''''

The 59 violations left by the module runs are all in the run of cj_router's top module, and all on nets of
the re-evaluation table. cj_ugal drives ``table_o`` into the ``reeval_i`` pins of all 32 input ports, and
``repair_design`` leaves every one of those 712 nets as it is: the join list of that run shows each with its
32 loads and the same slew before and after the repair. Bits 640 to 703 load the most (about 3.5 fF per
input port that reads them, 80 fF in all), and 59 of them stay between 324 and 572 ps against the 320 ps
limit. That slew is computed with the BUFx2 that the model of cj_ugal drives with, so these 59 are not an
artifact of the model but nets that the pre-placement repair does not buffer. Running the steps of
``syn/repair.tcl`` again on the mapped top module with a second, plain ``repair_design`` after the first
gave the same 59 violations, and the second pass inserted no buffer. Why the repair leaves this bus alone
while it buffers other nets between children in the same run has not been traced. The joined netlist is
timed with these slews as they are, and they matter: the worst path through the table, to ``wake_event_o``
(+47 ps), starts at bit 646, one of the 59 nets.

In the joined netlist OpenSTA counts 4,432 violating pins, and the slew trace of the report puts every one
of them on the same bus. They sit on 49 nets driven by INVx2 and INVx3 cells inside cj_ugal onto
``table_o``, each with 69 to 116 leaf loads in the input ports (45 to 81 fF), and a BUFx2 would drive each
of those loads over the limit as well (572 ps with the real driver against 576 ps with a BUFx2 on the worst
net). No violation comes from the drive that the model gives a child, and none sits inside one module. The
other ten nets of the 59 stay under 320 ps with their real driver. Buffering the table bus, in the flow or
with a registered copy per group of input ports, is therefore all that is left to clear the slews, and it
has not been done.

cj_dfr has not been timed whole. With the router at 4.9 million cells after repair and each endpoint near
469,000, it comes to about 8.7 million cells, and at the 3.2 KB per cell measured on the slices its OpenSTA
step would need about 28 GB, more than this 24 GB machine has. The paths between the router, the endpoints and
the register block are therefore timed in the slices of `Timing across units`_.

The runs before the repair step had only abc's buffering, and the summary then estimated which failures a buffered cross-module net would remove, at 50 ps per factor of
ten in fanout. After the allocation stage registered its VC grant and moved the credit check to
the switch input pick, ``make synth SYN_TOP=cj_router SYN_FILES=rtl/router.f`` gave a worst slack of -946 ps
and a total of -2,820,668 ps, with 14,847 of 762,916 endpoints failing. Its worst paths run from ``link_up_i``
through ``can_send`` into the registers of the switch input picks, and about 13,000 of the failing endpoints
would pass with the nets that fan out into other modules buffered, by that estimate. The run before
those changes is described below. It gave a worst slack of
-1,510 ps and a total of -31,252,676 ps, with 33,405 of 760,964 timing endpoints failing. Every failing
path runs through switch allocation. It starts at a credit manager's counters, at the pool sizes of
``cfg_i`` or at ``link_up_i``, forms ``can_send`` in cj_credit_mgr, passes the row and output picks of
cj_switch_alloc, and ends wherever the switch grant, the credit draw or the crossbar grant is used. The
pool check of cj_credit_mgr depends on ``link_up_i``, so with the 1,042 ps input budget the worst paths start
at that pin. The run before the changes below gave -2,477 ps and -58,916,096 ps, with 33,480 endpoints
failing. Its netlist timed again with ``link_up_i`` false-pathed, as an experiment, gave -1,823 ps with the
same 33,480 endpoints failing, all behind ``can_send``.

======================================================  ===========  =================
Module where the failing paths end                      Worst slack  Failing endpoints
======================================================  ===========  =================
cj_power_mgr (output, allocator and column gates)       -1,510 ps    96
cj_credit_mgr                                           -1,442 ps    2,560
cj_epoch_count (in cj_input_port)                       -1,403 ps    4,464
cj_link_guard                                           -1,332 ps    832
cj_xbar_output and cj_column_buffer                     -1,284 ps    4,288
cj_switch_alloc (input picks and row arbiters)          -1,174 ps    2,720
cj_input_list                                           -1,034 ps    16,512
cj_input_port                                           -974 ps      792
cj_vc_alloc                                             -804 ps      1,141
======================================================  ===========  =================

The allocator units have changed since this run (see `Allocation`_). For the units after the allocation
stage we
measured how long each path takes once the late signal has arrived, and compared that with the 40% of the
cycle (1,042 ps) that the unit budget gives the far side of a port. In the run before, the epoch count of
the input port took 1,038 ps from ``sa_grant_i`` to its counters, which is the whole share, so we changed it
to form its counts with and without the pop and let the pop only select. We did the same for the window of
the input list. In the router the epoch count then took 725 ps after ``sa_grant_i`` and the window 253 ps
(587 ps before). abc maps each module against the whole clock and does not know that the pop arrives late,
so it still folded the pop into the counter logic. The epoch count now only registers the pop and takes it
off in the next cycle (see `Request ages`_), and the input port tells a head grant from its registered send
state, because the switch grants a head only outside a packet. Timed alone with ``sa_grant_i`` at 1,042 ps
(``make synth SYN_TOP=cj_input_port SYN_FILES=rtl/router.f SYN_PARAMS=PortIndex=23``):

==========================  ======  ======
Flops after ``sa_grant_i``  Before  After
==========================  ======  ======
epoch count                 966 ps  294 ps
list window                 375 ps  359 ps
read registers              432 ps  368 ps
send state                  445 ps  339 ps
==========================  ======  ======

The other paths after the allocator fit their share (times from the router run):

=====================================  ==========================  =============================
Path after the late signal             Signal                      Time to the flop
=====================================  ==========================  =============================
link guard flit counts                 ``draw``                    607 ps
crossbar sequence numbers              crossbar grant              651 ps
input port read registers              ``sa_grant_i``              211 ps
clock gate enables                     allocator and column busy   34 to 52 ps
=====================================  ==========================  =============================

The paths that we expected to be long pass in the router: the transmit register with the age add (+233 ps),
the sleep request (+219 ps), the idle timer (+311 ps), and the slot pools and route computation of the
input ports, which are not among the worst kinds.

The module boundaries cost time on wide nets. Each credit manager drives ``can_send`` into 197 loads of the switch
allocator through one OR2x2 at 497 ps (an INVx1 at 942 ps in the run before, which abc mapped differently),
and the time base register reaches the 64 input and output ports through one INVx1 with 257 loads at
1,082 ps, which leaves the sleep request with only +219 ps. By the same estimate no failing kind would
pass with those nets buffered, so the failures are logic depth.

Output side timing
~~~~~~~~~~~~~~~~~~

A clock-gate enable is timed like a flop input. OpenSTA checks the ``ENA`` pin of ``ICGx1_ASAP7_75t_R``
against the rising clock edge with the setup time from the slow-corner Liberty file of the platform. Over its
table that setup is 43 to 155 ps, and at the slews of these runs it is 55 ps, so an enable formed in the
router must arrive by 2,549 ps. A unit timed alone has its ``active_o`` as an output, so a path from one of
its input pins to the enable gets the 520 ps pass-through budget instead.

The output port's enable used to include the idle-timer compare against ``time_i``, an 18-bit subtraction
and a compare, and failed that budget by 436 ps. It now reads the registered expiry flag (see `Output port
and power`_), so ``time_i`` only reaches flops. The flit on ``flit_i`` left the port's busy term as well,
because ``busy_i`` from the router already covers it. In the link guard the state change inside the enable
is formed without the draw, and the draw from the VC allocator enters only the final OR. The figures come
from ``make synth SYN_FILES=rtl/router.f`` with ``SYN_TOP`` set to the unit, and from ``make synth
SYN_TOP=cj_syn_drain SYN_FILES=syn/slices.f``:

================================================  ==============  ==========  ==========
Path                                              Run             Before      After
================================================  ==============  ==========  ==========
``time_i`` to ``active_o``                        cj_output_port  -436 ps     no path
``idle_time_i`` to ``active_o``                   cj_output_port  -41 ps      +58 ps
``sleep_ack_i`` to ``active_o``                   cj_output_port  +166 ps     +187 ps
``flit_i`` to ``active_o``                        cj_output_port  +230 ps     +239 ps
``busy_i`` to ``active_o``                        cj_output_port  +253 ps     +300 ps
``time_i`` to the idle timer and sleep request    cj_output_port  +570 ps     +436 ps
``draw_valid_i`` to ``active_o``                  cj_link_guard   +168 ps     +316 ps
``flit_i`` to ``active_o``                        cj_link_guard   +333 ps     +385 ps
worst path of the slice                           cj_syn_drain    -436 ps     +58 ps
registers to the output port's enable             cj_syn_drain    1,067 ps    807 ps
================================================  ==============  ==========  ==========

The last row is an arrival time, not a slack. ``idle_time_i`` is now the worst pin of the output port, but in
the router it is the ``IDLE_TIME`` field of ``cfg_i``, which arrives 350 ps into the cycle, and its worst
path there has +764 ps.
The worst ``time_i`` path to a flop now ends at the expiry flag (before, at the idle timer's start), and it
has room to spare, because in the router the time base leaves a flop instead of arriving 1,042 ps into the
cycle. cj_power_mgr alone meets with 1,451 ps to spare, since every enable is one OR of the region's reports.

In the router the output and column enables pass that OR (55 ps) on their way to the gate, so they must leave
the units by about 2,490 ps. In the drain slice the draw, the crossbar grant and the busy flag take about
220 ps from their pins to the enables, and ``link_up_i`` and ``sleep_ack_i`` about 430 ps. The draw, grant
and busy flag must therefore arrive by about 2,270 ps and the two link pins by about 2,060 ps. These bounds
are derived from the unit runs and have not been checked on a timed router.

Allocation timing
~~~~~~~~~~~~~~~~~

Several allocator outputs follow their inputs in the same cycle, so a unit timed alone gives those
pass-throughs only 520 ps. Their sources and sinks are flops in other units, though, and what counts is the
whole path. We time it in two slices with the real logic on both sides. ``cj_syn_alloc`` closes the loop
from the credit managers' ready bits through the VC output pick and the draw back into the counters, with
every allocator slice and credit manager behind a clock gate enabled as in the router. ``cj_syn_switch``
puts both allocators between one row of real input ports (ports 8 to 11) and one real output (its crossbar
column, credit manager, link guard and output port, port 8), again behind the router's gates. The rest of the
router is stood in for by flops, which is what drives and samples these signals in the router.

The late signals and where they come from:

========================  ============================  ===================================================
Signal                    Source                        Sink in the same cycle
========================  ============================  ===================================================
``avoid_valid_i``,        bellow of the input port,     switch grant into the input port (list pop, epoch
``avoid_bank_i``          from the receive pins         count, read registers) and crossbar grant
``va_grant_i``            VC grant register             switch grant
``send_i``                input port packet register    switch grant (body flits)
``cand_i``                input list window and the     VC input pick
                          offered counts
``va_refuse_o``           decision and grant registers  VC candidates of the input port, which roll back in
                          of cj_vc_alloc                the refusal cycle, and the VC input pick
``next_i``                input list window             copy 1 of the switch input pick
``draw_o``                VC output pick                credit counters and ready bits
``draw_valid_o``          VC requests                   output clock gate, link guard count
========================  ============================  ===================================================

The credit manager's enable used to contain the draw, which comes from the end of the output pick, so in
``cj_syn_alloc`` it reached the clock gate's enable 2,397 ps into the cycle. The gate (ICGx1, slow corner)
needs 53 ps of setup at these slews, which left about 110 ps after the OR in cj_power_mgr. With the draw left
out and ``draw_valid_o`` opening the gate instead, the enable arrives at 1,570 ps with +981 ps of slack.

The switch grant used to be formed per output and then ORed over all 32 outputs for each input, so the bank
flags passed that OR. Now the grant to the input is taken from the path of the one output that the head
asks for, and the crossbar grants are formed beside it.

============================================  =====================  ==========  =========
Path                                          Run                    Before      After
============================================  =====================  ==========  =========
``avoid_bank_i`` to ``sa_grant_o``            cj_switch_alloc alone  -140 ps     +3 ps
``avoid_valid_i`` to ``sa_grant_o``           cj_switch_alloc alone  -112 ps     +21 ps
``avoid_bank_i`` to ``xbar_grant_o``          cj_switch_alloc alone  -96 ps      -5 ps
``va_grant_i`` to ``sa_grant_o``              cj_switch_alloc alone  -248 ps     -135 ps
``send_i`` to ``sa_grant_o``                  cj_switch_alloc alone  -193 ps     -120 ps
``va_grant_i`` to ``xbar_grant_o``            cj_switch_alloc alone  -228 ps     -202 ps
``draw_i`` to ``active_o``                    cj_credit_mgr alone    -61 ps      no path
``state_i`` to ``active_o``                   cj_credit_mgr alone    -195 ps     -146 ps
credit manager enable at the output gate      cj_syn_alloc           about +110  +981 ps
ready bits to draw to counters (worst flop)   cj_syn_alloc           +118 ps     +72 ps
============================================  =====================  ==========  =========

In ``cj_syn_switch`` every failing endpoint starts at the receive pins and runs through the bank-avoid
flags of the bellow. Before these changes 80 of 60,437 endpoints failed (worst -70 ps), after them 40
(worst -14 ps). The last column is the current RTL, with the path hint below and the packet numbers taken
from the first column-buffer stage (see `Crossbar`_). None of its 59,866 endpoints fails, and the worst is
+113 ps on the pool counts of the credit manager, behind the link guard's state:

=========================================================================  ==========  ==========  ==========
Path in cj_syn_switch                                                      Before      After       Current
=========================================================================  ==========  ==========  ==========
avoid flags, tail in progress, path hint, switch input pick registers      -70 ps      -14 ps      +355 ps
avoid flags, crossbar grant, packet numbers of cj_xbar_output              -63 ps      +34 ps      +1,680 ps
avoid flags, crossbar grant, column reservation count                                              +389 ps
avoid flags, crossbar grant, first column-buffer stage                                             +570 ps
avoid flags, switch grant, epoch count of the input port                   +8 ps       +196 ps     +483 ps
VC output pick, draw, credit manager enable, output clock gate             +119 ps     +882 ps
=========================================================================  ==========  ==========  ==========

In the current column the packet numbers no longer wait for the grant. They start at the registered
grant, so that row gives the slack of ``next_seq_q`` from its own flops. The two rows without an earlier
figure were not among the listed paths before, and the last row was not queried on the current slice.

The -14 ps of the first path came from the path hint that the picks read (``path_open``), which waited
for the avoid flag of the body flit in progress. The hint now assumes that a tail that is present leaves,
and if its bank holds it back the final grant sees the lock and the pick behind it loses that cycle. The
pick repeats every cycle that the bellow keeps avoiding the tail's bank, which lasts while the same input
receives a write to that bank every cycle, so a second head of the same row for an idle output can wait
until the tail leaves or until it turns urgent after 15 cycles. Data and order are not affected. In
cj_switch_alloc alone the logic from the avoid flags to the pick registers went from 1,240 ps to 855 ps
with it (an OpenSTA query on the repaired netlist), and in the slice the pick registers went from -14 ps
to +355 ps.

Offering the heads of a VC one per cycle added three paths, timed in ``cj_syn_switch`` with the row's real
input ports. The VC candidates now pass the offered counts and a select by the refusal on their way into the
offer registers, which met with +308 ps. The counts themselves, which take the late switch grant, met with
+271 ps, and the switch input pick with its second copy of the candidates met with +266 ps from the receive
pins. VC allocation used to name the outputs of its candidates to the busy flags (``request_port_o``). After
the change that OR read the offered counts and the candidate selects, and in the whole router the path from an
input's hold register through them to ``wake_event_o`` missed by 322 ps. Every head it named is also a visible
head of the input window, so the output was removed and the input ports' ``head_ports_o`` keep those outputs
awake. With that, none of the 69,124 endpoints of ``cj_syn_switch`` fails. The worst is +105 ps on the credit
manager's pool counts, the offered counts have +271 ps and the busy flag reaches the idle timer with +1,031
ps. ``cj_syn_alloc`` meets with +7 ps, on the VC offer registers.

The unit runs are ``make synth SYN_TOP=<module> SYN_FILES=rtl/router.f`` and the slices ``make synth
SYN_TOP=<slice> SYN_FILES=syn/slices.f``. The before figure of the gate enable is the arrival at
``active_o`` plus the OR and the gate's setup, because the earlier slice had no gates. The worst flop of the
loop moved from the VC offer registers to the pool counts of the credit manager, whose logic did not change,
because abc mapped the module differently.
