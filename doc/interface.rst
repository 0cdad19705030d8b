cusk-ICN interface specification
================================

cusk-ICN is the router and network interface of one node of a 3D torus. The router has eight
ports of 256 bits. Ports 0 to 5 are the torus links and ports 6 and 7 are the host ports H0 and
H1, which connect the router to the network interface inside the block. The network interface
reads message payload from host memory over a 256-bit AXI4 master, writes arriving payload to
memory and reports completions. Software configures the block over APB.

This document describes what is seen at the ports and in the registers. Numbers that a
testbench needs are given once, here. Types and field positions are those of ``ck_pkg``.

Clock and reset
---------------

There is one clock, ``clk``, and one asynchronous active-low reset, ``rst_n``. The PHY
interfaces, APB, AXI and the host ports are synchronous to ``clk``. The release of ``rst_n`` is
synchronized inside the block and takes effect three rising edges after ``rst_n`` rises.

While ``rst_n`` is low and until the internal release, no port accepts a transfer:
``cmd_rsp.ready``, ``apb_rsp.pready``, ``axi_req.aw_valid``, ``axi_req.w_valid``,
``axi_req.ar_valid``, ``cpl_req.valid`` and every ``phy_tx.valid`` are low. The command port and APB stay
held off in the first cycle after the internal release, so a command or access offered from
reset onwards completes within six rising edges of ``rst_n`` rising. The AXI slave must be reset
with the block, because responses to requests issued before the reset are not expected.

A reset loses every packet inside the node and the packets on its links. Registers return to
their reset values, so links are disabled and connections are cleared. The neighbours see the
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
     - per torus link: ``valid``, 288-bit ``word``, ``lp_req``
   * - ``phy_rx[5:0]``
     - in
     - ``ck_phy_rx_t``
     - per torus link: ``valid``, ``word``, ``lock``, ``lp_ack``, ``wake_det``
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
unused link has ``lock`` low and stays disabled.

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
     - 1 for packets of adaptive transfers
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
  dateline, or if the packet arrived on D1 on a link of the same dimension. Otherwise it is D0, so
  a turn and injection return to D0.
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

Router
------

At zero load a header presented to a router input in cycle ``t`` leaves at the output no later
than cycle ``t + 4``. Switching is packet mode, so the flits of a packet leave an output in
consecutive order with no flit of another packet between them. A flit may leave before the rest of
its packet has arrived, and the output's valid may drop inside a packet when the input is waiting
for a flit.

A packet waiting at an input with a downstream credit is granted its output within the
starvation bound given under Router arbitration.

Router arbitration
~~~~~~~~~~~~~~~~~~

VC and switch allocation run in the same cycle. Each input VC offers its head packet and, while
the head has a credit but its output is held by another input, its second packet if that is bound
for an output the head cannot take. A bid is offered only for an output VC with a credit, so a
grant never fails for lack of one. Adaptive bids prefer a productive port whose output is free,
and then the adaptive VC of the input VC's own kind.

A head that has waited 511 cycles is old. Among the bids for one output old bids win, and bids of
the same age are served round robin. Because an input and an output stay joined for a whole
packet, a waiting packet whose input and output are never free in the same cycle would otherwise
wait for ever. An old head whose output is free while its own input is still busy therefore holds
that output: it takes the credit at once, keeps the output idle, and is granted in the cycle its
input reads its current tail. Each input holds at most one output at a time and serves its old
heads round robin.

Starvation bound. With outputs always ready and packets arriving without gaps, a head that keeps
its credit is granted within 2,221 cycles of starting to wait (511 cycles to become old, then at
most ten old heads per input, each granted within nine openings of its output 18 cycles apart plus
nine cycles from hold to grant). The order of grants between inputs is otherwise free.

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

The router core ``ck_router`` has a testbench of its own, so its ports are part of this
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
     - one flit per cycle into input ``p``, with no ready; the sender holds a credit for every
       packet it starts
   * - ``in_free_valid[p]``, ``in_free_vc[p]``
     - out
     - input ``p`` freed the space of one packet of that VC (a one-cycle pulse per packet)
   * - ``in_occupancy[p][v]``
     - out
     - packets of VC ``v`` held by input ``p``, counting a packet still arriving
   * - ``out_valid[p]``, ``out_flit[p]``, ``out_ready[p]``
     - out, out, in
     - one flit per cycle out of output ``p`` when valid and ready are both high; ready may drop
       at any time, also inside a packet
   * - ``out_credit[p][v]``
     - in
     - number of packets of VC ``v`` freed downstream of output ``p`` in this cycle (0 to 15), not a
       cumulative count
   * - ``out_restart[p]``
     - in
     - one-cycle pulse: the partner was reset, each count of output ``p`` becomes the packets
       granted to it and not yet started
   * - ``out_load[p]``, ``out_load_count[p][v]``
     - in
     - one-cycle pulse: this side was reset, add the partner's occupancy to each count
   * - ``evt[p]``
     - out
     - event pulses (``ck_router_evt_t``) for the counters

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
- After 2,000 cycles of warm-up, an output's figure is the flits it delivered in the next 10,000
  cycles divided by 10,000.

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
or sequence zero with kind 2.

No error of up to three bits in a word, data or sideword, turns a valid word of one kind or
sequence number into a valid word of another. The code's Hamming distance of 5 alone does not
promise this, because a change of kind and sequence number can differ in several bits, so it was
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
   * - LP_REQ, LP_ACK, LP_NAK
     - 0x4 to 0x6
     - low-power handshake, not yet used

A link-control word may be sent at any time, also between the payload flits of a packet, and
``valid`` may drop inside a packet. The receiver knows from the header how many payload flits
follow.

Credits. The cumulative counters make a lost or discarded carrier harmless. The receiver of a
counter applies the difference from the last value it accepted. At most ten packets of one VC
are outstanding, so the difference never wraps. A change of the ACK or of a credit counter rides
in the next header that leaves. If none has left two cycles after the change, a CARRIER is sent.
With the link up, the ACK of a word that arrives on ``phy_rx`` in cycle ``r`` leaves on
``phy_tx`` by cycle ``r + 7``, and a packet freed in cycle ``f`` is credited on ``phy_tx`` by
cycle ``f + 5``. A link that is up and has sent nothing for 256 cycles sends one CARRIER, so a
carrier lost on the wire delays credits but never strands them.

Latency. A flit the router offers in cycle ``t`` is on ``phy_tx`` in cycle ``t + 2`` when the
link is up and nothing else is due. A word on ``phy_rx`` in cycle ``r`` reaches the router's
input in cycle ``r + 3``.

Bring-up
~~~~~~~~

A link whose enable bit is clear sends nothing and ignores what it receives. After its own reset
a link also sends nothing and ignores its input for 1,280 cycles, with status DOWN, so that a
neighbour can tell this life of the node from the previous one (see Partner reset).

After the enable bit is set, the link sends TRAIN words. Bit 0 of a TRAIN word's argument
(``seen``) says that the sender has received 16 good TRAIN words in a row during this training,
and stays set until the training ends. Bit 1 (``echo``) says that the sender has acted on the
partner's reset and has not yet seen a word from it that was not fresh. A link leaves training
when it has received 16 good TRAIN words in a row and either a TRAIN word with ``seen`` set or any
good word other than TRAIN. A fresh link must also have loaded its credit counts (see Partner
reset). Until it leaves training the link accepts no flit from the router.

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
  the length in its header, so the router and the destination end it normally.
- The fresh side ignores every link region until it receives a good TRAIN word with ``echo`` set.
  From the first such word it loads its downstream counts from the occupancy and takes the
  counters as its baseline, then applies only later differences. Occupancy alone is not enough,
  because the surviving buffer keeps draining during training.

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

Link events
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - event
     - counted once per
   * - ``crc_error``
     - word that matches none of its expected sidewords
   * - ``seq_error``
     - good sequenced word that is neither expected nor a dropped duplicate
   * - ``replay``
     - replay started
   * - ``retrain``
     - return from up to training
   * - ``partner_reset``
     - action on a fresh partner
   * - ``lost_word``
     - unacknowledged word dropped at a partner reset, and flit of a cut packet discarded
   * - ``lost_packet``
     - packet completed with filler at the receiver, and packet cut at the transmitter
   * - ``flit_tx``
     - sequenced word sent

Network interface
-----------------

Messages are sent on connections. Each node has 64 send connections and 64 receive connections,
set up by software. A send connection names the destination node, the remote receive connection,
a window of outstanding messages (1 to 16) and a generation. A receive connection names its
source node, the source's send connection and the generation. Software programs a pair with the
same generation and keeps the windows that point at one receiver within its 256 tracker entries.

Every request header carries the receiver's receive connection and every response header the
sender's send connection. A packet whose connection is not enabled, whose source is not the
connection's node, or whose generation differs is dropped and counted (``drop_pkt``). Software
changes the generation whenever it resets a connection, so packets left in the network from
before a reset cannot join a new message.

Commands
~~~~~~~~

The host writes 32-byte descriptors (``ck_cmd_desc_t``) to the command port with a queue number
``qid`` of 0 to 3. Each queue is served in order, and the four queues are served round robin, so a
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

Each queue holds 8 commands. ``cmd_rsp.ready`` answers for the queue named by ``qid`` and is
high while that queue has room. A queue's head is issued when its connection has a free window
slot, the interface has a free message entry (64 for all connections together) and its host port
has room, and the queues whose heads can go are served round robin.

A command with another opcode, a connection at or above 64 or not enabled, a misaligned address,
or a length of zero or above 1 MiB is refused. It completes with status BAD_CMD, its tag, conn and
length echoed and seq zero, takes no sequence number and sends nothing. Refused commands complete
in the order they were accepted, through a buffer of two, and ``cmd_error`` is counted.

A command is accepted only while a completion slot is free, so back-pressure on the completion
port stalls command acceptance, never ejection. Each issued message of a connection takes the next
16-bit sequence number, starting at zero after the connection is reset, and at most ``window``
messages of a connection are unanswered. A window slot is freed by the message's ACK, NACK or
timeout.

Messages
~~~~~~~~

A message of ``L`` bytes is sent as ``ceil(L / 256)`` packets. Packet ``n`` carries bytes
``256n`` to ``256n + 255`` in up to 8 payload flits, the last one holding ``ceil`` of the
remaining bytes over 32. Messages up to ``EAGER_MAX`` bytes, and every message while the routing
mode is ordered only, are sent eager on the ordered request class: an EAGER_FIRST packet followed
by EAGER_NEXT packets. The rendezvous for larger messages (RTS, CTS and adaptive DATA) is not yet
implemented, so today every message is sent eager, and a CTS, RTS or DATA packet that arrives is
dropped and counted.

Requests travel on VC 0, ACK and NACK on VC 5 and CTS on VC 7, all through the host port of the
node pair. A header is sent once the packet before it on that port has finished its payload reads
and the packet's own first payload beat is staged. The payload then follows without gaps unless
the memory stalls. A response goes first at the next packet boundary of its port. At zero load the
header reaches the router four cycles plus the AXI read latency after the command handshake.

The interface reads the payload with AXI4 INCR bursts of up to 8 beats of 32 bytes, one per
packet, or two where the packet's bytes cross a 4 KB boundary. Reads use ID 0, so data returns in
order, and up to 8 bursts are in flight. A beat returned with SLVERR or DECERR is sent as a
poisoned flit and counted (``read_error``).

Receiving
~~~~~~~~~

Responses are always taken from the host outputs. Request packets are checked, and a packet is
dropped and counted (``drop_pkt``) when its header is poisoned, its connection is out of range,
disabled, or has another source or generation, its length is 0 or above 8, its type is not one
the interface handles, an EAGER_FIRST has a total of zero or above 1 MiB, or an EAGER_NEXT does
not continue the connection's newest open message at the next offset.

An EAGER_FIRST allocates a tracker entry and appends it to its receive connection's list. Payload
is written at ``addr + offset`` with AXI4 INCR bursts of 32-byte beats and ID 0, one burst per
packet or two where it crosses a 4 KB boundary, with WSTRB covering only the message's bytes on a
short last beat. A poisoned flit is written with WSTRB zero, and the other flits of its packet are
written normally. Up to 8 bursts are outstanding. Writes of different messages, and the bursts of
one message, may reach memory in any order, so two messages aimed at the same bytes leave either
one's data.

A message is complete when all its bytes are accounted for and all its write responses are back.
Its status is WRITE_ERR if any write response was SLVERR or DECERR (each counted as
``write_error``), else READ_ERR if any flit was poisoned, else OK. The entries of a receive
connection are released in sequence order. The head entry, once complete, releases a receive
completion and sends an ACK with its status to the sender. At the sender the ACK frees the window
slot and releases the send completion, whose status is the ACK's, or READ_ERR if the sender read a
poisoned beat for the message.

Tracker full. An EAGER_FIRST that finds all 256 entries in use is dropped with the rest of its
message and answered with a NACK (status NACK). No receive completion is released and
``nack_sent`` is counted.

Sequence gaps. The receiver expects the sequence numbers of a connection's messages in order,
starting at zero after the connection is reset. A difference ``(seq - expected) mod 65536`` of 1
to 32767 is a gap, meaning that earlier messages were lost in the network. The message is
accepted, and just before its own completion a receive completion with status SEQ_GAP, the first
missing sequence number, length zero and no ACK is released, and ``seq_gap`` is counted. A
difference of 32768 or more is an old message, which is dropped and counted.

Message timeout. With ``MSG_TIMEOUT`` nonzero, a send message without an ACK or NACK that many
cycles after its last packet was sent completes with status TIMEOUT (``tx_timeout``). A receive
message that is not complete that many cycles after its first packet, or after the release of the
message before it if that is later, completes with TIMEOUT and no ACK (``rx_timeout``). Either
timeout may be detected up to 66 cycles late. Later packets or responses of such a message are
dropped.

Connection reset. SCONN_RESET completes every unanswered message of the connection with TIMEOUT,
without counting it, and later responses to them are dropped. RCONN_RESET sets the expected
sequence number to zero and closes the newest message. Entries that are already complete are still
released with their completion and ACK, and incomplete ones are freed without either once their
writes are back.

Completions
~~~~~~~~~~~

Completion records (``ck_cpl_t``) leave on the completion port. Send completions of one
connection leave in sequence order, so an early NACK of a later message waits for the ACKs of the
messages before it, and a send completion never leaves before the message's last packet has been
injected. Receive completions of one connection leave in sequence order. Send and receive
completions alternate when both wait, and the order between connections is free.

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
     - from the command, send completions only
   * - 62:42
     - ``length``
     - message bytes
   * - 94:63
     - ``imm``
     - from the sender's command, receive completions only
   * - 103:95
     - reserved
     - zero

Protocol rules
~~~~~~~~~~~~~~

Request ejection waits only on response injection space and on the AXI write channel.
Responses always sink. Completion back-pressure stalls command acceptance and, at the receiver,
the release of completed entries, never the ejection of responses.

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
     - dropped, ``drop_pkt`` counted
   * - misaligned or oversized command
     - completion with BAD_CMD at once, nothing sent, ``cmd_error`` counted
   * - AXI read error
     - beat sent poisoned, both completions carry READ_ERR, ``read_error`` counted
   * - AXI write error
     - receive completion and ACK carry WRITE_ERR, ``write_error`` counted
   * - APB access to an unmapped address
     - PSLVERR, read data zero, nothing written

Every counted event sets its interrupt status bit.

Power
-----

The power manager is not yet implemented. ``phy_tx.lp_req`` is held low and ``lp_ack`` and
``wake_det`` are ignored.
