Design review
=============

The architecture plan was reviewed before any design work by reviewers who took no part in it
and had only the requirements and the plan. They worked concrete cases through the plan and
reported the faults they could show. A second reading of the plan later added five rows, and a
review of the specification's rendezvous, carrier and low-power rules added the last five.
Every fix below is part of the design. The last column names the test or run that covers the
case, or says that it is not yet written.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - After a replay the receiver cannot tell a duplicate from a corrupted word, because the
       sequence number is folded into the CRC. A late or repeated NAK makes it NAK the duplicates,
       and replays chase each other.
     - serious
     - Every replay starts with a REPLAY control word naming its first sequence number. The
       receiver drops the words it already holds by count, silently.
     - rumur model (``make model``); ``link_lost_nak``, ``link_repeated_nak`` and
       ``link_ack_timeout``, which check that duplicates raise no NAK.
   * - ACK and credits could not pass inside a packet, so a packet with a gap blocked them for
       about 60 cycles and the partner's replay buffer filled. The ACK loop was miscounted.
     - serious
     - Link-control words are told apart by their CRC kind and may go anywhere. The ACK loop is
       budgeted at 63 of 64 entries.
     - ``link_gap_in_packet`` and ``link_full_rate_no_stall`` (a full-rate direction never stalls
       on a full replay buffer while the reverse direction carries a packet with a long gap).
   * - A packet being cut through from a node that resets is never finished, so its input and
       output wait for a tail for ever.
     - serious
     - The receiver completes the packet with poisoned filler flits up to its announced length.
     - ``link_partner_reset_a`` and ``link_partner_reset_b``; ``top_node_reset``.
   * - After a partner reset the fresh side starts its counts at zero while the surviving input
       still holds its old packets, and can overfill it, escape included.
     - serious
     - Training words carry the per-VC occupancy of the input fed by the link, and the fresh side
       starts from it. The surviving side counts the packets granted and not started.
     - ``link_partner_reset_a``, ``link_partner_reset_b`` and ``link_reset_twice``, with credit
       scoreboards; ``alloc_restart_load``.
   * - An AXI read error after a packet has started cannot be marked, because payload words have
       no spare bit.
     - serious
     - A poisoned word kind on the link and a poison bit on every flit inside the block.
     - ``top_slverr_beat3``.
   * - A poisoned message never completes, so its connection hangs.
     - serious
     - Poisoned bytes are counted without being written and the message completes as failed.
     - ``top_decerr_packet``, with later messages on the connection completing.
   * - Ordered traffic only through H0 caps the torus at 51.6 % of bisection.
     - serious
     - The ordered pair's host port is the parity of the sum of both nodes' coordinates.
     - the reference model checks every packet's host port; ``torus_432_load_short`` measures
       32.8 % of bisection capacity in ordered-only mode, which misses the target and is listed.
   * - Dimension-order ties always going + overload the + links of rings of even size.
     - serious
     - Ties are broken by the parity of the current coordinate, which is the source's at the
       first hop in the dimension.
     - ``router_ties``.
   * - Oldest-first VC allocation over 24 or more bidders does not fit the cycle.
     - serious
     - A saturated wait counter marks an old head, and two round-robin arbiters run in parallel
       per output, old first.
     - ``make synth``: the allocation stage still fails by 1,428 ps and is listed.
   * - Head-only bids cannot reach 85 % per output.
     - serious
     - A VC may bid with its second packet when its head waits on a busy output and the second is
       bound elsewhere.
     - ``router_throughput`` (85.3 % at the lowest output).
   * - One one-port staging macro caps injection at 0.56 flits per cycle.
     - minor
     - The staging buffer is built to take an AXI beat and give a flit every cycle.
     - ``inject_unit_throughput`` (read channel 100 % busy).
   * - A NACK for a later message can complete before the ACK of an earlier one.
     - minor
     - Send completions of a connection leave in sequence order.
     - ``top_nack_window``, on a build with a 32-entry tracker because one sender issues at most
       64 messages at a time.
   * - Packet credits waste storage on short packets.
     - minor
     - None. The requirements specify per-VC packet credits and maximum packets still sustain a
       link on one VC. The limits are stated in the specification.
     - none needed
   * - ASAP7 fake macros leak 129 uW each with no sleep pin, which sets a floor under idle power.
     - risk
     - Power is estimated from the first synthesis and no macro is added without a reason.
     - ``make power``: idle is 71.9 % of loaded power, mostly clock power of macros and flops,
       and is listed.
   * - Packet-mode switching can starve a packet for ever: with two backlogged inputs whose free
       cycles are out of phase, the waiting packet's input and output are never free together.
     - serious
     - An old head whose output frees while its own input is busy holds that output idle until
       the input's packet ends, one such hold per input.
     - ``alloc_starvation`` builds exactly this case and sees the waiting packet granted after 520
       cycles; ``router_starvation`` runs a milder form on the whole router.
   * - Packets parked in the network from before a node reset can join a new message on a reset
       connection, because index, source and sequence numbers all match again.
     - serious
     - Every packet carries a 4-bit connection generation, which software changes at every
       connection reset. Packets of another generation are dropped.
     - ``top_node_reset`` and ``torus_old_gen``, which fails and is listed.
   * - Training words with occupancy alone give no credit baseline that matches it, because the
       surviving buffer drains during training.
     - serious
     - Each training word carries the occupancy and the cumulative credit counters sampled in the
       same cycle, and the fresh side loads both from one word.
     - ``link_reset_twice`` and the partner-reset tests; rumur model. The model also showed that
       two resets of the partner in quick succession need a quiet time after reset and a silence
       timeout to tell its two lives apart, which the link now has.
   * - Resetting a transit node can lose a message between two other nodes, and both ends hang
       without an error.
     - serious
     - The receiver checks message sequence numbers and reports a gap. Both ends have a
       programmable message timeout with error status and interrupt.
     - ``eject_unit_errors`` (sequence gap), ``eject_unit_timeout`` and
       ``inject_unit_timeout``; ``torus_transit_reset``, which fails and is listed.
   * - With the sequence number XORed into the CRC, one bit error in the sideword can make the
       next word pass as the expected one, so a payload is duplicated and one lost.
     - serious
     - The kind and then the sequence number are fed to the CRC after the data. An exhaustive
       search showed that this order leaves no error of up to three bits that changes kind or
       sequence, while the order with the sequence number first leaves one.
     - ``crc_distance`` (exhaustive, up to three bits) and ``crc_naive_fails``.
   * - A host output carries both classes with one ready. A request header that needs a CTS or
       NACK waited in the check stage for response-queue room, so responses behind it on the same
       output could not sink. Two nodes sending 64 rendezvous messages each way deadlock, and so
       do NACKs with both trackers full.
     - serious
     - The interface keeps one response-queue slot for each request credit of a host output and
       returns a request credit only when that packet's CTS or NACK has left the queue. A request
       header then waits only for the AXI write path.
     - ``eject_unit_rsp_behind_req``, ``eject_unit_rsp_behind_nack``, ``eject_unit_rsp_stall_1``
       and ``eject_unit_rsp_stall_2``. The two-node burst of 64 rendezvous messages each way is
       not yet written.
   * - A NAK that reaches the responder after it sent LP_ACK ends its wait, while the requester
       still enters low power on the LP_ACK. The responder then sees ``lock`` fall, retrains and
       raises a retrain interrupt, and the link is out for about 1,300 cycles.
     - minor
     - Not yet changed. Nothing is lost, because the link recovers by training and replay.
     - ``link_lp_crc_credit`` shows the outage. Listed as a known issue.
   * - Demand that arrives just after LP_REQ has left waits for both PHYs to enter and wake again,
       about 630 cycles plus the wake delay, and the input joined to that output serves nothing
       else meanwhile.
     - minor
     - Not yet changed. A requester that cancels by sending REPLAY before it raises ``lp_req``
       would avoid it.
     - none yet. Listed as a known issue.
   * - The receive timeout started at the first packet and never restarted, so a long rendezvous
       still receiving DATA timed out at both ends.
     - minor
     - The receive timer restarts whenever a packet of the message is accepted, so it measures
       inactivity.
     - ``eject_unit_timeout_progress``.
   * - After SCONN_RESET an old rendezvous kept sending its DATA, and the send completions of new
       messages of the connection waited behind it, for up to thousands of packets.
     - minor
     - SCONN_RESET stops such a transfer after the packets already queued (at most 8), and it
       completes with TIMEOUT ahead of every message issued after the reset.
     - ``inject_unit_sconn_reset_data``.
