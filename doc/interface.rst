Cluj-DFR interface
==================

cj_dfr is one node of a dragonfly network. It holds a 32-port router, eight endpoint engines that connect
the node's compute clusters to the network, a management loopback on router port 31 and an APB register
block. Everything runs on one clock, and the link layers, SerDes, clusters and memories outside are
synchronous to it.

Cluster k (0 to 7) sees two AXI4 ports. Through its initiator port (an AXI slave on cj_dfr) it reads and
writes the memory of any cluster in the network. Through its memory port (an AXI master on cj_dfr) the
network reads and writes the cluster's own memory. Router ports 0 to 7 connect to the endpoints and port 31
feeds its own input, both inside the block. Ports 8 to 30 leave the block as link ports.

All cycle numbers below count rising clock edges. A transfer on a valid/ready channel takes place at an edge
where both are high, and a signal "in cycle n" is the value sampled at the edge that ends cycle n.

Ports
-----

The module takes ``Cfg`` (``cj_pkg::cfg_t``, default ``cj_pkg::DefaultCfg``) and the AXI and APB request and
response structs as type parameters whose defaults are the cj_pkg types. Only the default sizes are the
product. Link ports are indexed by router port number.

=====================  =====  ========================  ==========================================================
Port                   Dir    Type                      Description
=====================  =====  ========================  ==========================================================
``clk_i``              in     logic                     core clock, 384 MHz
``rst_ni``             in     logic                     asynchronous reset, active low
``apb_req_i``          in     ``apb_req_t``             APB4 slave request (PADDR is 12 bits)
``apb_resp_o``         out    ``apb_resp_t``            APB4 slave response with PSLVERR
``irq_o``              out    logic                     interrupt, active high, level
``cl_req_i[8]``        in     ``axi_req_t``             initiator port of cluster k (AXI slave)
``cl_resp_o[8]``       out    ``axi_resp_t``
``mem_req_o[8]``       out    ``axi_req_t``             memory port of cluster k (AXI master)
``mem_resp_i[8]``      in     ``axi_resp_t``
``link_rx_flit_i``     in     ``flit_t`` [30:8]         received flits
``link_rx_credit_o``   out    ``credit_t`` [30:8]       credits returned for received flits
``link_tx_flit_o``     out    ``flit_t`` [30:8]         transmitted flits
``link_tx_credit_i``   in     ``credit_t`` [30:8]       credits for transmitted flits
``link_sleep_req_o``   out    logic [30:8]              transmit direction may sleep
``link_sleep_ack_i``   in     logic [30:8]              transmit direction is asleep
``link_up_i``          in     logic [30:8]              link trained and flushed
``link_ready_o``       out    logic [30:8]              this end is empty and may be brought up
=====================  =====  ========================  ==========================================================

The AXI structs carry the usual AXI4 signals at these widths:

=======  ===================================================================================================
Channel  Fields (bits)
=======  ===================================================================================================
AW, AR   id (8), addr (48), len (8), size (3), burst (2), lock (1), cache (4), prot (3), qos (4), region (4),
         user (1), valid, ready
W        data (256), strb (32), last, user (1), valid, ready
B        id (8), resp (2), user (1), valid, ready
R        id (8), data (256), resp (2), last, user (1), valid, ready
=======  ===================================================================================================

Region and user are ignored on the initiator ports and driven to zero on the memory ports. AxSIZE must not
exceed 5 (32 bytes). The flit struct is ``{valid, head, tail, poison, vc[2:0], data[255:0]}`` (263 bits) and
the credit struct is ``{valid, vc[2:0]}``.

Reset
-----

``rst_ni`` is asserted asynchronously. Its release is synchronized inside the block by ``cj_reset_sync``
(two flops). Let E1 be the first rising edge at which ``rst_ni`` is sampled high. The logic leaves reset at
E2, and the first transfer on any port can be accepted at E3. Until then every ready and every valid output
is low, PREADY is low, ``link_rx_credit_o`` carries no credit, ``link_sleep_req_o``, ``link_ready_o`` and
``irq_o`` are low, and nothing presented on an input is taken. An access that starts in the first cycle
after ``rst_ni`` rises is therefore held and completes normally once the block is out of reset.

A reset loses all state. Outstanding AXI transactions are forgotten, buffered flits are dropped, credit
counts return to their initial values and every register returns to its reset value. The clusters and
memories attached to the AXI ports must be reset together with cj_dfr, because AXI transactions in flight
across the reset are lost. The link layer must lower ``link_up_i`` at both ends of every link whenever either
end is reset (see `Link up and link ready`_). Because ``CTRL.ENABLE`` resets to 0, no initiator port accepts an
AXI request until software has programmed the node and set it.

Link ports
----------

Every router port follows the same link contract. Inside cj_dfr the endpoints and the loopback use it too,
so the rules below hold on every port.

Flit channel
~~~~~~~~~~~~

A flit is sent when ``valid`` is high, one per cycle and with no ready signal. ``head`` and ``tail`` mark the
first and last flit of a packet (both are set on a one-flit packet), ``vc`` is the virtual channel and
``poison`` marks a filler flit (see `Link up and link ready`_). Links switch whole packets. Once a head has
been sent, every flit on the link up to and including its tail belongs to that packet and carries its VC,
and the packet has exactly the number of flits its head's length field gives. Idle cycles between the flits of
a packet are allowed. For example a write request whose data flit is still on its way through the sending
router leaves an idle cycle after its head, and no other packet's flit may fill it.

Credit channel
~~~~~~~~~~~~~~

The receiver returns one credit per cycle at most (``valid`` and ``vc``), one for each flit that has left its
buffer. The credit lane never sleeps, so credits keep flowing while the transmit direction is asleep.

Each receiver has a buffer of B flits. Every VC has three reserved slots, one packet of the largest size, and
the rest is a shared pool of B - 18 slots, of which each class may hold at most CAP slots. Let used[v] be the
flits of VC v sent and not yet credited, P the sum over all VCs of max(used[v] - 3, 0) and
P\ :sub:`c` the same sum over the three VCs of class c. A sender counts a packet whole at its head. It may
send the head of a packet of L flits on VC v of class c only if, with used[v] increased by L, P <= B - 18 and
P\ :sub:`c` <= CAP\ :sub:`c`. The packet's other flits need no further check. The block's transmitters never
break this rule and may hold back earlier (they wait until a packet of three flits would fit). A head
received in breach of it is an assertion failure.

=====================================  ==========  ===================================
Receiver                               B           CAP (request, response)
=====================================  ==========  ===================================
port with role terminal or local       64          ``CLASS_CAP_LOCAL``
port with role global (23 to 30)       512         ``CLASS_CAP_GLOBAL``
ejection buffer of an endpoint         50          16, 16 (fixed)
=====================================  ==========  ===================================

Both ends of a link therefore need the same class caps. A global port is only ever linked to a global
port of another group, and a local port to a local port of the same group. CAP must be at least 3 in both
classes.

The requirements give one reserved flit per VC, which suits wormhole switching, where a VC is held by one
packet from head to tail. Under cut-through a head must find room for its whole packet before it leaves. A
VC that could count on one slot only would then wait for pool space held by packets of lower-ranked VCs,
which brings back a cyclic dependency between the channels. Reserving one whole packet per VC keeps every VC
able to take its next packet once its own packets move on, at a cost of 12 more reserved slots per buffer.

Sleep handshake
~~~~~~~~~~~~~~~

An output port raises ``link_sleep_req_o`` after ``IDLE_TIME`` cycles without work, and the link layer raises
``link_sleep_ack_i`` once the transmit lanes are asleep. The port sends flits only while both are low. The
request can fall at any time, either before the acknowledge (which cancels the sleep) or after it (which wakes
the link). The link layer must follow these rules:

* The acknowledge rises only while the request is high, and then stays high until the request has fallen.
* If the request falls while the acknowledge is still low, the acknowledge stays low.
* If the request is first low in cycle c, the acknowledge is low no later than cycle c + ``WAKE_LATENCY``.

The port raises the request again only after request and acknowledge have both been low. ``IDLE_TIME`` = 0
disables sleep, and no idle time accrues while ``IDLE_TIME`` is 0. While ``link_up_i`` is low the link layer
holds the acknowledge low, whatever the request does, and the port may still raise and drop the request.

Link up and link ready
~~~~~~~~~~~~~~~~~~~~~~

While ``link_up_i`` is low the port discards every received flit, returns no credits, ignores received
credits, holds its credit counts at their initial values and sends nothing. A flit or credit on the pins in a
cycle where ``link_up_i`` is low is discarded. Packets already committed to the output (granted at this router
but not yet sent) are discarded whole as they reach it, including the rest of a packet that was being sent when
the link went down, and each counts once in ``ROUTE_DROPS``. A packet has been sent only once its tail was
on the transmit pins in a cycle with ``link_up_i`` high. One whose last flit sat in the transmit register as
``link_up_i`` fell is therefore discarded and counted too. A head that arrives at this router for an output
whose link is down is dropped whole at its input and counted in ``ROUTE_DROPS`` as well. After ``link_up_i``
rises, packets committed while the link was down are still discarded, and the output sends again once none of
them is left.

When ``link_up_i`` falls, each VC of the input port whose last received flit was not a tail gets its packet
completed with filler flits, up to the length the head gives. A filler flit has ``poison`` = 1, zero data and
the packet's VC, and the last one is the tail. Flits of the packet already buffered leave first and the filler
flits follow without taking buffer slots. Filler flits are forwarded like any flit, so the cut packet reaches
its destination endpoint, which discards it and counts it in ``CUT_PACKETS``. Receivers must accept filler
flits from the link too.

``link_ready_o[p]`` is high when the input buffer of port p is empty with nothing in flight to the crossbar,
and no packet for output p is committed, in the crossbar or in the transmit register. The link layer raises ``link_up_i`` at
both ends only once both ends report ``link_ready_o`` high and the lanes are flushed, so no flit or credit
sent before the link went down is seen after it comes back.

Node IDs and addresses
----------------------

A node ID is 16 bits: group (8), router (4) and terminal (4). Terminals 0 to 7 are the clusters on router
ports 0 to 7, terminal 15 is the router's management loopback, and terminals 8 to 14 are invalid. An AXI
address names its node in bits 47:32 and the byte offset in that node's memory in bits 31:0.

=======  ==========  ============================
Bits     Field       Use
=======  ==========  ============================
47:40    group       0 to ``GROUP_COUNT`` - 1
39:36    router      0 to ``ROUTER_COUNT`` - 1
35:32    terminal    0 to 7, or 15 on this router
31:0     offset      byte address in the target memory
=======  ==========  ============================

An initiator port answers a burst with DECERR, without network traffic, when its address names terminal 8 to
14, names terminal 15 of another router, or names a group or router beyond the programmed counts. An access
to terminal 15 of this router turns round in the loopback and is served by the issuing cluster's own memory.

Packets
-------

A packet is one to three flits of 256 bits. Class 0 is request and class 1 is response, and the class is
bit 1 of the kind.

==============  ====  =====  ======  ==============================================================
Packet          Kind  Class  Flits   Data flits
==============  ====  =====  ======  ==============================================================
read request    0     0      1       none
write request   1     0      2 or 3  line bytes 0 to 31, then bytes 32 to 63
read response   2     1      3       line bytes 0 to 31, then bytes 32 to 63
write response  3     1      1       none
==============  ====  =====  ======  ==============================================================

A write request whose mask has bits set in only one half of the line carries that half alone, as its single
data flit. A write whose mask is all zero carries one data flit for bytes 0 to 31.

Head flit
~~~~~~~~~

The data bits of a head flit hold ``cj_pkg::head_t``. Reserved bits are zero.

=========  ==============  ======================================================================
Bits       Field           Meaning
=========  ==============  ======================================================================
15:0       dst             destination node (group 15:8, router 7:4, terminal 3:0)
31:16      src             source node (group 31:24, router 23:20, terminal 19:16)
33:32      kind            0 read request, 1 write request, 2 read response, 3 write response
35:34      length          flits in the packet, 1 to 3
40:36      lookahead       output port at the router the flit is entering
41         progressive     progressive re-evaluation pending
49:42      intermediate    Valiant intermediate group
50         nonminimal      packet is on its way to the intermediate group
66:51      age             cycles waited since issue, saturating at 65535
75:67      tag index       tracking-table entry at the initiator
82:76      tag generation  use count of that entry, modulo 128
90:83      incarnation     ``INCARNATION`` of the initiator when the request was issued
132:91     line            address bits 47:6
196:133    mask            byte mask of the line, bit 133 + i for byte i (write requests)
199:197    prot            AXI prot of the request
203:200    cache           AXI cache of the request
207:204    qos             AXI qos of the request
209:208    resp            AXI response code (responses)
210        poison          zero in this release, ignored by receivers
228:211    stamp           router-internal, zero on every link
255:229    reserved        zero
=========  ==============  ======================================================================

A response carries the tag and line of its request, with dst and src swapped. Receivers ignore mask, prot,
cache and qos in responses and resp in requests.

Virtual channels
~~~~~~~~~~~~~~~~

The VC of a packet is 3 x class + the number of global links it has crossed. Endpoints inject requests on
VC 0 and responses on VC 3. A packet leaving on a global port goes out on its input VC + 1, on any other port
on its input VC, so the VC never decreases along a path. A packet crosses at most two global links, so VCs 0
to 2 carry requests and 3 to 5 responses. The loopback keeps the VC.

Topology and routing
--------------------

Every group is wired alike and every router in the network holds the same tables. Only the group and router
IDs differ from router to router. That is what lets a router compute the output port at the next router
(lookahead), even across a global link.

Port roles
~~~~~~~~~~

``PORT_CFG[p]`` gives the role of port p and its neighbour field. A role that the port cannot take is
refused with PSLVERR.

=========  ==========================  ==========================================================
Ports      Roles allowed               Neighbour field
=========  ==========================  ==========================================================
0 to 7     disabled, terminal          unused
8 to 22    disabled, local             far router (0 to 15)
23 to 30   disabled, local, global     far router for local, link offset j for global (0 to 127)
31         disabled, loopback          unused
=========  ==========================  ==========================================================

Tables
~~~~~~

``localport[a][b]`` is the local port of router a that reaches router b. With N groups, global link j of
group g (0 <= j <= N - 2) goes to group (g + j + 1) mod N and arrives there on link N - 2 - j. ``owner[j]``
names the router of a group that owns link j and its global port. Software must keep the tables consistent:
for every j < N - 1, port ``owner[j].port`` of router ``owner[j].router`` has role global and neighbour j, and
the local ports follow ``localport``. The hardware does not check this.

For example, with N = 9 and four routers per group, owner[j] = (router j / 2, port 23 + j mod 2) gives every
router two global links. Link 3 of group 2 is port 24 of router 1 and reaches group 6, where it arrives on
link 4, port 23 of router 2.

Route computation
~~~~~~~~~~~~~~~~~

Each router computes, for every head it buffers, the output port at the router R' = (g', r') that the head
will enter next, and writes it into the lookahead field as the head leaves. A local port p of router (g, r)
reaches (g, neighbour). A global port with link offset j reaches group (g + j + 1) mod N, router
``owner[N - 2 - j].router``. The endpoint computes the port at its own router the same way. At R':

1. The packet is dropped if dst.group >= N, dst.router >= ``ROUTER_COUNT`` or dst.terminal is 8 to 14.
2. If g' is the intermediate group, nonminimal is cleared.
3. If g' = dst.group and r' = dst.router, the port is dst.terminal for terminals 0 to 7 and 31 for
   terminal 15.
4. If g' = dst.group and r' differs, the port is localport[r'][dst.router].
5. Otherwise the target group T is the intermediate group while nonminimal is set, else dst.group. With
   j = (T - g' - 1) mod N and (ro, po) = owner[j], the port is po if ro = r', else localport[r'][ro].

A packet whose port at a router has role disabled, or whose computation drops it, is dropped whole at that
router and counted in ``ROUTE_DROPS``. Its requester then times out. The loopback swaps src and dst of every
head and sets its lookahead from the new destination, so a packet never enters port 31 twice.

Take a request from node (2, 1, 4) to (6, 3, 5) with the owner table of the example above. T = 6 and
j = 3, owner[3] = (1, 24), so the endpoint hands the head to its router with lookahead 24. Router (2, 1)
computes the port at (6, 2), which is localport[2][3]. Router (6, 2) computes port 5 at (6, 3), and the packet
leaves (6, 3) on terminal port 5. The request travels on VC 0 up to the global link and on VC 1 after it.

Routing modes
~~~~~~~~~~~~~

``MODE`` chooses the routing of each class. The endpoint decides the route of every head it injects, and in
progressive mode the second router of the path may revise a minimal decision once. Both decisions weigh
congestion estimates of the deciding router's own output ports, so they use local information only.

Congestion estimate
'''''''''''''''''''

For output port p and class c the estimate is the 11-bit value

    E[p][c] = min(U[p][c] + S[p] x ``SLEEP_PENALTY``, 2047)

where U[p][c] is the sum of used[v] over the three VCs of class c (the flits sent on p and not yet credited,
see `Credit channel`_) and S[p] is 1 while the sleep request or the sleep acknowledge of output p is high,
else 0. A port that is asleep or waking is therefore charged the penalty on top of its queue. A decision made
in cycle t uses the counts and handshake levels of cycle t - 2. The count of a cycle is the value before that
cycle's credits and draws. From the cycle after ``link_up_i`` is first low until the output sends again (see
`Link up and link ready`_), both estimates of the port are 2047. The estimate exists for every port, whatever
its role. A change of a count or handshake level in cycle c reaches the estimate registers at the end of cycle
c and the copies that the decisions read at the end of cycle c + 1, so the estimator loads in those two cycles
and not after (see `Idle power`_).

Source decision
'''''''''''''''

Let s be this node's group, d the destination group, N = ``GROUP_COUNT`` and c the packet's class. A packet
whose destination is invalid is dropped at the endpoint (see `Route computation`_) and takes no decision.
When d = s or N < 3 there is no eligible intermediate group, so every mode routes the packet minimally and
leaves it unmarked. Otherwise the endpoint draws an intermediate group I (below) in every mode but minimal and
computes two ports at its own router by the rules of `Route computation`_: P\ :sub:`min` with nonminimal 0
and P\ :sub:`nm` with nonminimal 1 and intermediate I. UGAL-L takes the intermediate group exactly when

    3 x E[P\ :sub:`min`][c]  >  5 x E[P\ :sub:`nm`][c] + ``UGAL_THRESHOLD``

The factors 3 and 5 are the links of the longest minimal path and of the longest Valiant path. The left side
is a 13-bit and the right side a 14-bit unsigned value, neither can overflow, and the comparison is unsigned.
``UGAL_THRESHOLD`` (0 to 255) biases the choice toward minimal, and on equality the packet goes minimally.
With E = 10 on both ports, for example, 30 > 50 + T never holds, while E[P\ :sub:`min`] = 40 against
E[P\ :sub:`nm`] = 20 takes the intermediate group for any threshold up to 19.

===========  ===================================  ==========  ============  ===========  ==================
Mode         Route taken when d differs from s    nonminimal  intermediate  progressive  lookahead
             and N >= 3
===========  ===================================  ==========  ============  ===========  ==================
minimal      minimal                              0           0             0            P\ :sub:`min`
Valiant      through I                            1           I             0            P\ :sub:`nm`
UGAL-L       through I if the inequality holds    1           I             0            P\ :sub:`nm`
UGAL-L       minimal otherwise                    0           0             0            P\ :sub:`min`
progressive  through I if the inequality holds    1           I             0            P\ :sub:`nm`
progressive  minimal otherwise, marked            0           0             1            P\ :sub:`min`
===========  ===================================  ==========  ============  ===========  ==================

Every packet with d = s or N < 3 leaves the endpoint with nonminimal, intermediate and progressive all 0 and
lookahead P\ :sub:`min`. Note that when P\ :sub:`min` and P\ :sub:`nm` are the same port, UGAL-L always
routes minimally.

Intermediate group
''''''''''''''''''

Each endpoint k has its own 32-bit Galois LFSR, reset to 0x5A3C96E1 XOR (k << 20). A step shifts it right by
one and XORs in 0x80200003 when the bit shifted out is 1. The LFSR advances 32 steps in every cycle in which
either class draws, and a draw uses the value before that cycle's steps. Class 0 takes bits 15:0 and class 1
bits 31:16, so both classes can draw in one cycle, and the 16-bit value w is those bits XOR the endpoint's
node ID. The draw avoids a divide:

1. r = (w x (N - 2)) >> 16, which lies in 0 to N - 3.
2. I = r, plus 1 if r >= min(s, d).
3. I is raised by 1 more if it is now >= max(s, d).

I is thus never s or d, and every other group is drawn for either floor(65536 / (N - 2)) or
ceil(65536 / (N - 2)) of the 65,536 values of w. With N = 9, s = 2 and d = 6, r = 0 to 6 gives I = 0, 1, 3, 4,
5, 7 and 8.

Progressive re-evaluation
'''''''''''''''''''''''''

A router re-evaluates a head that it receives on VC 0 or 3 of a port with role local when the head's
progressive bit is set, its destination group is not this router's group and it is not dropped. Its minimal port m is the
lookahead it arrived with. The candidates are this router's ports with role global whose far group
(g + j + 1) mod N, with j the port's neighbour field, is neither src.group nor dst.group. The candidate G is
the one with the smallest E[G][c], and the lower port number on a tie. The head is diverted to G when a
candidate exists and

    3 x E[m][c]  >  5 x E[G][c] + ``UGAL_THRESHOLD``

with the widths and the tie rule of the source decision and this router's own estimates and threshold. The
router decides in cycle 2 of the hop (see `Latency and wake`_), so it weighs the estimates of cycle 0. Its own
``MODE`` plays no part. A diverted head leaves on G, on its input VC + 1, with intermediate set to the
far group of G. Its lookahead is the port toward dst.group at the router behind G, and because that router
is in the intermediate group, nonminimal is already 0 on the link. A head that is not diverted leaves on m as
usual. A sleeping G counts its penalty in E, and if a head is diverted to it anyway, the head wakes it like
any head in a receive register.

Every router clears the progressive bit of the heads it forwards, except a head that it received on a
terminal port and sends on a local port. A marked packet is therefore re-evaluated at most once, at the
second router of its path, and not at all if its source router sends it straight onto a global link. A
diverted packet has taken exactly one local hop on VC 3c and leaves on a global port, so it still takes at
most one local hop on each VC. Traffic within one group is always minimal.

A re-evaluated head, diverted or not, starts its route computation one cycle late and so reaches the transmit
pins of an awake output one cycle later than other heads (see `Latency and wake`_). A head received on the
same port in the next cycle is then also one cycle late, as is every head that follows in an unbroken run of
heads, one per cycle. An input forwards up to one flit per cycle from its buffer, whatever the packet
lengths and VCs.

Operating point
'''''''''''''''

The product runs with ``UGAL_THRESHOLD`` = 32 and ``SLEEP_PENALTY`` = 32, and software programs both before
it enables adaptive routing. At the reset threshold of 0 a difference of a few flits between two estimates
decides the route, so under uniform traffic about a quarter of the source decisions take an intermediate
group and those packets cross two global links instead of one. With 32 an idle nonminimal port is chosen
only once the minimal port holds 11 flits or more, while a local port held at its class cap of 34 flits by a
saturated global link (3 x 34 = 102) still loses to a nonminimal port with up to 13 flits. The penalty keeps
its reset value. A sleeping minimal port with an empty queue (E = 32) then yields to an awake nonminimal port
with up to 12 flits, so light traffic stays on links that are awake.

The value comes from the group test's throughput runs, which swept the threshold from 0 to 128
under uniform and group-shift traffic with UGAL-L. Those runs keep sleep disabled, so the penalty was not
swept.

Counters
''''''''

``NONMINIMAL`` counts the heads that this node's endpoints send to the router with nonminimal set, which is
one per source decision for an intermediate group. ``PROGRESSIVE`` counts the heads diverted by this router's
re-evaluation.

Latency and wake
----------------

At zero load, a head on the receive pins of a link port in cycle 1 is on the transmit pins of its output in
cycle 9, or in cycle 10 if its route computation starts one cycle late (see `Progressive re-evaluation`_). A
head whose output is asleep is on the transmit pins no later than cycle 7 + ``WAKE_LATENCY``, or in its
zero-load cycle if that is later, as long as the link layer keeps to its wake bound. The bound is the same
for a head whose route computation starts late. The output counts as asleep when its sleep acknowledge is
high in cycle 1, and also when its sleep request is high in cycle 1 or rises in cycle 2, or in cycle 3 for a
head whose route computation starts late.

Idle power
----------

The node is quiet once traffic has stopped, every link port that is up has its sleep acknowledge high and
every terminal and loopback output has its sleep request high. From the next cycle until the next event, no
clock-gate enable, SRAM chip enable or register-file enable of the router or of an endpoint is asserted, and no
register loads except the ones in the table below. An event is a flit or credit on a link port, an AXI request
on an initiator port, an APB access, or a change of ``link_up_i`` or ``link_sleep_ack_i``. Traffic has stopped
when every AXI transaction has completed, every credit has come home and no flit is buffered anywhere in the
node. Terminal and loopback ports never sleep. Their outputs raise the sleep request ``IDLE_TIME`` cycles after
their last flit like the link ports, which opens their gates once, and then keep it high, which needs no clock.

=================================  ============  ===============================================================
Structure                          Module        Reason it stays clocked
=================================  ============  ===============================================================
time base (18 bits)                cj_router     Heads are stamped with it and idle timers compare against it, so
                                                 it must count every cycle. Ages and idle times are differences.
sleep-time base (32 bits)          cj_regs       It advances while any acknowledge is high, and each port's
                                                 ``SLEEP_CYCLES`` is a stamp taken against it, so no per-port
                                                 counter runs during a sleep.
reset synchronizer (2 flops)       cj_dfr        It must see the release of ``rst_ni`` with no other event.
=================================  ============  ===============================================================

Everything else is clocked only by its own events. Every clock gate, SRAM and register file sits behind the
``cj_clock_gate``, ``cj_sram_sp`` and ``cj_rf_1r1w`` wrappers, so a testbench can watch all enables by binding
to those three modules. None of them is on the list above.

The congestion estimator settles after the node goes quiet. Its registers (estimates, their broadcast copy and
the progressive table of cj_ugal) follow the handshake levels two cycles late, as `Congestion estimate`_ gives
it. When the last sleep request or acknowledge change happens in cycle h, they may still load in cycle h + 1,
which can be the first cycle after the node is quiet, and the rule above holds for them from cycle h + 2. For
example, a terminal output that raises its sleep request last, in cycle h, makes the node quiet in cycle h,
and its estimate is copied for the decisions at the end of cycle h + 1. Every other register and enable is
quiet from cycle h + 1. The estimator sees no clock gate, so this delay never opens one.

An endpoint's network interface does not wait for its injection credits to come home before it closes its
gate. With flits of the endpoint held in the router's terminal input and nothing else to do, the gate is
closed. A returning credit opens it in the cycle the credit is on the port, and the credit is counted at the
end of that cycle, as it would be with the clock running. The wake therefore costs no cycle, and a packet that
reaches the interface later finds its counts up to date.

Initiator ports
---------------

Each AXI burst (INCR, WRAP or FIXED, any size up to 32 bytes, aligned or not) is split into line requests,
one per 64-byte line touched, where consecutive beats in one line share a request. FIXED bursts make one
request per beat. Each line request takes a tracking-table entry before it is sent, and one line request can
wait for its entry after the split. AR and AW each hold one accepted request ahead of the burst being split,
so while the table is full the port takes at most one more request on each of AR and AW and then stalls
(AWREADY or ARREADY low). With single-line bursts of one ID, at most 517 bursts are then taken and
unanswered. A read request always fetches the
whole line. A write request carries the byte mask of the line built from the WSTRB of its beats.

For example, a WRAP read of four 32-byte beats at offset 0x60 wraps at a 128-byte boundary and touches
0x60, 0x00, 0x20 and 0x40. That is three line requests: line 0x40 (beat 0), line 0x00 (beats 1 and 2) and
line 0x40 again (beat 3). An INCR write of three 16-byte beats starting at 0x38 writes bytes 0x38 to 0x5F
and makes two line requests, the first with mask bits 56 to 63 of line 0x00 and the second with mask bits 0
to 31 of line 0x40. Each of them carries one data flit, the upper half of its line for the first and the
lower half for the second.

AWREADY, ARREADY and WREADY follow from registers of the endpoint and ``CTRL.ENABLE`` only. No AXI output of
an initiator or memory port depends on an AXI input in the same cycle.

Order and responses
~~~~~~~~~~~~~~~~~~~

R returns bursts in AR order per ARID and B in AW order per AWID. Different IDs pass each other freely, and
reads and writes are independent of each other even with the same ID. R bursts are never interleaved, so a
burst's beats are returned in address order with no beat of another burst between them, with RLAST on the
last. Idle cycles may fall between the beats of a burst. Each R beat carries the response code of its line,
and B carries the worst response of the burst's lines (DECERR over SLVERR over OKAY). Data on a beat with an
error response are undefined.

A write line request to a line that already has an older write outstanding from the same AWID is held back
until the older one has completed at the initiator, by its response or by its timeout. Only the held write
waits. It takes its tracking-table entry in issue order like every line request and is then set aside, and
the reads, the writes to other lines and the other IDs behind it keep going at up to one line request per
cycle. A later write of the same ID to the held line is set aside behind it, so writes of one ID to one line
reach the network in issue order, each only once the one before it has completed. The WRAP example above, as
a write, sends its second request for line 0x40 only after the first has been answered, and the request for
line 0x00 between them is not delayed.

The check compares the AWID exactly and a 16-bit fold of the line's offset in its node, which is the XOR of
address bits 21:6 and 31:22. The node field (bits 47:32) is left out, because a cluster reaches its own
memory both through its node ID and through terminal 15 of its router, and a line named both ways is one
line for this rule, so same-ID writes through the two names reach the memory in issue order. Two writes of one ID to different lines with equal folds are therefore also held,
though never reordered. Lines 0x00001 and 0x10000 (byte addresses 0x40 and 0x400000) are such a pair. For
uniformly distributed lines a write is held falsely with a probability of at most n / 65,536, where n is the
number of writes of its ID that have been sent and have not completed, so 0.78% when all 512 entries hold
writes of one ID. Writes of different IDs never hold each other.

Set-aside writes wait in one FIFO of 8 entries and leave it in order. The oldest leaves once no write that
has gone to the network and not completed has its ID and fold, and it takes the place of a new line
request in that cycle. A write counts as gone to the network from the cycle it takes its entry, or leaves
the FIFO, on its way to the network interface. When the FIFO is full, a write that must be held waits at the
head of the line stream, and every line request behind it waits too. This is the only case in which the
stream stops for a same-line write. Line requests that are not set aside go to the network interface in the
order they took their entries, and a released write goes ahead of every line request that takes its entry
after the release.

Exclusive accesses (AxLOCK = 1) are carried out as normal accesses and answered OKAY, which AXI defines as
exclusive failure. A decode error (see `Node IDs and addresses`_) is answered DECERR for the whole burst in
its place in the ID's order, after all W beats of a write have been taken. It is counted once per burst in
``DECODE_ERRORS``.

Timeouts and late responses
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A line request whose response has not arrived times out no earlier than ``TIMEOUT`` cycles after it took its
entry and no later than ``TIMEOUT`` + 1,536 cycles, not counting cycles in which completions hold the timeout sweep. It completes with SLVERR, its entry is freed and it is
counted in ``TIMEOUTS``. ``TIMEOUT`` = 0 disables timeouts.

A set-aside write does not time out while it waits, and its timeout counts from the cycle it leaves the FIFO
instead. A response that names it while it waits is dropped as late. It waits at most for the write it was
held behind and the writes ahead of it in the FIFO to complete, each by its response or its timeout, so
with 8 entries it leaves within about 9 x (``TIMEOUT`` + 1,536) cycles of taking its entry, if each of those
writes times out. With ``TIMEOUT`` = 0 there is no such bound.

A response is dropped with its data and counted in ``LATE_RESPONSES`` when its incarnation differs from
``INCARNATION``, when its generation differs from the entry's, or when its entry is not waiting for a response
(free, or already timed out). Once a response head has been accepted for an entry, the entry is marked
receiving and cannot time out. If that packet carries filler flits, the entry returns to waiting and will
time out. The 7-bit generation wraps after 128 uses of one entry, and a response delayed that long is
not recognized as late.

After every reset software must write an ``INCARNATION`` value different from the one before the reset, before
it sets ``ENABLE``. Responses to requests issued before the reset are then dropped as late.

Memory ports
------------

Each request packet for cluster k becomes one AXI transaction on memory port k. Its address is the line
address of the request with all 48 bits, node field included, so the memory decodes bits 31:0 only. A read is a two-beat INCR
burst of 32 bytes per beat. A write is a two-beat INCR burst with WSTRB from the mask, or a single beat at the
half of the line that its one data flit carries. AxPROT, AxCACHE and AxQOS come from the head, AxLOCK is 0 and
the AXI ID is the target-table entry (0 to 63). Up to 64 transactions are outstanding, and the memory may
answer in any order and interleave the read data of different IDs. SLVERR and DECERR are passed back
unchanged, and the memory must not answer EXOKAY because AxLOCK is 0. A read response carries the worse of
its two RRESP beats.

A request is taken from the network only while a target-table entry is free. By then its age includes the
cycles it waited in the endpoint. A request whose age is at least ``LIFETIME`` is
dropped without a memory access or response and counted in ``LIFETIME_DROPS``, and its initiator times out.

A write is held back while an older write to the same line is outstanding on the memory port or held at the
endpoint, so writes to one line reach the memory in the order they arrived at the endpoint. The compare is
exact on the line's offset in the node (address bits 31:6), so no write is held for another line, and a line
reached through terminal 15 is the same line as through the node ID. A held write takes its target-table
entry and moves with its data into one of 4 held slots, and the requests behind it, reads of any line and
writes to other lines, pass it. A read that passes a held write to its line has its AR issued before that
write's AW. The held writes form one FIFO over all lines. The oldest issues once no write to its line is
outstanding on the memory port, ahead of a new write in that cycle, and the others wait behind it even if
their own lines are free. When all 4 slots are taken, a write that must be held waits in the request
stream, and the requests behind it wait too. This is the only case in which the target stops for a
same-line write. W beats always follow AW order.

A held write keeps aging while it waits. When the oldest held write has an age of at least ``LIFETIME``, it
is dropped without a memory access or response, its entry is freed and it is counted in
``LIFETIME_DROPS``, as a request that arrives too old is. A request packet with filler flits is discarded
without a memory access.

Timeout programming
~~~~~~~~~~~~~~~~~~~

The age of a request counts every cycle it waits in a router or an endpoint from issue on, including time in
column buffers while an output wakes and time held at the target. A set-aside write is issued when it leaves
the set-aside FIFO, where its timeout starts too, so the rule below covers it unchanged. It does not count
cable time, and it leaves out at most 3 cycles per router traversal and at most 8 cycles in each endpoint. To
keep a request that has timed out at its initiator from ever reaching memory, software must program

    ``TIMEOUT`` >= ``LIFETIME`` + C + 3 R + 16

where C is the sum of the link delays (cable and link layer, one direction) and R the number of router
traversals of the longest request path in the network. A Valiant path crosses at most six routers. With
``TIMEOUT`` = 0 the rule does not apply.

An age saturates at 65,535 and never wraps, however long the request waits. A request that has waited
65,536 cycles or more in one router or one endpoint arrives with age 65,535, so the target drops it whatever
``LIFETIME`` is programmed. This holds for any wait in an input buffer or an endpoint queue. A head waits in
a column buffer only while its output wakes, and the age stays exact there for up to 131,072 cycles, which
only a link that breaks its wake bound can exceed.

Registers
---------

cj_regs is an APB4 slave with 32-bit registers in a 12-bit byte address space. An access with PADDR[1:0]
nonzero is treated as unmapped. PSTRB and PPROT are ignored (every write writes the whole register) and each access takes at most two wait
states, or three when it starts in the first cycle after reset. Unused bits read as zero and ignore writes. PSLVERR is raised, and the write has no effect, on:

* any access to an address not listed below,
* a write to a read-only register,
* a write to a register marked RWD unless ``CTRL.ENABLE`` is 0 and ``STATUS.DRAINED`` is 1,
* a ``PORT_CFG`` write with a role the port cannot take, a ``GROUP_COUNT`` above 129 or a ``ROUTER_COUNT``
  above 16.

Writes to RW registers are accepted at any time and take effect from the cycle after the one in which PREADY
is high, so a transfer that completes at the same edge as the write still sees the old value. For example, an
AW waiting on an initiator port is accepted at the earliest one cycle after the write that sets
``CTRL.ENABLE`` completes. Decisions already taken are kept, so a new ``MODE`` applies to packets injected
afterwards and a port that is asleep stays asleep when ``IDLE_TIME`` changes to another nonzero value, and
wakes when it is written 0. A new ``TIMEOUT`` or ``LIFETIME`` applies to every check made after the write,
including checks of requests already outstanding.

Register map
~~~~~~~~~~~~

===========  ======================  ======  ============  ========================================================
Offset       Name                    Access  Reset         Fields
===========  ======================  ======  ============  ========================================================
0x000        CTRL                    RW      0x00000000    ENABLE [0]
0x004        STATUS                  RO      see text      DRAINED [0], ROUTER_DRAINED [1], EP_DRAINED [15:8]
0x008        IDS                     RWD     0x00000000    GROUP [7:0], ROUTER [11:8]
0x00C        GROUP_COUNT             RWD     0x00000000    COUNT [8:0]
0x010        ROUTER_COUNT            RWD     0x00000000    COUNT [4:0]
0x014        INCARNATION             RWD     0x00000000    VALUE [7:0]
0x018        MODE                    RW      0x00000000    REQUEST [1:0], RESPONSE [3:2]
0x01C        UGAL_THRESHOLD          RW      0x00000000    VALUE [7:0]
0x020        SLEEP_PENALTY           RW      0x00000020    VALUE [9:0]
0x024        IDLE_TIME               RW      0x00000000    CYCLES [15:0]
0x028        WAKE_LATENCY            RW      0x00000040    CYCLES [15:0]
0x02C        LIFETIME                RW      0x00004000    CYCLES [15:0]
0x030        TIMEOUT                 RW      0x00010000    CYCLES [19:0]
0x034        CLASS_CAP_LOCAL         RWD     0x00220022    REQUEST [9:0], RESPONSE [25:16]
0x038        CLASS_CAP_GLOBAL        RWD     0x01720172    REQUEST [9:0], RESPONSE [25:16]
0x03C        INT_STATUS              W1C     0x00000000    see `Interrupts`_
0x040        INT_MASK                RW      0x00000000    same bits as INT_STATUS
0x080 + 4p   PORT_CFG[p], p < 32     RWD     0x00000000    ROLE [2:0], NEIGHBOUR [14:8]
0x100 + 4i   LOCALPORT[i], i < 64    RWD     0x00000000    four entries of 5 bits at [4:0], [12:8], [20:16], [28:24]
0x200 + 4j   OWNER[j], j < 128       RWD     0x00000000    PORT [4:0], ROUTER [11:8]
0x400        NONMINIMAL              RO      0x00000000    count
0x404        PROGRESSIVE             RO      0x00000000    count
0x408        BELLOW_CONFLICTS        RO      0x00000000    count
0x40C        ROUTE_DROPS             RO      0x00000000    count
0x500 + 32k  endpoint k counters     RO      0x00000000    see `Event counters`_, k < 8
0x600 + 16p  port p counters         RO      0x00000000    see `Event counters`_, p < 32
===========  ======================  ======  ============  ========================================================

RWD registers hold the routing state. Every other offset from 0x000 to 0xFFF is unmapped. STATUS reads 0x0000FF03
in a drained node.

Field values
~~~~~~~~~~~~

``localport[a][b]`` is in ``LOCALPORT[4a + b / 4]``, bits [8 (b mod 4) + 4 : 8 (b mod 4)]. ``ROLE`` is 0 disabled,
1 terminal, 2 local, 3 global and 4 loopback. ``MODE`` fields are 0 minimal, 1 Valiant, 2 UGAL-L and
3 progressive. The reset class caps are three quarters of the pool, 34 of 46 and 370 of 494.

``STATUS.ROUTER_DRAINED`` is high when no flit is in any input buffer, the crossbar or a transmit register and
every output has all its credits home. ``STATUS.EP_DRAINED[k]`` is high when endpoint k has no tracking-table
or target-table entry in use and no flit staged for injection or ejection. ``DRAINED`` is the AND of both.

``CTRL.ENABLE`` = 0 stops the initiator ports from accepting new AW and AR requests. Bursts already accepted
complete, including the W beats of an accepted AW, and transit traffic and memory ports keep working.

``WAKE_LATENCY`` must equal the wake bound of the link layer. The block uses it only to check the link
contract.

Event counters
~~~~~~~~~~~~~~

Counters are 32 bits, count up from zero after reset, wrap, and are read-only. When several units report
the same event in one cycle the counter adds all of them.

=============================  ==============================================================================
Offset                         Counter
=============================  ==============================================================================
0x400 NONMINIMAL               heads sent by this node's endpoints with nonminimal set
0x404 PROGRESSIVE              heads diverted to a global port by this router's re-evaluation
0x408 BELLOW_CONFLICTS         writes held in a bellow because their bank was busy, all input ports
0x40C ROUTE_DROPS              packets dropped whole by this router, at an input or at an output whose link is
                               down, and by its endpoints' source route decisions
0x500 + 32k REQUESTS           line requests sent by endpoint k
0x504 + 32k TIMEOUTS           line requests of endpoint k completed by timeout
0x508 + 32k LATE_RESPONSES     responses dropped by endpoint k as late
0x50C + 32k DECODE_ERRORS      bursts answered DECERR by endpoint k
0x510 + 32k LIFETIME_DROPS     requests dropped by endpoint k's target side for age
0x514 + 32k CUT_PACKETS        packets with filler flits discarded by endpoint k
0x600 + 16p FLITS_IN           flits received on port p while ``link_up_i`` is high, including those of
                               packets dropped at the input
0x604 + 16p FLITS_OUT          flits sent on output port p, filler flits included
0x608 + 16p SLEEP_CYCLES       cycles port p spent with sleep acknowledge high, added when it falls
0x60C + 16p WAKES              falls of sleep request on port p while the acknowledge was high
=============================  ==============================================================================

Sleep cycles are added when the acknowledge falls, so a read during a sleep does not include the current
one. Both sleep counters are taken at the node's pins. A wake is counted in cycle c when
``link_sleep_req_o[p]`` is high in cycle c - 1 and low in cycle c while ``link_sleep_ack_i[p]`` is high in
cycle c. An acknowledge that rises in the same cycle as the request falls therefore makes a wake, and a request
that falls while the acknowledge is low in that cycle is a cancelled sleep and not a wake.

Interrupts
~~~~~~~~~~

A bit of ``INT_STATUS`` is set whenever its event is counted, and writing 1 clears it. ``irq_o`` is registered
and is high while any bit is set in both ``INT_STATUS`` and ``INT_MASK``.

===  =================  ============================
Bit  Name               Set by
===  =================  ============================
0    ROUTE_DROP         ``ROUTE_DROPS`` increment
1    TIMEOUT            any ``TIMEOUTS`` increment
2    LATE_RESPONSE      any ``LATE_RESPONSES`` increment
3    DECODE_ERROR       any ``DECODE_ERRORS`` increment
4    LIFETIME_DROP      any ``LIFETIME_DROPS`` increment
===  =================  ============================

Requests that meet
------------------

=====================================================  ===================================================================
Case                                                   Outcome
=====================================================  ===================================================================
two AXI IDs of one initiator, same line                no order between them. For writes, each byte ends with one of the
                                                       two values
read and write of one ID, same line                    no order between them. The read returns the old or new value of
                                                       each byte
two writes of one ID, same line                        the second waits for the first's response, and memory ends with
                                                       the second
held write and a later write of its ID to another      the later write passes it
line
held write and a later read of its ID and line         the read is sent first. As for any read and write of one ID, it
                                                       returns the old or new value of each byte
two writes of one ID, same line, the first lost in     the second is sent once the first has timed out. A first that
the network                                            is still in the network is dropped for ``LIFETIME`` under the
                                                       rule in `Timeout programming`_, so memory ends with the second
write held at the target and a later read of the line  the read passes it, and its AR is issued before the write's AW
two reads of one ID, same line                         both sent at once, returned in AR order
writes from two clusters to one line                   executed in the order they reach the target endpoint, which is
                                                       free. Memory ends with the later arrival on every byte it writes
response head and timeout sweep, same entry and cycle  the response wins. The entry is marked receiving and does not time
                                                       out
response after its entry timed out                     dropped, counted late. The burst already has SLVERR for that line
APB write to RW register while traffic runs            takes effect from the next cycle for decisions not yet taken
APB write to RWD register while traffic runs           PSLVERR, no effect
RWD write on a drained node as a flit arrives          the write takes effect. The flit is routed with the old or new
                                                       value, which is free. Software keeps links quiet while it
                                                       reprograms
``INT_STATUS`` clear and an event in one cycle          the bit stays set
counter read and increment in one cycle                the read returns the count before or after, which is free
``link_up_i`` falling with a flit on the pins           the flit is discarded
two packets for one output VC                          both may be granted, in either order, each with credits for
                                                       its whole packet. They leave whole, one after the other, in
                                                       the order of their switch grants
two heads for one output in one cycle                  at most one draws credits in that cycle
=====================================================  ===================================================================

Errors
------

=======================================================  ==========================================================
Case                                                     Outcome
=======================================================  ==========================================================
AXI address names an invalid or unreachable node         DECERR for the burst, counted, no packet
response never arrives                                   SLVERR after the timeout, entry freed, counted
response arrives after its timeout or from before reset  dropped with its data, counted late
memory answers SLVERR or DECERR                          passed back in the response
packet for a disabled port or an invalid destination     dropped whole at the router, counted, requester times out
request older than ``LIFETIME`` at the target             dropped, counted, requester times out
packet cut by a link going down                          completed with filler flits, discarded and counted at its
                                                         endpoint, requester times out
packet committed to or arriving for an output whose      dropped whole at the router, counted, requester times out
link is down
APB write to routing state while enabled or busy         PSLVERR, no effect
APB access to an unmapped address                        PSLVERR, reads return zero
reset                                                    every port drops ready and valid, all state is lost,
                                                         registers return to reset values, link ports wait for
                                                         link up
=======================================================  ==========================================================
