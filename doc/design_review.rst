Design review
=============

Each row is a fault shown by a concrete case in the architecture plan, in its later revisions
(rendezvous, carriers, low power, receive connection reset and torus throughput) or in the benches.
Four later changes were reviewed the same way: the registered switch bid, the two-stage register
read, the AXI read port registers and the count of up to three dropped packets a cycle. Their
cases (zero-load latency, back-to-back packets of one input, the last credit of an output VC, the
starvation bound with stale picks, the credit loop, APB transfers back to back and through reset,
interrupt clear after a read, the command latency budget, a memory stall and a read error inside a
burst, three drops in one cycle and counter wrap) showed no fault in the design. They gave the last
two rows, both in the specification's text.
Every fix below is part of the design. The last column names the tests or runs that cover the case
and pass, or says that none passes and why. Tests are those of the test lists, and ``make model``
and ``make synth`` run outside CI.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - failing case
     - severity
     - fix
     - covered by
   * - With the sequence number folded into the CRC, the receiver cannot tell a duplicate from a
       corrupted word after a replay, so a late or repeated NAK makes replays chase each other.
     - serious
     - Every replay starts with a REPLAY word naming its first sequence number, and the receiver
       drops the words it already holds, silently.
     - ``make model``, ``link_lost_nak``, ``link_repeated_nak`` and ``link_ack_timeout``.
   * - ACK and credits could not pass inside a packet, so a packet with a gap held them for about
       60 cycles and the partner's replay buffer filled. The ACK loop was miscounted.
     - serious
     - Link-control words are told apart by their CRC kind and may go anywhere. The ACK loop is
       budgeted at 63 of 64 entries.
     - ``link_gap_in_packet`` and ``link_full_rate_no_stall``.
   * - A packet cut through from a node that resets is never finished, so its input and output
       wait for a tail for ever.
     - serious
     - The receiver completes the packet with poisoned filler flits up to its announced length.
     - ``link_partner_reset_a``, ``link_partner_reset_b`` and ``top_node_reset``.
   * - After a partner reset the fresh side counts from zero while the surviving input still holds
       its old packets, and can overfill it, escape included.
     - serious
     - Training words carry the per-VC occupancy of the input fed by the link, and the fresh side
       starts from it. The surviving side counts the packets granted and not started.
     - ``link_partner_reset_a``, ``link_partner_reset_b``, ``link_reset_twice`` and
       ``alloc_restart_load``.
   * - Occupancy alone gives no credit baseline that matches it, because the surviving buffer
       drains during training.
     - serious
     - Each training word carries the occupancy and the cumulative credit counters of one cycle,
       and the fresh side loads both from one word. Two partner resets in quick succession also
       need a quiet time after reset and a silence timeout, which the link has.
     - ``link_reset_twice``, the partner-reset tests and ``make model``.
   * - With the sequence number XORed into the CRC, one bit error in the sideword can pass the next
       word as the expected one, so one payload is duplicated and another lost.
     - serious
     - The CRC takes the data, then the kind, then the sequence number. No error of up to three
       bits then changes kind or sequence.
     - ``crc_distance`` (exhaustive) and ``crc_naive_fails``.
   * - An AXI read error after a packet has started cannot be marked, because payload words have
       no spare bit.
     - serious
     - A poisoned word kind on the link and a poison bit on every flit inside the block.
     - ``top_slverr_beat3``.
   * - A poisoned message never completes, so its connection hangs.
     - serious
     - Poisoned bytes are counted without being written and the message completes as failed.
     - ``top_decerr_packet``.
   * - Packets parked in the network from before a node reset can join a new message on a reset
       connection, because index, source and sequence number all match again.
     - serious
     - Every packet carries a 4-bit connection generation, which software changes at every
       connection reset. Packets of another generation are dropped.
     - ``top_node_reset`` and ``torus_old_gen``.
   * - Resetting a transit node can lose a message between two other nodes, and both ends hang
       without an error.
     - serious
     - The receiver reports a gap in message sequence numbers, and both ends have a programmable
       message timeout with error status and interrupt.
     - ``eject_unit_errors``, ``eject_unit_timeout``, ``inject_unit_timeout`` and
       ``torus_transit_reset``.
   * - A request header that needed a CTS or NACK waited for response-queue room on a host output
       that carries both classes, so responses behind it could not sink. Two nodes sending 64
       rendezvous messages each way deadlock.
     - serious
     - One response-queue slot is kept for each request credit of a host output, and the request
       credit returns only when that packet's CTS or NACK has left the queue.
     - ``eject_unit_rsp_behind_req``, ``eject_unit_rsp_behind_nack``, ``eject_unit_rsp_stall_1``,
       ``eject_unit_rsp_stall_2`` and ``top_rts_burst``.
   * - Packet-mode switching can starve a packet for ever when two backlogged inputs have free
       cycles out of phase.
     - serious
     - An old head whose output frees while its own input is busy holds that output idle until
       the input's packet ends, one such hold per input.
     - ``alloc_starvation`` (exactly this case) and ``router_starvation``.
   * - Head-only bids cannot reach 85 % per output.
     - serious
     - A VC may bid with its second packet when its head waits on a busy output and the second is
       bound elsewhere.
     - ``router_throughput`` and ``router_throughput_2`` to ``_8``.
   * - Dimension-order ties always going + overload the + links of rings of even size.
     - serious
     - Ties are broken by the parity of the current coordinate.
     - ``router_ties``.
   * - Ordered traffic only through H0 caps the torus at 51.6 % of bisection.
     - serious
     - The ordered pair's host port is the parity of the sum of both nodes' coordinates.
     - The reference model checks every packet's host port in every test.
       ``torus_432_ordered_short`` measures ordered-only load, which is below the target and
       listed.
   * - Oldest-first VC allocation over 24 or more bidders does not fit the cycle.
     - serious
     - A saturated wait counter marks an old head, and two round-robin arbiters run in parallel
       per output, old first.
     - ``make synth`` of ``097d4ee`` meets the clock at the slow corner with +491.0 ps, and the
       worst paths ending in the two allocators have over 500 ps of slack. The allocators' RTL is
       unchanged since.
   * - The receive timeout started at the first packet and never restarted, so a long rendezvous
       still receiving DATA timed out at both ends.
     - minor
     - The receive timer restarts whenever a packet of the message is accepted.
     - ``eject_unit_timeout_progress``.
   * - After SCONN_RESET an old rendezvous kept sending DATA, and the send completions of new
       messages waited behind it.
     - minor
     - SCONN_RESET stops such a transfer after at most 8 queued packets, and it completes with
       TIMEOUT ahead of every later message.
     - ``inject_unit_sconn_reset_data``.
   * - A NACK for a later message can complete before the ACK of an earlier one.
     - minor
     - Send completions of a connection leave in sequence order.
     - ``top_nack_window``, with a 32-entry tracker so that one sender can fill it.
   * - A NAK that reaches the responder after it sent LP_ACK ended its wait while the requester
       entered low power, and the link was out for about 1,300 cycles.
     - minor
     - NAK and REPLAY never end a wait after LP_ACK.
     - ``link_lp_nak_cross`` and ``link_lp_crc_credit``.
   * - Demand just after LP_REQ has left waits for both PHYs to enter and wake again.
     - minor
     - Demand withdraws a request still waiting for its answer, by LP_CANCEL.
     - ``link_lp_late_demand`` and ``link_unit_lp_withdraw``. Demand after LP_ACK still pays the
       entry and wake, which is listed.
   * - One one-port staging macro caps injection at 0.56 flits per cycle.
     - minor
     - The staging buffer takes an AXI beat and gives a flit every cycle.
     - ``inject_unit_throughput``.
   * - Packet credits waste storage on short packets.
     - minor
     - None. Flow control uses per-VC packet credits (see Flow control in the cusk-ICN interface
       specification), and maximum packets still sustain a link on one VC.
     - None needed.
   * - ASAP7 fake macros leak 129 uW each with no sleep pin, which sets a floor under idle power.
     - risk
     - No macro is added without a reason.
     - None passes. ``make power`` measures idle power above the target, and it is listed.
   * - The earlier RCONN_RESET rule freed an entry whose last write responses were outstanding
       without a completion or ACK, although every block had been placed, and let an entry closed
       by the reset take and write DATA of its own generation until it was freed.
     - serious
     - An entry whose blocks have all been accepted and written at the reset is complete and is
       released with its completion and ACK once its responses are back. Every other entry of the
       connection is closed, freed once its issued writes are back, and later DATA for it is
       dropped without a write.
     - ``top_rconn_reset_held``, ``top_rconn_reset_after_b``, ``top_rconn_reset_arriving`` and
       ``top_rconn_reset_drained``, and ``eject_unit_rcv_reset``.
   * - ``eject_unit_rdv_drop`` passed or failed with the build (a wrong completion in cycle 349
       with line coverage), so its result did not show the state of the design.
     - serious
     - The test sent two messages of one connection on different host outputs in the same time
       step, so their arrival order depended on the scheduling of testbench processes, which
       line coverage changes. Each connection's packets now use one host output, as the sender's
       do, and the bench is built with line coverage like the others.
     - ``eject_unit_rdv_drop`` and ``eject_unit_rdv_order`` in the coverage build of ``make test``.
   * - Benches that held reset low from time zero gave asynchronously reset flops no edge, so
       they kept their random initial values until the first clock edge, and a clock gate could
       pass an edge before any reset. The torus bench hid this by switching assertions off for
       its first eight cycles.
     - minor
     - Every bench drives its resets high and then low before the first rising clock edge, and the
       torus assertions are on from the first cycle. A register read offered in reset, alone and
       after a reset in mid-traffic, returns the reset value of every counter and connection table
       entry.
     - The tests of every bench, and ``csr_first_cycle``, ``top_first_cycle_regs``,
       ``top_first_cycle`` and ``eject_unit_first_cycle``.
   * - A shared pool counted in flits cannot be rebuilt after a partner reset. TRAIN words carry
       occupancy in packets per VC, so a survivor holding two pool packets reports the same count
       for 9-flit and 1-flit packets, and the restarted partner overbooks the buffer by up to 16
       flits or loses 16 flits for good. With 1-flit packets one VC can hold 85 packets, past the
       5-bit occupancy field.
     - serious
     - The flit-counted pool is not built (next row).
     - No test, because the mechanism does not exist.
   * - A shared pool counted in flits contradicts the per-VC packet credits of Flow control in the
       cusk-ICN interface specification.
     - serious
     - Dropped. Credits stay per-VC packet credits.
     - No test needed.
   * - Early credits as first written removed the 256-cycle keepalive, so an idle link with
       ``PWR_IDLE`` at zero would send nothing for 1,024 cycles, its partner would take that for
       loss of sync and retrain about every 1,100 cycles, and a lost last CARRIER would strand its
       credits until then.
     - serious
     - The keepalive stays. The early rule only moves a pending credit change earlier while the
       link is up, and low-power entry is unchanged.
     - ``link_idle_keepalive`` (6,000 idle cycles with ``PWR_IDLE`` at zero, longest silence 271
       cycles, no retrain, no bad word). ``make model`` with early credits finds no error, and
       finds a deadlock when the keepalive is also taken out.
   * - Early ACK carriers flood the reverse link at light load. Each ACK change of a packet's nine
       words finds the transmitter idle and draws its own CARRIER, where one at the deadline
       carried them all, which raises lightly loaded power.
     - minor
     - Only credit changes leave early. ACK-only changes keep the 14-cycle deadline.
     - ``link_light_load``: 1.98 control words per 9-flit packet with early credits, the same
       1.98 with the bench run on the design without them.
   * - After the switch bid was registered, the interface specification still said that a VC
       granted in cycle ``t`` bids again from ``t + 2`` and that a credit returned in ``t`` is used
       from ``t + 2``, while its new rule makes a request at a busy input bid a cycle after it
       appears. A packet behind a granted one could be expected at either cycle.
     - minor
     - Router arbitration now names VC requests and input bids apart. A request comes from
       ``t + 2`` and bids from ``t + 3``, or at ``t + 2`` under the lone-head rule.
     - No test checks these cycles. ``alloc_back_to_back`` checks only that packets of one VC
       follow each other without a gap.
   * - The starvation bound said a pick whose request no longer stands makes the arbiter move past
       it as if granted. Read literally, an old head whose pick goes stale at every opening is
       skipped for ever.
     - minor
     - The text now says a stale pick moves the round-robin pointers only in a cycle in which it
       wins its output.
     - ``alloc_starvation``, ``router_starvation`` and the proof ``ck_swalloc_bound.prove``.
