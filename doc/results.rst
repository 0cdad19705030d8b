Measurements and investigations
===============================

Torus throughput
----------------

The 4 x 4 x 2 torus accepts 47.5 % of bisection capacity at full offered load against the target
of 55 % (``make torus``, ``torus_432_load``, 190,000 cycles, on ``1650040``), with no loss,
duplication or deadlock. The same row gave 47.8 % on ``b054d32``, before the AXI read port
registers, and 48.0 % on ``c2c0ccf``, before the early credit rule, the best figure of any
design. The torus rows of this section were not rerun after ``1650040``. The RTL has changed
since in ``ck_csr`` (the ID register ``a9ceaac`` and the two-stage read ``c0b47dc``) and in
``ck_inject`` (the staging write gate ``87b1f66`` and the R beat load enable ``c1897aa``).

The target is missed at the host ends. One payload flit per cycle at each end caps a node at
58.1 % (see Ceiling with ideal host ends), and host ends that lose nothing of their own beyond
one AXI read and one write channel reach at most 52.2 % on average. In the full node the 64-slot
staging buffer sets the limit at about 49 %, because each payload beat holds its slot for 76 to
79 cycles (see What caps the full node). On ``b054d32`` the nodes had an AXI read beat in 81.3 %
of cycles. The routers and links alone carry more than 55 % (see
Network against host ends). Four attempts on the routers changed the figure by no more than the
spread between seeds. They found the split of each input buffer's 21 packet credits between ten
VCs and the buffer's size as the limits inside the network (see Fourth attempt).

The AXI read port registers add two cycles to each payload read. Over 17,000 cycles
``torus_432_load_short`` gave 46.7, 47.5 and 45.6 % at seeds 12, 112 and 212 with them
(``0f40ae4``, mean 46.6 %), against 47.6, 47.0 and 47.0 % without them (``35d69db``, mean
47.2 %), which is within the spread between seeds.

Stalls at the router inputs
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The stall probes (``+breakdown``, set in ``torus_432_load_short`` and ``make torus``) split the
cycles in which a head packet waits at a router input as below, in % of cycles and as the mean
over the 32 nodes of that run. An input that is sending is joined to an output and reads a flit,
so those cycles cost nothing.

.. list-table::
   :header-rows: 1

   * - input
     - head waiting
     - granted
     - sending
     - joined, no read
     - no output VC
     - lost allocation
     - output joined elsewhere
     - output held elsewhere
     - hold rule
     - clock off
     - other
   * - X+
     - 80.2
     - 5.9
     - 34.3
     - 5.3
     - 11.5
     - 0.8
     - 19.2
     - 0.5
     - 0.4
     - 0.0
     - 2.3
   * - X-
     - 80.9
     - 5.8
     - 34.2
     - 5.3
     - 12.1
     - 0.8
     - 19.2
     - 0.5
     - 0.4
     - 0.0
     - 2.4
   * - Y+
     - 77.6
     - 5.9
     - 33.5
     - 6.3
     - 8.1
     - 0.8
     - 20.0
     - 0.6
     - 0.4
     - 0.0
     - 2.1
   * - Y-
     - 77.4
     - 5.9
     - 33.5
     - 6.2
     - 8.0
     - 0.8
     - 20.0
     - 0.6
     - 0.4
     - 0.0
     - 2.1
   * - Z+
     - 35.3
     - 3.0
     - 9.3
     - 2.5
     - 4.3
     - 0.6
     - 14.3
     - 0.7
     - 0.0
     - 0.0
     - 0.6
   * - Z-
     - 35.2
     - 2.9
     - 9.2
     - 2.6
     - 4.1
     - 0.6
     - 14.5
     - 0.7
     - 0.1
     - 0.0
     - 0.6
   * - H0
     - 55.6
     - 5.7
     - 19.6
     - 0.0
     - 18.7
     - 0.5
     - 8.5
     - 0.3
     - 0.1
     - 0.0
     - 2.1
   * - H1
     - 58.2
     - 5.7
     - 20.4
     - 0.0
     - 20.3
     - 0.5
     - 8.5
     - 0.3
     - 0.1
     - 0.0
     - 2.3

- The hold rule, lost allocations, held outputs and clock gating together cost under 2 % of
  cycles at every input. The largest loss is a head whose output is joined to another input
  while no other VC of its input can bid for a free output (14 to 20 % of cycles on the link
  inputs).
- Heads without an output VC are mostly ordered packets waiting for a dateline VC credit, 0.28
  to 0.29 per X input and 0.30 to 0.34 per host input in every cycle, and adaptive packets
  waiting for an adaptive VC credit (0.19 to 0.24 per X and Y input). Every credit wait found
  room for a maximum packet in the downstream input buffer and never all 21 packet slots in use,
  so the waits come from the split of the credits between VCs and from credits in flight, not
  from one-flit packets filling the buffer. Of the adaptive hops, 3.9 % drop to escape.
- The first hop backs up into the interface. With a probe in the send side, no AXI read beat
  arrives in about 20 % of cycles of ``torus_432_load_short`` (mean over the nodes). The send
  side's queue of 8 packets is full in 15.4 % of cycles, 14.8 % with its head packet waiting
  for a host input credit, the staging buffer is full in 1.5 %, an RTS is being cut in 1.4 %
  and read data is on its way in 1.2 %. A full window, message table or tracker and a wait for
  CTS take no measurable share. Because that queue is shared by both host ports, a host input
  short of credits also holds up packets for the other port (about 11 % of cycles on each).

Network against host ends
~~~~~~~~~~~~~~~~~~~~~~~~~

These figures were measured on the RTL of ``e6c1a5d`` at seeds 12, 112 and 212, with every torus
run below 130 MB (``/usr/bin/time -v``).

The routers and links alone (``ck_net_tb``, one ``ck_router``, six ``ck_link`` and ``ck_pwr`` per
node) carry 66.1, 67.1 and 66.4 % of bisection capacity (``net_432_load_<seed>``). Their host
inputs are fed with maximum packets by the interface's rules, 26 % ordered on D0 at the pair's
host port and the rest adaptive DATA on A0 and A1 in turn, both inputs always offered a packet,
to uniform random destinations. Their host outputs are taken at line rate. With 55 % offered
they accept 55.0 % at every seed (``net_432_offered_55_<seed>``). No packet was lost, duplicated
or reordered, and every header left each router on an output and VC that the reference model
allows. Adaptive hops dropped to escape 9 to 10 %.

The full node accepts the following, in % of bisection capacity, against the offered load.
Offered load counts payload packets only, so RTS, CTS and ACK packets come on top.

.. list-table::
   :header-rows: 1

   * - offered
     - seed 12
     - seed 112
     - seed 212
   * - 30 %
     - 30.5 %
     - 30.4 %
     - 30.4 %
   * - 40 %
     - 38.7 %
     - 39.2 %
     - 39.2 %
   * - 45 %
     - 42.3 %
     - 41.7 %
     - 41.3 %
   * - 50 %
     - 43.4 %
     - 43.4 %
     - 42.5 %
   * - 55 %
     - 43.3 %
     - 44.3 %
     - 44.9 %
   * - 60 %
     - 45.2 %
     - 45.6 %
     - 45.5 %
   * - full (100 %)
     - 47.2 %
     - 49.1 %
     - 48.3 %

The RTS, CTS and ACK packets add about 1.5 % to what is offered, so the node carries the whole
offer at 30 % and falls behind it from 40 % on. Between 45 and 55 % offered it accepts 41 to
45 %, less than the 47 to 49 % at full load. Accepted never peaks above the full-load figure
and nothing degrades past saturation. The node carries more only with a deep backlog. With 45 to
55 % offered its command port is empty in 97 to 99 % of cycles and it holds 12 to 27 messages
per node without a send completion, at full load 76 with the port stalled in 99 % of cycles.
With 60 % offered, which is more than one AXI read channel can inject (58.1 %), it accepts 45.2
to 45.6 %.

At full load (``torus_432_offered_100_<seed>``, ``+breakdown``), the mean node has an AXI read
beat in 80.1, 83.6 and 82.1 % of cycles and a write beat in 80.1, 83.3 and 81.8 %, against about
93 % that 55 % needs. Each host output of the router holds a flit that ``ck_eject`` does not take
in 16.8 to 19.0 % of cycles. A link input waits on an output joined elsewhere in 16.5 to 18.1 %
of cycles, of which 11.7 to 13.2 points are for H0 or H1 and 4.8 to 4.9 for another link.
Ejection backs up into the network. The host inputs wait on a joined output in 7.8 to 8.3 % of
cycles, nearly all for X and Y links.

So the 7 points are lost at the host ends, not in the routers. The network bench takes both host
outputs at line rate, up to two flits per cycle, where the interface writes through one AXI
channel, so it does not tell how much of the ejection loss that single channel costs by itself
and how much its implementation. The bench runs outside CI in ``make torus``, because its own
build takes 16 minutes.

We measured the following at the host ends:

- A payload buffer per host output at ejection was measured and not landed. Each output had its
  own buffer of 16 flits, with an order queue that kept payload in header order on the write
  channel (about 8,300 flops). ``torus_432_offered_100_<seed>`` gave 48.1, 48.4 and 47.8 % at
  seeds 12, 112 and 212, against 47.2, 45.7 and 48.3 % on ``04f4d6a``, and 47.3, 48.4 and 46.5 %
  with 8 flits per output. Host outputs holding a flit not taken fell from 15.5 to 18.3 % of
  cycles to 9.4 to 10.9 %, AXI write and read beats stayed at 78 to 83 %, and link inputs still
  waited on a host output joined elsewhere in 10.0 to 11.4 % of cycles (11.6 to 12.8 % without).
  The gain is within the spread between seeds. Reads sat at their outstanding limit in under
  1.5 % of cycles, and memory answers in 4 cycles.
- The send side's queue head waits for a router host-input credit in 20 to 25 % of cycles, and
  because packets leave in cut order through one queue and one staging ring, it holds up every
  packet behind it, also those for the other host port or another VC. The network bench sends
  any queued packet that has a credit, and its ordered packets go to random destinations, where
  an eager message here sends up to 16 packets in a row to one destination on D0. A send side on
  which a packet without a credit does not block the others was the next step to measure (a
  similar change gave 46.9 % before the network bench existed). The fourth attempt measured such
  a send side (see Fourth attempt).

Ceiling with ideal host ends
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The network bench can give each node host ends that behave as one AXI read and one AXI write
channel and are ideal in every other respect (``+axi``, with ``+eject_buffer=B``). Memory answers
at once, and no command, message or tracker limit applies. The traffic is that of the line-rate
rows: maximum packets, 26 % ordered on D0 and the rest adaptive DATA on A0 and A1, each host input
sending its oldest queued packet that has a credit. The model is as follows:

- A node sends at most one payload flit per cycle over H0 and H1 together, and headers do not
  count against that budget. The budget goes oldest first. The packet whose header left first
  sends its payload one flit per cycle without a gap, and a header leaves only when its payload
  can follow in the next cycle. The next header therefore goes on the other host input in the
  cycle of the last payload flit before it. Of two host inputs that could start a packet, the one
  holding the older packet starts.
- Headers are taken from both host outputs at once. Payload flits of both outputs go into one
  buffer of B flits, and the write channel takes one flit per cycle from it, oldest packet first
  in the order of their headers. A payload flit is taken only if it fits in the buffer after
  that cycle's write. At B = 0 a flit is taken only in the cycle in which it is written. When
  both outputs hold a payload flit and only one fits, the flit of the older packet is taken.
- A packet's credit goes back to its host output and VC in the cycle after its last payload flit
  is written. A header-only packet returns its credit in the cycle after its header is taken,
  but this traffic has none.

One payload flit per cycle bounds a node at 9/8 flit per cycle with headers, which is 58.1 % of
bisection capacity. Each host output has the router's 4 packet credits per class. A node holds
at most 64 payload flits at its host ends, and the runs at B = 128 and 512 are identical.

These figures were measured on the RTL of ``1650040`` with the bench of ``18c7b71``, as accepted
load in % of bisection capacity over 17,000 cycles after 3,000 of warm-up. No packet was lost,
duplicated or reordered in any row, and every header took a route that the reference model
allows.

.. list-table::
   :header-rows: 1

   * - rows
     - seed 12
     - seed 112
     - seed 212
     - mean
   * - ``net_432_axi_b0_load_<seed>``
     - 48.5 %
     - 47.8 %
     - 48.3 %
     - 48.2 %
   * - ``net_432_axi_b32_load_<seed>``
     - 52.2 %
     - 52.0 %
     - 52.0 %
     - 52.1 %
   * - ``net_432_axi_b128_load_<seed>``
     - 52.6 %
     - 52.8 %
     - 51.2 %
     - 52.2 %
   * - ``net_432_axi_b512_load_<seed>``
     - 52.6 %
     - 52.8 %
     - 51.2 %
     - 52.2 %
   * - ``net_432_axi_b0_offered_55_<seed>``
     - 54.8 %
     - 54.7 %
     - 54.8 %
     - 54.8 %
   * - ``net_432_axi_b32_offered_55_<seed>``
     - 55.0 %
     - 54.9 %
     - 55.0 %
     - 55.0 %
   * - ``net_432_axi_b128_offered_55_<seed>``
     - 55.0 %
     - 54.9 %
     - 55.0 %
     - 55.0 %
   * - ``net_432_axi_b512_offered_55_<seed>``
     - 55.0 %
     - 54.9 %
     - 55.0 %
     - 55.0 %

With one AXI master per node the torus accepts at most 52.8 % of bisection capacity at full
offered load (``net_432_axi_b128_load_112``), and 52.2 % on average over the three seeds at the
best buffer size. That is below 55 % at every B, so on ``1650040`` the 55 % target cannot be
met with the specified host interface, even by host ends that lose nothing of their own.

- At B = 0 a host output holds a flit that is not taken in 17.6 to 18.6 % of cycles, and the write
  channel is busy in 82.3 to 83.6 % of cycles. At B = 32 the write channel is busy in 89.6 to
  89.9 %, and at B = 128 in 88.4 to 91.0 %, with the buffer holding 20 to 24 flits on average.
  Beyond 32 flits the mean moves by a tenth of a point, less than the spread between seeds.
- With 55 % offered the same host ends carry the whole offer (54.7 to 55.0 %), the write channel
  busy in 94.2 to 94.7 % of cycles. At full load the nodes offer all that their read channels
  can send, 58.1 %, and the accepted load falls to about 52 %, so the network degrades past
  saturation instead of holding 55 %. The host inputs then wait for a credit in 12.9 to 16.5 % of
  cycles at B = 32 and above and in 22.7 to 24.6 % at B = 0. The excess backs up from the write
  channels through the links to the senders.

The ceiling depends on the router. On this RTL the network alone carries 58.8 % at seed 12
(``net_432_load_12``, the same run cycle for cycle with the bench before this model) and 61.1 % at
seed 112 (``net_432_load_112``, bench before this model), against 66.1 % at seed 12 on the RTL of
``e6c1a5d``. The loss comes with the registered switch bid (``54295d2``). On its parent ``04f4d6a``
the rows ``net_432_load_12`` and ``net_432_axi_b128_load_12`` give 66.1 and 54.7 %, and on
``54295d2`` 58.8 and 52.6 %, as on this RTL. The single router still meets its 85 % target with the
registered bid, which was registered to meet the clock. The same bench and rows on the RTL of
``e6c1a5d`` give the following at full load:

.. list-table::
   :header-rows: 1

   * - rows
     - seed 12
     - seed 112
     - seed 212
     - mean
   * - ``net_432_axi_b0_load_<seed>``
     - 51.4 %
     -
     -
     -
   * - ``net_432_axi_b32_load_<seed>``
     - 54.7 %
     - 55.3 %
     - 53.9 %
     - 54.6 %
   * - ``net_432_axi_b128_load_<seed>``
     - 54.7 %
     - 55.0 %
     - 55.1 %
     - 54.9 %

On that router the ceiling at B = 128 reaches 55 % at two of three seeds and misses it on
average by 0.1 point. Even there the target leaves no margin for losses in the interface.

What caps the full node
~~~~~~~~~~~~~~~~~~~~~~~

The occupancy probes (``+occupancy``) add up, once a cycle, how much of each table that a message
holds is in use, and count the cycles in which it is at its size in the configuration struct. We
ran ``torus_432_offered_50_12``, ``_112`` and ``_212`` with ``+occupancy`` added, on ``07a36d8``
(the RTL of ``1650040``), and again on ``0261b35``, which corrects one tracker count and gave the
same figures otherwise. They accepted 44.1, 43.0 and 42.1 % of bisection capacity. The figures
below cover the 17,000-cycle measured window. Each is the mean over the 32 nodes at seeds 12, 112
and 212, and the worst node is the largest value at any of the three seeds.

.. list-table::
   :header-rows: 1

   * - resource
     - size
     - mean occupancy
     - worst node
     - % of cycles full
     - worst node
   * - command queue entries
     - 4 queues of 8
     - 1.3, 1.6, 1.7
     - 12.2
     - 1.8, 1.2, 1.9 (a queue at 8)
     - 40.6
   * - send window slots, all connections
     - 8 on each of 31 connections
     - 17.0, 16.4, 17.9
     - 37.5
     - 0, 0, 0 (any connection at 8)
     - 0
   * - message table entries
     - 64
     - 17.0, 16.4, 17.9
     - 37.5
     - 0, 0, 0.2
     - 6.5
   * - of which waiting for a CTS
     -
     - 1.8, 1.9, 1.9
     - 3.2
     -
     -
   * - of which sending DATA after the CTS
     -
     - 7.7, 7.2, 8.3
     - 20.6
     -
     -
   * - of which sent, waiting for the ACK
     -
     - 5.6, 5.3, 5.6
     - 11.2
     -
     -
   * - staging slots
     - 64 (8 reads of 8 beats)
     - 57.1, 56.0, 56.7
     - 60.8
     - 16.3, 16.3, 17.9 (none free)
     - 42.7
   * - staging slots with less than a maximum packet free
     -
     -
     -
     - 74.2, 71.2, 73.1
     - 87.1
   * - AXI read bursts
     - 8
     - 2.6, 2.9, 2.3
     - 5.8
     - 9.0, 12.7, 7.9
     - 39.4
   * - AXI write bursts awaiting a response
     - 8
     - 1.5, 1.5, 1.4
     - 2.3
     - 0, 0, 0
     - 0
   * - receive tracker entries
     - 256
     - 12.2, 11.6, 12.8
     - 18.2
     - 0, 0, 0
     - 0
   * - of which with write responses outstanding
     -
     - 1.5, 1.4, 1.4
     - 2.2
     -
     -
   * - of which complete, waiting for release in sequence (on ``0261b35``)
     -
     - 1.7, 1.6, 1.8
     - 3.8
     -
     -

A rendezvous message waits 548, 577 and 609 cycles on average from its RTS leaving the sender to
its CTS arriving there (969 at the worst node). A command takes 2,601, 2,427 and 2,653 cycles from
acceptance to its send completion (4,717 at the worst node). Each node issues 6.3 to 6.4 messages
per 1,000 cycles and releases 5.0 to 5.3, so the backlog grows through the window.

Only the staging buffer is near its size. A slot is reserved when its payload read is issued and
freed when its flit leaves for the router host input. By Little's law a beat holds its slot for
the occupancy over the read beat rate: 57.1 / 0.750 = 76 cycles at seed 12, and 56.0 / 0.733 = 76
and 56.7 / 0.717 = 79 cycles at seeds 112 and 212. With 64 slots and 76 cycles the node reads at
most 64 / 76 = 0.84 beats per cycle, which is 0.95 flits per cycle with a header per 8 beats, or
49 % of the 1.9375 flits per cycle of bisection capacity. That agrees with the 47 to 49 % measured
at full load (``torus_432_offered_100_<seed>``, on the RTL of ``e6c1a5d``). The other tables stay
far from their sizes. The message table holds 0.0064 messages per cycle x 2,700 cycles = 17 entries
because its round trips are long, not because it is short of entries.

The runs were repeated with ``+breakdown`` as well, with the same accepted figures. No read is
outstanding in 23.5 to 26.8 % of cycles, and the head of the send queue waits for a host-input
credit in 26.0 to 28.7 % of cycles. A burst is in flight for 28 cycles (2.6 bursts at 0.094 bursts
per cycle). About 48 of the 76 cycles are spent waiting to be injected. Command issue also waits
for message room at a host port in 24.5 to 29.0 % of cycles, because a message holds its place in
the two-entry message queue until its last read is issued.

The 55 % target needs 1.066 flits, or 0.947 payload beats, per cycle per node. At 76 cycles per
beat that takes 0.947 x 76 = 72 slots, 9 reads of 8 beats, and at about the measured fill of
89 %, 80 slots (10 reads). With 64 slots a beat must leave within 64 / 0.947 = 68 cycles, and at
the measured fill within 60, so the wait for injection must then fall from about 48 cycles to 32 to
40. More slots help only if the wait does not grow with them. The send queue's head waits for a
credit in over a quarter of cycles, and we expect the shorter wait to be the change that works.

Early credits
~~~~~~~~~~~~~

With early credits a freed credit leaves in a CARRIER at the transmitter's first free cycle, and
the receiver's credit register was taken off the return path. They move
``torus_432_load_short`` by about one point and not at every seed: 47.2, 49.1 and 48.3 % of
bisection capacity at seeds 12, 112 and 212, against 48.0, 46.6 and 47.1 % on ``c2c0ccf``
without them. The gain is within the spread between seeds, and the 55 % target stays missed.
The register on ``in_free_valid`` inside ``ck_ibuf`` is not needed by the clock but stays,
because the router's port timing specifies it. At light load ``link_light_load`` counts 1.98
link control words per 9-flit packet with early credits, and the same 1.98 with the bench run on
the design without them (``46d899e``). The rumur models of the three link runs find no error
with the early credit rule (0.96 M to 4.6 M states), as the six runs before it did (0.96 M to
7.1 M states, ``f464dd6``).

First and second attempts
~~~~~~~~~~~~~~~~~~~~~~~~~

A first attempt landed two rules, by which the other VCs of an input may bid while the output it
holds waits for a late flit, and an adaptive packet prefers the productive port whose link has
fewer packets outstanding. They moved ``make torus`` from 47.2 % to 47.3 %. The switch
allocator's timing change (old heads chosen a cycle ahead, parallel arbiters) and the network
interface fixes that followed give 48.0 % on ``c2c0ccf``.

The second attempt measured the changes below on ``torus_432_load_short`` (seed 12, and seed 15
where the result was close) and landed none of them. On the design they started from, the row
gave 47.2 % on seed 12 and 46.4 % on seed 15. The spread between seeds is as large as any
change measured.

.. list-table::
   :header-rows: 1

   * - change
     - seed 12
     - seed 15
     - what moved
   * - adaptive bid prefers a free output, then downstream room
     - 47.5 %
     - 45.3 %
     - output joined elsewhere 16.7 to 15.7 % of link-input cycles
   * - a second packet bids while its head has no output VC
     - 47.4 %
     - 47.3 %
     - breaks the starvation bound proof (``ck_swalloc_bound.prove`` fails at step 49)
   * - both of the above
     - 48.0 %
     - 45.8 %
     - ordered row 31.4 to 32.6 %
   * - adaptive VCs leave two pool slots to the other VCs
     - 46.4 %
     -
     - dateline waits fall by a third, adaptive waits treble, escape drops 4.0 to 8.6 %
   * - at most four pool slots per VC
     - 42.2 %
     -
     - injection 0.914 to 0.817 flits per cycle
   * - send side: one packet queue per host port and one for DATA, a staging block per packet
     - 46.9 %
     -
     - heads without an output VC at the router's host inputs 19 to 31 % of cycles, ordered row 32.7
       %

The interface change removed the blocking between host ports but moved the wait into the router's
host inputs, which then wait on dateline and adaptive credits downstream. We took this to place the
loss in the network, which the network bench has since contradicted. Each input buffer is credited
in 21 slots of one maximum packet each, whatever the packet's length, with one slot reserved per VC
and two per escape VC, and 8 VCs share a pool of 9 slots. A pool counted in flits is not a
candidate, because flow control uses per-VC packet credits (see Flow control in the cusk-ICN
interface specification). The lower injection of the z = 1 layer is not built into the rules,
because it reverses under small rule changes. Ordered traffic never uses the second dateline VC on a
Z ring of two.

Third attempt
~~~~~~~~~~~~~

The third attempt starts from two what-if runs of ``torus_432_load_short`` that change no
design. One puts the PHY at 1 cycle each way instead of 20 (``+latency=1``, a short credit loop).
The other doubles the input buffers with the same reservations (42 packet slots, 384 flits, on a
copy). A per-link-input report of where the packet credits are (on the wire, held in the input
buffer, on their way back, idle upstream) and how long a freed credit waits for its next use was
written for ``+breakdown`` and taken out again, because its first run in
``torus_432_load_short`` used 24 GB and was stopped. It most likely counted from
the probes' values before reset. The double-size buffer was not built. The short credit loop was
run on seed 12 only (seeds 15 and 16 did not finish), on ``c2c0ccf``:

.. list-table::
   :header-rows: 1

   * - PHY each way
     - window after warm-up
     - accepted
     - escape entries
   * - 20 cycles
     - 17,000 after 3,000 (the row as it stands)
     - 48.0 %
     -
   * - 1 cycle
     - 17,000 after 3,000
     - 49.6 %
     - 6,702
   * - 20 cycles
     - 3,000 after 2,000
     - 45.4 %
     - 3,006
   * - 1 cycle
     - 3,000 after 2,000
     - 45.4 %
     - 3,858

A credit loop shorter by 38 cycles gives at most 1.6 points on this seed, about the spread
between seeds, while the target is 7 points away. The fourth attempt repeated both what-if runs
at three seeds (see Fourth attempt).

Fourth attempt
~~~~~~~~~~~~~~

Each change below was built and measured on ``torus_432_load_short`` at seeds 12, 112 and 212
against ``b054d32`` at the same seeds (47.6, 47.0 and 47.0 %, mean 47.2 %), with its router,
allocator, input buffer, top and proof checks passing. None moved the mean by more than the spread
between seeds, and none of them is in the design. The baseline at seeds 112 and 212 is 2.1 and 1.3
points below its figures on ``e6c1a5d``. The registered switch bid is the main router change since,
and its own effect on the torus was not measured.

.. list-table::
   :header-rows: 1

   * - change
     - seed 12
     - seed 112
     - seed 212
     - mean
     - what moved
   * - VC choice by next hop: of two adaptive VCs with a credit, the one whose last packet takes the same turn at the next router
     - 47.7 %
     - 47.3 %
     - 47.4 %
     - 47.5 %
     - adaptive credit waits at link inputs 0.226 to 0.169 per cycle, escape entries 10,241 to 8,579
   * - deeper adaptive bids: the second packet of A0 or A1 bids whenever its head cannot
     - 49.0 %
     - 45.9 %
     - 46.3 %
     - 47.1 %
     - link inputs without an output VC 9.5 to 11.5 % of cycles
   * - both of the above
     - 48.4 %
     - 47.5 %
     - 47.0 %
     - 47.6 %
     - over six seeds (12 to 512) 47.0 % against 46.9 %
   * - send side in which a packet without a host-input credit lets later ones pass (8 cut packets, oldest that can go leaves, cut order kept per host port for ordered packets and per transfer for DATA)
     - 47.8 %
     - 47.6 %
     - 46.8 %
     - 47.4 %
     - AXI read beats 80.3 to 80.7 %, the packets let through wait in the router's host inputs for
       dateline credits instead
   * - the same with at most 4 of the 8 packets per host port
     - 46.5 %
     - 45.8 %
     - 45.7 %
     - 46.0 %
     - AXI read beats 77.9 %

The deeper bid passes ``ck_swalloc_bound.prove`` with one ordered and one adaptive VC per input
(abc pdr, 34 to 41 minutes), so the failure at step 54 of the earlier version was in that
version's extra rule. The harness ages heads after 3 cycles. The proof sees the wider bids
only briefly. Two what-if runs that change no landed design were made at the same seeds:

.. list-table::
   :header-rows: 1

   * - what-if
     - seed 12
     - seed 112
     - seed 212
     - mean
   * - PHY at 1 cycle each way instead of 20 (``+latency=1``)
     - 48.1 %
     - 48.1 %
     - 46.8 %
     - 47.7 %
   * - input buffers of 42 packet slots and 384 flits, same reservations
     - 50.1 %
     - 50.0 %
     - 49.8 %
     - 50.0 %

Only the larger buffer moves the figure (+2.8 points), and it still leaves 5 points to the
target. It needs a bank of 512 rows in ``ck_ibuf``, a per-VC bound of 31 packets in the link
(whose 4-bit cumulative credit counters and proofs assume 10), and twice the input buffer
macros. With it the AXI read beats rise from 80 to 87 % of cycles and the host outputs hold a
flit not taken in 21 % of cycles instead of 17 %. Ejection becomes the next wait.

The table below gives where the packet credits of a link input are (``+breakdown``, mean over
nodes and over the window of ``torus_432_load_short``, seed 12, ``b054d32``), out of 21 per
input.

.. list-table::
   :header-rows: 1

   * - input
     - on the wire
     - in the buffer
     - of which head without an output VC
     - of which head waiting on a joined or held output
     - on the way back
     - idle upstream
     - cycles from free to return
     - from free to next use
   * - X+
     - 1.73
     - 5.17
     - 2.97
     - 1.57
     - 1.59
     - 12.51
     - 26.9
     - 239
   * - Y+
     - 1.74
     - 5.14
     - 2.46
     - 2.02
     - 1.59
     - 12.53
     - 26.9
     - 239
   * - Z+
     - 0.84
     - 1.46
     - 0.52
     - 0.67
     - 0.76
     - 17.94
     - 25.9
     - 636

The other inputs and seeds are within a few tenths. More than half of each link input's credits
sit unused at its sender, while about three packets in the same buffer wait for a credit of the
VC they need at the next hop, so the loss is in how the credits are split between VCs and in
demand, not in credits in flight. With the 1-cycle PHY the wire and return shares fall to a
third and the figure stays within the spread.

Throughput under link errors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``torus_432_errors_short`` cannot show the loss under errors. At one error in 100,000 words its
error window sees 6 to 10 errors, each costing one replay on one link, which is far less than the
change between two windows without errors. With windows of 6,000 and 8,000 cycles after 2,000 cycles
of warm-up the row reports a gain (8.5 % on the design of ``d99a2c1``), because the first window
still falls in the warm-up. Windows of 8,000 cycles after 4,000 give a gain of 0.6 %, and windows of
14,000 after 5,000 give a loss of 1.6 %, where the same run with no error injected gives a loss of
1.4 %. That run takes 50,000 cycles, about 10 minutes at 82 cycles per second. The row keeps its
windows and checks only that errors are replayed without loss, duplication or reordering.

``torus_432_load_errors`` in ``make torus`` compares two 100,000-cycle windows of one run, the
first without errors and the second with them. The results were:

.. list-table::
   :header-rows: 1

   * - design
     - without errors
     - with errors
     - words with injected errors
     - words replayed
     - loss
   * - ``1650040``
     - 47.3 %
     - 47.9 %
     - 89
     - 2,248
     - none (1.3 % gain)
   * - ``b054d32``
     - 47.6 %
     - 47.6 %
     - 88
     - 2,318
     - none (0.1 % gain)
   * - ``d99a2c1``
     - 48.1 %
     - 47.2 %
     - 85
     - 2,322
     - 2.0 %

On the design before ``d99a2c1`` the same run gave a gain of 1.0 % (83 words with injected errors,
2,201 replayed). The drift between windows is of the same size as the cost of the errors.

Hot spot
~~~~~~~~

Under a hot spot (``torus_432_hotspot_load``, a quarter of the messages to one node) every sender's
command port is stalled in 99.8 % of cycles, because a command waits at the head of its queue until
its connection's window has room. Traffic to the other nodes slows as well, and the torus accepts
0.212 flits per cycle per node on ``1650040`` (0.220 on ``b054d32`` and 0.216 on the RTL of
``2936afe``, see Accepted load per pattern in the test plan).

Power
-----

Idle power is 14.1 % of loaded power against the 10 % target (``make power`` on ``c2cfa3e``, whose
RTL is that of the present design: 38.98 mW at load, 5.51 mW idle, 90,482 of 90,490 registers with
simulated activity). 99.9 % of flops are gated at idle (90,361 of 90,465). Idle power is nearly all
leakage. The 25 fake SRAM macros leak 3.22 mW whatever their state, 8.3 % of load power on their
own, so the target cannot be met in OpenSTA's model with this number of macros. The standard cells
alone take 2.29 mW at idle (5.9 % of load), and without the leakage of the 24 macros asleep over the
whole idle window idle is 2.42 mW (6.2 %). The same ratio came from ``28471a0`` (38.98 mW and 5.51
mW), ``fa7465c`` (38.99 mW and 5.51 mW), ``097d4ee`` (38.42 mW and 5.41 mW), ``b054d32`` and, at
14.2 %, ``78cd2ad``.

The largest idle contributors are:

- the 16 input buffer macros (2.06 mW)
- the 6 replay macros (0.77 mW)
- the logic of the send side's credit counters in ``ck_inject`` (0.33 mW, of which 0.004 mW is
  leakage, so OpenSTA finds it switching at idle, and why was not traced)
- the 2 staging macros of ``ck_inject`` (0.26 mW)
- the input buffers' logic (0.24 mW, mostly leakage)

We note the following about the figures and the model:

- The load figure rose from 27.58 mW on ``a5e1f08`` to 38.18 mW on ``78cd2ad`` because
  ``syn/power.tcl`` now gives the whole clock network zero slew. Before, OpenSTA capped each clock pin's toggle rate at
  one per slew, and an unbuffered clock gate output with a slew of several ns counted its flops
  at a third of the clock rate or less. The sequential group at load is 16.92 mW, of which
  ``ck_inject`` takes 6.76 mW and the link units 2.37 mW. The ratio fell from 23.5 % to 14.2 %
  mostly for that reason. The two figures should not be read as a design change.
- The output units' clocks now read as gated at idle (100 % of their flops), where the run of
  ``a5e1f08`` found them running at 23.8 %. Each clock gate output takes the rate of the
  simulated gated clock, because OpenSTA's rate from the enable treats the enable's terms as
  independent. At idle it differs from the simulation on three gates (the two host output units'
  and the power event counter's), where OpenSTA would open the gate that the simulation keeps
  closed. Two open host output gates of eight output units are likely the 23.8 % of the earlier
  run. The 25 macro clock gates have no simulated gated clock of their own and keep OpenSTA's
  rate, which only drives macro clock pins.
- Six flops of ``ck_inject_msg`` without names in the netlist keep OpenSTA's default activity
  (0.00 mW at idle). ``entry_mark`` is mapped by Yosys into two wide words, and the script maps
  their bits back to entries on the assumption that consecutive entries share a word with the
  lowest in the low bits. ``u_eject.u_msg.u_release.r1_kind_q`` is annotated since its FSM
  encoding is kept.
- The router event register of ``ck_csr`` (24 flops) still runs on the free clock, because the
  router's events arrive too late in the cycle to form a gate enable.

CI time and build options
-------------------------

The benches are built with the options described under Tests and planted faults in Implementation
and test flow. Every bench is verilated with ``--unroll-count 4``. The torus bench is built at
``-O2`` with one Verilator thread, the other benches at ``-O1``, and each test's long sequence
process at ``-O0``.

``.ci/run`` runs on two cores in 62 minutes (3,747 s, 369 passed, 0 failed, on a clean clone of
``8edb507`` with an empty HOME under ``taskset -c 0,1``). The work was builds 3,842 s, tests
1,399 s, lint, elab and proofs 1,534 s and planted faults 705 s of held cores, and coverage 3 s.
The same run on ``52d7097``, with the same options but without the three reduced-size rows, took
40 minutes (2,415 s). Two-core runs of nearly the same work have differed by a half. Since
``8edb507`` the RTL has changed in 11 files (``ck_link_tx``, ``ck_csr``, ``ck_csr_conn``,
``ck_csr_count``, ``ck_eject``, ``ck_eject_msg``, the three ``ck_inject`` stages that read
commands, fetch and stage payload, ``ck_pkg`` and the assertions of ``ck_xbar``), and the suite
has grown to 404 rows. Before these options a run on ``e17ea2c`` took 131 minutes.

On ``3652430``, whose RTL is that of the present design, a clean clone with an empty HOME took 13
minutes on eight cores (783 s, 426 passed, 0 failed, one known failure), beside the synthesis of the
block, with builds 2,234 s, tests 1,621 s, lint, elab and proofs 1,459 s and planted faults 709 s of
held cores. On ``a75e899``, with the RTL before the wake probe mend, the same run took 12 minutes
(709 s, 420 passed, 0 failed), with builds 2,081 s, tests 1,631 s, lint, elab and proofs 1,262 s and
planted faults 630 s of held cores. On ``8eb2161``, with the same RTL and two rows fewer, the same
run took 13 minutes (757 s, 418 passed, 0 failed), with builds 1,848 s, tests 1,462 s, lint, elab
and proofs 1,347 s and planted faults 565 s of held cores. On ``9afd771``, with the same RTL, a
clean clone with ``JOBS=3`` took 32 minutes (1,925 s, 418 passed, 0 failed) beside two layouts and
the synthesis of the block, which held the other cores. The work was builds 2,223 s, tests 1,505 s,
lint, elab and proofs 1,382 s and planted faults 635 s of held cores. On ``728655a`` a clean clone
with an empty HOME and ``JOBS=4`` took 21 minutes (1,243 s, 404 passed, 0 failed) beside a layout.
The work was builds 1,639 s, tests 1,354 s, lint, elab and proofs 1,488 s and planted faults 471 s
of held cores, and an earlier run of the same suite on ``c3a283e`` took 1,322 s. On eight cores a
clean clone took 27 minutes (1,607 s, 385 passed) on ``fa40e06`` and 10 minutes (591 s) on
``fe538fb``. The work of ``3652430`` spread over two cores would take at least 50 minutes, and
``.ci/run`` was not run on two cores on it. The torus bench runs about 610 cycles per second on
3 x 3 x 1 (``torus_331_random``) and 103 on 4 x 4 x 2 (``make torus``).

Before these build options, the work of ``.ci/run`` was cut as below on ``e6c1a5d``. Each
change was measured in CPU seconds on the item it targets.

.. list-table::
   :header-rows: 1

   * - change
     - before
     - after
     - measured by
   * - the 9-node torus rows run on the 32-node build, whose nodes beyond the torus of a row get no clock
     - 983 s for the 9-node build
     - no build, and the 9-node rows take about 40 % more CPU time (140 s against 101 s for three
       rows)
     - ``torus_331_random``, ``torus_421_tornado_load`` and ``torus_resets`` on both builds, same
       output
   * - loops of more than four turns stay loops in the torus bench's own model (since then in every bench)
     - 68 MB of C++ in that model, its largest file over 1,240 CPU s at ``-O2`` (stopped unfinished)
     - 44 MB, its largest file 782 CPU s, the whole build 1,705 CPU s with the node block from
       ccache
     - the compile of the model with and without the flag
   * - the router, eject and link benches carry the assertions of ``dv/formal``, and the assertion rows share their builds
     - 450, 94 and 87 s for the three assertion builds
     - no builds, the 31 router and assertion rows took 982 CPU s with the router's verilation,
       against 1,087 s on two cores before
     - ``make test`` of every router, eject and link row, all passed
   * - M01 to M07, M11, M12, M15 and M16 run an input buffer or allocator unit test instead of a router test. Each rebuilds a unit bench and not the router bench
     - about 135 s a row (36 minutes for the 16 router rows), and 379 s for M13, which recompiled
       every router object
     - 469 CPU s for the eleven rows together
     - ``mutants.py find`` and ``run`` of each row, all killed

The router bench's verilation alone takes 106 CPU seconds, so the five router rows left (M08,
M09, M10, M13 and M14, which no unit test tried kills) cost most of the planted-fault time.

A faster engine for ``ck_swalloc_bound.prove`` was not shown. ``abc pdr -c`` passed in 1,600
CPU seconds, while the engine it has had used 1,566 CPU seconds without
finishing when it was stopped, and ``scorr`` and ``dc2`` ahead of ``pdr`` showed no gain in 45
minutes. The engine was left as it is.

The top bench was left as two builds. Its small-tracker variant differs in the configuration of
every RTL unit, which is two thirds of the top bench's 144 MB of C++. One build with both
configurations would save about a third of a build. Its test process is one 21 MB function that
gcc compiles in 118 CPU seconds at ``-O0``, and Verilator 5.052 cannot be told to keep the test
tasks out of it from a configuration file. With the rows added since, a two-core run of
``78cd2ad`` still had not ended after 140 minutes, and these build options brought it under
the limit.

Benches and models
------------------

Latency and unit throughput
~~~~~~~~~~~~~~~~~~~~~~~~~~~

- ``top_latency`` takes 13 cycles from a 1-byte command to its first flit on a torus link and 12
  for a 256-byte command, with memory at minimum latency (``df3423b``). Before the AXI read port
  registers the figures were 11 and 10 cycles.
- ``router_throughput`` and ``_2`` to ``_8`` measure the lowest output over a 20,000-cycle window
  at 87.8 % to 90.8 % (``b054d32``), against 88.0 % to 91.1 % before the registered switch bid.
- ``eject_unit_throughput`` writes 5,120 beats in 5,120 cycles with both host outputs loaded
  (``d773277``), and ``link_unit_full_rate`` runs both directions at full rate without a
  replay-buffer stall (``a82206e``).
- Demand that arrives while the link asks for low power withdraws the request and reaches its
  first flit in 4 cycles in both ``link_lp_late_demand`` and ``link_unit_lp_withdraw``.
  ``top_link_quiet`` measured the same 271 cycles of longest silence as ``link_idle_keepalive``
  (see Two-node rows for the link, power and host gaps).

Seed sweep
~~~~~~~~~~

We ran the randomized rows of the link, link unit, router, allocator, input buffer, power
manager, interface unit and two-node benches with new seeds, 13,305 runs in all, on the CI
binaries of ``35d69db``. Each row took the seeds from 100001 upward without gaps, from 24 runs
for the longest two-node rows to 1,110 for ``link_unit_lp_errors``, with the same number for
``+seed`` and ``+verilator+seed``. Five random configurations of the 4 x 4 x 2 torus that are
not list rows ran 167 times. The 9-node torus rows, the ``sva_`` rows and the short 4 x 4 x 2
load rows were not swept, because their binaries had not been built. No run lost, duplicated
or reordered data, and none hung. The 61 failures, each repeated once, had three causes:

- 33 runs of ``link_lp_crc_credit``, ``link_unit_lp_errors`` and ``link_lp_random_1`` failed
  the link's assertion that nothing is owed in low power. When both sides asked for low power
  at once and a corrupted word drew a NAK one word behind the LP_ACK, the transmitter acted on
  the NAK in the cycle it entered low power, and the replay it started stayed due through the
  whole low-power period. Entry now drops such a replay, as the specification's entry
  handshake drops a REPLAY still unsent at entry. The seeds 100012 and 100387 of
  ``link_unit_lp_errors``, 100119 of ``link_lp_crc_credit`` and 100362 of
  ``link_lp_random_1`` are rows of their own. Seeds 100000 to 100499 of ``lp_errors``,
  ``lp_both``, ``lp_crc_credit`` and ``lp_nak_cross`` pass with the fix (2,000 runs).
- 19 of 186 runs of ``link_wake_replay`` never placed the test's first bit error, because the
  last packet before idle had no payload word left to corrupt when the search started, and the
  search does not fail by itself. Every packet was delivered.
- 9 runs of two-node link rows with errors found no command to check after a recovery or a
  replay, because the check needs an empty command port at that moment. Every message finished
  with no model error. With the AXI read port registers the timing moved, and the four rows kept
  from those seeds (``top_link_sync_loss_s51_s100001``, ``_s52_s100015``,
  ``top_link_latency_max_s45_s100047`` and ``top_link_errors_2000_rdv_s43_s100049``) pass.

Seed reproduction needs the CI build: seed 100119 passed in a build with tracing and without
coverage.

Outside the sweep, ``link_lp_entry_credit`` at seed 100002 showed a link sending its LP_REQ
although the last payload word, arriving a cycle later, had already refused the entry. The
partner answered LP_ACK and waited out its 512-cycle timeout. The test was changed in
``fa40e06`` to request entry while the ACK of the last words is due.

Reset in simulation
~~~~~~~~~~~~~~~~~~~

In simulation the reset synchronizer holds its output high until its input is first seen low,
so that every flop of the block sees the asserting edge. Verilator fires no asynchronous reset
for a reset that is low from time zero, so where the synchronizer's last stage started at zero a
flop on a closed clock gate kept its random initial value. The register block and the power
manager no longer open their clock gates during reset for that reason. A testbench must hold
``rst_n`` low over at least one clock edge. ``csr_first_cycle`` reads every register in the
first cycle after a reset, and ``top_first_cycle_regs`` does so at the top level on six initial
states (the rows ``_s71`` to ``_s75`` with it).

Loops in the benches
~~~~~~~~~~~~~~~~~~~~

The benches are verilated with ``--unroll-count 4`` and built at ``-O1``, with each test's long
sequence process at ``-O0``. Verilator 5.052 keeps only the last turn's write of a loop that is
not unrolled, in an initial block or in a task or always block that waits, when the loop assigns
parts of one packed variable with ``<=``. With these options that fault broke
``csr_first_cycle`` and ``pwr_unit_random``, whose stimulus tasks now build each value in a
local variable and assign it whole. We found no other such loop in the benches, by reading their
syntax trees and by searching the generated C++ for a delayed write inside a loop, but no check
in CI looks for one. A new bench loop of that form would drive wrong stimulus.

Internal names
~~~~~~~~~~~~~~

The cover points, the torus stall probes, ``top_power_gates`` and ``top_rconn_first_cycle`` read
internal signal and instance names. A renamed signal breaks those testbench builds. The torus benches are not
built with coverage.

Two-node rows for the link, power and host gaps
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The two-node rows for the link, power and host gaps cover wake errors, partner reset with lost words
and packets, ``partner_fresh``, idle entry with a credit return outstanding, the longest wake delay,
quiet and lightly loaded links, the ``nack_sent`` interrupt, a clearing write at the edge of an
event, 1 MiB messages, connection resets with traffic and queued commands, reserved command bits,
reset pulses of 1 and 2 cycles and receive timeouts at the edge.

- ``top_link_partner_fresh`` failed because in a bring-up where both ends are fresh each end acted
  on the other's fresh TRAIN words and showed ``partner_fresh`` until the partner's first word after
  training arrived, a PHY trip after the partner came up. The bit is now set only on an end that has
  been up since its own reset (see Partner reset in the cusk-ICN interface specification), and the
  row passes.
- ``top_link_quiet`` and ``top_link_light_load`` measured 271 cycles of longest silence and 1.05
  control words per single-packet message each way on ``c2c0ccf``, before the early credit rule.
- Two connection-reset rows failed when they were added and pass since their fixes.
  ``top_sconn_reset_queued`` failed in the design, because the sender threw away the old
  generation's ACKs without counting them as ``drop_pkt``. ``top_rconn_reset_eager`` failed in
  the bench, because the reference model asked for an answer to each closed message, which gets
  none, and the test's reset did not fall where old messages were both complete and still
  arriving. The AXI read port registers shifted the traffic's timing so that at seed 75 every old
  message had been read before node 0's memory stopped, and no message was left to close. The test
  now offers one more 2,048-byte message after the memory stops, so a closed message no longer
  depends on the sizes drawn.

Formal proofs
-------------

The link proof holds the CRC data term at zero and leaves 64 data bits free, and keeps the link up
(no training, low power or partner reset). The eject proof has 4 tracker entries, 2 receive
connections and one-flit eager messages on H0. The input buffer proofs use 13 slots and check order
on one symbolic VC. The switch allocator proof has four requesting inputs with two VCs each.

The starvation bound proof drives ``ck_swalloc`` with heads that keep their output until granted,
outputs that are always enabled and tails read without gaps, and models the VC allocator's rule that
a head becomes old after a threshold (3 here, 511 in the design). The specification's derivation of
the bound gives 31 cycles at this size and 2,221 at full size. A cover task reaches a wait of 13
cycles, and a bound of 14 was also proved by hand with the same engine on the design before the
registered switch bid (not rerun). The derivation is conservative. With the registered bid the
proof of 31 cycles took 37 minutes. The full-size bound is checked in simulation only, by
``a_sva_starvation_bound`` in the router benches (``sva_router_throughput``,
``sva_router_latency``).

We note the gaps of the proofs:

- The starvation bound is proved only at a small size, with heads on fixed outputs, outputs always
  enabled and tails read without gaps. At full size it rests on the specification's derivation and
  on the router benches' assertion. A variant with tails read late did not finish in 40 minutes, and
  the VC allocator's age rule is modelled in that harness, not proved against ``ck_vcalloc``.
- The input buffer proofs are bounded at 8 and 9 steps, because the ninth step of the slot proof
  did not finish in several minutes.
- Link recovery after an ACK timeout, a repeated NAK or a keepalive is not covered, because those
  timers run 128 to 256 cycles.

Planted faults
--------------

Every row of the planted-fault table (``dv/mutants/mutants.tsv``, deliberate faults applied to
copies) is killed except M21, which survives its test and passes on the equivalence proof that
its waiver column names. No row uses one of the two waivers. M06 also carries its equivalence
argument in the waiver column, but the row is killed by its unit test.

The two equivalence proofs are SymbiYosys miters of the original and the faulty copy, not eqy.
M06 changes an output of ``ck_route`` that only ``ck_vcalloc`` reads, and M21 changes a reset
value that the receiver clears before ``ck_link`` reads it. Neither fault is equivalent in the
matched logic that eqy compares partition by partition, and each miter is instead proved over
every run from reset (abc pdr for M06, k-induction for M21).

- M06 (a constant in ``ck_route``) is killed by ``ibuf_unit_seed1``, whose bench checks the
  escape entry bit of every bid, and has no effect at the ports of a router. That is proved with
  ``ck_vcalloc``, its only reader, for every bid and arriving header
  (``dv/mutants/esc_enter.sby``), and that ``ck_ibuf`` stores routes unchanged is read from the
  RTL, not proved.
- M21 (a reset value in the link receiver) is proved equivalent by k-induction on the receiver
  (``make formal``, run by ``.ci/run``). The step from the receiver to ``ck_link`` is argued from
  its readers, not proved.
- M27 is killed only through the design's own assertion in the eject unit bench that a
  connection reset is applied only on request, because no difference reaches the ports of
  ``ck_icn``.

The table has no M23 or M25. M23 (``ck_inject_fetch``) left in ``665df72``, because its old text
no longer matched any line after ``217c4be`` renamed the fetch stage's source select, and the
unit's share was drawn again as M30. M25 (``ck_eject_wr``) left in ``09eea4a``, because its line
went with the write address wait, and the share was drawn again as M32.
