Implementation and test flow
============================

Synthesis
---------

``make synth`` runs the stock OpenROAD flow scripts (``$FLOW_HOME``) on the full-size ``ck_icn``
for ASAP7 and then times the netlist with OpenSTA. The flow settings are in ``syn/config.mk`` and
the constraints in ``syn/constraints.sdc``. The flow's outputs stay under ``build/synth``.

- The design is read by the slang front end with ``CK_ASAP7_MACROS`` and ``CK_ASAP7_CELLS``, so
  ``ck_ram_1rw`` maps to ``fakeram7_256x256`` and ``fakeram7_64x256`` and ``ck_clock_gate`` to
  the ASAP7 integrated clock gate. ``syn/asap7_blackbox.sv`` declares their ports. ``ck_sync`` is
  a two-flop synchronizer that resets asynchronously to ``RESET_VALUE``. ``ck_icn`` does not use
  it, because ``rst_n`` is its only asynchronous input.
- Synthesis is hierarchical. Modules above 2,000 gate equivalents keep their own netlist module,
  which gives ABC smaller problems and keeps unit names in the netlist.
- Timing is at the slow corner (``WC``). The fast corner (``BC``) is listed for layout.

The constraints are one clock of 2,777 ps with 50 ps of uncertainty, and separate maximum and
minimum delays on every other port:

=================  ==========  ==========
delay              maximum     minimum
=================  ==========  ==========
input              700 ps      50 ps
output             700 ps      50 ps
=================  ==========  ==========

Inputs are driven by a ``BUFx2`` and outputs carry 4 fF.

``syn/report.tcl`` prints the cells and area of each unit, the worst setup slack, and the worst
path ending in each unit, with the full paths in ``build/synth/paths.rpt``. Below each path it
lists the units that the path crosses and the delay added in each, for example
``ck_ibuf 1003 > ck_swalloc 1956 > ck_ibuf 1163``, where ``port`` stands for the input delay. A
unit without registers (``ck_xbar``) is reported by the worst path through its pins. The target
fails if a section of the report is missing or empty and also if setup slack is negative.
``syn/units.tcl`` maps an instance to its unit for both the timing and the power report.

We note three limits of timing before placement:

- Recovery and removal checks are off, because the resets are not buffered before placement.
- The clock is ideal.
- ABC buffers a high-fanout net as a serial chain of ``BUFx2`` cells, which adds several hundred
  picoseconds that a placed buffer tree would not.

On the design of ``b9963b0``, whose block then failed setup, we timed the ``ck_router`` module
of the block's netlist alone, with ``syn/constraints.sdc`` on its own ports, to compare with a
synthesis of ``ck_router`` alone that had given +615 ps. It gave -709 ps on the same path as the
whole block, from an output unit's credit state through
``ck_vcalloc`` and ``ck_swalloc`` to an input buffer's bid (``ck_obuf 110 > ck_vcalloc 804 >
ck_swalloc 1504 > ck_ibuf 983``). The path never leaves ``ck_router``, so the delays on its ports
and the power manager's clock enables play no part, and the configuration is the same at both
levels. Of its 3,403 ps, 1,031 ps are in 21 buffers of serial fanout chains (nine in a row in
``ck_vcalloc``, where one credit bit reaches every VC request). The +615 ps figure therefore came
from a different netlist (an older design or other synthesis settings), not from the
constraints.

Layout
------

``make pnr UNIT=name`` takes one unit of ``ck_icn`` at its full size through the stock OpenROAD flow
on ASAP7, from synthesis to the routed and extracted layout, under ``build/pnr/results/asap7/name``.
The whole block has 709,871 cells after ``make synth`` of ``c2cfa3e``, far past the 40,000 up to
which a block is laid out whole, and is laid out unit by unit. Every run uses ``syn/pnr.mk``, which
takes a unit or a reduced-size top (see Reduced sizes) by name, and the same ``syn/constraints.sdc``
as ``make synth``. The clock is 2,777 ps, and the slow (``WC``) and fast (``BC``) corners are both
timed in every step after placement. SRAM macros are placed with a 2 um halo. A run takes two cores
unless ``NUM_CORES`` says otherwise, and ``CORE_UTIL`` (40 % by default) sets the core utilisation,
which a unit with many pins needs lowered so that its pins fit around the core. ``PLACE_DENS`` (0.55
by default) sets the placement density. A unit whose logic congests the router locally needs it
lowered together with ``CORE_UTIL``, because the placer packs the cells to that density however
large the core is. ``HOLD_MARGIN`` (5 ps by default) is the margin to which hold is repaired after
clock tree synthesis and after global routing. ``HOLD_MARGIN_GRT`` replaces it in the repair after
global routing alone, which is the last repair before detailed routing. The flow has no repair on
the detailed route's parasitics. A unit whose hold slack falls between global and detailed routing
needs the larger margin there. Raising ``HOLD_MARGIN`` instead also raises the repair after clock
tree synthesis, which runs on placement parasitics, and for ``ck_ibuf`` at 30 ps that repair stopped
at the flow's buffer limit. ``HOLD_MARGIN=-1000`` leaves hold unrepaired, so that a run whose hold
repair would stop at the flow's buffer limit still ends, and the report then fails on hold. The runs
before ``7ea1454`` could raise the buffer limit of the repair after clock tree synthesis
(``HOLD_BUFFERS``) for the host-side inputs that were then timed from the ideal edge. With every
port timed from a flop no run needed it. The option was taken out of the flow configuration.

``syn/pnr_report.tcl`` loads the final database with its extracted parasitics and prints the
cells, area, utilisation and the worst setup and hold slack at each corner. The target fails if
the database, the parasitics, the router's violation count or a slack is missing, if a net with
two or more pins has no wire, if the router left a DRC violation, if any endpoint is
unconstrained (a pin that tie cells hold at a constant does not count), or if setup or hold slack
is negative at either corner. Fill, tap and decap cells
are left out of the cell count and the area.

The units are the ones a chip team would harden alone: the link, the input and output units,
the two allocators, the crossbar, the interface units, the registers and the power manager.
``ck_router`` and ``ck_icn`` are not laid out whole. We start with the small units and those
that repeat (eight input units, eight output units, six links), because one run of each covers
most of the block's area. ``ck_csr``, ``ck_eject``, ``ck_vcalloc`` and ``ck_inject`` are past
40,000 cells each and are laid out at reduced sizes (see Reduced sizes).

Unit ports
~~~~~~~~~~

Inside ``ck_icn`` every port of a unit faces a flop of another unit (or the reset synchronizer),
and the block's clock tree clocks that flop at about the same insertion delay as the unit's own.
The block's host-side ports (``apb_req``, ``cmd_req``, ``axi_rsp``, ``cpl_rsp`` and their
responses) face flops on the chip's clock tree, which is balanced against the block's. A unit
laid out alone has no such neighbour, and its clock tree puts its own flops and macros from about
140 ps (``ck_obuf``) to 500 ps (``ck_inject``) after the ideal edge at its clock port (WC). The
ideal edge is therefore wrong by the unit's insertion in both directions. On inputs the 50 ps
minimum delay asks the flow to delay every input by the whole insertion, and on outputs the
700 ps maximum delay takes the insertion from the logic before the port.

``syn/constraints.sdc`` times every non-clock port of a unit run, inputs and outputs, host-side
ports included, from the clock pin of one of the unit's flops (``-reference_pin``) at each
corner, with the same 700 ps maximum and 50 ps minimum delays, the same 50 ps uncertainty and
the same clock. The flop is the first by name among the flops nearest the clock port (behind the
fewest clock gates). A unit without flops (``ck_xbar``) has no such pin, and its ports keep the
ideal edge. ``make synth`` of the whole block keeps the ideal edge, because it has no clock
tree. Until ``7ea1454`` the outputs and the host-side inputs kept the ideal edge, which cost
``ck_swalloc`` about 232 ps on its ``req`` to ``grant`` paths (setup -21.4 ps at WC) and gave
``ck_inject_reduced`` a hold requirement of 400 ps to 500 ps on its host-side inputs (hold
-192.9 ps after routing, or 13,531 hold buffers).

The PHY inputs (``phy_rx``) are timed from the reference flop as well. The PHY is synchronous to
``clk`` and launches ``phy_rx`` from its own flops, which the chip's clock tree balances against
the flops inside the block, not against the block's clock port. Its launching edge therefore
arrives with the link's flops, and the 50 ps minimum delay stands for the PHY's own clock to
output delay. The ideal edge would instead ask the link to delay every PHY bit by its whole
clock insertion. We measured that in a ``ck_link`` run on ``ce679ee``, an earlier design,
which still timed ``phy_rx`` from the ideal edge:

- The link's flops were clocked 437 ps to 477 ps (WC) after the port, behind the link's clock
  gate and six buffer levels.
- The 288 ``in_word`` flops of the receiver had down to -411 ps of hold slack, and the flops
  behind ``lock``, ``lp_ack`` and ``wake_det`` down to -349 ps.
- Hold repair stopped the flow at its buffer limit (``RSZ-0060``) after 3,095 buffers, with
  -297 ps left. At the rate repair progressed, covering the ideal edge would take roughly 6,000
  hold buffers per link, about 45 % of its cells.

A layout of the whole block would need the same rule for ``phy_rx``, which the constraints do not
yet apply when ``ck_icn`` is the top module. Applying it there would make no difference to
``make synth``, where the clock is ideal.

We note some limits of the unit runs:

- A unit's ports stand for wires to its neighbours, so the block's own input and output delays
  are applied to them. A path that crosses two units in one cycle is therefore timed in neither
  run. The synthesis of the whole block times such paths before placement.
- The reference flop stands for every launching flop in the other units. Skew between that flop
  and the rest of the unit's flops is repaired by the flow like any other hold violation.
- An SRAM macro's clock passes the macro's own clock gate, and in ``ck_link`` also the unit's
  gate. With the x1 gate cell the replay macro of ``ck_link`` was clocked at 488 ps (WC), after
  the link's flops, because each gate took about 150 ps to 180 ps. Its 254 data pins had down to
  -44 ps of hold slack (-6.9 ns in total) before repair. ``ck_clock_gate`` now maps to the x4
  cell. In a trial on the placed ``ck_link`` of the second run (clock tree synthesis and hold
  repair only, both cells on the same placement) the x4 cell took the worst hold slack before
  repair from -44 ps to -29 ps and its total from -6.8 ns to -2.4 ns, cut the hold buffers from
  1,029 to 898 and raised the worst setup slack from +628 ps to +743 ps. No full layout has been
  run with the x4 cell.
- From ``b75dd2b`` on, ``ck_ram_1rw`` gates the free-running clock once, with the unit's clock
  enable and the access combined. Every macro is one gate from the clock root, as the unit's
  flops are. Each unit with a macro (``ck_ibuf``, ``ck_link_tx``, ``ck_inject_stage`` through
  ``ck_inject``, ``ck_eject_msg`` through ``ck_eject``) has a ``free_clk`` port and a ``clk_on``
  port (the enable of the gate of its ``clk``). A unit laid out alone then has two clock ports,
  and ``syn/constraints.sdc`` defines the clock on both. In the ``ck_link`` run of ``04f4d6a``
  the replay macro is clocked at 157.6 ps (BC) and the reference flop at 159.0 ps. The skew
  is gone. Its write data still needs about 50 ps of delay from the input port, because the
  50 ps minimum input delay covers only the 50 ps clock uncertainty and leaves the macro's hold
  time of 50 ps to the path, and ``tx_flit`` reaches ``wd_in`` through only an input buffer and
  one AND gate.

Results
~~~~~~~

The runs below were made with the present constraints on ``fa7465c``, that of ``ck_link`` on
``c2cfa3e`` and that of ``ck_inject_reduced`` on ``28471a0``. The RTL of each unit is that of the
present design. The reduced tops are described under Reduced sizes. Cells are counted without fill,
tap and decap cells, with hold buffers, and the area includes the macros. Slack is in picoseconds,
from the extracted layout.

============  ======  ========  ======  ========  =======  ========  =======  =================  =========
unit          cells   area um2  util    setup WC  hold WC  setup BC  hold BC  routing            result
============  ======  ========  ======  ========  =======  ========  =======  =================  =========
ck_pwr         1,769     219.3  44.3 %     628.2      7.5    1008.5      2.6  routed, 0 DRC      pass
ck_link       17,567   3,991.1  28.1 %    1085.3     41.7    1213.7      7.2  routed, 0 DRC      pass
ck_swalloc    31,627   3,337.6  43.1 %       7.1     18.3     710.8      2.5  routed, 0 DRC      pass
ck_obuf        9,906   1,315.0  45.5 %     389.9     29.4    1170.5      3.1  routed, 0 DRC      pass
ck_ibuf       20,077   7,908.3  36.9 %     210.1     27.5     806.9      5.1  routed, 0 DRC      pass
ck_vcalloc_r  10,615   1,110.2  42.0 %     775.4     17.2    1101.1      2.4  routed, 0 DRC      pass
ck_eject_r    50,317   7,600.5  46.6 %     497.3     42.7    1134.6      1.9  routed, 0 DRC      pass
ck_inject_r   42,710   8,774.5  31.5 %     145.9     18.3    1054.9    -28.6  routed, 0 DRC      fail
============  ======  ========  ======  ========  =======  ========  =======  =================  =========

``ck_vcalloc_r``, ``ck_eject_r`` and ``ck_inject_r`` stand for the reduced tops, and the cell
counts of the last two and of ``ck_ibuf`` leave out their macros. ``ck_xbar`` has no flops, so its
constraints are the same as before and its run of ``58b7a99`` stands.

The commands and run times, from the start of synthesis to the end of the report, were:

============  ========================================================================  ========
unit          command                                                                   run time
============  ========================================================================  ========
ck_pwr        ``make pnr UNIT=ck_pwr NUM_CORES=2``                                      9 min
ck_link       ``make pnr UNIT=ck_link NUM_CORES=3 CORE_UTIL=25 PLACE_DENS=0.45``        35 min
              ``HOLD_MARGIN_GRT=25``
ck_swalloc    ``make pnr UNIT=ck_swalloc NUM_CORES=3``                                  99 min
ck_obuf       ``make pnr UNIT=ck_obuf NUM_CORES=2``                                     33 min
ck_ibuf       ``make pnr UNIT=ck_ibuf NUM_CORES=4 CORE_UTIL=35 HOLD_MARGIN_GRT=25``     30 min
ck_vcalloc_r  ``make pnr UNIT=ck_vcalloc_reduced NUM_CORES=2 SYNTH_HIERARCHICAL=0``     26 min
ck_eject_r    ``make pnr UNIT=ck_eject_reduced NUM_CORES=2 HOLD_MARGIN_GRT=25``         88 min
ck_inject_r   ``make pnr UNIT=ck_inject_reduced NUM_CORES=3 CORE_UTIL=30``              about 70 min
              ``PLACE_DENS=0.45``
============  ========================================================================  ========

The repairs of ``ck_link`` added 932 hold buffers after clock tree synthesis and 2,889 after
global routing, and detailed routing took 23 minutes and six iterations (2,680 violations after
the first, then 471, 219, 1, 1 and none), with a peak of 8.3 GB. The ``ck_link`` of ``28471a0``
(17,669 cells, setup +1,128.6 and +1,234.2 ps, hold +30.2 and +12.4 ps) passed in 37 minutes on
three cores, and that of ``fa7465c``
(17,492 cells, setup +1,061.0 and +1,201.2 ps, hold +43.4 and +0.8 ps) passed in 66 minutes on
two cores. ``ck_ibuf`` ran to global routing on three cores and was routed on four, and its run time leaves
out the wait between. The repairs added 1,416 hold buffers after clock tree synthesis and 1,973
after global routing, and detailed routing took 18 minutes and five iterations (5,254
violations after the first, then 643, 516, 22 and none), with a peak of 9.2 GB. The detailed
routing of ``ck_obuf`` was stopped once and started again from its global route, and
its run time leaves out the pause. ``ck_eject_reduced`` ran to global routing on two cores and
was routed on three, and its run time leaves out the wait between. Its repair to 25 ps after
global routing added 6,720 buffers in 16 minutes, and detailed routing took 35 minutes and five
iterations (8,933 violations after the first, then 789, 399, 5 and none), with a peak of
13.9 GB. The worst hold endpoint at BC is at +1.9 ps. ``ck_inject_reduced`` is described at the end of Reduced sizes.

- ``ck_swalloc`` meets setup at WC by 7.1 ps. The repair after clock tree synthesis added 191 hold
  buffers, and detailed routing took 64 minutes and seven iterations (13,826 violations after the
  first, then 2,875, 2,345, 61, 8, 8 and none), with a peak of 17.8 GB in its last iterations.
- A restructure of ``ck_swalloc`` that decodes each VC's output port to one-hot beside the
  arbiters and selects the pick with AND-OR gains 227 ps on the path from ``req`` to ``cand_hot``
  and 22 ps on the path from ``req`` to ``grant`` in OpenSTA on the floorplan (WC), for 8 % more
  cells. A sequential miter of the two designs from reset proves them equivalent by induction. It
  was not taken into the release, because the unit already passes and any change to it needs a new
  layout, and because the gain on ``grant`` and ``take`` is within the spread of the mapping
  (about 40 ps between equivalent versions of the file).

The runs below were made before ``7ea1454`` with the earlier constraints, which
timed a unit's inputs from the reference flop but its outputs and the block's host-side inputs
from the ideal edge. ``ck_xbar`` has no flops and keeps the ideal edge under either. Cells are
counted without fill, tap and decap cells, with hold buffers, and the area
includes the macros. Slack is in picoseconds, from the extracted layout, or from global-route
parasitics where detailed routing had not ended.

==========  ======  ========  ======  ========  =======  ========  =======  =================  =========
unit        cells   area um2  util    setup WC  hold WC  setup BC  hold BC  routing            result
==========  ======  ========  ======  ========  =======  ========  =======  =================  =========
ck_pwr       1,769     219     44 %      459      7.5       922      2.6    routed, 0 DRC      pass
ck_obuf      9,905   1,314.9  45.5 %     386.4     11.3    1081.7      2.9  routed, 0 DRC      pass
ck_xbar     16,272   1,735.9  13.9 %     446.9    182.6     873.4    112.3  routed, 0 DRC      pass
ck_ibuf     20,077   7,908.4  36.9 %      89.9     27.5     718.0      5.1  routed, 0 DRC      pass
ck_link     17,492   3,981.0  28.0 %     765.5     43.4    1034.9      0.8  routed, 0 DRC      pass
ck_swalloc  28,677                       -21.4     17.2     675.4      2.5  routed             fail
==========  ======  ========  ======  ========  =======  ========  =======  =================  =========

The ``ck_pwr`` figures are given to the precision that was kept of that run, and the
``ck_swalloc`` row gives its cells after synthesis. The RTL of every unit in the table is
unchanged since its run, apart from the assertions of ``ck_xbar``, which moved in ``bcb373d``.
The commands, the commit of each run and the run times were:

==========  ===================================================================  ===========  =============
unit        command                                                              commit       run time
==========  ===================================================================  ===========  =============
ck_pwr      ``make pnr UNIT=ck_pwr NUM_CORES=2``                                 ``c5dd21a``  23 min
ck_obuf     ``make pnr UNIT=ck_obuf NUM_CORES=2``                                earlier      68 min
ck_xbar     ``make pnr UNIT=ck_xbar NUM_CORES=2 CORE_UTIL=12``                   ``58b7a99``
ck_ibuf     ``make pnr UNIT=ck_ibuf NUM_CORES=4 CORE_UTIL=35``                   ``e681407``  41 min
            ``HOLD_MARGIN_GRT=25``
ck_link     ``make pnr UNIT=ck_link NUM_CORES=3 CORE_UTIL=25 PLACE_DENS=0.45``   ``097d4ee``  33 min
            ``HOLD_MARGIN_GRT=25``
ck_swalloc  ``make pnr UNIT=ck_swalloc NUM_CORES=2``                             ``b054d32``
==========  ===================================================================  ===========  =============

The ``ck_obuf`` run was made before ``6fd34c9`` on an RTL that is unchanged since. It chose its
reference flop by the older rule described below. The runs below were made on earlier designs
and are kept because the notes that follow refer to them:

============  ======  ========  ======  ========  =======  ========  =======  =================  =========  =====================
run           cells   area um2  util    setup WC  hold WC  setup BC  hold BC  routing            result     design
============  ======  ========  ======  ========  =======  ========  =======  =================  =========  =====================
ck_pwr         1,871     225.3  47.7 %     691.3     30.5    1037.1      0.2  routed, 0 DRC      pass       before ``6fd34c9``
ck_pwr (ref)   1,704     213.0  45.1 %     579.3     16.2     980.4      2.6  routed, 0 DRC      pass       before ``74e0704``
ck_link (x1)  15,204   3,833.8  26.9 %     738.3      4.2    1034.4      1.0  routed, 0 DRC      pass       ``5e7785a``, 65 min
ck_link       17,500   3,982.6  28.0 %     830.6     44.0    1068.8      9.3  routed, 0 DRC      pass       ``04f4d6a``, 90 min
ck_link       17,669   3,999.9  28.1 %    1128.6     30.2    1234.2     12.4  routed, 0 DRC      pass       ``28471a0``, 37 min
ck_ibuf       20,884   7,975.2  37.2 %      67.7     39.6     698.8      3.9  routed, 0 DRC      pass       ``e4ae9ea``, 184 min
ck_swalloc    27,185   3,263.0  44.0 %       0.8                                global route       stopped    intermediate, 51 min
============  ======  ========  ======  ========  =======  ========  =======  =================  =========  =====================

- The ``ck_pwr`` of ``c5dd21a``, unchanged since, was laid out with the reference flop rule given
  above. Two runs of an earlier ``ck_pwr`` show why the rule counts flops with an asynchronous
  reset. The reference flop of ``ck_obuf`` was chosen among the flops without one
  (``out_flit[0]``). The first ``ck_pwr`` run found no such flop and so timed every input from
  the ideal edge, as the earlier constraints did, and the flow added 238 hold buffers. The
  second run (``ref``) counted flops with an asynchronous reset as well. It needed 71 hold
  buffers, and its setup slack is lower because its inputs are launched from the reference
  flop, about 100 ps (WC) after the edge.
- ``ck_obuf`` passes every check of ``syn/pnr_report.tcl``. The flow added 1,204 hold buffers
  after clock tree synthesis, where the clock reaches the flops 140 ps to 164 ps (WC) after the
  port. The run took 68 minutes, 50 of them in detailed routing.
- ``ck_xbar`` stopped in pin placement at ``CORE_UTIL=25`` and at 18, because its 4,258 pins need
  a core perimeter of 409 um. At 12 it passes every check. It has no flops, so its hold slack is
  that of its ports.
- ``ck_ibuf`` (two 256 x 256 macros) was first run on ``c09d70e``. Detailed routing ended its
  first iteration after 79 minutes with 4,966 violations, and that run was stopped in its second
  iteration. The run of ``af3cdad`` (the same ``ck_ibuf``, with the x4 clock gate cell) routed
  to no violation and met setup, but failed hold after detailed routing by 6.0 ps (WC) and
  15.9 ps (BC). Its hold had been repaired to the default 5 ps margin on global-route
  parasitics. Runs from clock tree synthesis with ``HOLD_MARGIN=30`` (stopped at the buffer
  limit, ``RSZ-0060``, after about 3,700 buffers) and 15 (not ended in time) were made on the
  same placement. No report of these runs was kept.
- The run of ``e4ae9ea`` (the same ``ck_ibuf``) keeps 5 ps after clock tree synthesis and repairs
  to 25 ps after global routing (``HOLD_MARGIN_GRT=25``). We looked at hold on the database saved
  before the first repair (``CTS_SNAPSHOTS=1``) and on the global-route database:

  - Before repair, 1,372 endpoints were below 5 ps at BC and 11 at WC. 1,108 of them are flops
    that hold their value through a multiplexer from their own output, because the library has
    no flop with an enable. Such a loop has only the flop's clock to output delay and the
    multiplexer against the 50 ps clock uncertainty, and had 1 ps to 5 ps of slack at BC, mostly
    in the slot tables (``slot_route``, ``slot_dst``, ``slot_bank`` and ``slot_poison``). The
    worst endpoints were ``bid`` flops (down to -43 ps at BC) and the reset removal checks
    (-5.5 ps at WC). The repair added 1,527 buffers in 45 s.
  - Every ``in_flit`` data bit goes to the write data pins of both macros without logic. The
    macros' hold time is 50 ps at both corners, because the same fakeram library serves both,
    and with the clock uncertainty and the 50 ps minimum input delay each bit needs at least
    50 ps of delay beyond the skew between the reference flop and the macro clock. On
    placement parasitics these pins had 4 ps to 10 ps of slack at BC after the first repair.
  - On global-route parasitics the same pins of bank 0 fell to -18 ps (BC). The reference flop's
    clock arrived 25 ps earlier than on placement parasitics (165 ps instead of 190 ps at BC),
    almost all of it in the net from the clock port to the first buffer of the flops' tree,
    while the macros' branch (five delay buffers and the macro's clock gate) stayed near
    163 ps. The inputs are timed from that flop. Every input to macro path lost the
    difference.
  - The repair after global routing found 1,966 endpoints below 25 ps and added 2,817 buffers in
    10.5 minutes. It left +24.1 ps of hold and +9.6 ps of setup on global-route parasitics. The
    worst setup path runs from ``in_flit`` through the route logic to ``arrive_bid``, an input
    to output path that carries the reference flop's clock insertion (281 ps at WC) on top of
    the 700 ps input and output delays.
  - Detailed routing took 141 minutes and seven iterations (5,258 violations after the first, then
    765, 449, 12, 1, 1 and none), with a peak of 8.7 GB. The report passes every check. On the
    extracted parasitics hold is +39.6 ps (WC) and +3.9 ps (BC), and detailed routing took about 20
    ps of hold at BC, as in the run of ``af3cdad``. The endpoints below 10 ps are all macro pins: 14
    ``wd_in`` pins fed by ``in_flit`` (the worst at +3.9 ps), one ``addr_in`` and one ``ce_in``.
  - The unit has 4,344 hold buffers, 21 % of its cells, and its cell area is 2.3 % above that
    of the run of ``af3cdad``. The margin of 25 ps was chosen for this run, not derived, and
    with 3.9 ps left at BC a margin of 20 ps would probably not have been enough.
- The run of ``e681407``, whose ``ck_ibuf`` is unchanged since, takes each macro's clock through one
  gate from the free clock and passes every check with the settings of the run of ``e4ae9ea``. The
  repair after clock tree synthesis added 1,416 hold buffers and the one after global routing 1,973,
  so 3,389 of its 20,077 cells are hold buffers, against 4,344 before. Detailed routing took 26
  minutes and five iterations (5,252 violations after the first, then 641, 516, 19 and none), with a
  peak of 9.3 GB. The worst hold endpoint at BC is again a write-data pin of a macro (+5.1 ps).
- ``ck_link`` (one 64 x 256 macro) had failed global routing on an earlier design, with 531
  overflows at 19 % average use at the default ``CORE_UTIL`` of 40 and placement density 0.55.
  Its 1,280 pins need only about 125 um of core perimeter. The pins were not the limit and the
  congestion was local. At ``CORE_UTIL=25`` and ``PLACE_DENS=0.45`` global routing ends with no
  overflow at 9.4 % average use. Hold repair after clock tree synthesis started from -45 ps at
  the macro's data pins and added 1,429 buffers, global routing added 7 more, and hold is met at
  both corners from then on. The first run of the same RTL (``ce679ee``), with ``phy_rx`` still
  on the ideal edge, stopped in clock tree synthesis at the hold buffer limit (see Unit ports).
  Two attempts of detailed routing stopped at 7.2 GB without a result. The third reached 2,699
  violations after its first iteration, 329 after the second and none at the end, after 41
  minutes. The run time of 65 minutes counts 14 minutes to global route and that attempt with
  the final steps, and leaves out the two stopped attempts.
  ``make pnr`` failed its report on one unconstrained endpoint, ``u_tx/slot_ctl[3]``, a flop
  bit whose data input is an AND gate with one input on a tie-low cell, so it is never set and
  has no timing. The report now also counts a pin that the tie cells hold at a constant through
  logic as tied off, and with that change it passes every check on the same database. That
  run (``x1``) had the x1 clock gate cell, and the replay macro's clock passed the unit's gate
  and the macro's own in series.
- The ``ck_link`` of ``c5dd21a`` has the x4 gate cell and one gate per macro, and its RTL is
  the same at ``04f4d6a``. Run with the settings of the ``x1`` row, it routed with no DRC
  violation and setup +837 ps (WC) and +1,073 ps (BC), but failed hold at BC by 17.4 ps on a
  ``tx_flit`` bit to the replay macro's write data, after a repair to 5 ps on global-route
  parasitics. The run of ``04f4d6a`` repairs to 25 ps after global routing
  (``HOLD_MARGIN_GRT=25``) and passes every check of ``syn/pnr_report.tcl``:

  - Before the repair after clock tree synthesis the worst hold slack was -22.5 ps, on the
    receiver's ``ctl_word`` flops, not on the macro. That repair added 1,059 buffers.
  - Global routing ended with no overflow at 9.4 % average use. On its parasitics hold was
    -3.9 ps, and the repair to 25 ps found 1,898 endpoints and added 2,635 buffers in 6.7
    minutes. The margin applies to every endpoint, although the failing endpoint of the run
    of ``c5dd21a`` was a macro pin.
  - Detailed routing took 63 minutes and four iterations (2,791 violations after the first,
    then 371, 193 and none), with a peak of 7.8 GB.
  - On the extracted parasitics the eight worst hold endpoints at BC are all macro pins
    (``wd_in`` from +9.3 ps, and ``addr_in[3]`` at +13.0 ps). At WC the worst is +44.0 ps on a
    flop, and the macro pins have +54.4 ps.
  - The unit has 2,296 more cells than the ``x1`` run, most of them hold buffers.
- The run of ``097d4ee``, whose ``ck_link`` is unchanged since (a replay started by a NAK in the
  cycle of low-power entry is dropped at once), passes every check with the settings of the run of
  ``04f4d6a`` on three cores. The repairs added 1,149 hold buffers after clock tree synthesis and
  2,526 after global routing. Detailed routing took 22 minutes and seven iterations (2,954
  violations after the first, then 447, 281, 7, 4, 4 and none), with a peak of 7.9 GB. The
  worst hold endpoint at BC is the replay macro (+0.8 ps). This unit keeps the least hold
  margin of the units laid out.
- ``ck_swalloc`` picks each input's bid a cycle ahead and registers it. In the cycle of the
  grant a request passes only the output's age arbiter, and the test of whether a pick's request
  still stands joins the grant after the arbiter. Only a header that reaches an idle input alone
  bids from the requests of its own cycle. The worst paths run from the head ports of an idle
  input through its lone-head request and the output arbiter to another input's ``grant``.
  Inside the block the same paths end in the input buffers, the output units' credit counters
  and ``ck_router``'s counters.
- The ``ck_swalloc`` of ``b054d32`` routes but fails setup at WC by 21.4 ps. The unit run gives 700
  ps to the logic on each side of these paths and launches ``req`` from the reference flop, whose
  clock arrives 232 ps after the edge, and the margin left is thin. The design before the registered
  bid failed by 143 ps after the repair that follows clock tree synthesis, on its paths from a
  ``req`` input to a ``grant`` or ``take`` output, because a request passed an arbiter at the input
  and one at the output in the same cycle. Registering the pick gained 122 ps. An earlier fix that
  registered only each input's VC gained 31 ps and did not land.
- The ``ck_swalloc`` row of the earlier runs was made on an intermediate RTL, which differs from
  that of ``b054d32`` only in the rule for picking an old head and in testing for a lone head in
  the request. OpenSTA on its synthesis netlist (WC, ideal clock) gave +489 ps from ``req`` to
  ``grant`` against +127 ps for the design before it, +444 ps from ``req`` to the pick registers
  and +907 ps from registers to outputs. In its layout the worst slack after clock tree synthesis
  was -111 ps before repair and +0.1 ps after it (-264 and -143 ps on the design before), and
  +0.8 ps after the repair on global-route parasitics. It was stopped in detailed routing, and
  its row gives the cells after synthesis and the area and slack after global routing.
- ``make gate-test GATE_UNIT=ck_swalloc`` passes on the netlist of ``b054d32`` (see Gate-level
  simulation).
- The ``ck_swalloc`` of ``b054d32`` was laid out again on ``7ea1454`` with every port timed from
  the reference flop (``make pnr UNIT=ck_swalloc NUM_CORES=2``). The repair after clock tree
  synthesis added 191 hold buffers, and after global routing the worst setup slack was +14.3 ps
  (WC) and the worst hold slack +6.1 ps. The worst setup path now runs from ``req[60]``, 700 ps
  after the reference flop's clock, through about 30 gates (1,955 ps) to the registered pick
  ``cand_hot``, and no longer to a ``grant`` output. Detailed routing went from 13,826 violations
  to 8 in six iterations over 109 minutes, with a peak of 12.0 GB, and then stopped without a
  result. This run has no figures after detailed routing. The same unit and settings on
  ``fa7465c`` routed and passed (see Results above).
- A restructure of the path from ``req`` to the pick registers, which decodes each VC's ports in
  parallel with the picks, cut its logic delay from 1,562 ps to 1,350 ps in OpenSTA on the unit's
  synthesis netlist (WC, ideal clock). It cost 16 % more cells and 36 ps on the path from ``req``
  to ``grant``, and its starvation bound proof had not ended when it was stopped, so it did not
  land.
- ``ck_csr``, ``ck_eject``, ``ck_vcalloc`` and ``ck_inject`` are covered under Reduced sizes.

The whole block after synthesis (``make synth`` of ``c2cfa3e``, 30 minutes, run on a copy of
``b7d5085``, whose RTL is that of ``c2cfa3e``, as were ``make power`` and ``make gate-reset``) has
the following cells per unit, with macros counted as cells and included in the area. The slack is
that of the worst setup path ending in the unit at WC, and for ``ck_xbar``, which has no registers,
of the worst path through it.

==========  =========  =======  ==========  ==========
unit        instances  cells    area um2    slack ps
==========  =========  =======  ==========  ==========
ck_inject           1  165,515    24,685.8       361.2
ck_ibuf             8  121,739    59,461.3       876.3
ck_eject            1  110,095    17,436.2     1,065.5
ck_vcalloc          1   78,569     8,336.7       486.5
ck_link             6   74,331    21,128.8     1,568.2
ck_obuf             8   62,723     8,852.4       599.4
ck_csr              1   47,520     6,454.0     1,136.8
ck_swalloc          1   29,147     3,159.0       526.8
ck_xbar             1   13,389     1,506.8     1,242.8
others                   6,843       820.6       551.7
total                  709,871   151,841.6       361.2
==========  =========  =======  ==========  ==========

The others are ``ck_router``'s own logic and clock gates (4,202 cells, +551.7 ps), ``ck_pwr`` (1,496
cells, +1,698.5 ps), and ``ck_icn`` with its reset synchronizer (1,145 cells, +1,090.7 ps on a path
from ``cmd_req`` to ``cmd_rsp``). The worst path of the block runs inside ``ck_inject``, from its
command queue (``head_cmd``) to a message FIFO of its fetch stage, as on ``28471a0`` (+361.2 ps,
710,322 cells), ``fa7465c`` (+408.4 ps, 707,131 cells) and ``097d4ee`` (+491.0 ps, 705,506 cells).
Units whose RTL did not change between two runs came out up to about 500 cells apart (``ck_ibuf``
between ``28471a0`` and ``c2cfa3e``). On ``b054d32``, before the AXI read port registers, it started
in ``ck_csr`` and ended at an AXI output through ``ck_inject``, at +352.3 ps. The RTL of ``c2cfa3e``
is that of the present design.

Reduced sizes
~~~~~~~~~~~~~

``ck_inject``, ``ck_eject``, ``ck_vcalloc`` and ``ck_csr`` are past 40,000 cells at full size. We
aim the reduced sizes at about 35,000 cells, because a layout of 60,000 cells took 18 GB.
``syn/pnr_reduced.sv`` holds one layout top for each of them. A top instantiates the unchanged unit
with its own configuration, which keeps every pipeline stage, every kind of table and every datapath
width and lowers only table depths and counts. The tops keep the unit's port names, so
``syn/constraints.sdc`` times their inputs exactly as it times the unit's. A top is laid out like a
unit, for example:

.. code-block:: none

   make pnr UNIT=ck_csr_reduced NUM_CORES=2

The configurations and their cells after synthesis are given below. The full size is the unit
in ``make synth`` of ``b054d32``. The reduced size is the top after synthesis in the layout flow
on ``0cd5ef3``, where the tops were added, and for ``ck_eject_reduced`` on ``b054d32``.

==================  ===================================================  =======  =======
top                 configuration (full size in parentheses)             full     reduced
==================  ===================================================  =======  =======
ck_inject_reduced   4 send connections (64), 4 transfer entries (64),    159,656   37,645
                    2 descriptors per command queue (8)
ck_eject_reduced    64 tracker entries (256), 4 receive connections      110,286   37,159
                    (64), 4 write bursts in flight (8)
ck_csr_reduced      4 send and 4 receive connections (64 each)            49,726   27,053
ck_vcalloc_reduced  input port 0 of 8                                     77,978    9,989
==================  ===================================================  =======  =======

The tops take their configurations from one function, ``ck_reduced_cfg``, which changes only
the fields in the table. We chose the smallest counts that still exercise each structure, and
we note what does not scale:

- ``ck_inject`` keeps its four command queues, because the queue number is two bits wide, and
  its limit of 8 reads, because the staging RAM must stay 64 x 256 to map to its macro. The
  message table, the transfer table, the per-connection sequence and window state and the
  queue depth shrink. The rest is fixed by the packet format and the host ports: the packet
  cutter and read stage (14,233 cells, with 2,514 flops in its packet and message FIFOs), the
  send stage (2,692 cells) and the two credit counters (2,905 cells). The unit therefore stays
  above 35,000 cells at its smallest configuration.
- ``ck_eject`` keeps 64 tracker entries, because a smaller tracker RAM has no macro and
  ``ck_ram_1rw`` stops with an error. At 64 entries the tracker state takes 10,930 cells and the
  write path 11,002 (its 256-bit beat FIFOs do not scale). Each receive connection costs about
  660 cells (measured between 16 and 4 connections). Fewer connections cannot bring the unit
  far below 35,000 cells.
- ``ck_csr`` is mostly its 109 event counters (24,424 cells), which are set by the links and
  ports. Only the two connection tables shrink.
- ``ck_vcalloc`` has no table to scale. Its size is set by 8 input ports of 10 VCs, each with a
  head and a second bid and its own choice of output VC. The top ties the bids, grants and
  arrivals of input ports 1 to 7 low and is synthesized flat (``SYNTH_HIERARCHICAL=0``).
  Only the logic of input port 0 is kept, against the full output state. Eight such slices
  make the unit, and they differ only in the parity of the port number. Note that each output
  state bit drives one slice instead of eight, so the fanout on those inputs is lower than in
  the unit. Synthesized hierarchically, the top keeps all of ``ck_vcalloc`` (79,371 cells),
  because constants do not cross a kept module boundary.

``make lint`` and ``make elab`` check every top as they check the block. The lint of a top adds
the waivers of ``syn/pnr_reduced.vlt``, because at a reduced size the connection and tracker
indexes keep their full-size widths and Verilator reports the upper bits, which select nothing.
It finds 17 such indexes in ``ck_inject`` and 68 in ``ck_eject`` (6-bit connection and 8-bit
tracker indexes into tables of 4 and 64 entries), and they are waived for those tops only.
The three tops with a configuration of their own take it from constants of ``ck_reduced_pkg``
(``CK_INJECT_REDUCED_CFG``, ``CK_EJECT_REDUCED_CFG`` and ``CK_CSR_REDUCED_CFG``). Each unit bench
takes its top's constant when ``CK_REDUCED`` is defined, as its file list ``tb_reduced.f`` (or
``csr_tb_reduced.f``) does, and runs one test at that size:

==================  ==============================  ==================================================
top                 test                            what it runs at the reduced size
==================  ==============================  ==================================================
ck_inject_reduced   ``inject_unit_reduced_random``  300 random messages on three send connections, the
                                                    fourth disabled
ck_eject_reduced    ``eject_unit_reduced_nack``     the tracker of 64 entries filled, and 20 more
                                                    messages refused or placed
ck_csr_reduced      ``csr_reduced_first_cycle``     the first access after reset to every counter and
                                                    to every entry of both tables
ck_vcalloc_reduced  ``vcalloc_reduced_random``      input port 0 driven as an input buffer would drive
                    (also ``_random_2``, ``_age``,  it, with routes from the reference model and
                    ``_reset``)                     credits modelled, against the routing, class,
                                                    dateline, escape and age rules, with ports 1 to
                                                    7 checked silent in every cycle
==================  ==============================  ==================================================

``ck_vcalloc_reduced`` keeps the default configuration. It is simulated as a top of its own
(``dv/router_alloc/ck_vcalloc_reduced_tb.sv``) rather than through a unit bench file list.

The runs of ``ck_vcalloc_reduced`` and ``ck_eject_reduced`` with the present constraints on
``fa7465c``, and of ``ck_inject_reduced`` on ``28471a0``, are given under Results above. The table below keeps the earlier runs.
Cells and area are counted as in the table of full-size units above, and slack is in
picoseconds. The ``ck_csr_reduced`` run (``ae49be4``) used the present constraints and the
other runs the earlier ones. The RTL of ``ck_vcalloc`` and ``ck_csr`` is unchanged since their
runs. ``ck_eject`` has changed since ``b054d32`` (the drop count ``1650040``), and ``ck_inject``
since ``6f9948c`` (``87b1f66`` and ``c1897aa``).

==================  ======  ========  ======  ========  =======  ========  =======  ==================  ==========
top                 cells   area um2  util    setup WC  hold WC  setup BC  hold BC  routing             result
==================  ======  ========  ======  ========  =======  ========  =======  ==================  ==========
ck_vcalloc_reduced  10,615   1,110.2  42.0 %     701.5     17.2    1038.4      2.4  routed, 0 DRC       pass
ck_csr_reduced      38,777   4,650.4  37.1 %     630.7     57.4    1333.9     15.6  routed, 0 DRC       pass
ck_eject_reduced    50,686   7,632.5  46.8 %     620.7     40.3     976.6      6.3  routed, 0 DRC       pass
ck_inject_reduced   48,222   9,184.2  27.7 %      63.1   -192.9     748.5   -143.9  routed, 0 DRC       fail
==================  ======  ========  ======  ========  =======  ========  =======  ==================  ==========

The commands and run times, from the start of synthesis to the end of the report, were:

==================  =====================================================================  ===============
top                 command                                                                run time
==================  =====================================================================  ===============
ck_vcalloc_reduced  ``make pnr UNIT=ck_vcalloc_reduced NUM_CORES=2 SYNTH_HIERARCHICAL=0``  62 min
ck_csr_reduced      ``make pnr UNIT=ck_csr_reduced NUM_CORES=3 CORE_UTIL=30``              about 80 min
                    ``PLACE_DENS=0.40 HOLD_MARGIN_GRT=25``
ck_eject_reduced    ``make pnr UNIT=ck_eject_reduced NUM_CORES=4 HOLD_MARGIN_GRT=25``      59 min from
                                                                                           the first
                                                                                           run's
                                                                                           clock
                                                                                           tree
ck_inject_reduced   ``make pnr UNIT=ck_inject_reduced NUM_CORES=4 CORE_UTIL=25``           about 80 min
                    ``PLACE_DENS=0.40 HOLD_BUFFERS=50 HOLD_MARGIN_GRT=-1000``
==================  =====================================================================  ===============

``HOLD_BUFFERS`` has since been taken out of ``syn/pnr.mk`` (see Layout). The
``ck_inject_reduced`` command above and those quoted below no longer run as given.

- ``ck_vcalloc_reduced`` passes every check of ``syn/pnr_report.tcl``. The flow added 44 hold
  buffers after clock tree synthesis. Global routing ended without overflow at 25 % average use, and
  detailed routing took 48 minutes and five iterations (4,575 violations after the first, none after
  the last), with a peak of 3.8 GB. The run was made on the tops of commit ``0cd5ef3``, whose two
  lint comments were added after its synthesis. The shared arbiters changed after ``0cd5ef3``
  (``16dcda8``). The top was laid out again on ``3c58291``, whose ``ck_vcalloc`` is unchanged since,
  with ``NUM_CORES=3``. It gave the same cells, area and slacks to the tenth of a picosecond, and
  detailed routing again took five iterations (4,575 violations after the first, then 702, 625, 7
  and none), in 27 minutes from synthesis to the report.
- ``ck_csr_reduced`` passes every check of ``syn/pnr_report.tcl`` on ``ae49be4``, whose ``ck_csr``
  is unchanged since, with every port timed from the reference flop. Before that run we read the
  global route of the earlier register block (``7ea1454``, the settings of ``04f4d6a``). No layer
  overflowed, at 13.6 % average use, so the earlier detailed routes were not blocked by global
  congestion. The APB read multiplexer was the largest single user of routing: 7,803 cells, 38 % of
  the half-perimeter wire length and 33 % of the route guides on M2 to M4, and 40 % to 56 % of the
  guides in the densest region at the middle of the die. The connection tables were not the cause,
  and at full size (1,984 and 1,664 bits) they stay under 4,096 bits. No register file macro was
  needed. The register block now registers each source's read word in the first cycle of a read and
  merges them in the second (one wait state on reads), which breaks the multiplexer into local
  pieces.
- In that run the repair after clock tree synthesis added 1,439 hold buffers, and the repair to
  25 ps after global routing 5,667 more in 26 minutes. Detailed routing took 50 minutes and five
  iterations (7,342 violations after the first, then 516, 186, 1 and none), with a peak of
  11.8 GB.
- ``ck_csr_reduced`` (commit ``0cd5ef3``) needed 2,287 hold buffers after clock tree synthesis,
  and hold was met at both corners through global routing, which ended without overflow at 17 %
  average use. Its figures above are from global-route parasitics. Detailed routing ended its
  first iteration with 7,721 violations 36 minutes after it started and used up to 9.0 GB. It
  was stopped 48 minutes after it started, halfway through its second iteration with 5,599
  violations.
- A run of ``04f4d6a`` (``make pnr UNIT=ck_csr_reduced NUM_CORES=2 CORE_UTIL=30
  PLACE_DENS=0.40``) added 2,332 hold buffers after clock tree synthesis and 7 after global
  routing, which ended without overflow at 13.8 % average use in 11 minutes. On global-route
  parasitics setup was +497.2 ps and hold +5.1 ps (WC). Detailed routing ended its first
  iteration with 7,231 violations after 41 minutes, with a peak of 10.0 GB, and had not ended
  83 minutes after the run started, when it was stopped.
- A third run of the same settings with ``HOLD_MARGIN_GRT=25`` (``c689e55``, before the
  two-stage register read) added 2,332 hold buffers after clock tree synthesis and 1,425 after
  global routing, which ended without overflow at 13.8 % average use. It was stopped at the start
  of detailed routing, where its router would have needed about 9 GB, and has no figures of its
  own.
- ``ck_eject_reduced`` (commit ``b054d32``, 37,159 cells after synthesis) routed with no DRC
  violation and met setup, but failed hold at BC by 10.5 ps. Clock tree synthesis found 4,452
  endpoints below the 5 ps margin and added 4,405 hold buffers, and global routing added 9 more.
  Global routing ended without overflow at 13.6 % average use, with +583.4 ps of setup (WC) and +5.3
  ps of hold (BC) on its parasitics. The worst hold endpoints there were write data pins of the
  tracker macro, fed from the header registers through a hold buffer and two gates. The first
  detailed routing stopped without a result at 90 % of its first iteration, with 12.2 GB in use by
  the router. It was started again from the saved global route and took seven iterations (9,420
  violations after the first, then 866, 328, 6, 1, 1 and none) in 113 minutes, with a peak of 13.0
  GB. Pin access took 17 minutes before global routing and again before detailed routing. The run
  time counts both attempts. The failing endpoint is the tracker macro's ``wd_in[59]``, fed from
  ``h0_hdr_q[125]``. A register to macro path lost about 16 ps of hold between global and detailed
  routing. That first run (43,960 cells, 7,142.1 um2, 43.8 %, setup +622.4 and +990.4 ps, hold +40.8
  and -10.5 ps at WC and BC) took 239 minutes.
- The second run of ``ck_eject_reduced`` started from the first run's clock tree database
  (``b054d32``, before the drop count of ``1650040``) with ``HOLD_MARGIN_GRT=25``, as for
  ``ck_ibuf`` and ``ck_link``, and passes every check. The repair after global routing found 5,540
  endpoints below 25 ps and added 6,735 buffers in 9.4 minutes. Global routing ended without
  overflow at 13.6 % average use. Detailed routing took 40 minutes and five iterations (9,141
  violations after the first, then 892, 384, 9 and none), with a peak of 14.4 GB. The worst hold
  endpoint at BC is the tracker macro (+6.3 ps).
- ``ck_inject_reduced`` was first run on ``10e87eb``, where the AXI R data went from the port
  straight to the write data of the two staging macros and the AR request came out of the
  packet cut logic. Before placement, setup failed by 33 ps from ``sconn_reset_idx`` through
  the cut logic to ``axi_req``, a path of about 25 gates between the 700 ps port budgets, and
  after clock tree synthesis the macros' write data had -229.7 ps of hold from ``axi_rsp``.
  The repair stopped at the buffer limit (``RSZ-0060``). The AR request now leaves from a
  register and each R beat is registered before it is staged (``6f9948c``).
- On ``6f9948c`` (38,789 cells after synthesis) every host-side input still fails hold by 400 ps
  to 500 ps after clock tree synthesis, because those inputs are timed from the ideal edge (see
  Unit ports) and the clock reaches the flops that take ``axi_rsp`` and ``cmd_req`` 400 ps to
  500 ps after it. The worst of the 4,210 failing endpoints are the R beat register's flops.
  ``HOLD_BUFFERS=50`` raised the buffer limit of the repair after clock tree synthesis (an
  option since taken out of ``syn/pnr.mk``).
- The first attempt (``CORE_UTIL=35 PLACE_DENS=0.50 HOLD_MARGIN_GRT=25 HOLD_BUFFERS=50``)
  repaired hold to 5 ps after clock tree synthesis with 13,531 buffers in 74 s. Global routing
  ended without overflow, but the repair after it stayed at -11.0 ps on ``wd_in[139]`` of a
  staging macro, fed from the R beat register, while it added 2,300 buffers without changing
  the total negative slack, and the run was stopped there.
- The second attempt (``CORE_UTIL=25 PLACE_DENS=0.40 HOLD_BUFFERS=50``) gave a larger core, and
  there the repair after clock tree synthesis gave up at -339.1 ps with 2 buffers inserted.
  The repair after global routing, to 25 ps, stayed at -96.3 ps on the R beat register and was
  stopped, so the run was made again from clock tree synthesis with ``HOLD_MARGIN_GRT=-1000``,
  which leaves hold unrepaired. A first detailed routing on six threads stopped without a result
  at 18.8 GB, and on four threads it took 31 minutes and five iterations (9,223 violations after
  the first, then 842, 428, 22 and none), with a peak of 18.8 GB. The routed unit meets setup
  (+63.1 ps at WC, on a path from ``cmd_req`` to the ``evt`` output) and fails hold by
  192.9 ps (WC) and 143.9 ps (BC), from ``axi_rsp[82]`` to ``beat_data[78]``.
- Timed from the ideal edge, a unit whose inputs come straight from the block's host-side ports
  needed several hundred picoseconds of buffers on every such input. The constraints now time
  those ports from the reference flop (see Unit ports), and on ``7ea1454`` the repair after clock
  tree synthesis of ``ck_inject_reduced`` (``CORE_UTIL=35 PLACE_DENS=0.50``) needed 3,445 buffers
  where it had needed 13,531.
- In that run the repair after global routing stopped improving on one pin, ``wd_in[157]`` of a
  staging macro, fed straight from the R beat register, which also fed the other bank. With a
  25 ps margin it stayed at -12.9 ps while it added some 5,800 buffers that did not change the
  worst or total slack, and with a 10 ps margin at -11.6 ps. The run was stopped both times.
  Each bank's write data is now gated by that bank's own write (``87b1f66``). The idle bank's
  data pins do not toggle and each macro has a net of its own.
- On ``87b1f66`` the repair after clock tree synthesis stopped improving at -0.9 ps on
  ``beat_data[12]``, whose D pin took ``axi_rsp`` through the input buffer alone, and added a
  buffer an iteration without effect for over 2,000 iterations. The R beat register now loads
  only on a beat taken (``c1897aa``), which keeps it still between beats and puts its load enable
  between the port and each flop.
- On ``c1897aa`` at ``CORE_UTIL=35 PLACE_DENS=0.50`` global routing ended with 192 overflows,
  150 of them on M6. At ``CORE_UTIL=30 PLACE_DENS=0.45`` it ended without overflow, the repair
  after clock tree synthesis added 2,815 buffers, and the repair to 25 ps after global routing
  reached only 15.2 ps after 3,270 iterations and 4,459 buffers, still climbing by about a
  picosecond per thousand. That repair was stopped and the run resumed from the clock tree with
  the flow's own 5 ps margin, which added 375 buffers and left +66.9 ps of setup and +5.1 ps of
  hold on global-route parasitics. Detailed routing had 9,434 violations after its first
  iteration, at 16 GB, and that run was not carried further.
- The same settings were run again on ``fa7465c``, whose ``ck_inject`` is that of ``c1897aa``
  (``make pnr UNIT=ck_inject_reduced NUM_CORES=3 CORE_UTIL=30 PLACE_DENS=0.45``). Synthesis to
  global routing took 34 minutes and gave the same figures as before (2,815 hold buffers after
  clock tree synthesis, 375 after global routing, +66.9 ps of setup). Detailed routing took 39
  minutes and five iterations (9,434 violations after the first, then 1,177, 617, 46 and none),
  with a peak of 17.0 GB. The unit routes with no DRC violation and meets setup (+138.9 ps
  at WC, +1,100.5 ps at BC) and hold at WC (+14.6 ps), but fails hold at BC by 22.8 ps, with
  -5,265 ps of total negative slack.
- The failing endpoints are the write data pins of staging bank 1 (``wd_in`` of its
  ``fakeram7_64x256``). Each is fed from a flop of the R beat register through one hold buffer
  and the bank's write gate. The macro asks for 50 ps of hold beside the 50 ps uncertainty, and
  at BC the path has 82 ps against 105 ps required. The repair after global routing left 5 ps on
  this path, and detailed routing took about 28 ps off it, because the routed nets are shorter
  than the global route estimated.
- A third attempt repaired from the same clock tree with ``HOLD_MARGIN_GRT=30``. It found 6,271
  endpoints below the margin and after 3,180 iterations and 6,767 buffers had reached +15.2 ps,
  still climbing by about a picosecond per thousand iterations, so it was stopped. A margin of
  30 ps applied to these macro pins alone, a hold repair on the extracted parasitics of the
  detailed route, or delay cells placed on the staging write data in the RTL are the ways we see
  to close it. None was run.
- The ``ck_inject`` of the present design (``28471a0``, which adds the connection check of
  responses) was laid out with the same command. Synthesis to global routing took about 20 minutes,
  with 2,862 hold buffers after clock tree synthesis and 207 after global routing. The first
  detailed routing was killed by the kernel for lack of memory at 12.8 GB, beside the ``ck_link``
  router and the synthesis of the block, and was started again from the saved global route. It took
  45 minutes and five iterations (9,559 violations after the first, then 1,152, 546, 35 and none),
  with a peak of 17.3 GB. The run time above leaves out the killed attempt. The unit routes with no
  DRC violation and meets setup (+145.9 ps at WC, +1,054.9 ps at BC) and hold at WC (+18.3 ps), but
  fails hold at BC by 28.6 ps. The worst endpoint is ``wd_in[181]`` of staging bank 0, fed from
  ``beat_data[181]`` through the bank's write gate alone, with no hold buffer, 246.3 ps of arrival
  against 274.9 ps required. The miss is of the same kind as on ``fa7465c``, and no further attempt
  was made.

Gate-level simulation
---------------------

Two checks run on synthesized netlists with the ASAP7 cell models
(``$FLOW_HOME/platforms/asap7/verilog/stdcell``) and our own models of the SRAM macros in
``dv/gate``. The macro models follow the pins of the macros' LEF and Liberty views and the
behaviour of ``ck_ram_1rw``: a read loads the read data on the clock edge, a write leaves it
unchanged, and an unknown enable, write or address makes the read data (and on a write the
memory) unknown. ``ck_ram_1rw`` maps to these macros when ``CK_ASAP7_MACROS`` is defined.

- ``make gate-test`` builds the two-node top-level testbench with Verilator once per unit, with
  that unit's netlist in place of its RTL in both nodes, and runs the test ``single`` (one 8 KB
  message in each direction, seed 6) from a random initial state. The units are ``ck_pwr``,
  ``ck_obuf``, ``ck_xbar``, ``ck_swalloc``, ``ck_ibuf``, ``ck_link``, ``ck_csr``, ``ck_vcalloc``,
  ``ck_eject`` and ``ck_inject`` (``GATE_UNITS``), run in turn, and ``GATE_UNIT=name`` runs one
  of them.
- ``make gate-reset`` runs the netlist of the whole block from ``make synth`` in Icarus. Every
  flop and macro starts unknown, the inputs are idle and known, and reset is held for 8 cycles.
  From the second cycle of reset to 64 cycles after it, the valid and ready outputs of every
  port, the PHY power request, the AXI and APB handshakes and the interrupt must be known.
  ``GATE_NETLIST`` names another netlist.

``make gate`` runs both. Neither is part of CI.

Unit netlists
~~~~~~~~~~~~~

A unit's netlist is the layout flow's synthesis result
(``build/pnr/results/asap7/name/base/1_2_yosys.v``), and a missing one is synthesized by the flow
first. ``gate-test`` fails if any unit fails, and a unit fails if its netlist cannot be
synthesized, if its build fails or runs past 40 minutes (``GATE_BUILD_LIMIT``), or if its run
does not end with ``TEST PASSED`` within 20 minutes. A line per unit gives the build and run
time in seconds and the result.

Every netlist was synthesized for the default configuration, which ``dv/top/tb.f`` uses. The
netlist has no parameters, so the configuration that the parent passes is dropped, and so are
the port types of ``ck_csr``, ``ck_inject`` and ``ck_eject``, whose defaults are the types that
``ck_icn`` passes. Any other pin of the RTL instance that the netlist lacks stops the build
(``dv/gate/gate_test.vlt``), and so does a module defined twice. The netlist rule keeps each
netlist after the test (``.PRECIOUS``), because make would otherwise delete it as an
intermediate file, and the layout flow reads the same file.

The top bench reads a few nets inside the units, which a netlist flattens or renames. The power
test counts the edges of the gated clocks of ``ck_pwr`` and of the read register of ``ck_csr``,
so the bench leaves those probes out when either netlist replaces the RTL. The test
``top_rx_timeout_held`` reads the tracker's free count in ``ck_eject`` and fails on that netlist.
Only ``single`` runs in ``gate-test``.

``ck_obuf`` and ``ck_ibuf`` also take their port as a parameter, and the flow synthesizes them
for the default, ``PORT_XP``. For these units ``dv/gate`` holds a module of the same name that
takes the netlist where the port gives the same logic, and the RTL elsewhere. The build renames
the RTL module and the netlist's top module (``ck_obuf_rtl`` and ``ck_obuf_gate``) in its own
copies. The netlists are placed as follows:

- The port of ``ck_obuf`` only selects the credit table of a host output. The six link output
  units of each node take the netlist and the two host output units keep their RTL.
- The port of ``ck_ibuf`` enters its route logic. Only input ``XP`` takes the netlist. In
  ``single`` that input of node 0 receives the whole message of node 1 (33 packets).

The netlists contain three sequential cells (``DFFHQx4``, ``DFFASRHQNx1`` and ``ICGx1``, which
is ``ICGx4`` in netlists made after the clock gate wrapper moved to it).
``dv/gate/asap7_seq_cells.v`` models them with nonblocking updates, and every other cell comes
from the platform's models. Verilator 5.052 builds the platform's sequential UDPs as blocking
updates in the active region, so an RTL flop clocked on the same edge can take a netlist flop's
new value. With the platform's flop models the ``ck_obuf`` run failed at 13.7 us on
``a_events_taken`` in ``ck_csr_count``, where the event register of the registers block had
taken an output unit's event one cycle early. The UDPs also make the C++ of the ``ck_link``
netlist verilated alone 23 MB instead of 8 MB.

The build turns off Verilator's gate dedupe (``-fno-dedup``), as the top bench's own build
does, because the pass spends most of the verilation walking the test block. Each netlist
instance is verilated into C++ of its own, like the RTL. The build grows with the number of
instances. On ``b054d32`` the testbench with the ``ck_pwr`` netlist is 123 MB of C++, and with
the twelve ``ck_link`` netlists 180 MB. Hierarchical verilation, which would build a netlist
once, was not tried.

Results
~~~~~~~

Every netlist was synthesized afresh by the netlist rule of the Makefile, and the units ran as
the targets ``gate-test-name`` that ``gate-test`` calls. The netlist column gives the commit of
the RTL. Cells are standard cells after synthesis, without the SRAM macros, and the instances
are those of each node that take the netlist. Build and run are wall-clock time, and the build
limit was the default 2,400 s for the rows without a limit given.

==============  ===========  =======  ======  =========  ===============  =====  ====================
unit            netlist      cells    macros  instances  build            run    result
==============  ===========  =======  ======  =========  ===============  =====  ====================
``ck_pwr``      ``b054d32``    1,496       0  1 of 1     797 s (3,600)    8 s    pass
``ck_obuf``     ``b054d32``    8,228       0  6 of 8     551 s (3,600)    3 s    pass
``ck_xbar``     ``b054d32``   13,389       0  1 of 1     999 s (3,600)    6 s    pass
``ck_swalloc``  ``b054d32``   28,677       0  1 of 1     1,474 s          13 s   pass
``ck_ibuf``     ``b054d32``   15,374       2  1 of 8     1,304 s          13 s   pass
``ck_link``     ``b054d32``   12,407       1  6 of 6     2,400 s          \-     stopped at the limit
``ck_link``     ``b054d32``   12,407       1  6 of 6     1,329 s (3,600)  24 s   pass
``ck_csr``      ``b054d32``   50,643       0  1 of 1     1,819 s          15 s   pass
``ck_vcalloc``  ``b054d32``   79,371       0  1 of 1     1,478 s          \-     stopped, see below
``ck_vcalloc``  ``b054d32``   79,371       0  1 of 1     540 s            5 s    pass
``ck_eject``    ``b054d32``  111,073       1  1 of 1     803 s            4 s    pass
``ck_inject``   ``b054d32``  160,695       2  1 of 1     528 s            4 s    pass
``ck_inject``   ``c689e55``  160,830       2  1 of 1     1,645 s          4 s    pass
``ck_link``     ``fe538fb``   12,389       1  6 of 6     827 s            3 s    pass
``ck_inject``   ``fa7465c``  161,746       2  1 of 1     1,719 s          6 s    pass
``ck_eject``    ``fa7465c``  110,413       1  1 of 1     398 s            3 s    pass
``ck_csr``      ``fa7465c``   48,530       0  1 of 1     240 s            3 s    pass
``ck_link``     ``28471a0``   12,342       1  6 of 6     372 s            5 s    pass
``ck_inject``   ``28471a0``  164,452       2  1 of 1     823 s            4 s    pass
``ck_link``     ``c2cfa3e``   12,320       1  6 of 6     389 s            5 s    pass
==============  ===========  =======  ======  =========  ===============  =====  ====================

The RTL of ``ck_link`` is unchanged since ``c2cfa3e``, that of ``ck_inject`` since ``28471a0``, and
that of ``ck_eject`` and ``ck_csr`` since ``fa7465c``. The other units are unchanged since
``b054d32``, apart from the assertions of ``ck_xbar``. The rows of ``fa7465c`` were run with ``make
gate-test GATE_UNIT=...``, the ``ck_eject`` build a second time after the first was stopped for
memory. The rows of ``28471a0`` were run with ``make gate-test GATE_UNIT="ck_link ck_inject"``, on
netlists of the layout runs of that commit (``ck_inject`` synthesized at full size by the netlist
rule), and the ``ck_inject`` build was started again alone after the first was stopped to leave
memory to the ``ck_inject_reduced`` router. The row of ``c2cfa3e`` was run with ``make gate-test
GATE_UNIT=ck_link`` on the netlist of that commit's layout run.

- Every run that passed ends with ``TEST PASSED`` and no model error, with both messages
  finished, after 1,958 cycles (20 us) on the netlists of ``b054d32`` and ``fe538fb`` and after
  1,951 cycles on those of ``fa7465c``, ``28471a0`` and ``c2cfa3e``.
- Verilation took 316 s (``ck_obuf``) to 1,168 s (``ck_csr``) of each build and the C++ compile
  178 s (``ck_vcalloc``) to 658 s (``ck_link``). The ``ck_eject`` build needed 3.5 GB. The first
  ``ck_link`` build was stopped at its limit in the C++ compile, and the same build passed in
  1,329 s.
- The first ``ck_vcalloc`` build was stopped after 1,478 s, still in verilation (2.8 GB), and a
  second at its start, both for lack of memory. The third passed.
- The ``ck_inject`` netlist of ``b054d32`` took 5.4 minutes to synthesize. The bench needs no
  change for it beyond those given under Unit netlists.
- Under ``make -j2`` the target synthesizes every missing netlist before it starts any build.
  The unit netlists took from 16 s (``ck_pwr``) to 24 minutes (``ck_eject``) of yosys.
- To show that the netlist is in the data path, we ran ``make gate-test GATE_UNIT=ck_xbar`` once
  on a copy of an earlier netlist (``58b7a99``) in which the ``OR4x1`` cell that drives
  ``out_flit[100]`` was an ``AND4x1``. The reference model reported byte 12 of the flits leaving
  node 0 on port 0 with bit 4 cleared, from cycle 1,370 on, and the target failed.
- An earlier build with a ``ck_link`` netlist and the platform's flop models was stopped after
  75 minutes.
- ``make gate-reset`` passes on the netlist of the full-size block from ``make synth`` of
  ``c2cfa3e`` (709,871 cells, 25 macros), whose RTL is that of the present design, in about 2
  minutes. It passed before on ``28471a0`` (710,322 cells), ``fa7465c`` (707,131 cells), ``097d4ee``
  (705,506 cells) and ``b054d32`` (706,629 cells). Every control output is known from the first
  cycle of reset through the 71 cycles checked. On ``b054d32`` the target took 25 minutes, of which
  Icarus took about 18 minutes and 7.8 GB to compile the netlist and 7 minutes to load and run its
  72 cycles. The block is far too slow in Icarus for a traffic test.

Power
-----

``make power`` estimates the power of one node with OpenSTA ``report_power`` on the synthesized
netlist at the slow corner, once with traffic and once idle, and prints both totals, their ratio
against the 10 % target and the share of SRAM macro leakage. ``make power NETLIST=path`` takes
the netlist of another synthesis run. The activity is always built from the RTL of the clone, so
that netlist must come from the same RTL. A netlist of an older design still loads, but its
figures then mix two designs, and registers that were renamed or removed stay unannotated.

The activity comes from a Verilator simulation that writes SAIF. The OpenSTA version here
annotates SAIF activity on top-level ports only, so
``scripts/saif_activity.py`` lists the toggle rate and duty of every signal of the node, and
``syn/power.tcl`` sets them on the outputs of the registers and macros, whose netlist names keep
the RTL signal names. Synthesis flattens an unpacked array that has a reset into one vector, and
``syn/power.tcl`` maps the bits of such a vector back to the entries of the array. The rest of
the logic gets activity propagated from the registers. The script prints the share of registers
it annotated.

The activity source is node 4 of a 2 x 2 x 2 torus in the torus testbench (``dv/torus/tb_power.f``
with ``+test=power``), where every link of a node is connected. The node is dumped for 10,000 cycles
from cycle 6,000, and the run ends with the dump:

=========  ===========================================================================
case       traffic
=========  ===========================================================================
load       uniform random traffic from every node at 40 % offered load
idle       no traffic, ``PWR_IDLE`` of 256 cycles, every port of the node in low power
=========  ===========================================================================

The power simulation is built flat, because the SAIF of a hierarchical Verilator build leaves
out the signals inside the node. It traces arrays of up to 4,096 entries and signals of up to
8,192 bits. Verilator's defaults of 32 entries and 256 bits leave out the message, transfer and
tracker tables of the interface units and every flit bus, and their registers then keep OpenSTA's
default activity, which in the idle case is far above the real one. The report gives the count
and power of registers without simulated activity for each case, and marks them in the list of
idle contributors. A run that does not end with ``TEST PASSED`` stops the target,
so no power is reported from a broken run. ``syn/power.tcl`` prints, for each case, the total
and the sequential, combinational, clock and macro groups, the share of macro leakage, and then
the power of each unit at load and idle. The target fails if a case or a section is missing, if
the units do not add up to the total within 1 %, and if idle power is above 10 % of the power
at load.

Below the totals the report gives the power of each unit by class (sequential, clock gate,
combinational and macro) at load and idle, with the share of each unit's flops whose clock is
gated at idle. Two lines follow the target line's inputs and stand beside it, never in its place:

- the idle power of the standard cells alone, against the full power at load
- the idle power without the leakage of the macros whose ``sleep`` input is high over the whole
  idle window, and its ratio to load, labelled as outside OpenSTA's model, because the ASAP7
  fakeram libraries give every macro a fixed 128.9 uW of leakage whatever its state

The report then lists the twenty largest contributors to idle power, each with its leakage and
cell count. A register or macro is counted by its RTL signal, and other cells by the
synthesized instance that holds them, all with their indices dropped, so that a whole table, or
every copy of a unit, shows as one line. This list is where we look for logic that still
toggles, or still leaks, with every port in low power.

Verilator's SAIF counts the time before the dump starts as time at zero, so
``scripts/saif_activity.py`` takes the duty of each signal over the dump window alone. Figures
taken before this was corrected scale every duty by 0.625 (10,000 dumped cycles of 16,000).

The link's power state is kept in its binary code through synthesis (``fsm_encoding`` of
``none``), because a re-encoded state has no simulated activity to annotate and its clock gate
would be estimated from a default.

We note that the fake SRAM libraries charge a fixed energy on every clock edge of a macro,
whether it is enabled or not, so an idle macro draws power until its clock is gated.

Clock network
~~~~~~~~~~~~~

OpenSTA caps the toggle rate of every pin at one toggle per slew, with the slew from its delay
calculation. Before placement a clock gate drives all the flops of its unit on one unbuffered
net. The gated clock nets had slews of several nanoseconds, and the cap cut the clock rate of
the gated flops. We measured this on a netlist of one gate driving 1,000 ``DFFHQNx1`` flops,
with the enable always high and the same libraries and clock as ``make power``:

=========  =========  ============================  ========
gate cell  net slew   toggles per ns at the flops   power
=========  =========  ============================  ========
``ICGx1``  6,291 ps   0.26                          0.151 mW
``ICGx4``  1,590 ps   0.72 (not capped)             0.414 mW
either     0 ps, set  0.72                          0.414 mW
=========  =========  ============================  ========

This is why the load figure rose from 20.30 mW (the design of ``7fcb876``) to 27.58 mW (``a5e1f08``)
when ``ck_clock_gate`` moved to the x4 cell. The RTL between those two runs differs only in
``ck_clock_gate``, ``ck_pwr`` and ``ck_csr``, and the last two added clock gates, which can only
lower the power. The earlier figure undercounted the clock power of every gated flop, and the later
one still does for a gate whose net is slow enough. Neither is a clean figure. The per-unit split of
the rise was not measured, because the per-unit figures of the earlier run were not kept and its
netlist was not rebuilt. ``syn/power.tcl`` now sets a slew of zero, that of the ideal clock, on
every pin of the clock network, so the figure no longer depends on the gate's drive. With it the
load figure of ``78cd2ad`` is 38.18 mW.

OpenSTA derives a clock gate's output rate from the probability that its enable is high, which
it propagates through the enable's logic with every input taken as independent, and it adds
half the enable's own toggle rate. ``syn/power.tcl`` therefore annotates every clock gate output
with the simulated rate of the ``gated_clk`` of its wrapper, and lists, for each case, the gates
whose derived rate differs from the simulated one by more than 1 % of the free clock. The report
also gives the number of input ports annotated, because an input port without simulated
activity gets OpenSTA's default of a 0.5 duty, which opens any gate whose enable it reaches.

Tests and planted faults
------------------------

``scripts/run_tests.py`` reads every ``dv/*/tests.list`` (or one list given with ``--list``, as
``make torus`` does with ``dv/torus/long.list``). Each testbench is built once, and its tests
start as soon as its build is done. Builds and tests share the machine's cores, and a test of a
testbench built with ``--threads N`` takes N cores. A compile takes the free cores, up to half
of the machine, instead of waiting for a fixed number. A hierarchical build holds two cores and
runs up to half the machine's jobs, because it verilates its blocks mostly one at a time.
Benches with the same top, the same expanded file list and the same build flags share one build,
so the torus rows of both sizes (``tb_9.f`` reads ``tb_32.f``) and the assertion rows of the
link, eject and router benches need no build of their own.

Work starts in order of its expected length. The longest chain of build and test starts
first. A bench's chain is its build and then its longest test, or all of its tests spread over
the cores where that is longer, so that on a few cores the benches with the most tests build
first. The lengths come from ``build/sim/durations.json``, which each run rewrites (a build
counts only the time it held cores). A fresh clone takes them from ``dv/durations.json``, a copy
of that file from a two-core ``.ci/run``, which we refresh when a bench or test changes much in
length. Work that neither file knows is expected to take a minute to build, or three for a
hierarchical build, and a test as long as its testbench took to build.

A row of a test list may end with ``limit=SECONDS``, after which the run is stopped. A row
marked ``xfail`` without one is stopped after 180 s, because a known failure that hangs would
otherwise hold its cores for the whole 900 s wall-clock limit. A stopped run counts as a
failure and is printed as stopped at its time limit.

A folder's ``build.flags`` adds Verilator arguments to its testbenches, one or more per line,
for example:

.. code-block:: none

   --threads 2
   -O3
   -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2"

Without one, the C++ is built at ``-O1``, with Verilator's run-once code at ``-O0``. The file
that holds a test's own sequence is also compiled at ``-O0`` when its initial-block coroutine is
longer than 20,000 lines, because gcc takes minutes to optimize such a function and it runs only
a few steps a cycle. Every bench is verilated with ``--unroll-count 4``. Loops of more than
four turns stay loops.

Verilator 5.052 miscompiles one construct that this makes more likely. In an initial block, or a
task or always block that waits, a loop that is not unrolled and assigns parts of one packed
variable with ``<=`` keeps only the last turn's write. The benches build such a value in a local
variable and assign it whole. The same loop in an ``always_ff`` or an ``always @(posedge clk)``
block that never waits is compiled correctly, so the RTL is not affected.

The top bench's ``build.flags`` turns off Verilator's gate dedupe (``-fno-dedup``). Every test
task is inlined into the one initial block that dispatches the tests, which becomes a single
coroutine of about 210,000 lines of C++, and the dedupe pass spent about 800 s of the bench's
verilation walking it. Without the pass, Verilator takes about 130 s and writes the same C++,
file for file.

Only the RTL's lines and branches and the cover points of ``dv/cover`` are counted, so
``dv/cover/testbench.vlt`` leaves the testbench files out of line coverage. A new testbench
folder is added to it.

``scripts/mutants.py run`` applies each row of ``dv/mutants/mutants.tsv`` to its own copy of the
repository and runs the row's test there. A copy is verilated in full, but only the C++ files
that differ from the unmodified build are compiled again. A fault is killed only when its test
fails while the unmodified design passes it. A build error or a wall-clock time-out (five times
the unmodified run, at least two minutes) is reported as a failure, never as a kill. A fault
that survives passes only where the row's waiver column names a proof of ``make formal`` that
shows it equivalent, or as one of at most two waived rows, each with its reason in that column.
Every other survivor fails the run.

``scripts/mutants.py locate`` follows rows whose lines moved or whose files were split, ``find``
runs one row against several tests, and ``apply`` writes a copy with one row applied.
``scripts/mutants.py draw`` adds the rows that a unit's share in ``dv/mutants/units.tsv`` still
lacks, on lines that no row uses. A unit added later, or a unit that lost a row, gets its
rows without a change to the others.

When a row's line no longer holds its old text, the runner looks for the text in the file. One
match moves the row to that line and writes the new number into the table. Several matches take
the nearest one and say so. No match reports the row as ``line gone``, and the row then leaves
the table.

``.ci/run`` runs lint, elab and each proof task of ``make formal`` beside ``mutants.py run
--with-tests``, which runs every test and every planted fault on the same cores, and ends with the
total ``N passed, N failed``. A missing target or summary counts as a failure. Each proof task takes
one core, and the longest start first. Compiles go through ccache, whose cache starts empty in a
fresh clone. It saves only the C++ that two builds have in common.

On two cores (``taskset -c 0,1``, clean clone with an empty HOME, on ``8edb507``) a run of the
369 rows of that design took 62 minutes, with both cores busy throughout. This release has 385
rows. The work per step was:

.. list-table::
   :header-rows: 1

   * - step
     - minutes
   * - bench builds, 17 of them
     - 64 holding one or two cores
   * - lint, elab and 17 proof targets
     - 26 of one core
   * - 303 tests
     - 23 of one core
   * - 30 planted faults
     - 12 of one core
   * - coverage
     - under 1

The same run on ``e17ea2c``, with every bench at ``-O0`` and loops unrolled in full, took 131
minutes, 105 of them in bench builds and 80 in tests.
