Test plan
=========

The block is verified by simulation in Verilator. Each testbench is a SystemVerilog module with
bus-functional models of the PHY, the AXI4 memory, the APB host and the command and completion
ports, and the reference model in ``dv/common`` gives every packet's legal paths and VCs, its
delivery and the completion order. The tests are listed in ``dv/*/tests.list``, one row per test
with its bench and seed.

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
     - up to 32 ``ck_icn``
     - any torus up to 4 x 4 x 2, load and error runs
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
     - allocators, ``ck_ibuf``, the sideword
     - unit checks of the hardest pieces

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
   * - a replay that starts while the port is in WAKE or within 128 cycles after it
       (``c_replay_during_wake``)
     - ``ck_link``
     - 1
     - ``link_lp_crc_credit``, ``link_unit_lp_wake_replay``
   * - a CRC error while the link is up and no packet is open, so on a header or a link-control
       word, both of which carry credits (``c_crc_error_on_credit_word``)
     - ``ck_link_rx``
     - 1
     - ``link_crc_header_credit``, ``link_crc_carrier``, ``link_lp_crc_credit``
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
   * - a NACK received by the sender (``c_nack_received``)
     - ``ck_inject``
     - 1
     - ``top_nack_window``, ``inject_unit_rdv_nack``
   * - SCONN_RESET while a DATA packet is between its head and tail at a host input
       (``c_conn_reset_data_open``)
     - ``ck_inject``
     - 1
     - ``inject_unit_sconn_reset_data``, ``inject_unit_rdv_connreset``
   * - OKAY, SLVERR and DECERR on AXI reads (``c_read_okay``, ``c_read_slverr``,
       ``c_read_decerr``)
     - ``ck_inject``
     - 3
     - ``top_slverr_beat3`` (SLVERR), ``top_decerr_packet`` (DECERR and OKAY)
   * - OKAY, SLVERR and DECERR on AXI write responses (``c_write_okay``, ``c_write_slverr``,
       ``c_write_decerr``)
     - ``ck_eject``
     - 3
     - ``eject_unit_errors`` (SLVERR and OKAY), no test for DECERR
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

We measured with ``.ci/run``, whose ``make coverage MERGE_ONLY=1`` merges the data of the test
run of every row of ``dv/*/tests.list`` except the torus rows (183 runs).

.. list-table::
   :header-rows: 1

   * - figure
     - target
     - measured
   * - RTL lines
     - 90 %
     - 97.6 % (2,646 of 2,710)
   * - RTL branches
     - 90 %
     - 97.4 % (970 of 996)
   * - cover points hit
     - all
     - 81 of 81

- ``c_write_decerr`` is hit by ``eject_unit_errors``, which answers one burst with DECERR.
- An earlier form of one low-power point, LP_REQ sent with a region due, can never be hit,
  because a due region withdraws the request. It was replaced by ``c_request_with_region_due``,
  which ``link_lp_entry_credit`` hits.

The torus benches are built hierarchically and without coverage, because one such build with
coverage ran for over 16 minutes on two cores without finishing.

CI time
~~~~~~~

On this shared machine, rows built with line coverage took 1.5 times as long as the same rows in
builds without it (1,945 s against 1,314 s over 84 rows, from 1.7 to 1.85 times for the top,
router, link and interface benches). Build times were within the spread of the machine's load.
Merging and checking 183 data files takes 7 s. A full ``.ci/run`` with coverage, formal and
planted faults took 37 minutes on 8 cores that other builds shared for its first half.
