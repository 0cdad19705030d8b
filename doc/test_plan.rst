Test plan
=========

Each testbench is a SystemVerilog module, run in Verilator, with bus-functional models of the PHY,
the AXI4 memory, the APB host and the command and completion ports, and the reference model in
``dv/common`` gives every packet's legal paths and VCs, its delivery and the completion order. The
tests are listed in ``dv/*/tests.list``, one row per test with its bench and seed.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - bench
     - design under test
     - scope
   * - ``dv/top``
     - two ``ck_icn``
     - two nodes on an X ring of two through PHY models, every host port model per node
   * - ``dv/torus``
     - up to 32 ``ck_icn``, or 32 nodes of ``ck_router``, six ``ck_link`` and ``ck_pwr``
     - any torus up to 4 x 4 x 2, load, error and traffic pattern runs, and the network alone
       with host ports fed and drained at line rate (``ck_net_tb``)
   * - ``dv/router``
     - ``ck_router``
     - routing rules, arbitration, latency and throughput of one router
   * - ``dv/link``, ``dv/link_unit``
     - ``ck_link``, ``ck_pwr``
     - retry, credits, bring-up, partner reset and low power on one link
   * - ``dv/inject_unit``, ``dv/eject_unit``
     - ``ck_inject``, ``ck_eject``, ``ck_csr``
     - the network interface and the registers
   * - ``dv/router_alloc``, ``dv/router_unit``, ``dv/crc``
     - allocators, ``ck_vcalloc_reduced``, ``ck_ibuf``, the sideword
     - unit checks of the hardest pieces, and the reduced layout top of the VC allocator with
       input port 0 driven and ports 1 to 7 checked silent
   * - ``dv/formal``
     - ``ck_link``, ``ck_eject``, ``ck_router``
     - rows of the link, eject and router benches that run the concurrent forms of the proofs

Resets
------

Each reset is tested alone in mid-traffic, and each has a row that offers an access in the first
cycle after it ends. The mid-traffic rows place the reset on traffic they observe (a packet part-way
across a link, an RTS that has left, messages in flight) and fail if the reset missed it.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - reset
     - in mid-traffic
     - access in the first cycle after
   * - block reset (``rst_n``)
     - ``top_node_reset``, ``top_reset_node0``, ``top_reset_both``, ``inject_unit_blockreset``,
       ``eject_unit_reset``, ``router_reset``, ``torus_resets``, ``torus_transit_reset``
     - ``top_first_cycle``, ``top_first_cycle_regs``, the command and RING read of the three top
       reset rows, ``eject_unit_first_cycle``, ``eject_unit_first_cycle_traffic``,
       ``csr_first_cycle``, ``link_first_cycle``
   * - partner reset (the far node)
     - ``link_partner_reset_a``, ``link_partner_reset_b``, ``link_unit_partner_reset``,
       ``top_link_partner_reset``
     - the far node's reset is a block reset, whose first-cycle rows are above
   * - send connection reset (SCONN_RESET)
     - ``top_sconn_reset``, ``top_sconn_reset_queued``, ``top_rx_timeout``,
       ``inject_unit_connreset``, ``inject_unit_sconn_reset_data``
     - ``inject_unit_sconn_first_cycle``, ``inject_unit_rdv_sconn_first_cycle``,
       ``inject_unit_gated_sconn_first_cycle``, ``top_sconn_first_cycle``
   * - receive connection reset (RCONN_RESET)
     - ``top_rconn_reset_arriving``, ``top_rconn_reset_held``, ``top_rconn_reset_eager``,
       ``eject_unit_rcv_reset``
     - ``top_rconn_first_cycle``

Torus traffic patterns
----------------------

Besides uniform random traffic, the torus random and load tests (``+test=random``,
``+test=load``) can draw destinations from a fixed pattern, chosen with ``+pattern=``. Every
destination is computed from the sending node's coordinates ``(x, y, z)`` and the ring sizes
``(kx, ky, kz)``. A node that a pattern maps onto itself sends nothing, and the random test then
waits only for the nodes that send. The bench keeps every check of the uniform runs: each message
is delivered once with the reference model's data, ordered packets and completions keep their
order per connection, and the message and progress watchdogs fail a run that stops moving.

.. list-table::
   :header-rows: 1
   :widths: 16 50 34

   * - ``+pattern=``
     - destination of node ``(x, y, z)``
     - nodes that send nothing
   * - ``uniform``
     - any other node, drawn uniformly (the default)
     - none
   * - ``tornado``
     - ``(x + kx/2, y + ky/2, z + kz/2)``, each mod its ring, with ``k/2`` rounded down
     - none
   * - ``transpose``
     - ``(y, x, z)``, only where ``kx = ky`` (otherwise the run stops with an error)
     - the diagonal, ``x = y``
   * - ``complement``
     - ``(kx - 1 - x, ky - 1 - y, kz - 1 - z)``
     - the centre of odd rings
   * - ``neighbour``
     - one hop in a used dimension and direction, drawn per message
     - none
   * - ``hotspot``
     - node ``+hot_node=`` (0 by default) for ``+hot_pct=`` % of the messages (25 by default),
       otherwise uniform
     - none

On an even ring the tornado offset is exactly half the ring, so dimension-order routing sends the
nodes of even coordinate in the + direction and those of odd coordinate in the - direction, and
adaptive packets may take either. On a ring of two, tornado and complement give the same
destinations.

The short rows of ``dv/torus/tests.list`` (``torus_<size>_<pattern>_*``) run every pattern in
ordered and adaptive mode on 3 x 3 x 1, 2 x 2 x 2 and 4 x 2 x 1 tori, with several seeds and with
``+backpressure``, so that the hosts' memories and completion ports stall and packets back up into
the network. The random rows send a fixed number of mixed messages per node. The load rows keep
every node's command port full with maximum packets for a warm-up and a measured window, and then
drain. Each row takes under two minutes. ``dv/torus/long.list`` has one load row per pattern on the
4 x 4 x 2 torus in adaptive mode with always-ready hosts (``torus_432_<pattern>_load``), run by
``make torus``.

.. list-table::
   :header-rows: 1
   :widths: 16 60 24

   * - pattern
     - rows of ``dv/torus/tests.list``
     - row of ``dv/torus/long.list``
   * - tornado
     - ``torus_331_tornado_random``, ``torus_331_tornado_random_rdv``,
       ``torus_421_tornado_random_rdv``, ``torus_421_tornado_load``,
       ``torus_421_tornado_load_rdv``
     - ``torus_432_tornado_load``
   * - transpose
     - ``torus_331_transpose_random``, ``torus_222_transpose_random``,
       ``torus_222_transpose_random_rdv``, ``torus_331_transpose_load``,
       ``torus_331_transpose_load_rdv``
     - ``torus_432_transpose_load``
   * - complement
     - ``torus_331_complement_random``, ``torus_222_complement_random_rdv``,
       ``torus_421_complement_random_rdv``, ``torus_421_complement_load``,
       ``torus_421_complement_load_rdv``
     - ``torus_432_complement_load``
   * - neighbour
     - ``torus_331_neighbour_random``, ``torus_222_neighbour_random_rdv``,
       ``torus_421_neighbour_random_rdv``, ``torus_421_neighbour_load``,
       ``torus_421_neighbour_load_rdv``
     - ``torus_432_neighbour_load``
   * - hot spot
     - ``torus_331_hotspot_random``, ``torus_222_hotspot_random_rdv``,
       ``torus_421_hotspot_random_rdv``, ``torus_421_hotspot_load``,
       ``torus_421_hotspot_load_rdv``
     - ``torus_432_hotspot_load``

Rows ending in ``_rdv`` run in adaptive mode, where long messages go by rendezvous, and the others
in ordered mode. The random rows send 48 messages per sending node, and the load rows measure
6,000 cycles after 2,000 of warm-up, with one connection per node pair and a window of 8.

Accepted load per pattern
~~~~~~~~~~~~~~~~~~~~~~~~~

The accepted load of a pattern is counted as in the torus throughput measurement of the
specification, as flits delivered per cycle per node, and is shown beside the uniform random
saturation rate of the 4 x 4 x 2 torus (1.9375 flits per cycle per node). The 55 % target holds
for uniform random traffic only, and these figures have no target. We ran the long rows in
``make torus``, 17,000 cycles after 3,000 of warm-up, on ``b054d32`` and again on ``1650040``.
The share, drops, cycles and run time are those of ``b054d32``. The rows were not rerun after
``1650040``, and the RTL has changed since in ``ck_csr`` (``a9ceaac``, ``c0b47dc``) and
``ck_inject`` (``87b1f66``, ``c1897aa``).

.. list-table::
   :header-rows: 1

   * - row
     - flits per cycle per node, ``1650040``
     - flits per cycle per node, ``b054d32``
     - share of the uniform saturation rate
     - adaptive drops to escape
     - cycles
     - run time
   * - ``torus_432_tornado_load``
     - 0.667
     - 0.677
     - 35.0 %
     - 6,056
     - 28,112
     - 1,520 s
   * - ``torus_432_transpose_load``
     - 0.662 (24 nodes send)
     - 0.659 (24 nodes send)
     - 34.0 %
     - 1,170
     - 26,912
     - 1,252 s
   * - ``torus_432_complement_load``
     - 0.529
     - 0.532
     - 27.5 %
     - 7,848
     - 28,012
     - 1,372 s
   * - ``torus_432_neighbour_load``
     - 0.968
     - 0.954
     - 49.2 %
     - 1,845
     - 29,312
     - 1,454 s
   * - ``torus_432_hotspot_load``
     - 0.212
     - 0.220
     - 11.3 %
     - 2,235
     - 69,612
     - 504 s

Every row delivered every message once and in order, and every drop to escape found the
downstream escape buffer empty. The RTL of ``2936afe``, an earlier design, gave 0.216 flits per
cycle per node under the hot spot. Under the hot spot the busiest host outputs carried 0.58 and 0.56
flits per cycle, together about one payload flit per cycle, which is what the node's one AXI write
channel takes. The command ports of the senders were stalled in 99.8 % of the cycles, because a
command waits in its queue until its connection's window has room, so the traffic to other nodes
slowed as well, and the drain after the window took about 46,000 cycles. The run times are
wall-clock seconds.

The short rows ran with ``python3 scripts/run_tests.py --jobs 2 --tests 'torus_'``, together
with the other torus rows, on the RTL of ``2936afe``, an earlier design, and all 25 passed. They
passed again in the ``.ci/run`` of ``35d69db``, but the figures below were not taken again.
Under back-pressure the hosts limit the accepted load of the load rows. Those figures show how
far each pattern was pushed, not what the network can carry.

.. list-table::
   :header-rows: 1

   * - pattern
     - rows passed
     - longest row
     - load row, ordered
     - load row, adaptive
   * - tornado
     - 5 of 5
     - 42 s
     - 0.807 (4 x 2 x 1)
     - 0.571 (4 x 2 x 1)
   * - transpose
     - 5 of 5
     - 25 s
     - 0.521 (3 x 3 x 1)
     - 0.600 (3 x 3 x 1)
   * - complement
     - 5 of 5
     - 30 s
     - 0.777 (4 x 2 x 1)
     - 0.674 (4 x 2 x 1)
   * - neighbour
     - 5 of 5
     - 29 s
     - 0.630 (4 x 2 x 1)
     - 0.654 (4 x 2 x 1)
   * - hot spot
     - 5 of 5
     - 43 s
     - 0.528 (4 x 2 x 1)
     - 0.541 (4 x 2 x 1)

The load figures are flits per cycle per node over the 6,000-cycle window. Every adaptive row
dropped packets to escape (from 74 to 2,387 drops per row), each time into an empty escape buffer.
On the same design we ran two planted faults of ``dv/mutants/mutants.tsv`` against five adaptive
rows (``torus_222_complement_random_rdv``, ``torus_421_tornado_random_rdv`` and the adaptive load
rows of tornado, complement and hot spot) with ``python3 scripts/mutants.py find``.

- M05, which inverts the test for a packet going straight on in ``ck_route``, was caught by all
  five rows, because the escape monitor saw packets enter an escape ring with one free credit.
- M16, which turns ``!ESCAPE[vc] && over_reserve[vc]`` in the credit rules into an or, was caught
  by none of them. Its listed test, ``router_adaptive_vc``, catches it at the ports of one router,
  so this fault is not seen as a loss, misorder or deadlock in these torus runs.

No planted fault in the injection side has been run against these rows.

Coverage
--------

Every bench is built once, with Verilator line, branch and user coverage, and that build serves
``make test``, ``make coverage`` and the planted faults. Each run writes its own data file
(``build/sim/cov``). ``make coverage`` runs the suite, merges the data of the tests that pass with
``verilator_coverage`` and fails if the RTL's lines or branches fall below 90 % or if a cover
point below is not hit. ``make coverage MERGE_ONLY=1`` checks the data of the last ``make test``
instead of running the suite again.

- Only files under ``rtl/`` count. A line or branch counts once, hit when any instance in any bench
  hits it.
- A line is a source line inside a line or branch point of Verilator. A branch is one arm of an
  ``if`` or ``?:`` (Verilator's branch points). Case items count as lines.
- Every exclusion is a row of ``dv/cover/exclusions.txt`` with its reason. A row names its line by
  the line's text, so it follows the line when the file changes, and a row that matches no line
  fails the check.
- The merged data is ``build/coverage/merged.dat`` with an lcov copy beside it, and the lines and
  branches not hit are listed in ``build/coverage/missed.txt``.

Cover points
------------

The cover points are ``cover property`` statements in modules under ``dv/cover``, bound into the
design units, so the RTL carries none of them. Verilator does not report ``get_coverage()``, so
the script reads the hit counts from the merged data. A point in a bound unit is hit when any
instance of the unit hits it, in any bench.

.. list-table::
   :header-rows: 1
   :widths: 34 16 14 36

   * - cover point
     - bound into
     - points
     - hit by
   * - every VC on a link input and on a link output (``c_link_in_vc0`` to ``c_link_out_vc9``)
     - ``ck_router``
     - 20
     - ``router_random_11`` and ``router_backpressure`` (all 20), ``top_rts_burst`` (all but
       VC 0, 5 and 9)
   * - every VC a host port carries: VC 0, 2, 3, 5 and 7 in, VC 0 and 5 out (``c_host_in_vc*``,
       ``c_host_out_vc*``)
     - ``ck_router``
     - 7
     - ``top_rts_burst`` and ``router_random_11`` (all 7)
   * - a header leaving on D1 in a dimension whose ring has two nodes, where every hop crosses the
       dateline (``c_two_node_dateline``)
     - ``ck_router``
     - 1
     - every top-level test that sends between the nodes, ``router_two_node``
   * - an adaptive packet granted E while the downstream E has exactly two free credits
       (``c_drop_to_escape_two_free``)
     - ``ck_router``
     - 1
     - ``router_escape_drop``, ``top_rts_burst``
   * - a bid that enters an escape ring while the downstream E has one free credit, which the bubble
       test refuses (``c_escape_entry_refused``)
     - ``ck_router``
     - 1
     - ``router_escape_drop``, ``router_random_11``, ``top_rts_burst``
   * - every link-control word received good: CARRIER, NAK, REPLAY, TRAIN, LP_REQ, LP_ACK, LP_NAK
       and LP_CANCEL (``c_carrier`` to ``c_lp_cancel``)
     - ``ck_link``
     - 8
     - ``link_crc_header_credit`` (CARRIER, TRAIN, NAK, REPLAY), ``link_lp_nak`` (CARRIER, TRAIN
       and the four LP words), ``top_idle_resume`` (CARRIER, TRAIN, LP_REQ, LP_ACK)
   * - every port-state transition of the Power section: ON to ENTRY, ENTRY to ON, ENTRY to LOW,
       LOW to WAKE and WAKE to ON on a torus port, ON to LOW and LOW to ON on a host port
       (``c_link_on_entry`` to ``c_host_low_on``)
     - ``ck_pwr``
     - 7
     - ``pwr_unit_random`` (all 7), ``top_idle_resume`` (all but ENTRY to ON)
   * - ``partner_fresh`` of ``LINK_STATUS`` set, on a link whose end was up since its own reset
       when the partner came back fresh (``c_partner_lost``)
     - ``ck_link``
     - 1
     - ``link_partner_reset_a``, ``link_partner_reset_b``, ``link_reset_twice``,
       ``link_unit_partner_reset``, ``link_unit_partner_reset_errors``,
       ``link_unit_lp_partner_reset``, ``top_link_partner_fresh``, ``top_link_partner_reset``,
       ``top_node_reset``, ``top_reset_node0``, ``top_reset_low_power``, ``top_reset_pulse_1``,
       ``top_reset_pulse_2``, ``top_first_conn_reset``
   * - a replay that starts while the port is in WAKE or within 128 cycles after it
       (``c_replay_during_wake``)
     - ``ck_link``
     - 1
     - ``link_lp_crc_credit``, ``link_unit_lp_wake_replay``
   * - the partner's ``wake_det`` rising more than 24 cycles after the port dropped ``lp_req``,
       while it still wakes or trains, as when the partner was still entering low power
       (``c_partner_wakes_late``)
     - ``ck_link``
     - 1
     - ``link_unit_lp_wake_sweep``, ``link_unit_lp_wake_sweep_slow``, the three
       ``top_wake_in_entry`` rows
   * - a CRC error while the link is up and no packet is open, so on a header or a link-control
       word, both of which carry credits (``c_crc_error_on_credit_word``)
     - ``ck_link_rx``
     - 1
     - ``link_crc_header_credit``, ``link_crc_carrier``, ``link_lp_crc_credit``, every
       ``top_link_errors`` row and the ``top_link_latency`` rows with errors
   * - idle count expired (``pwr_ctl.request``) while an ACK or credit change is still due to the
       partner, which makes the link hold back entry until it is sent
       (``c_request_with_region_due``)
     - ``ck_link``
     - 1
     - ``link_lp_entry_credit``
   * - the tracker holding all its entries (``c_tracker_full``)
     - ``ck_eject_trk``
     - 1
     - ``top_nack_window``, ``top_nack_both``, ``eject_unit_nack``
   * - RCONN_RESET finding on its connection both a complete entry and one still taking packets,
       so one reset completes one and closes the other (``c_reset_complete_and_closed``)
     - ``ck_eject_trk``
     - 1
     - ``top_rconn_reset_eager``
   * - a NACK received by the sender (``c_nack_received``)
     - ``ck_inject``
     - 1
     - ``top_nack_window``, ``inject_unit_rdv_nack``
   * - SCONN_RESET while a DATA packet is between its head and tail at a host input
       (``c_conn_reset_data_open``)
     - ``ck_inject``
     - 1
     - ``inject_unit_sconn_reset_data``, ``inject_unit_rdv_connreset``
   * - an ACK or NACK that matches no unanswered message at the sender, such as one of the old
       generation after SCONN_RESET (``c_answer_dropped``)
     - ``ck_inject``
     - 1
     - ``top_sconn_reset_queued``
   * - two or three packets dropped in one cycle, counted at once (``c_drop_two_or_more``)
     - ``ck_eject``
     - 1
     - ``eject_unit_drop_load``
   * - a header taken from a host output in the first cycle after reset
       (``c_header_first_cycle``)
     - ``ck_eject``
     - 1
     - ``eject_unit_first_cycle``, ``eject_unit_first_cycle_traffic``
   * - a request header of a connection taken at the edge that samples RCONN_RESET of that
       connection, as a header taken in the first cycle after the register write is
       (``c_header_at_rconn_reset``)
     - ``ck_eject``
     - 1
     - ``top_rconn_first_cycle``
   * - a command on a connection taken at the edge that samples SCONN_RESET of that connection,
       as a command shown in the first cycle after the register write is, and one taken in the
       cycle after that edge (``c_cmd_at_sconn_reset``, ``c_cmd_after_sconn_reset``)
     - ``ck_inject``
     - 2
     - ``inject_unit_sconn_first_cycle``, ``inject_unit_rdv_sconn_first_cycle`` and
       ``inject_unit_gated_sconn_first_cycle`` (both), ``top_sconn_first_cycle`` (at the edge)
   * - OKAY, SLVERR and DECERR on AXI reads (``c_read_okay``, ``c_read_slverr``,
       ``c_read_decerr``)
     - ``ck_inject``
     - 3
     - ``top_slverr_beat3`` (SLVERR), ``top_decerr_packet`` (DECERR and OKAY),
       ``top_read_errors`` (all three)
   * - OKAY, SLVERR and DECERR on AXI write responses (``c_write_okay``, ``c_write_slverr``,
       ``c_write_decerr``)
     - ``ck_eject``
     - 3
     - ``eject_unit_errors`` and ``top_write_errors`` (all three)
   * - an access to each row of the register map, offered from reset onwards and completed after
       the release, and one to an unmapped address (``c_first_ID`` to ``c_first_UNMAPPED``)
     - ``ck_csr``
     - 24
     - ``top_first_cycle_regs``, and ``csr_first_cycle`` for the counter and connection table
       rows

EXOKAY has no point, because the block issues no exclusive access and a slave may not return it
to a normal one. A register array counts as one row, and each run of ``top_first_cycle_regs``
picks one entry of it. ``csr_first_cycle`` reads every entry of the counter and connection
table arrays, one per reset, after a reset alone and after a reset in mid-traffic.

Results
-------

We measured with ``.ci/run`` on ``3652430``, whose RTL is that of the present design, and whose
``make coverage MERGE_ONLY=1`` merges the data of the test run of every row of
``dv/*/tests.list`` except the torus rows (320 runs).

.. list-table::
   :header-rows: 1

   * - figure
     - target
     - measured
   * - RTL lines
     - 90 %
     - 98.3 % (2,993 of 3,044)
   * - RTL branches
     - 90 %
     - 98.2 % (1,062 of 1,082)
   * - cover points hit
     - all
     - 90 of 90

On ``728655a`` (299 runs) the same merge gave 98.2 % of lines (2,985 of 3,040), 98.2 % of branches
(1,062 of 1,082) and 89 of 89 points. On ``fe538fb`` (268 runs) the same merge gave 98.2 % of lines
(2,955 of 3,009), 98.0 % of branches (1,039 of 1,060) and 84 of 84 points.

- ``c_write_decerr`` is hit by ``eject_unit_errors``, which answers one burst with DECERR.
- An earlier form of one low-power point, LP_REQ sent with a region due, can never be hit,
  because a due region withdraws the request. It was replaced by ``c_request_with_region_due``,
  which ``link_lp_entry_credit`` hits.

The torus benches are built hierarchically and without coverage, because one such build with
coverage ran for over 16 minutes on two cores without finishing.

CI time
~~~~~~~

When coverage was added, on an earlier design, rows built with line coverage took 1.5 times as
long as the same rows in builds without it (1,945 s against 1,314 s over 84 rows, from 1.7 to
1.85 times for the top, router, link and interface benches). Build times were within the spread
between runs. In the two-core ``.ci/run`` of ``8edb507`` the merge and check took 3 s. A full
``.ci/run`` with coverage, formal and planted faults took 22 minutes on eight cores on
``35d69db`` and 62 minutes on two cores on ``8edb507`` (see CI time and build options in
Measurements and investigations).
