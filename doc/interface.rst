cusk-ICN interface specification
================================

cusk-ICN is the router and network interface of one node of a 3D torus. The router has eight
ports of 256 bits. Ports 0 to 5 are the torus links and ports 6 and 7 are the host ports H0 and
H1, which connect the router to the network interface inside the block. The network interface
reads message payload from host memory over a 256-bit AXI4 master, writes arriving payload to
memory and reports completions. Software configures the block over APB.

This document describes what is seen at the ports and in the registers. Types and field
positions are those of ``ck_pkg``.

Clock and reset
---------------

There is one clock, ``clk``, and one asynchronous active-low reset, ``rst_n``. The PHY
interfaces, APB, AXI and the host ports are synchronous to ``clk``. The release of ``rst_n`` is
synchronized inside the block and takes effect three rising edges after ``rst_n`` rises.

While ``rst_n`` is low and until the internal release, no port accepts a transfer:
``cmd_rsp.ready``, ``apb_rsp.pready``, ``axi_req.aw_valid``, ``axi_req.w_valid``,
``axi_req.ar_valid``, ``cpl_req.valid`` and every ``phy_tx.valid`` are low. The command port and APB
stay held off in the first cycle after the internal release, so a command or access offered from
reset onwards completes within six rising edges of ``rst_n`` rising. The limit applies to the
command shown at the release. A command that the host kept shown through the reset is that command,
and a command queued behind it in the host is shown only after it is taken. The AXI slave must be
reset with the block, because responses to requests issued before the reset are not expected.

A reset loses every packet inside the node and the packets on its links. Registers return to
their reset values. Links are disabled and connections are cleared. The neighbours see the
link go down, retrain when it comes back, and recover as described under Partner reset. Ongoing
messages of other nodes to or from the reset node are not retransmitted. They complete with an
error at the far end (see Message timeout and Sequence gaps), and software resets the affected
connections at both ends. Connections whose traffic was routed through the reset node can lose
packets as well and may need the same treatment.

Ports
-----

The top level is ``ck_icn``. Request and response structs are type parameters with the
``ck_pkg`` types as defaults.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - purpose
   * - ``clk``
     - in
     - logic
     - clock, about 360 MHz
   * - ``rst_n``
     - in
     - logic
     - asynchronous reset, active low
   * - ``phy_tx[5:0]``
     - out
     - ``ck_phy_tx_t``
     - per torus link: ``valid``, 288-bit ``word``, ``lp_req`` (asks the PHY for low power)
   * - ``phy_rx[5:0]``
     - in
     - ``ck_phy_rx_t``
     - per torus link: ``valid``, ``word``, ``lock``, ``lp_ack`` (PHY in low power),
       ``wake_det`` (partner PHY waking)
   * - ``cmd_req``
     - in
     - ``cmd_req_t``
     - command descriptor: ``valid``, queue ``qid``, 256-bit ``desc``
   * - ``cmd_rsp``
     - out
     - ``cmd_rsp_t``
     - ``ready``
   * - ``cpl_req``
     - out
     - ``cpl_req_t``
     - completion record: ``valid``, ``cpl``
   * - ``cpl_rsp``
     - in
     - ``cpl_rsp_t``
     - ``ready``
   * - ``axi_req``
     - out
     - ``axi_req_t``
     - AXI4 master requests, 256-bit data, 48-bit address, 8-bit IDs
   * - ``axi_rsp``
     - in
     - ``axi_rsp_t``
     - AXI4 master responses
   * - ``apb_req``
     - in
     - ``apb_req_t``
     - APB slave, 16-bit address, 32-bit data, ``pstrb``
   * - ``apb_rsp``
     - out
     - ``apb_rsp_t``
     - ``pready``, ``prdata``, ``pslverr``
   * - ``irq``
     - out
     - logic
     - level interrupt, high while any enabled status bit is set

Link ``l`` of ``phy_tx`` and ``phy_rx`` belongs to router port ``l``: X+, X-, Y+, Y-, Z+, Z-.
The X+ link of a node is cabled to the X- link of its neighbour at x + 1 mod k, and so on. An
unused link has ``lock`` low and stays disabled. The power sideband signals follow the rules
under PHY sideband in the Power section.

Command and completion handshakes are valid and ready, with the payload held stable while valid
is high and ready is low. The AXI4 and APB ports follow AMBA AXI4 and APB4.

Packets, flits and virtual channels
-----------------------------------

A packet is one header flit and 0 to 8 payload flits of 32 bytes. Inside the block every flit
travels with head, tail, poison and VC bits (``ck_flit_t``). A poisoned flit carries data that
must not be used.

Each port has ten VCs, five per message class. The VC number is class x 5 + kind.

.. list-table::
   :header-rows: 1

   * - kind
     - number in class
     - use
   * - D0
     - 0
     - ordered, before the dateline of the current dimension
   * - D1
     - 1
     - ordered, after the dateline
   * - A0, A1
     - 2, 3
     - minimal adaptive
   * - E
     - 4
     - escape, dimension order under bubble flow control

Class 0 carries requests (eager payload, RTS, adaptive data) and class 1 carries responses (CTS,
ACK, NACK). The class of a packet type is bit 3 of its type code.

Header flit
~~~~~~~~~~~

The header flit is ``ck_hdr_flit_t``. Bits 255:192 are the link region, owned by the link layer
and rewritten on every link. Bits 55:0 are the routing fields and bits 191:56 the message fields.

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 4:0, 9:5, 14:10
     - ``dst.x``, ``dst.y``, ``dst.z``
     - destination node
   * - 15
     - ``dst_host``
     - destination host port, 0 for H0 and 1 for H1
   * - 20:16, 25:21, 30:26
     - ``src.x``, ``src.y``, ``src.z``
     - source node
   * - 31
     - ``adaptive``
     - 1 for DATA and CTS
   * - 35:32
     - ``ptype``
     - packet type
   * - 39:36
     - ``len``
     - payload flits, 0 to 8
   * - 42:40
     - ``la_port``
     - dimension-order output port at the router the packet is entering
   * - 48:43
     - ``la_prod``
     - productive link ports at that router, bit p for port p
   * - 55:49
     - reserved
     - zero
   * - 61:56
     - ``conn``
     - connection at the destination (receive connection for requests, send connection for
       responses)
   * - 65:62
     - ``gen``
     - connection generation
   * - 81:66
     - ``seq``
     - message sequence number of the connection
   * - 191:82
     - ``msg``
     - message union, by packet type

.. list-table:: Packet types and the message union
   :header-rows: 1

   * - type
     - code
     - class
     - payload
     - message fields (bit offsets within ``msg``)
   * - EAGER_FIRST
     - 0x0
     - 0, VC D0
     - 1 to 8 flits
     - ``addr`` 47:0, ``total`` 68:48, ``imm`` 100:69
   * - EAGER_NEXT
     - 0x1
     - 0, VC D0
     - 1 to 8 flits
     - ``offset`` 19:0
   * - RTS
     - 0x2
     - 0, VC D0
     - none
     - ``addr``, ``total``, ``imm`` as EAGER_FIRST, ``xfer`` 108:101
   * - DATA
     - 0x3
     - 0, adaptive
     - 1 to 8 flits
     - ``offset`` 19:0, ``tracker`` 27:20
   * - CTS
     - 0x8
     - 1, adaptive
     - none
     - ``tracker`` 7:0, ``xfer`` 15:8
   * - ACK
     - 0x9
     - 1, VC D0
     - none
     - ``status`` 2:0
   * - NACK
     - 0xA
     - 1, VC D0
     - none
     - ``status`` 2:0

Unused and reserved bits are sent as zero and ignored on receipt. Payload flit ``i`` of a packet
carries message bytes ``offset + 32i`` to ``offset + 32i + 31``, byte ``b`` of the flit in bits
``8b+7:8b``. EAGER_FIRST has offset zero.

Routing
-------

Software sets the node's coordinates, the ring size ``k`` of each dimension (2 to 32, or 1 for
a dimension that is not present) and a dateline ``D`` per dimension. The dateline of a dimension
is the link from coordinate ``D`` to ``D + 1 mod k``. A hop in the + direction leaving ``D``, or
in the - direction leaving ``D + 1 mod k``, crosses it.

Route at one router
~~~~~~~~~~~~~~~~~~~

For each dimension the offset is ``(destination - current) mod k``. An offset below ``k/2`` is
productive in the + direction, above ``k/2`` in the - direction, and exactly ``k/2`` in both.
The dimension-order port is the port of the first dimension (X, then Y, then Z) with a nonzero
offset, in its productive direction. Where both directions are productive, dimension order takes
+ when the current coordinate in that dimension is even and - when it is odd. When every offset
is zero the packet ejects at the host port named by ``dst_host``. These rules are the function
``ck_route_la``.

Routing is lookahead. The header entering a router already holds ``la_port`` and ``la_prod`` for
that router. The router writes the fields for the next router into every header leaving a link
output, computed with the coordinates of the neighbour on that link. The network interface
writes them for the first router.

Output port and VC
~~~~~~~~~~~~~~~~~~

The legal outputs of a packet depend on the kind of VC it arrives on.

- Ordered (D0, D1): the output is ``la_port``. The output VC is D1 if the hop crosses the
  dateline, or if the packet arrived on D1 on a link of the same dimension. Otherwise it is D0.
  A turn and injection return to D0.
- Adaptive (A0, A1): any port in ``la_prod``, on A0 or A1, where a credit is free. If none can be
  granted, the packet may take E at ``la_port`` when the bubble test allows an entry.
- Escape (E): the output is ``la_port`` on E. A packet never leaves E.
- At the destination every packet leaves on its ``dst_host`` port on the class's D0 VC (VC 0 or
  VC 5), with no dateline or bubble rule.

Bubble test. A packet entering an escape ring needs the downstream E to have two free credits,
that is, to be empty. A packet enters a ring when it comes from a host port, from an A VC, or from
E on a link of another dimension or direction. A packet continuing on E in the same dimension and
direction needs one free credit. So an escape ring never holds more than its capacity less one
maximum packet.

Host ports for ordered traffic. Ordered packets between two nodes enter and leave at the host
port given by the parity of the sum of both nodes' coordinates (``ck_pair_host``: H0 when even),
so every pair keeps one path and the pairs spread over H0 and H1. Adaptive data packets alternate
between H0 and H1 at both ends.

Order. Ordered packets of one class between two nodes arrive in the order they were sent. No
packet passes an earlier packet of its VC bound for the same output at any router. Packets of
different classes, of different VC kinds, or from different inputs have no order between them.

Flow control
------------

Flow control is virtual cut-through with per-VC packet credits. One credit is space for one
maximum packet (9 flits). Every input buffer holds 21 packets. Every VC other than E has one
reserved credit, each E has two, and the other nine credits form a shared pool.

The sender keeps, per downstream VC, the count ``o_v`` of packets sent and not yet credited
back. A packet may be sent on VC ``v`` when ``o_v`` is below the reservation of ``v``, or when
``v`` is not an E VC and the pool has room, where the pool's use is the sum over VCs of
``max(0, o_v - reservation)``. A credit return says only that VC ``v`` freed one packet. One VC
alone can reach ten credits. A VC carrying only header packets reaches about 15 % of a link and an
E VC about a quarter, because every packet takes a whole credit.

Towards the network interface, each host output starts with 4 credits on VC 0 and 4 on VC 5, with
no pool, and the interface returns one credit per packet it has taken.

Torus throughput measurement
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The torus target of 55 % of bisection capacity, and of at most 5 % loss under link errors, is
measured on 32 nodes in a 4 x 4 x 2 torus. Every node has its own memory, command and completion
models, and the links are PHY models with a round trip of 40 cycles.

- Every node always has a command ready. Each message goes to a node drawn uniformly from the
  other 31, on one connection per node pair with a window of 8, and its length is a multiple of
  256 bytes, so every packet is a maximum packet. Half the messages are eager (256 bytes to
  ``EAGER_MAX``) and half are longer (up to 8 KB), which go by rendezvous in adaptive mode.
  Memories and completion ports are always ready.
- Bisection capacity is the number of channels that the smallest cut into two halves of 16 nodes
  crosses in each direction, at one flit per cycle each. A cut across X or Y crosses 16 channels
  each way (a cut across Z crosses 32). Under uniform random traffic 16 of the 31 destinations of
  a node lie across the cut. The 16 nodes of one half send 16 x 16/31 times the per-node rate
  across it, and its 16 channels are full at 31/16 = 1.9375 flits per cycle per node.
- Accepted load is counted on the links. Every flit (header and payload, both classes) that
  crosses the last link into its destination node during the window counts once, and replayed
  words do not count. The figure is these flits per cycle per node divided by 1.9375.
- The window follows 10,000 cycles of warm-up and lasts 190,000 cycles (17,000 cycles after
  3,000 in the short run).
- For the loss, every link direction flips one bit in one word out of 100,000, at random. After
  the warm-up, 90,000 cycles are measured without errors and then 100,000 cycles with errors. The
  loss is one less the ratio of the two accepted loads.

Router
------

At zero load a header presented to a router input in cycle ``t`` leaves at the output no later
than cycle ``t + 4``. Switching is packet mode. The flits of a packet leave an output in
consecutive order with no flit of another packet between them. A flit may leave before the rest of
its packet has arrived, and the output's valid may drop inside a packet when the input is waiting
for a flit.

A packet waiting at an input with a downstream credit is granted its output within the
starvation bound given under Router arbitration.

Router arbitration
~~~~~~~~~~~~~~~~~~

Each input VC offers its head packet and, while the head has a credit but its output is held by
another input, its second packet if that is bound for an output the head cannot take. The output
port and VC of every bid are chosen one cycle ahead, from the credits and free outputs of that
cycle, and registered, so switch allocation runs from registers only. These choices are the VC
requests, from which each input picks its bid (see below). A header's choice is made in the cycle
in which the header is written, so the header requests in the next cycle. An adaptive request takes
a productive port with an adaptive credit that no other such port beats on downstream room, then
prefers among those a port whose output was free in the cycle of the choice, and then the adaptive
VC of the input VC's own kind. Downstream room is counted per link as the packets sent and not yet
credited back, over all VCs, and one port beats another when it has at least two packets fewer
outstanding. The count and the rank are both registered, so the rank lags the credit state by two
cycles. ``out_restart`` clears the count and ``out_load`` adds the load counts to it.

A request stands only while its chosen output VC has a credit, so a grant never fails for lack of
one. Because the choice uses the credits of the cycle before, a take, ``out_restart`` or
``out_load`` at an output in cycle ``t`` withdraws every request for that output in cycle ``t +
1``. A credit returned in cycle ``t`` can be requested from cycle ``t + 2``. The request bids in
that cycle under the rule for a lone head at a free input below, and otherwise from ``t + 3``.

The input buffer takes a granted packet off its list one cycle after the grant. A VC granted in
cycle ``t`` therefore makes no request in cycle ``t + 1``, and its next packet requests from cycle
``t + 2`` and, because its input is busy, bids from ``t + 3``. A packet that moves up to second
place by a grant requests as second packet from cycle ``t + 3``. Because a maximum packet keeps its
input busy for nine cycles, packets of one VC still follow each other without a gap.

Each input bids for one output per cycle, with a bid picked in the cycle before from the requests
of that cycle and registered. The pick leaves out every output that has a bid in that cycle and is
enabled, because such an output is taken. It bids only if its request still stands in the cycle of
the bid for the same output. A pick whose request has dropped or moved may still win its output if
that output is free and enabled, and the output then carries nothing new in that cycle. A header
that reaches an input that is free, holds nothing and has no pick bids in its first cycle if it is
the only head request of the input, so the zero-load latency stays at four cycles. A request that
appears at a busy input, or beside another request, bids from the cycle after it appears.

A head that has waited 511 cycles is old. Among the bids for one output old bids win, and bids of
the same age are served round robin. Because an input and an output stay joined for a whole
packet, a waiting packet whose input and output are never free in the same cycle would otherwise
wait for ever. An old head whose output is free while its own input is still busy therefore holds
that output. It takes the credit at once, keeps the output idle, and is granted in the cycle its
input reads its current tail. Each input holds at most one output at a time and serves its old
heads round robin.

Outputs are also reserved ahead so that packets follow each other without idle cycles. An output
whose current packet has at most four flits left to read may be held for its next packet by an idle
input or by an input with at most four flits left, and a free output may be held by an input with
at most two flits left. A busy input's bid counts only for an output that no idle input asked for
in the cycle before, and old heads win over every other bid. Flits left are counted down by one in
every cycle after the grant, whether a flit is read or not. Under back-pressure an input or
output can count as near its tail early. A hold takes its credit at once and turns into a grant in
the cycle in which both its input and its output are free or read their tails, so when the two
tails are read in the same cycle the next header follows without a gap. Old heads hold in the same
way and keep their priority.

An input that holds an output makes no other bid until the hold turns into a grant, except while
the held output is late, that is, while its packet still has flits to read after its count has
reached zero (for example because its downstream is not ready). While the input is free and the
held output late, the other VCs of the input bid round robin for free outputs, and so does the
second packet of the holding VC when the hold is for its head. Such a bid is granted at once. The
hold gives way to it in the cycle in which it wins and in the cycle after any grant to the holding
VC. Once the held output frees, the hold is put back by at most one packet.

Starvation bound. With outputs always ready and packets arriving without gaps, a head that keeps
its credit is granted within 2,221 cycles of starting to wait (511 cycles to become old, then at
most ten old heads per input, each granted within nine openings of its output 18 cycles apart plus
nine cycles from hold to grant). A packet whose flits arrive without gaps at a ready output is
never late. The late-output rule leaves the bound unchanged. Picking bids a cycle ahead leaves
it unchanged too. Every bid that could take the old head's output in a cycle was picked from the
same state as the old head, which is picked whenever its output is free or frees soon in the next
cycle, whatever is taken in the cycle of the pick, so it meets each such bid. A pick whose request
no longer stands may waste one cycle of an output, but only in a cycle in which it wins that
output, and the round-robin pointers then move past it as if it had been granted. The order of
grants between inputs is otherwise free.

Input timing. ``in_free_valid`` of an input pulses in the cycle after the input reads a packet's
tail, at most once per cycle, and the freed space can take a header presented in the cycle of the
pulse. ``in_occupancy[v]`` counts the packets of VC ``v`` whose header was presented before the
current cycle, less the ``in_free_valid`` pulses before the current cycle. A flit leaves the
router at the earliest three cycles after it was presented. Each output has a 4-flit FIFO and an
output register, and ``out_flit`` is held while ``out_valid`` is high and ``out_ready`` low.

Credits are taken at allocation, one per output per cycle. On ``out_restart`` each count becomes
the number of packets granted to the output whose header has not left by the end of that cycle,
and credits arriving in that cycle are ignored. On ``out_load`` the load count is added to each
count, and credits arriving in the same cycle still apply.

Router core ports
~~~~~~~~~~~~~~~~~

The router core ``ck_router`` has a testbench of its own. Its ports are part of this
specification. Every port index is a router port (0 to 5 links, 6 and 7 host ports).

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``route_cfg``
     - in
     - node coordinates, ring sizes, datelines, adaptive enable (``ck_route_cfg_t``)
   * - ``in_valid[p]``, ``in_flit[p]``
     - in
     - one flit per cycle into input ``p``, with no ready. The sender holds a credit for every
       packet it starts
   * - ``in_free_valid[p]``, ``in_free_vc[p]``
     - out
     - input ``p`` freed the space of one packet of that VC (a one-cycle pulse per packet)
   * - ``in_occupancy[p][v]``
     - out
     - packets of VC ``v`` held by input ``p``, counting a packet still arriving
   * - ``out_valid[p]``, ``out_flit[p]``, ``out_ready[p]``
     - out, out, in
     - one flit per cycle out of output ``p`` when valid and ready are both high. Ready may drop
       at any time, also inside a packet
   * - ``out_credit[p][v]``
     - in
     - number of packets of VC ``v`` freed downstream of output ``p`` in this cycle (0 to 15), not a
       cumulative count
   * - ``out_restart[p]``
     - in
     - one-cycle pulse when the partner was reset, which sets each count of output ``p`` to the
       packets granted to it and not yet started
   * - ``out_load[p]``, ``out_load_count[p][v]``
     - in
     - one-cycle pulse when this side was reset, which adds the partner's occupancy to each count
   * - ``evt[p]``
     - out
     - event pulses (``ck_router_evt_t``) for the counters
   * - ``port_clk_en[p]``
     - in
     - clock enable of input unit ``p`` and output unit ``p``. While it is low, ``in_valid[p]``
       must be low and output ``p`` is taken for no new packet
   * - ``alloc_clk_en``
     - in
     - clock enable of the VC and switch allocators. While it is low, no output is taken for a
       new packet, and only holds made earlier turn into grants
   * - ``out_demand[p]``
     - out
     - output ``p`` has a packet held or granted and not finished, a flit in its FIFO, output
       register or crossbar stage, or some head packet has ``p`` among its dimension-order or
       adaptive candidates. Combinational from registers
   * - ``in_empty[p]``
     - out
     - input ``p`` holds no flit and has no ``in_free_valid`` pulse or read flit pending.
       Combinational from registers

The enables act through clock gates. A unit's clock also runs, whatever its enable, while the unit
still has work: an input that is not empty, an output with a joined or held packet, a flit held or
arriving, or ``out_credit``, ``out_restart`` or ``out_load`` active, and the allocators while any
input or output is joined or held or a header arrives. An enable that is high in cycle ``t`` allows
a grant in cycle ``t``, and for a second packet the output's enable must also have been high in
cycle ``t - 1``. The SRAM banks of input ``p`` sleep while ``in_empty[p]`` is high and
``port_clk_en[p]`` is low. With every enable held high the router behaves as described above.

A flit leaving a link output has ``vc`` set to its output VC and, in a header, the lookahead
fields for the next router. The link region of a header is carried through unchanged.

Throughput measurement
~~~~~~~~~~~~~~~~~~~~~~

The target of 85 % of every output's bandwidth is measured on one router with testbench sources
and sinks on all eight ports, with this traffic.

- The router is node (7, 0, 4) of an 8 x 8 x 8 torus with every dateline at 7.
- Every input is always backlogged with maximum packets (9 flits) and sends whenever it holds a
  credit by the rule above, with no gaps inside packets.
- Each packet's output is drawn uniformly from the seven outputs other than the input's own port,
  so every output is offered one flit per cycle. The destination node is drawn uniformly from the
  nodes whose route at this router leaves by that output. Adaptive packets get only destinations
  with a single productive port.
- The class is uniform. The VC kind is uniform over D0, D1, A0 and A1 on link inputs and over D0,
  A0 and A1 on host inputs. Sources send nothing on E.
- Sinks are always ready and return each packet's credit 20 to 40 cycles (uniform) after its tail.
  Link outputs start with the 21-credit rule and host outputs with 4 credits on VC 0 and VC 5.
- After 2,000 cycles of warm-up, an output's figure is the flits it delivered in the next 20,000
  cycles divided by 20,000.

The target must hold at every output in each of the eight runs of ``router_throughput``, which
differ only in their seeds.

Link layer
----------

Each link direction carries one 288-bit word per cycle while ``valid`` is high: 256 data bits
(``word[255:0]``) and a 32-bit sideword (``word[287:256]``).

Word kinds and the sideword
~~~~~~~~~~~~~~~~~~~~~~~~~~~

There are three word kinds. A sequenced word is a header or payload flit. A poisoned sequenced
word is a header or payload flit whose data must not be used. A link-control word carries link
state only and is not sequenced.

The sideword is the CRC-32 of IEEE 802.3 (reflected, initial value and final XOR all ones, as
zlib's ``crc32``) over 34 bytes: the 32 data bytes, ``word[7:0]`` first, then the kind (0
sequenced, 1 poisoned, 2 link control), then the word's 8-bit sequence number (zero for
link-control words). The function is ``ck_sideword``. The receiver accepts a word when its
sideword equals one of three expected values: the expected sequence number with kind 0 or kind 1,
or sequence zero with kind 2. A word whose sideword fits kind 0 or 1 with another sequence number
is a good word out of order. It counts as ``seq_error`` and not as a bad word.

No error of up to three bits in a word, data or sideword, turns a valid word of one kind or
sequence number into a valid word of another. The code's Hamming distance of 5 alone does not
promise this, because a change of kind and sequence number can differ in several bits. It was
checked exhaustively (test ``crc_distance``). The same check finds one 3-bit pattern when the
sequence number is fed before the kind, which is why the kind comes first.

Sequence numbers are 8 bits, one per sequenced word, counting from zero after a reset.

Link region and control words
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Headers and link-control words carry the link region (``ck_link_region_t``) in bits 255:192:

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 195:192
     - ``vc``
     - VC of this packet on the link (zero in control words)
   * - 203:196
     - ``ack``
     - next sequence number expected from the partner
   * - 243:204
     - ``credit[v]``
     - 4 bits per VC, ``credit[v]`` at bits ``204 + 4v``: packets of VC ``v`` freed by the
       sender's input buffer since reset, modulo 16
   * - 255:244
     - reserved
     - zero

Payload flits carry no link region. A link-control word (``ck_ctl_word_t``) holds the type in
bits 3:0, an argument in bits 11:4, the fresh flag in bit 12 and the occupancy of VC ``v`` in
bits ``13 + 5v + 4 : 13 + 5v``.

.. list-table::
   :header-rows: 1

   * - type
     - code
     - argument
   * - CARRIER
     - 0x0
     - none, ACK and credits only
   * - NAK
     - 0x1
     - next expected sequence number
   * - REPLAY
     - 0x2
     - first sequence number of the replay that follows
   * - TRAIN
     - 0x3
     - see Bring-up
   * - LP_REQ, LP_ACK, LP_NAK, LP_CANCEL
     - 0x4 to 0x7
     - request number of the low-power handshake (see Power)

A link-control word may be sent at any time, also between the payload flits of a packet, and
``valid`` may drop inside a packet. The receiver knows from the header how many payload flits
follow.

Credits. The cumulative counters make a lost or discarded carrier harmless. The receiver of a
counter applies the difference from the last value it accepted. At most ten packets of one VC
are outstanding, so the difference never wraps.

Every header and every link-control word carries the current ACK and credit counters. A change of
either rides in the next one that leaves. With the link up, the ACK of a word that arrives on
``phy_rx`` in cycle ``r`` leaves on ``phy_tx`` by cycle ``r + 18``, and a packet freed in cycle
``f`` (``rx_free_valid``) is credited on ``phy_tx`` by cycle ``f + 16``. A packet is freed at least
three cycles before its tail flit is on an output link's ``phy_tx``.

Early credits. A credit change does not wait for a header when the transmitter has nothing else
to send. While the link is up and outside the entry handshake of Power, ``phy_tx`` carries a word
in every cycle from ``f + 2`` until a header or link-control word with the new counter has been
sent, and a CARRIER fills each cycle that would otherwise be empty. A freed packet on an idle link
is therefore credited on ``phy_tx`` in cycle ``f + 2``. A change of the ACK alone does not send a
CARRIER early, because a packet moves the ACK in each of its cycles and would draw one CARRIER per
word at light load.

A CARRIER is sent for an ACK change only when it would otherwise miss its deadline, and it then
leaves in the deadline's cycle. A CARRIER is also due, with the same 14-cycle wait, when the link
enters UP, after it receives a good REPLAY, and after 256 cycles in which it has sent nothing. A
carrier lost on the wire delays credits but never strands them. The 256-cycle keepalive also holds
while the link is idle with low power disabled, so the partner never reaches its 1,024-cycle
silence limit.

Carrier deadline. The wait is set by the ACK loop of the replay buffer. A transmitter at full rate
takes one word a cycle and holds at most 64 unacknowledged words. The word taken in cycle
``t + 64`` needs the entry of the word taken in cycle ``t``. With the PHY round trip of 40
cycles the loop is:

.. list-table:: ACK loop of a word taken from the router in cycle t
   :header-rows: 1

   * - step
     - cycles
     - reached in cycle
   * - router to ``phy_tx``
     - 2
     - ``t + 2``
   * - PHY and cable
     - 20
     - ``t + 22``
   * - ``phy_rx`` to the partner's ACK counter
     - 3
     - ``t + 25``
   * - wait for a header or link-control word
     - ``w``
     - ``t + 25 + w``
   * - word built and registered onto ``phy_tx``
     - 1
     - ``t + 26 + w``
   * - PHY and cable
     - 20
     - ``t + 46 + w``
   * - ``phy_rx`` to the freed entry, next word taken
     - 4
     - ``t + 50 + w``

So ``w`` may be at most 14 cycles, and a CARRIER is chosen when the oldest unsent change has
waited 13 cycles. The credit loop is looser. For a maximum packet whose header the router offers
to the link in cycle ``t`` and which the partner's router passes straight on, the partner frees it
at ``t + 36`` at the earliest, and the credit reaches ``tx_credit`` at ``t + 61 + w``, where ``w``
is zero when the partner's transmitter has a free cycle. The next allocation can use it about
three cycles later, and ten credits of one VC cover 90 cycles of maximum packets, so ``w`` up to
about 25 keeps one VC at full rate. With both directions at full rate and maximum packets a header
leaves every 9 cycles, every change rides in a header, and no CARRIER is sent.

Latency. A flit the router offers in cycle ``t`` is on ``phy_tx`` in cycle ``t + 2`` when the
link is up and nothing else is due. A word on ``phy_rx`` in cycle ``r`` reaches the router's
input in cycle ``r + 3``, and the credits it carries are on ``tx_credit`` in cycle ``r + 3``.

Bring-up
~~~~~~~~

A link whose enable bit is clear sends nothing and ignores what it receives. When the bit is clear
from cycle ``c``, the words already chosen may still leave in cycles ``c + 1`` and ``c + 2``, and
nothing leaves from ``c + 3``. After its own reset
a link also sends nothing and ignores its input for 1,280 cycles, with status DOWN, so that a
neighbour can tell this life of the node from the previous one (see Partner reset).

After the enable bit is set, the link sends TRAIN words. Bit 0 of a TRAIN word's argument (``seen``)
says that the sender has received 16 good TRAIN words in a row during this training, and stays set
until the training ends. Bit 1 (``echo``) says that the sender has acted on the partner's reset and
has not yet seen a word from it that was not fresh. A link leaves training when it has received 16
good TRAIN words in a row at some time during this training and either a TRAIN word with ``seen``
set or any good word other than TRAIN. A fresh link must also have loaded its credit counts (see
Partner reset). Until it leaves training the link accepts no flit from the router.

The state in ``LINK_STATUS`` shows up from the first cycle ``u`` after training. A word is chosen
two cycles before it is on ``phy_tx``. The last TRAIN word is on ``phy_tx`` by cycle ``u + 1`` and
shows ``fresh`` clear, and the first word after training (a REPLAY marker, a CARRIER, a NAK or a
flit) in cycle ``u + 2`` or later. An APB read whose setup phase falls in the cycle of that first
word, or later, therefore returns up unless the link has left up again.

A TRAIN word carries ``fresh``, set while the sender has not completed a bring-up since its own
reset, and, sampled in the same cycle, the occupancy of each VC of the input fed by this link and
the cumulative credit counters of the link region.

Loss of sync brings an up link back to training with its sequence numbers, replay buffer and
credit state kept. Its causes are ``lock`` low, 8 bad words in a row, a good TRAIN word with
``seen`` clear, and no word at all for 1,024 cycles. After training the link resumes with a
replay, so nothing is lost.

Replay
~~~~~~

Sequenced words are kept in a 64-entry replay buffer until acknowledged. The transmitter stops
taking flits from the router while 64 words are unacknowledged or a replay is running.

- The receiver accepts only the sequenced word with the expected number. On the first bad or
  out-of-order word while up it sends NAK with the expected number, and repeats the NAK every 128
  cycles until the expected word or a good REPLAY arrives.
- A NAK with argument ``n`` acknowledges every word before ``n``, and the transmitter replays from
  ``n``. With no ACK progress for 256 cycles, the transmitter replays from the oldest
  unacknowledged word. A link coming back from loss of sync also resumes with a replay.
- Every replay starts with REPLAY naming its first sequence number ``a``, even when there is
  nothing left to resend. On a good REPLAY the receiver drops the next
  ``(expected - a) mod 256`` sequenced words silently, each checked against its own sequence
  number, provided the count is at most 64 (otherwise the marker is ignored). A late or repeated
  NAK, or a timeout replay, therefore never causes another NAK.

Partner reset
~~~~~~~~~~~~~

When the partner's TRAIN words show ``fresh``, the partner has lost its state. The surviving side
acts once per life of the partner, on the first good fresh TRAIN word. It acts again only after a
good word that shows the partner not fresh, or after 1,024 cycles without any word.

- The surviving transmitter drops what its replay buffer held and the rest of any packet it was
  sending. Its count of each downstream VC becomes the number of packets granted to that output
  and not yet started, and it takes the partner's counters in that word as its new baseline.
- The surviving receiver completes any packet it was receiving with poisoned filler flits up to
  the length in its header. The router and the destination end it normally.
- The fresh side ignores every link region until it receives a good TRAIN word with ``echo`` set.
  From the first such word it loads its downstream counts from the occupancy and takes the
  counters as its baseline, then applies only later differences. Occupancy alone is not enough,
  because the surviving buffer keeps draining during training.

When both sides are fresh, as in the first bring-up after a reset of the machine, each side acts
on the other's first good fresh TRAIN word in the same way. Neither has sent a flit yet.
Nothing is dropped, and each sets the ``echo`` bit that the other waits for. The ``echo`` bit is
set by every fresh TRAIN word that this side acts on, and cleared by the first good word that
shows the partner not fresh (a TRAIN word without ``fresh`` or any other good word) or by 1,024
cycles without any word while the link is enabled.

``partner_fresh`` in ``LINK_STATUS`` tells software that the partner lost its state while this
side kept its own. It is set by a fresh TRAIN word that this side acts on when this side is no
longer fresh itself, and cleared with ``echo``. A bring-up in which both sides are fresh
therefore leaves it clear. A word on ``phy_rx`` in cycle ``r`` changes it from cycle ``r + 3``.
It reads zero after the node's own reset and keeps its value while the link is disabled.

Protocol model
~~~~~~~~~~~~~~

The retry and credit rules above were checked with a rumur model (``make model``, outside CI) of
two link ends with one data direction and one VC, sequence numbers modulo 3, a replay depth of 2
and 4 packets. Its three runs each allow one fault: a corrupted or lost word, a loss of sync, or a
partner reset. They check exactly-once in-order delivery, credits never lost or duplicated, and
that every state can make progress, and found no error (1.2, 4.6 and 1.0 million states). The
model leaves out the reverse data direction, payload words and filler, low power, real time and
any combination of faults in one run. Switching off one rule at a time gave a counterexample for
seven of them: the keepalive, the quiet time after reset, the silence timeout, the survivor
taking the partner's counters as its baseline, acting once per life of the partner, leaving
training on any good word other than TRAIN, and a REPLAY marker when the replay start jumps.

The carrier deadline of Credits only decides when a CARRIER is sent, which the model leaves free,
so the model did not change. Its three runs were repeated with the deadline in the design and
found no error, with the same state counts.

Early credits are in the model as a free at the receiving end that puts the new counter in a
CARRIER at once when that end is up, has no NAK to send and has room on the channel back. The
three runs found no error with it (1,181,927, 4,602,145 and 958,290 states). With the keepalive
also taken out, as an early draft of the rule had it, the run with one bad or lost word ends in a
deadlock after 41,734 states, because a lost last CARRIER strands its credit. The keepalive
therefore stays.

A second model (``lowpower.m``, also run by ``make model``) covers the handshake of Power: two
ends with data in both directions, the entry words with their request numbers, the PHY of each
end with ``lp_req``, ``lp_ack``, ``lock`` and ``wake_det``, wake and the wake probe. Words in
flight from an end are lost when its PHY goes low. It checks that an end in low power has nothing
unacknowledged and no ACK due, that an end that is up and outside a handshake never sees ``lock``
fall (so one bad or lost word never costs a retrain and the wake probe), that without faults an
end sleeps only after its partner agreed, and that from every state both ends can get back to up
with nothing owed, or both be asleep. None of its three runs found an error:

- no faults, two data words per end, demand during the handshake (5.8 million states),
- one corrupted or lost word and one data word per end (7.1 million states),
- one corrupted or lost word, demand during the handshake and no data (1.2 million states).

A run with one fault, one data word per end and demand during the handshake found no error
either, but took 12 minutes (18.5 million states), so it is not part of ``make model``. The model
leaves out sequence numbers, credits and payload (one data word may be unacknowledged at a time),
the training handshake (an end leaves training once it has lock and its partner trains or is up),
wake errors, real time, and demand at a responder before it enters, which changes nothing until
then. Request numbers never wrap in the model, and the answer and hold waits, the NAK and ACK
timers, the end of ``wake_det`` and the wake probe happen only when their lengths allow. A wait
with ``lock`` low never times out, because the design follows the partner first.

Writing the model found four faults in the first version of the handshake, each fixed in the
rules of Power: a side that took a crossing LP_REQ as agreement slept alone when the partner had
just given up its own request, an answer to an abandoned request was taken for a newer one (hence
the request numbers), a requester could give up while its own LP_ACK was still on its way, and a
partner could miss a short ``wake_det`` while still entering (hence ``wake_det`` is remembered
from the start of the handshake). The property on ``lock`` then found three more in drafts of the
rules for NAK and withdrawal. A NAK ended the wait of a requester that had answered a crossing
LP_REQ (test ``link_lp_crc_credit``). A REPLAY served as the withdrawal, and a responder cannot
tell it from the answer to its own NAK (hence LP_CANCEL, test ``link_unit_lp_withdraw``). An
LP_NAK ended the wait of such a requester while the partner entered on its LP_ACK (test
``link_unit_lp_cross_demand``). Test ``link_unit_lp_both`` runs crossing requests on the design,
and ``link_lp_nak_cross`` a NAK that crosses LP_ACK.

Link events
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - event
     - counted once per
   * - ``crc_error``
     - word whose sideword fits no kind and sequence number
   * - ``seq_error``
     - good sequenced word, received while up, that is neither expected nor a dropped duplicate
   * - ``replay``
     - replay started
   * - ``retrain``
     - return from up to training
   * - ``partner_reset``
     - action on a fresh partner
   * - ``lost_word``
     - unacknowledged word dropped at a partner reset, and flit of a cut packet discarded. Lost
       words are signalled one per cycle from the action, and for a cut packet as its flits reach
       the link
   * - ``lost_packet``
     - packet completed with filler at the receiver, and packet cut at the transmitter
   * - ``flit_tx``
     - sequenced word sent, replays included

Network interface
-----------------

Messages are sent on connections. Each node has 64 send connections and 64 receive connections,
set up by software. A send connection names the destination node, the remote receive connection,
a window of outstanding messages (1 to 16) and a generation. A receive connection names its
source node, the source's send connection and the generation. Software programs a pair with the
same generation and keeps the windows that point at one receiver within its 256 tracker entries.

Every request header carries the receiver's receive connection and every response header the
sender's send connection. A packet whose connection is not enabled, whose source is not the
connection's node, or whose generation differs is dropped and counted (``drop_pkt``). A CTS that
fails this check, or one of the CTS checks under Rendezvous, is counted as ``cts_drop`` instead.
Software changes the generation whenever it resets a connection. Packets left in the network from
before a reset cannot join a new message.

Commands
~~~~~~~~

The host writes 32-byte descriptors (``ck_cmd_desc_t``) to the command port with a queue number
``qid`` of 0 to 3. Each queue is served in order, and the four queues are served round robin. A
queue waiting for its connection's window does not block the others. The order between messages
of different queues is free, also on one connection.

.. list-table:: Command descriptor
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 3:0
     - ``opcode``
     - 0 for PUT, others refused
   * - 9:4
     - ``conn``
     - send connection
   * - 57:10
     - ``local_addr``
     - source address, 32-byte aligned
   * - 105:58
     - ``remote_addr``
     - destination address at the receiver, 32-byte aligned
   * - 126:106
     - ``length``
     - bytes, 1 to 1,048,576
   * - 142:127
     - ``tag``
     - returned in the send completion
   * - 174:143
     - ``imm``
     - returned in the receive completion
   * - 255:175
     - reserved
     - zero

Each queue holds 8 commands. A command leaves its queue when it is issued. ``cmd_rsp.ready`` answers
for the queue named by ``qid`` and is high while that queue has room. A queue's head is issued when
its connection has a free window slot, the interface has a free message entry and the message queue
of the connection's host port has room, and the queues whose heads can go are served round robin.

The interface has 64 message entries for all connections together, used by eager and rendezvous
messages alike. A message takes an entry when it is issued and gives it back when its send
completion is released, so at most 64 messages are issued and not yet completed, not counting one
completion waiting at the completion port. While every entry is in use, the queue heads wait. The
entry's number is the transfer index of a rendezvous (see Messages).

A command with another opcode, a connection at or above 64 or not enabled, a misaligned address,
or a length of zero or above 1 MiB is refused. It completes with status BAD_CMD, its tag, conn and
length echoed and seq zero, takes no sequence number and sends nothing. Refused commands complete
in the order they were accepted, and ``cmd_error`` is counted.

A command is accepted only while the buffer of two refused commands has room. With the completion
port held off, five refused commands are taken before ``cmd_rsp.ready`` falls. Back-pressure on the
completion port stalls command acceptance, never ejection. Each issued message of a connection takes
the next 16-bit sequence number, starting at zero after the connection is reset, and at most
``window`` messages of a connection are unanswered. A window slot is freed by the message's ACK,
NACK or timeout.

Sequence numbers and generations are taken at issue, not at acceptance. A command that is still
in its queue when SCONN_RESET resets its connection is issued afterwards with the connection's new
generation and the numbering that starts at zero. A queue head can wait for its host port for a
long time when that port is blocked, for example while a link on its path is down.

Messages
~~~~~~~~

A message of ``L`` bytes is sent as ``ceil(L / 256)`` packets. Packet ``n`` carries bytes
``256n`` to ``256n + 255`` in up to 8 payload flits, the last one holding ``ceil`` of the
remaining bytes over 32. A message is sent by rendezvous when, at the time its command is
accepted, ``MODE.adaptive_en`` is set and its length is above ``EAGER_MAX``. Every other message
is sent eager on the ordered request class: an EAGER_FIRST packet followed by EAGER_NEXT packets.

Each host port has a queue of two issued messages. The interface cuts one packet at a time, in
turn from the head message of each port's queue and from the rendezvous transfers that are cleared
to send (see Rendezvous below), and prefers a packet for the host port that did not take the last
packet with payload. A message leaves its queue when its last eager packet, or its RTS, has been
cut. The messages of one connection leave in sequence order.

Eager packets and RTS travel on VC 0, DATA on VC 2 or VC 3, ACK and NACK on VC 5 and CTS on VC 7.
All but DATA go through the host port of the node pair. A header with payload is sent once the
packet before it has finished its payload reads and the packet's own first payload beat is
staged. The payload then follows without gaps unless the memory stalls. An RTS has no payload and
may leave on its port while the payload of the packet before it still streams on the other port.
A response goes first at the next packet boundary of its port. At zero load an EAGER_FIRST header
reaches the router six cycles plus the AXI read latency after the command handshake, and an RTS
three cycles after it.

The interface reads the payload with AXI4 INCR bursts of up to 8 beats of 32 bytes, one per packet,
or two where the packet's bytes cross a 4 KB boundary. Reads use ID 0, so data returns in order,
and up to 8 bursts are in flight. AR leaves from a two-entry register and every R beat is
registered before it is staged. The only logic between an R input and a flop is the R beat
register's load enable (``r_valid`` and ``r_ready``), so that the register holds still between
beats. A beat returned with SLVERR or DECERR is sent as a poisoned flit and counted
(``read_error``). DATA packets are read the same way.

Rendezvous. The RTS is cut where the message's EAGER_FIRST would be. It keeps its connection's
order. It is header only (``len`` 0, head and tail, ``adaptive`` 0) and carries ``addr``,
``total``, ``imm`` and ``xfer``, the message's entry number (0 to 63), besides ``conn``, ``gen``
and ``seq``. Nothing is read for it.

A CTS names its transfer by ``xfer``, and the interface reads that entry, without searching. The
CTS is accepted only if the entry holds a rendezvous message whose RTS has left, that has had no
CTS, ACK or NACK, has not timed out and has not been reset since, and whose ``conn``, ``gen`` and
``seq`` equal those of the CTS. Any other CTS is dropped and counted (``cts_drop``). An accepted
CTS marks the transfer as cleared to send.

The cleared transfers take turns packet by packet, in round-robin order of their entry numbers. A
transfer whose packet has just been cut is cleared again while it has more, and the next packet
goes to another cleared transfer if there is one. When both a message queue and the cleared
transfers can give the packet for the same port, they take turns too. The DATA packets of one
transfer leave in offset order. DATA packet ``n`` carries the same bytes as eager
packet ``n`` would, with ``adaptive`` 1, the CTS's ``tracker``, ``offset`` 256n, and the message's
``conn``, ``gen`` and ``seq``.

- Host port. A DATA packet enters at the host port other than the one that took the last packet
  with payload (EAGER_FIRST, EAGER_NEXT or DATA) before it, and its ``dst_host`` names the same
  port. DATA packets without eager packets between them therefore alternate between H0 and H1, at
  both ends. ``la_port`` and ``la_prod`` are ``ck_route_la`` for that port.
- VC. On each host port DATA packets take A0 and A1 in turn. When the VC whose turn it is has no
  credit, the other one is taken.

With ``MSG_TIMEOUT`` nonzero, the send timeout of a rendezvous starts when its RTS leaves. A
transfer without an accepted CTS by then completes with TIMEOUT (``tx_timeout``), sends no DATA
and drops a later CTS. An accepted CTS stops the timeout, and it starts again when the last DATA
packet leaves, as for an eager message. With ``MSG_TIMEOUT`` zero, a transfer whose CTS never
comes holds its entry and window slot until SCONN_RESET.

A NACK of a transfer that waits for its CTS frees the window slot at once. The message sends no
DATA, completes with status NACK in its turn and then frees its entry. Later messages of the
connection are issued and sent as usual, and only their send completions wait for it.

SCONN_RESET completes a transfer that has had no CTS with TIMEOUT once its RTS has left, and it
sends no DATA. A transfer that has had its CTS is cut at the reset. No further DATA packet is cut
for it, and the rest of its DATA is never sent, because the receiver would drop it for its old
generation anyway. The DATA packets it had already queued for injection, at most 8, still leave
with the old generation. The message completes with TIMEOUT once the last of them has been
injected.

Receiving
~~~~~~~~~

Responses are always taken from the host outputs. Request headers are taken into a single check
stage, at most one every two cycles, and their payload follows to the write path in header order.
A request packet is dropped and counted (``drop_pkt``) when its header is poisoned, its connection
is out of range, disabled, or has another source or generation, its type is not one the interface
handles, its length is not 0 for an RTS or 1 to 8 for the other types, an EAGER_FIRST or RTS has a
total of zero or above 1 MiB, an EAGER_NEXT does not continue the connection's newest open eager
message at the next offset, or a DATA packet fails the checks below.

An EAGER_FIRST or an RTS allocates a tracker entry and appends it to its receive connection's
list, so the list is in sequence order. Payload is written at ``addr + offset`` with AXI4 INCR
bursts of 32-byte beats and ID 0, one burst per packet or two where it crosses a 4 KB boundary,
with WSTRB covering only the message's bytes on a short last beat. A poisoned flit is written with
WSTRB zero, and the other flits of its packet are written normally. Up to 8 bursts are
outstanding. Writes of different messages, and the bursts of one message, may reach memory in any
order. Two messages aimed at the same bytes leave either one's data.

Rendezvous. An RTS stores the address, total length and immediate in its entry and asks the
injection side for a CTS, which carries the entry's index in ``tracker``, the RTS's ``xfer``,
``seq`` and ``gen``, and the connection's ``remote_conn`` in ``conn``, addressed to the RTS's
source. The CTS always finds room in the response queue (see Protocol rules). The entry is then
open for DATA. DATA packets may arrive on either host output and in any order. A DATA packet
is accepted, and its payload written at the entry's ``addr + offset``, only if all of these hold:

- its connection passes the checks above, with the connection's current generation,
- ``tracker`` is below the number of tracker entries (256) and names an entry that was allocated
  by an RTS, has not yet received all its blocks, has not timed out and has not been closed by a
  connection reset,
- the entry was allocated for the packet's connection, generation and sequence number,
- ``offset`` is a multiple of 256 and below the message's total,
- ``len`` is 8, or for the message's last block, the number of 32-byte flits holding its
  remaining bytes (``ceil((total - offset) / 32)``).

A DATA packet that fails any of them is dropped with its payload, nothing is written, and both
``drop_pkt`` and ``data_drop`` are counted. That includes a DATA packet for an entry that has
received all its blocks, timed out, been closed, released or reused. Each accepted packet counts its
256-byte block, and the entry has all its bytes when as many packets have been accepted as the
message has blocks. A block delivered twice is not detected, because the network delivers every
packet once. Every RTS that passes the header checks is counted as ``rts_received``, whether it is
given an entry or refused.

A message is complete when all its bytes are accounted for and all its write responses are back.
Its status is WRITE_ERR if any write response was SLVERR or DECERR (each counted as
``write_error``), else READ_ERR if any flit was poisoned, else OK. The entries of a receive
connection are released in sequence order, whichever of them completes first. An eager message
behind a rendezvous message of the same connection waits for it. The head entry, once complete,
releases a receive completion and sends an ACK with its status to the sender, and the entries
behind it follow as they complete. A head that times out is released with a TIMEOUT completion
instead (see Message timeout). Connections are released independently. At the sender the ACK
frees the window slot and releases the send completion, whose status is the ACK's, or READ_ERR where
the ACK says OK and the sender read a poisoned beat for the message.

A complete entry is freed when its receive completion enters the completion queue. A timed-out
or closed entry can stay in use after it has left its connection's list (see Message timeout and
Connection reset). The queue holds four records, of which send completions can take two. With
the completion port held off and no send completion waiting, exactly four entries are freed this
way. Later completed entries stay in the tracker while ejection goes on, so the tracker fills.

Response queue and request credits. CTS, NACK and ACK leave for the injection side through one
response queue of 12 entries, in the order they were produced. Eight entries are kept for CTS
and NACK, one for each VC 0 credit of the two host outputs (4 each), and ACKs may fill only the
other four. A complete head entry therefore waits to be released while four ACKs are queued, and
a CTS or NACK never waits for room. To keep this true, a VC 0 credit is returned only when all of
these hold for its packet:

- its tail flit has been taken,
- its header has left the check stage,
- its CTS or NACK, if it has one, has been taken by the injection side.

The interface counts these per host output rather than per packet. A credit can also wait behind a
header still in the check stage or a CTS or NACK still queued for another packet of the same output,
but it is never returned earlier than the rule allows. The credit reaches the router's
``out_credit`` two cycles after the last of the three events. A VC 5 credit reaches it one cycle
after the response's tail is taken. With ``resp_ready`` held low, each host output therefore takes
at most four request packets that need a CTS or NACK, and its responses are still taken.

Tracker full. An EAGER_FIRST or RTS that finds all 256 entries in use is answered with a NACK
(status NACK) and ``nack_sent`` is counted. The EAGER_NEXT packets of a refused eager message are
dropped without being counted, and a refused RTS gets no CTS. No receive completion is released
for a refused message. Its sequence number counts as received, unless it was preceded by a gap.

Sequence gaps. The receiver expects the sequence numbers of a connection's messages in order,
starting at zero after the connection is reset. A difference ``(seq - expected) mod 65536`` of 1
to 32767 is a gap, meaning that earlier messages were lost in the network. The message is
accepted, and just before its own completion a receive completion with status SEQ_GAP, the first
missing sequence number, length zero and no ACK is released, and ``seq_gap`` is counted. A
difference of 32768 or more is an old message, which is dropped and counted. An RTS is checked the
same way as an EAGER_FIRST.

Message timeout. With ``MSG_TIMEOUT`` nonzero, a send message without an ACK or NACK that many
cycles after its last packet was sent completes with status TIMEOUT (``tx_timeout``). The send
timeout may be detected up to 66 cycles late, and later responses of such a message are dropped
and counted (``drop_pkt``).

At the receiver only the head message of a connection, its oldest entry not yet released, is
timed. Its timer starts in the cycle the message becomes the head, which is when its EAGER_FIRST
or RTS is accepted while the connection has no other entry, or when the entry before it is
released. The timer restarts in every cycle in which a packet of the message is accepted or one
of its write bursts has its AW handshake (AWVALID and AWREADY). A packet is accepted when its
header passes the checks above (an EAGER_NEXT that continues the message, or a DATA packet for
its entry). That is at least two cycles after its header is taken, later while the write path
is full, and can be before its payload is taken. Each start takes the value of ``MSG_TIMEOUT``
in its cycle. A write to the register applies to the timers started after it, and a timer
started while it was zero does not run.

A timer last started in cycle T expires at the end of cycle T + ``MSG_TIMEOUT``, unless it
restarts in that cycle. The message then times out unless it is complete, that is, all its
blocks have been accepted and all its write responses have been taken (BVALID and BREADY) in
cycle T + ``MSG_TIMEOUT`` or earlier. A response taken in the next cycle is too late. The timer
therefore measures inactivity of both the sender and the memory. A message whose packets are
accepted, and whose bursts are issued, less than ``MSG_TIMEOUT`` cycles apart never times out,
and a head whose memory never answers times out ``MSG_TIMEOUT`` cycles after its last start.

A timed-out message completes with status TIMEOUT and no ACK. ``rx_timeout`` is counted, and its
interrupt source is set, when its completion enters the completion queue. The message is released in
its turn like a complete entry, without waiting for its write responses. With the completion port
ready and no other release or completion waiting, its completion is offered on the port in cycle T +
``MSG_TIMEOUT`` + 5, and later otherwise. From the cycle after expiry on, packets of the message are
dropped without a write and counted as ``drop_pkt``, and DATA packets also as ``data_drop``. Bursts
that it had accepted before are still issued, and their responses are taken as usual, with SLVERR or
DECERR still counted as ``write_error``. The tracker entry is freed when the completion enters the
completion queue, or when the last outstanding write response of the message is taken, whichever is
later. Nothing is released when those responses return, neither a second completion nor an ACK.
Until it is freed, the entry counts toward Tracker full. The next entry of the connection becomes
the head when the TIMEOUT completion is released, and its timer starts then. The sender gets no ACK
and completes the message with its own timeout.

Connection reset. SCONN_RESET completes every unanswered message of the connection with TIMEOUT,
without counting it. An ACK or NACK that reaches the sender later for one of them carries the
old generation, so it matches no unanswered message and is dropped and counted (``drop_pkt``),
never taken by a new message of the same sequence number.

RCONN_RESET sets the expected sequence number to zero and closes the newest message. Its later
EAGER_NEXT packets are dropped. Each entry of the connection is found complete or closed at the
moment the reset is applied, and that never changes afterwards:

- An entry is complete when all its blocks have been accepted, that is, every EAGER_FIRST,
  EAGER_NEXT or DATA packet of the message has passed the checks and has been handed to the write
  path (see Message timeout for when a packet is accepted). Its payload writes and their responses
  need not be done. It is released in its turn with its receive completion and ACK once its write
  responses are back, as without the reset, and SLVERR or DECERR gives WRITE_ERR as usual. The
  ACK goes to the message's own sender and send connection with the message's generation, not
  to those software has since written. A sender that was reset as well drops it instead of
  matching it to a new message of the same number.
- Every other entry is closed and never becomes complete. A DATA packet for it is dropped and
  counted as ``drop_pkt`` and ``data_drop``, whatever its generation, and nothing is written. The
  entry leaves the connection's list in its turn with no receive completion and no ACK, without
  waiting for the writes it issued before the reset, and its tracker entry is freed once the
  last of them is back. A SEQ_GAP record that it carries is still released first, because the
  gap was found before the reset.

An entry whose last write response came back before the reset is therefore complete. A packet
taken from a host output after the APB write to RCONN_RESET has completed is checked after the
reset, and one taken earlier may be checked on either side of it.

The entries from before the reset keep their places at the head of the connection's list, ahead
of the messages numbered from zero after it, so the order of release does not change. A closed
entry does not hold the entries behind it, because it leaves the list without waiting for its
writes. The receive completions and ACKs of the connection leave in sequence order among the
entries that are released, those of the old numbering first. A closed entry keeps its tracker
entry until it is freed. It counts toward Tracker full, and it is never timed out. Software
still changes the generation with the reset. Old packets also fail the connection check.

Completions
~~~~~~~~~~~

Completion records (``ck_cpl_t``) leave on the completion port. Send completions of one
connection leave in sequence order, so an early NACK of a later message waits for the ACKs of the
messages before it, and a send completion never leaves before the message's last packet has been
injected (its RTS for a rendezvous that ends without a CTS, its last queued DATA packet for a
transfer cut by a reset). The status of a rendezvous follows the same rules as that of an eager
message. Receive completions of one connection leave in sequence order, and after RCONN_RESET
those of the messages before it leave first (see Connection reset). Send and receive completions
alternate when both wait, and the order between connections is free. A timed-out receive message
takes its place in this order with its TIMEOUT record (see Message timeout).

A connection reset does not reorder send completions, although the new messages are numbered from
zero again. The messages issued before SCONN_RESET complete, in sequence order among themselves,
ahead of every message issued after it. An old message is released once the messages before it
have completed and its last packet has been injected, whatever the new numbering. It never
waits for a new message with the same number and its entry is freed with its completion.

- Old messages whose last packet had left before the reset complete with TIMEOUT right after it,
  unless they were already answered.
- An old rendezvous that had its CTS completes once its queued DATA packets have been injected
  (see Messages). A message issued after the reset therefore waits for old DATA for at most the
  injection of those 8 packets, which lie ahead of its own packets in any case.
- An old eager message, or an RTS, that had not left at the reset is still sent, and it completes
  after its last packet. It is ahead of the new messages in its host port's message queue.

A response that is already inside the node when SCONN_RESET is written may be applied before
the reset or dropped after it, and which one is free. An ACK or NACK caught this way completes
its message with the answer's status or with TIMEOUT. A CTS caught this way is accepted or
counted as ``cts_drop``, and its message completes with TIMEOUT either way. Software that needs a
known outcome resets a connection only when no answer is on its way.

.. list-table:: Completion record
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 0
     - ``recv``
     - 1 for a receive completion, 0 for a send completion
   * - 3:1
     - ``status``
     - OK 0, BAD_CMD 1, READ_ERR 2, WRITE_ERR 3, NACK 4, TIMEOUT 5, SEQ_GAP 6
   * - 9:4
     - ``conn``
     - send or receive connection
   * - 25:10
     - ``seq``
     - message sequence number (zero for BAD_CMD)
   * - 41:26
     - ``tag``
     - from the command in send completions, zero in receive completions
   * - 62:42
     - ``length``
     - message bytes
   * - 94:63
     - ``imm``
     - from the sender's command in receive completions, zero in send completions and SEQ_GAP
       records
   * - 103:95
     - reserved
     - zero

Protocol rules
~~~~~~~~~~~~~~

Request ejection never waits on response injection space. A request header waits in the check
stage only for room in the write path's queues, which drain through AW and W, and for the one or
two cycles in which a release of its own connection, an ACK entering the response queue, or a
connection reset is applied. It never waits for the response queue, the completion port or the
entries of another message. When the injection side stops taking responses, the interface holds
back VC 0 credits instead (see Response queue and request credits). The router stops
delivering requests to the host outputs while their responses go on being taken.

Responses always sink. One response header per cycle is taken from the two host outputs,
alternately when both offer one, and is handed to the injection side in the next cycle. A poisoned
response is dropped and counted (``drop_pkt``).

Completion back-pressure stalls command acceptance and, at the receiver, the release of completed
entries. While the completion port is held off, request headers, DATA and writes go on, CTS and
NACK still leave, and the tracker fills until further first packets are refused (see Tracker
full). Completions and ACKs then resume in sequence order once the port takes records again.

Registers
---------

.. include:: registers.rst

Errors
------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - bad sideword or out-of-order word on a link
     - word dropped, NAK, replay from a REPLAY marker, ``crc_error`` or ``seq_error`` counted
   * - duplicate words after a REPLAY marker
     - dropped silently by count
   * - replay buffer full
     - the link takes no new flit until an ACK frees entries, nothing is lost
   * - loss of sync
     - retrain, state kept, resume by replay, ``retrain`` counted
   * - partner reset
     - replay state and outgoing packet dropped, incoming packet completed with poison, counts
       rebuilt from a training word, ``partner_reset`` and ``lost_packet`` counted
   * - tracker full at allocation
     - message dropped, NACK to the sender, status NACK there, ``nack_sent`` counted
   * - packet matching no state
     - dropped, ``drop_pkt`` counted, or ``cts_drop`` for a CTS at the sender
   * - misaligned or oversized command
     - completion with BAD_CMD at once, nothing sent, ``cmd_error`` counted
   * - AXI read error
     - beat sent poisoned, both completions carry READ_ERR, or WRITE_ERR where a write of the
       message also failed, ``read_error`` counted
   * - AXI write error
     - receive completion and ACK carry WRITE_ERR, ``write_error`` counted
   * - wake error (PHY not in low power 256 cycles after ``lp_req`` rose, or link not up 4,096
       cycles after it fell)
     - the link wakes or goes on training, ``wake_error`` counted for the port
   * - APB access to an unmapped address
     - PSLVERR, read data zero, nothing written

Every counted event of this table except ``crc_error`` and ``seq_error`` also sets its interrupt
status bit.

Power
-----

A port that has carried nothing for a while is put into low power. The power manager
``ck_pwr`` keeps an idle counter per router port. When a torus port has been idle for
``PWR_IDLE`` cycles, its link negotiates entry with the partner by link-control words and then
asks its PHY for low power, and the router's units of that port stop their clocks. Any demand on
the port wakes it through the PHY handshake, and the link retrains before it carries flits again.
Host ports have no handshake. Their router units stop their clocks when the port and the network
interface have been idle for the same count. The allocators stop their clocks while no port has
demand and every input is empty. ``ck_pwr`` and ``ck_csr`` are never stopped as a whole, and the
PHY sideband reaches each link's clock gate directly.

``PWR_IDLE`` of zero, the reset value, disables low power. Values 1 to 15 act as 16, so one-cycle
pulses of the router and the interface settle before a clock stops. Writing zero while ports are
in low power wakes them.

Port states
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - state
     - code
     - torus port
     - host port
   * - ON
     - 0
     - normal operation, also while the link is down or training after a reset
     - clocks running
   * - ENTRY
     - 1
     - entry handshake from LP_REQ or LP_ACK until the PHY reports low power
     - not used
   * - LOW
     - 2
     - PHY in low power (``lp_ack`` high), port clocks may stop, replay buffer asleep
     - router units of the port gated
   * - WAKE
     - 3
     - from ``lp_req`` falling until the link is up again or goes down
     - not used

PWR_STATUS shows LOW from the cycle after ``lp_ack`` rises in ENTRY. The link's own status
(``LINK_STATUS``) shows low power (3) from the cycle ``lp_req`` rises until the link starts training
after the wake or goes down. During the entry handshake it still shows up.

Idle and demand
~~~~~~~~~~~~~~~

A torus port ``p`` is idle in a cycle when all of these hold:

- ``out_demand[p]`` is low and ``in_empty[p]`` is high (see Router core ports),
- the link is up, in state ON, and its ``pwr.idle`` is high: every sequenced word it sent has
  been acknowledged, no replay runs and no REPLAY is due, its receiver is not waiting for a
  replay, no packet is open in either direction, no flit is offered on ``tx_valid`` and
  ``rx_free_valid`` is low.

A host port ``p`` is idle when ``out_demand[p]`` is low, ``in_empty[p]`` is high and both
``ck_inject`` and ``ck_eject`` report ``idle``.

The counter of a port counts consecutive idle cycles and restarts at zero on any cycle that is
not idle and on a refused entry. A torus port requests low power (``pwr_ctl.request``) in a cycle
in which it is idle and was idle in each of the ``PWR_IDLE`` cycles before it. Demand
(``pwr_ctl.wake``) is ``out_demand[p]`` or not ``in_empty[p]``, or ``PWR_IDLE`` zero. Demand wins
in every cycle. When traffic arrives in the cycle in which the count expires, the port is not
idle in that cycle. No request is made and the count restarts.

Entry handshake
~~~~~~~~~~~~~~~

The four words are link-control words. Like every control word they carry the link region. The ACK
and every credit that was due reach the partner with them. The argument is a request number. A link
adds one (modulo 256), from zero after reset, for every LP_REQ it sends and sends the new value with
it. LP_ACK and LP_NAK carry the number of the LP_REQ they answer, and LP_CANCEL the number of the
LP_REQ it withdraws. The number lets a side ignore an answer to, or a withdrawal of, a request other
than the current one.

.. list-table::
   :header-rows: 1

   * - word
     - sent by
     - meaning
   * - LP_REQ
     - requester
     - this side is idle, has nothing unacknowledged and asks for low power
   * - LP_ACK
     - responder
     - this side agrees, sends nothing more and follows the requester into low power
   * - LP_NAK
     - responder
     - this side refuses
   * - LP_CANCEL
     - requester
     - demand arrived, this side withdraws its LP_REQ

The requester sends LP_REQ when ``pwr_ctl.request`` is high and ``pwr_ctl.wake`` low in the same
cycle, the link is up and idle, and no handshake is in progress. From that cycle the link takes
no flit from the router (``tx_ready`` low) and sends no sequenced word. After a refusal it sends no
new LP_REQ until ``request`` has been low for a cycle.

A word that arrives on ``phy_rx`` in cycle ``r`` is acted on in cycle ``r + 4``, after its ACK
and credits have been applied. The responder answers a good LP_REQ as follows.

- Up, idle, ``pwr_ctl.wake`` low and no handshake in progress: it sends LP_ACK and waits for the
  requester's PHY to go low. From LP_ACK on it takes no flit and sends no sequenced word.
- Up and not idle, or ``pwr_ctl.wake`` high: it sends LP_NAK and carries on.
- Waiting after its own LP_ACK: it sends LP_ACK again, with the new number, and restarts its
  wait.
- Not up: it ignores the word, and the requester's wait runs out.

The requester, waiting after LP_REQ, acts on what it receives.

- LP_ACK with its own number: it enters low power. An LP_ACK with another number, or one that
  arrives before its LP_REQ has left, is ignored.
- LP_REQ (both sides asked at once): it answers with LP_ACK and keeps waiting for the answer to
  its own LP_REQ. If its own LP_REQ has not left yet, it sends LP_ACK instead and becomes the
  responder. So each side enters on the answer to its own request, and a side that has given up
  its request meanwhile still decides for itself. With demand it answers LP_NAK instead, and an
  own LP_REQ that has not left yet is not sent.
- ``lock`` low after its LP_REQ has left: the partner has already entered, and it enters too.
  ``lock`` low before that ends the handshake and retrains as usual.
- LP_NAK with its own number, NAK, REPLAY, a good sequenced word or TRAIN: the handshake ends,
  ``pwr.refused`` pulses, and the link carries on as up (a TRAIN word retrains as usual).
- None of the above within 512 cycles after its last handshake word left: the handshake ends and
  ``pwr.refused`` pulses.

The responder, waiting after LP_ACK, enters low power when ``lock`` falls after its LP_ACK has
left (``lock`` low before that ends the wait and retrains). A good sequenced word, TRAIN or an
LP_CANCEL with the number it answered end its wait, and so do 512 cycles without ``lock``
falling. Both waits are longer than an answer's trip and the PHY's 256-cycle entry limit
together, so a side never gives up while its partner is still entering. On both sides a CARRIER,
or an LP_NAK or LP_CANCEL that names no current request, changes nothing, and a bad word is
ignored by the handshake, though the receiver still answers it with a NAK.

A requester that has answered a crossing LP_REQ with LP_ACK is also the partner's responder. It
keeps the requester's rules for LP_ACK, ``lock`` and the 512 cycles, and the responder's rules for
every other word. LP_NAK with its own number leaves it waiting as a responder, and an LP_CANCEL of
the request it answered makes it a plain requester again.

NAK and REPLAY never end a wait after LP_ACK, because the partner may enter on that LP_ACK while
the NAK or REPLAY only answers a bit error. The transmitter answers a NAK with REPLAY as usual and
the side keeps waiting. The LP_REQ acknowledged every sequenced word. Such a NAK names the next
sequence number and the REPLAY resends nothing. The REPLAY leaves after the LP_ACK. A requester
that enters does so before it sees the REPLAY, and a requester whose LP_ACK was corrupted ends its
handshake on it. The responder then waits for the requester's next sequenced word or for the 512
cycles. A REPLAY still unsent when a side enters is dropped. Ending a wait on a NAK or REPLAY
would leave that side up while its partner sleeps, so it would see ``lock`` fall, retrain and wait
for the wake probe.

Demand (``pwr_ctl.wake``) withdraws the request while the requester waits for the answer, unless it
has answered a crossing LP_REQ with LP_ACK. An LP_REQ that has not left yet is not sent, and one
that the transmitter takes in the cycle of the demand has left. Once it has left, the requester
sends LP_CANCEL and ignores an LP_ACK that arrives later. The responder enters only when ``lock``
falls and the requester's PHY stays on. Withdrawing is safe. A REPLAY would not do as the
withdrawal, because it may only answer the responder's NAK. A withdrawn request does not pulse
``pwr.refused``. Demand that arrives later, from the cycle in which the requester acts on its
LP_ACK, or at a side that has sent LP_ACK, does not stop the entry. That side enters low power and
wakes again at once (see Wake for the time this costs).

Entering low power, a link stops choosing words, lets the word in its pipeline leave, and raises
``lp_req`` no later than four cycles after the cycle in which it acts. Its receiver's NAK state
is cleared, because every sequenced word of the partner has been acknowledged and a bad word seen
since can only have been a control word. Words still in flight when a PHY enters low power may be
lost. The handshake does not depend on them, because neither side sends anything after its last
handshake word and a waiting side follows a partner whose ``lock`` falls.

PHY sideband
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - meaning
   * - ``phy_tx.lp_req``
     - out
     - asks the PHY for low power while high, wakes it on falling
   * - ``phy_rx.lp_ack``
     - in
     - this side's PHY is in low power
   * - ``phy_rx.wake_det``
     - in
     - the partner's PHY is waking

The link raises ``lp_req`` only in a cycle in which ``phy_tx.valid`` is low, and sends nothing from
then until it trains after the wake. The PHY asserts ``lp_ack`` once it is in low power. While
either PHY is in low power or waking, the other side sees ``lock`` low, and it may already see it
fall while that PHY enters. The PHY's own side may see ``lock`` low until its wake ends. Every wake
of a PHY from low power shows its partner ``wake_det``, which must stay high for at least two
cycles, and a link notes it within one. The link holds ``lp_req`` until ``lp_ack`` rises, even when
demand arrives first. If ``lp_ack`` is still low in the 256th cycle in which ``lp_req`` is high,
that is a wake error, and the link drops ``lp_req`` in the next cycle and wakes. From the cycle
``lp_req`` rises until training starts, the link ignores ``phy_rx.valid`` and ``lock``.

Wake
~~~~

A link in low power wakes on demand (``pwr_ctl.wake``), on ``wake_det``, on a credit change that
is due to the partner, or when its enable bit is cleared (it then goes down). ``wake_det`` seen
at any time after the handshake began is remembered, because the partner may wake before this
side's PHY has reached low power. A link in low power drops ``lp_req`` in the cycle after the
cause appears. A link that has to wake before ``lp_ack`` rises drops it two cycles after
``lp_ack`` rises. A link whose enable bit is cleared in the entry handshake before it raises
``lp_req`` goes down without entering.

To wake, the link drops ``lp_req`` (port state WAKE). The partner sees ``wake_det`` and drops its
own. When ``lp_ack`` has fallen the link starts training, exactly as after a loss of sync:
sequence numbers, replay buffer and credit state are kept, and bring-up runs as described under
Bring-up. Wake always retrains, because the PHY gives no other sign that both receivers have lock
again, and training also detects a partner that was reset while this side was asleep. The time
from demand to the first flit on ``phy_tx`` is therefore the PHY's wake delay plus one training,
about 80 cycles with the 40-cycle round trip.

The block supports a PHY wake delay of up to 1,000 cycles, counted from the cycle in which a
PHY's ``lp_req`` falls to the first cycle in which it passes words again and its partner sees
``lock``. The bound comes from the wake probe below. Both ends train while the later PHY wakes.
A partner whose PHY was still entering low power when this side began to train drops ``lp_req``
up to 256 cycles later, and its wake starts only then. So the probe counts ``lock`` low from the
start of training or from the last cycle of ``wake_det``, whichever is later, and a wake that
keeps ``lock`` low for 1,024 such cycles is taken for a partner left in low power and probed,
which starts the wake again. ``wake_det`` follows the fall of the partner's ``lp_req``, so the count
starts no earlier than either PHY's wake, and the remaining 24 cycles are margin. The 4,096-cycle
limit of Wake error is looser.

Demand during the entry handshake. A requester that withdraws its request (see Entry handshake)
stays up, and its first flit follows the LP_CANCEL. Demand that can no longer stop the entry costs
two PHY entries before the wake. The worst case is demand at the responder in the cycle in which
it decides to send LP_ACK:

.. list-table:: Worst-case demand to first flit, demand at the responder
   :header-rows: 1

   * - step
     - cycles
   * - LP_ACK to the requester's wire, PHY and cable, acted on
     - about 26
   * - requester raises ``lp_req``
     - 4
   * - requester's PHY reaches low power, the responder sees ``lock`` fall
     - up to 256
   * - responder raises ``lp_req``
     - 4
   * - responder's PHY reaches low power
     - up to 256
   * - responder drops ``lp_req``
     - 2
   * - wake and training as above
     - about 80

With the 40-cycle round trip and the PHY's 256-cycle entry limit, the first flit leaves at most
about 630 cycles after the demand. A requester that acts on the LP_ACK in the cycle the demand
arrives takes about 30 cycles less. Traffic that arrives meanwhile waits in the router.

Replay around low power. Entry needs every sequenced word acknowledged and no NAK due. A
link never wakes with words to resend. A word corrupted just before entry leaves its sender not
idle and its receiver waiting, so entry waits until the replay has delivered it, exactly once. A
word corrupted after the wake is replayed as on any up link. If a partner was reset while the
link slept, the wake ends in the partner-reset actions of the bring-up.

A link in training whose ``lock`` and ``wake_det`` have both been low for 1,024 cycles in a row
wakes a partner that may be left in low power. It raises ``lp_req`` until ``lp_ack`` rises, or for
256 cycles, and drops it again, which shows the partner ``wake_det``. It repeats this while
``lock`` stays low. The link stops sending TRAIN words before it raises ``lp_req``, and sends them
again once ``lp_ack`` is low after the pulse. ``wake_det`` after the TRAIN words have stopped and
before ``lp_req`` rises cancels the probe and starts the count again. Port state and status stay
as in training.

Wake error
~~~~~~~~~~

A wake error is a PHY whose ``lp_ack`` is still low in the 256th cycle of ``lp_req`` high, or a
link that is not up again within 4,096 cycles of ``lp_req`` falling. The link reports it once per
wake with a one-cycle ``pwr.wake_error`` pulse and goes on training. The 4,096 cycles run from the
fall of ``lp_req`` that ends low power. Wake probes in the training that follows neither restart
them nor count as wake errors, whether or not ``lp_ack`` rises during a probe. ``ck_pwr`` passes it
on as the port's ``wake_error`` event, which is counted and raises the interrupt.

Clock enables and SRAM sleep
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ck_pwr`` drives the router's clock enables. Each enable is high whenever its unit can receive
work in that cycle. Raising it never lags demand.

- ``port_clk_en[p]`` of a torus port is low only while the port is in state LOW with
  ``out_demand[p]`` low and ``in_empty[p]`` high. It rises in the same cycle as
  ``out_demand[p]``, before any grant to the output, and stays high from the start of the wake.
  No flit and no credit can arrive in low power, because the link is not up.
- ``port_clk_en[p]`` of a host port is low only after ``PWR_IDLE`` idle cycles of the port, and
  rises in any cycle in which ``out_demand[p]`` is high, ``in_empty[p]`` is low or either
  interface unit is not idle. ``ck_inject`` must lower ``idle`` no later than the cycle in which
  it presents a flit, and ``ck_eject`` must keep it low while it holds a packet or owes a credit.
- ``alloc_clk_en`` is low only after ``PWR_IDLE`` cycles in which every ``out_demand`` is low and
  every ``in_empty`` high, and rises in the first cycle in which that no longer holds.
- ``pwr_ctl.ram_sleep`` puts the link's replay buffer SRAM to sleep while the port is in state
  LOW, when the buffer holds nothing unacknowledged. It has no effect in other states. The input
  buffer banks sleep inside the router while ``in_empty[p]`` is high and ``port_clk_en[p]`` low.
- Inside ``ck_link`` one gate stops the clock of the whole link, its power control included. It
  closes once the port has been in state LOW for three cycles, so that the pulses of the last
  words have ended, and only while the link has no cause to wake. It opens in the cycle in which
  a wake cause appears (demand, ``wake_det``, ``lp_ack`` low or a credit change due), in any
  cycle in which ``rx_free_valid`` is high or the link's enable bit is clear, and while an event
  or credit pulse is still high. The link's outputs, ``lp_req`` and ``pwr.state`` among them,
  hold while it is closed. The handshake and wake timer counts only in the states that read it.

``ck_icn`` gates the clocks of ``ck_inject`` and ``ck_eject`` through one ``ck_clock_gate``
each. A unit's clock runs while its ``idle`` is low and in every cycle in which an input brings
it work. The first cycle of that work is always clocked:

- ``ck_inject``: ``cmd_req.valid``, ``axi_rsp.r_valid``, a slot freed at the H0 or H1 input, a
  response to send or a response received from ``ck_eject``, and ``SCONN_RESET``.
- ``ck_eject``: a flit offered at the H0 or H1 output, ``axi_rsp.b_valid``, a send completion
  from ``ck_inject``, and ``RCONN_RESET``.
- Both: every cycle of reset, the first cycle after it, and the first cycle of a new register
  value after an APB write.

``idle`` therefore means that the next rising edge changes nothing in the unit unless one of
these inputs brings work. Ready signals held high by the AXI slave or the completion port are not
wake terms, because they matter only while the unit holds a valid.

Inside ``ck_pwr`` and ``ck_csr`` the flops sit behind clock gates, each of which opens only in a
cycle whose rising edge can change its group:

- the idle counter of a port while it counts or restarts from a nonzero value, so it rests at zero
  or at the threshold (the LOW flag of a host port shares its counter's gate),
- the allocators' idle counter and LOW flag in the same way,
- the power events and the copy of the port states while a state changes, an event is high or a
  link reports a wake error,
- the first read stage and the error flag of the APB slave in the cycle that starts a transfer,
  and its read data in the cycle after it when the transfer is a read,
- configuration registers, connection tables, IRQ_STATUS, counters and event registers of
  ``ck_csr`` in the cycles of a write to them or of an event.

Every flop behind these gates has an asynchronous reset. The gates stay closed during reset.
Counts, requests, events and register values are those of the same logic on the free clock. Only
the APB transfer state of ``ck_csr`` (two flops, which drive PREADY) and its router event
register (24 flops) stay on the free clock. The transfer state must see PSEL in any cycle, and
the router's events arrive too late in the cycle to form a gate enable.

A port never stops its clocks with a flit, a credit or an ACK inside it. ``ck_pwr`` and ``ck_link``
check this with assertions: a gated port has ``in_empty`` high, ``out_demand`` low and its link
in state LOW, and a link in low power has nothing unacknowledged, no NAK due and no ACK change
unsent.

Power ports
~~~~~~~~~~~

Each ``ck_link`` has these ports in addition to those of the link layer.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``pwr_ctl.request``
     - in
     - port idle for the programmed count, send LP_REQ when possible
   * - ``pwr_ctl.wake``
     - in
     - demand, which refuses the partner's LP_REQ and wakes the link from low power
   * - ``pwr_ctl.ram_sleep``
     - in
     - replay buffer SRAM asleep, effective only in state LOW
   * - ``pwr.state``
     - out
     - port state ON, ENTRY, LOW or WAKE (``ck_pwr_state_e``)
   * - ``pwr.idle``
     - out
     - the link condition of an idle port, as above
   * - ``pwr.refused``
     - out
     - one-cycle pulse, the link's LP_REQ was refused or not answered
   * - ``pwr.wake_error``
     - out
     - one-cycle pulse, wake error

``ck_pwr`` has these ports. Port index ``p`` is a router port, link ``l`` is router port ``l``.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``cfg.idle``
     - in
     - ``PWR_IDLE``
   * - ``out_demand[p]``, ``in_empty[p]``
     - in
     - from the router
   * - ``port_clk_en[p]``, ``alloc_clk_en``
     - out
     - to the router
   * - ``link_pwr[l]``, ``link_pwr_ctl[l]``
     - in, out
     - ``pwr`` and ``pwr_ctl`` of link ``l``
   * - ``inject_idle``, ``eject_idle``
     - in
     - ``idle`` of ``ck_inject`` and ``ck_eject``
   * - ``state[p]``
     - out
     - port state (``ck_pwr_state_e``)
   * - ``evt[p]``
     - out
     - ``entry`` in the cycle after the port reaches LOW, ``wake`` in the cycle after it leaves
       LOW, ``wake_error`` passed on from the link (``ck_pwr_evt_t``)
