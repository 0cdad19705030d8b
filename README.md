# cusk-ICN

cusk-ICN is the router and network interface of one node of a 3D torus of up to 32 x 32 x 32
nodes. It has six 256-bit torus links with link-level framing, CRC and retry, an eight-port
virtual cut-through router with ten virtual channels per port in two message classes, and a
network interface that moves messages between host memory (AXI4 master) and the network.
Software configures it over APB. The design is SystemVerilog, one clock, one asynchronous
active-low reset.

```
              phy_tx[5:0] / phy_rx[5:0]  (288-bit words, power sideband)
                 |                                           |
        +--------v-------------------------------------------v--------+
        |  ck_link x6   framing, CRC-32, sequence, go-back-N replay,  |
        |               credits, bring-up, partner reset              |
        |        |  flits                          ^ flits            |
        |  +-----v---------------------------------+-------------+    |
        |  | ck_router  ck_ibuf x8 -> ck_route x8                |    |
        |  |            ck_vcalloc + ck_swalloc -> ck_xbar       |    |
        |  |            -> ck_obuf x8 (credits, output FIFO)     |    |
        |  +-----^----------------------------------+------------+    |
        |        | H0, H1 inputs                    | H0, H1 outputs  |
        |  +-----+------------+          +----------v-------------+   |
        |  | ck_inject        |<-resp----| ck_eject               |   |
        |  | queues, AXI read |          | tracker, AXI write,    |   |
        |  | packetization    |--cpl---->| completion port        |   |
        |  +--^-----------|---+          +---|------------|-------+   |
        |     |           |                  |            |           |
        |  ck_csr (APB registers, counters, interrupt)                |
        +-----|-----------|------------------|------------|-----------+
           cmd port    AXI AR/R           AXI AW/W/B   cpl port   APB, irq
```

## Features that work

- Six torus links: CRC-32 sidewords that tell sequenced, poisoned and link-control words apart,
  8-bit sequence numbers, go-back-N replay from a 64-word buffer with replay markers, cumulative
  per-VC credits and ACK in headers, a freed credit sent in a CARRIER in the transmitter's first
  idle cycle and an ACK change only when its 14-cycle deadline would pass, keepalive carriers, bring-up by training words, loss-of-sync and
  partner-reset recovery.
- Low-power idle per link port: entry after the programmed idle count through LP_REQ, LP_ACK,
  LP_NAK and LP_CANCEL words and the PHY power sideband, withdrawal of a request when demand
  arrives before entry, wake on demand or on the partner's wake, retraining and replay after
  wake, wake errors as an interrupt source. A link in low power stops its whole clock
  (receiver, transmitter, replay buffer, bring-up and credit state), which opens in the cycle of
  any wake cause. The power manager `ck_pwr` gates the clocks of each port's input and output
  unit and of the allocators, idle SRAM banks and replay buffers sleep, and every SRAM macro takes
  its clock through one gate from the free clock, enabled by its own access and its unit's clock
  enable. The register block clocks its configuration, status and
  event registers only on a write or an event.
- Router core: two-bank input buffers with per-VC packet lists and second-packet bids,
  lookahead dimension-order and minimal-adaptive routing, dateline VC pairs, escape VCs under the
  bubble rule, separable VC and switch allocation with age priority, output holds against
  starvation and outputs reserved ahead of a packet's tail, 8 x 8 crossbar, output units with
  per-VC packet credits, reservations and a shared pool. VC requests, including the adaptive
  port choice and the credit check, are registered a cycle ahead of switch allocation, and a
  grant reaches the input buffer's lists a cycle later, so switch allocation sees only
  registered inputs. The switch allocator picks each input's bid a cycle ahead (its old head, a
  round-robin pick or a hold for an output that frees soon) and registers it, so in the cycle of
  the grant a request passes only the output's age arbiter, which compares every pair of
  requesters in parallel. A header that reaches an idle input alone bids in its first cycle.
  Adaptive packets prefer the productive port whose link has fewer packets outstanding
  downstream, and the other VCs of an input may bid while the output it holds waits for a late
  flit.
- Network interface: four command queues, send connections with windows, generations and 16-bit
  sequence numbers; eager messages on the ordered class; rendezvous above `EAGER_MAX` in adaptive
  mode (RTS on the ordered class, CTS on the adaptive response class, DATA on the adaptive VCs
  alternating between H0 and H1, many transfers interleaved packet by packet); AXI4 8-beat reads
  split at 4 KB; poisoned flits for read errors. At the receiver a 256-entry tracker with
  per-connection lists, DATA placed at base plus offset in any order, AXI4 writes with WSTRB,
  completions and ACKs released in sequence per connection, NACK on a full tracker, response
  space reserved for every request credit so that responses always sink, sequence-gap detection
  and message timeouts at both ends. A receive message also times out when its write responses
  do not return, and its entry is freed once they do. A receive connection reset closes the
  connection's incomplete entries, which take no more DATA, leave without a completion and are
  freed once their writes are back.
- APB registers for configuration, connection tables, power idle count and state, error,
  power and performance counters and one interrupt, with the C header `sw/ck_icn_regs.h`.

The interface units `ck_inject` and `ck_eject` each run on a clock gated by their own idle
output and by every input that brings them work. `make formal` proves the properties listed under
Formal proofs, `make coverage` measures line, branch and cover-point coverage, and `make pnr`
lays out one unit at a time. What is missing or missed is under Known issues.

## Layout

| folder | contents |
|---|---|
| `rtl/` | the design, `rtl/ck_icn.f` lists it in compile order; `rtl/lint_waivers.vlt` holds every lint waiver with its reason |
| `dv/` | testbenches: `dv/router`, `dv/link`, `dv/top` (two nodes), `dv/torus` (any torus up to 4 x 4 x 2, uniform and adversarial traffic, and the same torus of routers and links alone) and unit benches; bus-functional models and the reference model in `dv/common`; cover points in `dv/cover`; proof harnesses in `dv/formal`; gate-level benches and SRAM models in `dv/gate`; rumur models in `dv/model`; the planted-fault table in `dv/mutants` |
| `doc/` | `interface.rst` (ports, formats, protocol, registers), `registers.rst`, `design_review.rst`, `test_plan.rst` (cover points), `flow.rst` (synthesis, layout, gate-level and power flow) |
| `sw/` | `ck_icn_regs.h`, the register header for software |
| `syn/` | Yosys elaboration script, flow configurations for synthesis and layout, constraints, timing, layout report and power scripts, macro declarations |
| `scripts/` | test and coverage runner, planted-fault script, SAIF activity reader |

## Running

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the behavioural build and on the ASAP7 macro build, for the block and for each reduced layout top |
| `make elab` | Yosys (read_slang) elaboration of the block and of each reduced layout top, fails on any latch other than the clock gates', a combinational loop, or an undriven or multiply driven net |
| `make test` | builds each testbench once and runs every test in `dv/*/tests.list` in parallel with Verilator, assertions on, random initial state, fixed seeds; `make test TESTS=regex` runs a subset |
| `make coverage` | runs the suite on the coverage builds of `make test`, merges the data with `verilator_coverage` and fails below 90 % of the RTL's lines or branches or on a cover point of the test plan not hit; `MERGE_ONLY=1` checks the data of the last run |
| `make formal` | the SymbiYosys proofs of `dv/formal` (see Formal proofs) and the equivalence proofs of planted faults M06 and M21 |
| `make mutants` | applies each planted fault of `dv/mutants/mutants.tsv` to a copy and runs its test; `scripts/mutants.py locate` follows rows whose lines moved or whose files were split, `find` runs one row against several tests, and `apply` writes a copy with one row applied |
| `make torus` | the 4 x 4 x 2 runs of `dv/torus/long.list`: 200,000-cycle runs, adversarial patterns, the offered-load sweep and the bench of routers and links alone (outside CI; `TESTS=regex` picks rows) |
| `make synth` | OpenROAD flow synthesis of the full-size design on ASAP7 with its SRAM macros, then OpenSTA at the slow corner (outside CI) |
| `make pnr UNIT=name` | OpenROAD flow layout of one unit at full size, or of a reduced-size top, on ASAP7 at both corners, then a check of its reports (outside CI, the units are listed under Layout in the implementation and test flow notes) |
| `make gate` | `gate-test` (the two-node top-level test once per unit netlist, with that unit's netlist and the project's SRAM models) and `gate-reset` (the whole block's netlist leaving reset from unknown state in Icarus), outside CI |
| `make power` | OpenSTA power of the synthesized netlist with simulated activity, loaded and idle (outside CI) |
| `make model` | rumur models of the link retry, credit and low-power protocol (outside CI) |
| `.ci/run` | lint, elab, test, coverage, formal and mutants on one pool of cores, ending with `N passed, N failed`; a missing target or summary is a failure |

The tools are Verilator 5.052, slang 11, Yosys 0.69 with read_slang, OpenROAD flow scripts with
OpenSTA, Python 3 and rumur. The torus testbench is built at `-O2` with one Verilator thread
(`dv/torus/build.flags`), the other testbenches at `-O1`, with each test's long sequence
process at `-O0` because gcc takes too long to optimize it. One 32-node torus build serves every row of `ck_torus_tb`,
and nodes beyond the torus of a row get no clock. The router, eject and link unit benches are
built with the assertions of `dv/formal` bound in, and the assertion rows share those builds.

## Measured results

| figure | target | measured | measured by |
|---|---|---|---|
| header through the router at zero load | at most 4 cycles | 4 cycles | `router_latency` |
| command to first flit on a torus link, memory at minimum latency | at most 14 cycles | 11 cycles (1-byte command, 10 for 256 bytes; 10 before the registered switch bid) | `top_latency` |
| single router, uniform random maximum packets, lowest output | 85 % on every run | 87.8 % to 90.8 % over eight seeds, 20,000-cycle window (88.0 % to 91.1 % before the registered switch bid) | `router_throughput`, `router_throughput_2` to `_8` |
| AXI read data channel busy, injection at full load | 95 % | 100 % eager, 100 % with rendezvous | `inject_unit_throughput`, `inject_unit_rdv_throughput` |
| AXI write channel busy, both host outputs loaded | 95 % | 100 % (5,120 beats in 5,120 cycles) | `eject_unit_throughput` |
| link words other than headers and payload, both directions at full rate | none needed | 0.00 %, no replay-buffer stall | `link_unit_full_rate` |
| sideword errors of 1 to 3 bits that change kind or sequence | none | none (exhaustive) | `crc_distance` |
| command to first flit after every link and host port was in low power | none set | 73 cycles | `top_idle_resume` |
| rumur models of link retry, credits and low power | no error | no error in six runs (0.96 M to 7.1 M states); the three link runs again with the early credit rule, no error (0.96 M to 4.6 M states) | `make model` |
| link control words per 9-flit packet at light load, with and without early credits | none set | 1.98 and 1.98 | `link_light_load` |
| longest silence of an idle link with `PWR_IDLE` at zero, 6,000 cycles | under the 1,024-cycle loss-of-sync limit | 271 cycles, no retrain | `link_idle_keepalive`, `top_link_quiet` |
| demand to first flit when it arrives while the link asks for low power | none set | 4 cycles (the request is withdrawn) | `link_lp_late_demand`, `link_unit_lp_withdraw` |
| 4 x 4 x 2 torus, accepted load at full offered load, adaptive mode | 55 % of bisection capacity | 47.8 % over 190,000 cycles, no loss, duplication or deadlock (on `b054d32`, whose RTL lands); over 17,000 cycles 47.6, 47.0 and 47.0 % at seeds 12, 112 and 212 (same RTL); 48.0 % over 190,000 cycles on `c2c0ccf`, before the early credit rule | `make torus` (`torus_432_load`), `torus_432_load_short`, `torus_432_ordered_short` |
| 4 x 4 x 2 torus, accepted against offered load, adaptive mode, 17,000 cycles, seeds 12, 112 and 212 | none set | accepted 30.4 to 30.5 % with 30 % offered, 38.7 to 39.2 % with 40 %, 41.3 to 42.3 % with 45 %, 42.5 to 43.4 % with 50 %, 43.3 to 44.9 % with 55 %, 45.2 to 45.6 % with 60 % and 47.2 to 49.1 % at full load, never above the full-load figure (on the RTL of `e6c1a5d`) | `torus_432_offered_<load>_<seed>` in `dv/torus/long.list` |
| 4 x 4 x 2 torus at full offered load, host ends, mean over nodes | none set | AXI read beats in 80.1, 83.6 and 82.1 % of cycles, write beats in 80.1, 83.3 and 81.8 %, each host output holding a flit the interface does not take in 16.8 to 19.0 % of cycles (seeds 12, 112, 212, on the RTL of `e6c1a5d`) | `torus_432_offered_100_<seed>` |
| 4 x 4 x 2 torus of routers and links alone, host ports fed and drained at line rate | none set | 66.1, 67.1 and 66.4 % of bisection capacity at full offered load, 55.0 % at all three seeds with 55 % offered; no loss, duplication, reordering or illegal route (seeds 12, 112, 212, on the RTL of `e6c1a5d`) | `net_432_load_<seed>`, `net_432_offered_55_<seed>` in `dv/torus/long.list` |
| 4 x 4 x 2 torus, adversarial patterns, adaptive mode, 17,000 cycles | none set | accepted flits per cycle per node: tornado 0.677, transpose 0.659 (24 nodes send), complement 0.532, nearest neighbour 0.954, hot spot 0.220; no loss, duplication or deadlock (on `b054d32`, whose RTL lands) | `torus_432_<pattern>_load` in `dv/torus/long.list` |
| 4 x 4 x 2 torus, throughput loss with one flit error per 100,000 flits on every link | at most 5 % | -0.1 % (no loss): 47.6 % without and 47.6 % with errors (100,000-cycle windows, same seed, 88 words with injected errors, 2,318 words replayed, on `b054d32`); 2.0 % on an earlier design, within the drift between windows | `make torus` (`torus_432_load_errors`) |
| setup slack at 2,777 ps, ASAP7 slow corner, before placement | at least 0 | +352.3 ps (706,629 cells, 151,379 um2) on `b054d32`, whose RTL lands | `make synth` |
| idle power over power under load | at most 10 % | 14.1 % on `b054d32`, whose RTL lands (14.2 % on `78cd2ad`, 38.18 mW load, 5.41 mW idle) | `make power` |
| idle power of the standard cells alone over power under load | none set | 5.7 % (2.19 mW), same run | `make power` |
| idle power without the leakage of the 24 of 25 macros asleep, over load (outside OpenSTA's model) | none set | 6.1 % (2.32 mW), same run | `make power` |
| RTL line and branch coverage, every bench but the torus | 90 % each | 98.1 % of lines (2,947 of 3,005), 98.0 % of branches (1,037 of 1,058), 264 runs, on `35d69db` | `make coverage` |
| test plan cover points | every point hit | 84 of 84 | `make coverage` |
| `.ci/run` on a clean clone with an empty HOME, two cores (`taskset -c 0,1`) | within 120 minutes, aimed under 100 | 62 minutes (3,747 s), 369 passed, 0 failed, on `8edb507`, other cores loaded (see Known issues) | `.ci/run` |
| `.ci/run` on a clean clone with an empty HOME, eight cores | none set | 22 minutes (1,307 s), 369 passed, 0 failed, on `35d69db`, beside a layout and the end of a gate-level build | `.ci/run` |
| torus simulation speed, 3 x 3 x 1 and 4 x 4 x 2 | none set | about 610 and 103 cycles per second on a loaded machine | `torus_331_random`, `make torus` |

Cells and area per unit, from `make synth` of `b054d32`, whose RTL lands. The worst setup path of
the block starts in `ck_csr` and ends at an AXI output through `ck_inject` (+352.3 ps). The
slack of a unit is that of the worst setup path ending in it.

| unit | cells | area (um2) | worst slack (ps) |
|---|---|---|---|
| `ck_inject` | 159,656 | 24,008 | +490 |
| `ck_ibuf` (8) | 122,443 | 59,530 | +893 |
| `ck_eject` | 110,286 | 17,456 | +985 |
| `ck_vcalloc` | 77,978 | 8,264 | +525 |
| `ck_link` (6) | 74,326 | 21,133 | +1,536 |
| `ck_obuf` (8) | 62,283 | 8,919 | +672 |
| `ck_csr` | 49,726 | 6,535 | +1,079 |
| `ck_swalloc` | 29,401 | 3,184 | +510 |
| `ck_xbar` | 13,389 | 1,507 | +1,222 (path through it) |
| `ck_router` wiring and clock gates | 4,119 | 505 | +377 |
| `ck_pwr` | 1,496 | 201 | +1,683 |
| `ck_icn` wiring, reset synchronizer | 1,526 | 137 | +352 |
| total | 706,629 | 151,379 | +352 |

Units laid out by `make pnr UNIT=name` (ASAP7, corners WC and BC, 2,777 ps), at full size or,
past 40,000 cells, through the reduced-size tops of `syn/pnr_reduced.sv`. Inputs that come from
other units and the PHY inputs are timed from the clock pin of one of the unit's own flops (see
Layout in the implementation and test flow notes, which also give each run's command, design and run time).

| unit | cells | area (um2) | utilisation | setup WC / BC (ps) | hold WC / BC (ps) | result |
|---|---|---|---|---|---|---|
| `ck_pwr` | 1,769 | 219 | 44 % | +459 / +922 | +7.5 / +2.6 | routed, no DRC violation, report passes (`c5dd21a`, whose `ck_pwr` lands) |
| `ck_obuf` | 9,905 | 1,315 | 46 % | +386 / +1,082 | +11 / +2.9 | routed, no DRC violation, report passes (earlier design) |
| `ck_xbar` | 16,272 | 1,736 | 14 % | +447 / +873 | +183 / +112 | routed, no DRC violation, report passes (`CORE_UTIL=12`, for its 4,258 pins) |
| `ck_link` | 17,500 | 3,983 | 28 % | +831 / +1,069 | +44.0 / +9.3 | routed, no DRC violation, report passes (`04f4d6a`, whose `ck_link` lands, `CORE_UTIL=25 PLACE_DENS=0.45 HOLD_MARGIN_GRT=25`) |
| `ck_ibuf` | 20,884 | 7,975 | 37 % | +68 / +699 | +40 / +3.9 | routed, no DRC violation, report passes (`e4ae9ea`, an earlier `ck_ibuf` whose macros took the unit's gated clock, `CORE_UTIL=35 HOLD_MARGIN_GRT=25`, 4,344 hold buffers) |
| `ck_swalloc` | 28,677 after synthesis | | | -21.4 / +675.4 | +17.2 / +2.5 | routed, fails setup at WC (`b054d32`, whose RTL lands; second attempt, listed in Known issues) |
| `ck_vcalloc_reduced` (input port 0 of 8) | 10,615 | 1,110 | 42 % | +702 / +1,038 | +17 / +2.4 | routed, no DRC violation, report passes |
| `ck_csr_reduced` (4 + 4 connections) | 33,516 | 4,208 | 45 % | +625 / +1,007 | +27 / +5.0 | global route without overflow; detailed route stopped with 5,599 violations left (two attempts, listed in Known issues) |
| `ck_eject_reduced` (4 receive connections, 64 tracker entries) | 43,960 | 7,142 | 44 % | +622 / +990 | +40.8 / -10.5 | routed, no DRC violation, fails hold at BC (`b054d32`, first attempt) |
| `ck_inject_reduced` | 37,645 after synthesis | | | | | not run |

`make gate-test` runs the two-node top-level test `single` (8 KB each way) once per unit, with
the unit's synthesized netlist in place of its RTL in both nodes, the platform's combinational
cell models, the project's SRAM models and the project's models of the sequential cells the
netlists use (see Known issues). Every netlist was made afresh from the RTL of `b054d32`, which
lands, and every run that passed ended with TEST PASSED after 1,958 cycles. The units were run
one target at a time (`make gate-test-<unit>`), on a machine that other jobs loaded.

| unit | cells | macros | instances per node on the netlist | build | run | result |
|---|---|---|---|---|---|---|
| `ck_pwr` | 1,496 | 0 | 1 of 1 | 797 s | 8 s | pass |
| `ck_obuf` | 8,228 | 0 | 6 of 8 (the link outputs) | 551 s | 3 s | pass |
| `ck_xbar` | 13,389 | 0 | 1 of 1 | 999 s | 6 s | pass |
| `ck_swalloc` | 28,677 | 0 | 1 of 1 | 1,474 s | 13 s | pass |
| `ck_ibuf` | 15,374 | 2 | 1 of 8 (input X+) | 1,304 s | 13 s | pass |
| `ck_link` | 12,407 | 1 | 6 of 6 | 1,329 s | 24 s | pass (a first build was stopped at its 2,400 s limit) |
| `ck_csr` | 50,643 | 0 | 1 of 1 | 1,819 s | 15 s | pass |
| `ck_vcalloc` | 79,371 | 0 | 1 of 1 | 540 s | 5 s | pass |
| `ck_eject` | 111,073 | 1 | 1 of 1 | 803 s | 4 s | pass |
| `ck_inject` | 160,695 | 2 | 1 of 1 | | | not run: its netlist was made, but its build did not fit in the memory and time left |

The top bench leaves out its probes of the power manager's and the register block's clock gates
when the `ck_pwr` or `ck_csr` netlist replaces the RTL, because the netlists have no such nets,
and only `single` runs there.

`make gate-reset` on the netlist of the whole block from `make synth` of `b054d32` (706,629
cells, 25 macro models) in Icarus: every control output of `ck_icn` is known from the first cycle
of reset through the 71 cycles checked.

## Formal proofs

`make formal` runs the SymbiYosys proofs of `dv/formal`. Each harness drives one unit, or a pair
of units, from free inputs under the specification's rules, and checks immediate assertions on
shadow state. A bounded proof finds no violation up to its depth, and k-induction holds at every
depth. Each proof has a cover task that shows the checked behaviour is reached. The concurrent
forms of these properties (`dv/formal/*_sva.svh`) are bound into the link, router and eject unit
testbenches and run there in Verilator.

| proof | property | engine | depth | result |
|---|---|---|---|---|
| `ck_link.bmc` | transmitter and receiver over a channel that drops words and flips sideword bits, with lost ACKs and NAKs: every sequenced word delivered once and in order, credits never handed out twice or before they are freed, a NAK answered by an accepted replay within 7 cycles on a clean channel | smtbmc bitwuzla | bounded, 17 | pass |
| `ck_eject.bmc` | at the ports of `ck_eject`, with `MSG_TIMEOUT` of 0 to 3 cycles changing at any time: receive completions and ACKs leave in sequence per connection, a tracker entry is freed only while allocated (at its release or when a timed-out or closed entry's writes are back) and allocated only while free | smtbmc bitwuzla | bounded, 14 | pass |
| `ck_ibuf.slots` | every slot in exactly one of the free map, the read stage or a VC list, credit count equal to occupancy plus packets in flight, reservations held, escape VC at most 2 | smtbmc yices | bounded, 8 | pass |
| `ck_ibuf.flits` | each packet's flits leave together, in order and once | smtbmc yices | bounded, 9 | pass |
| `ck_swalloc.prove` | at most one grant per output, grants only to a free or freeing input and output, every grant has taken its credit | smtbmc yices | k-induction, 4 | pass |
| `ck_vcalloc.bmc` | escape entry only when the downstream escape VC is empty, continuing on escape needs a credit, class kept, escape packets stay on escape | smtbmc bitwuzla | bounded, 12 | pass |
| `ck_swalloc_bound.prove` | two inputs with two VCs asking for two outputs, packets of one or two flits, heads old after 3 cycles: every waiting head is granted within 31 cycles of starting to wait or of last losing its credit | abc pdr | unbounded | pass |
| `ck_escape_ring.prove` | two-node ring of two credit units: the ring never holds more than its capacity less one packet, and credit counts match the packets downstream | smtbmc bitwuzla | k-induction, 8 | pass |
| `esc_enter` | planted fault M06 is equivalent (`ck_route` with `ck_vcalloc`, its only reader) | abc pdr | unbounded | pass |
| `nak_reset` | planted fault M21 is equivalent (`ck_link_rx`) | smtbmc | k-induction | pass |

The link proof holds the CRC data term at zero and leaves 64 data bits free, and keeps the link
up (no training, low power or partner reset). The eject proof has 4 tracker entries, 2 receive
connections and one-flit eager messages on H0. The input buffer proofs use 13 slots and check
order on one symbolic VC. The switch allocator proof has four requesting inputs with two VCs each.

The starvation bound proof drives `ck_swalloc` with heads that keep their output until granted,
outputs that are always enabled and tails read without gaps, and models the VC allocator's rule
that a head becomes old after a threshold (3 here, 511 in the design). The specification's
derivation of the bound gives 31 cycles at this size and 2,221 at full size. A cover task reaches
a wait of 13 cycles, and a bound of 14 was also proved by hand with the same engine on the
design before the registered switch bid (not rerun), so the derivation is conservative. With
the registered bid the proof of 31 cycles took 37 minutes. The full-size bound is checked in simulation only, by
`a_sva_starvation_bound` in the router benches (`sva_router_throughput`, `sva_router_latency`).

## Known issues

- Early credits (a freed credit leaves in a CARRIER at the transmitter's first free cycle, and
  the receiver's credit register was taken off the return path) move `torus_432_load_short` by
  about one point and not at every seed: 47.2, 49.1 and 48.3 % of bisection capacity at seeds 12,
  112 and 212, against 48.0, 46.6 and 47.1 % on `c2c0ccf` without them. The gain is within the
  spread between seeds, and the 55 % target stays missed. The register on `in_free_valid` inside
  `ck_ibuf` is not needed by the clock but stays, because the router's port timing specifies it.
- Idle power is 14.1 % of loaded power against the 10 % target (`make power` on `b054d32`, whose
  RTL lands). The figures below are from the run on `78cd2ad`, the RTL before the registered
  switch bid of `ck_swalloc`, which gave 14.2 % (38.18 mW at load, 5.41 mW idle).
  99.9 % of flops are gated at idle and 89,714 of 89,720 registers carry simulated activity. Idle power is nearly all leakage. The 25
  fake SRAM macros leak 3.22 mW whatever their state, 8.4 % of load power on their own, so the
  target cannot be met in OpenSTA's model with this number of macros. The standard cells alone
  take 2.19 mW at idle (5.7 % of load), and without the leakage of the 24 macros asleep over
  the whole idle window idle is 2.32 mW (6.1 %). The largest idle contributors are the 16 input
  buffer macros (2.06 mW), the 6 replay macros (0.77 mW), the 2 staging macros of `ck_inject`
  (0.26 mW), the logic of the send side's credit counters (0.25 mW, of which 0.004 mW is
  leakage, so OpenSTA finds it switching at idle; why was not traced) and the input buffers'
  logic (0.24 mW, mostly leakage). The same run on `e6c1a5d` gave the same figures to within
  0.01 mW.
  - The load figure rose from 27.58 mW on `a5e1f08` to 38.18 mW because `syn/power.tcl` now
    gives the whole clock network zero slew. Before, OpenSTA capped each clock pin's toggle rate
    at one per slew, and an unbuffered clock gate output with a slew of several ns counted its
    flops at a third of the clock rate or less. The sequential group at load is 16.92 mW, of
    which `ck_inject` takes 6.76 mW and the link units 2.37 mW. The ratio fell from 23.5 % to
    14.2 % mostly for that reason, so the two figures should not be read as a design change.
  - The output units' clocks now read as gated at idle (100 % of their flops), where the run of
    `a5e1f08` found them running at 23.8 %. Each clock gate output takes the rate of the
    simulated gated clock, because OpenSTA's rate from the enable treats the enable's terms as
    independent. At idle it differs from the simulation on three gates (the two host output
    units' and the power event counter's), where OpenSTA would open the gate that the
    simulation keeps closed. Two open host output gates of eight output units are likely the
    23.8 % of the earlier run. The 25 macro clock gates have no simulated gated clock of their
    own and keep OpenSTA's rate, which only drives macro clock pins.
  - Six flops of `ck_inject_msg` without names in the netlist keep OpenSTA's default activity
    (0.00 mW at idle). `entry_mark` is mapped by Yosys into two wide words, and the script maps
    their bits back to entries on the assumption that consecutive entries share a word with
    the lowest in the low bits. `u_eject.u_msg.u_release.r1_kind_q` is annotated since its FSM
    encoding is kept.
  - The router event register of `ck_csr` (24 flops) still runs on the free clock, because the
    router's events arrive too late in the cycle to form a gate enable.
- The 4 x 4 x 2 torus accepts 47.8 % of bisection capacity at full offered load against the target
  of 55 % (`make torus`, `torus_432_load`, 190,000 cycles, on `b054d32`, whose RTL lands). The
  best figure measured on any design that landed is 48.0 % (`c2c0ccf`). After four attempts
  the target is missed, and the limits found are the host ends, the split of each input
  buffer's 21 packet credits between ten VCs, and the buffer's size (see "Fourth attempt"
  below). One AXI read and one write beat per cycle
  per node cap this message mix at 58.9 %, and the nodes read in only 81.3 % of cycles. The
  routers and links alone carry well over 55 %, so the points are lost at the host ends (see
  "Network against host ends" below). The
  stall probes (`+breakdown`, set in `torus_432_load_short` and `make torus`) split the cycles
  in which a head packet waits at a router input as below, in % of cycles and as the mean over
  the 32 nodes of that run. An input that is sending is joined to an output and reads a flit,
  so those cycles cost nothing.

  | input | head waiting | granted | sending | joined, no read | no output VC | lost allocation | output joined elsewhere | output held elsewhere | hold rule | clock off | other |
  |---|---|---|---|---|---|---|---|---|---|---|---|
  | X+ | 80.2 | 5.9 | 34.3 | 5.3 | 11.5 | 0.8 | 19.2 | 0.5 | 0.4 | 0.0 | 2.3 |
  | X- | 80.9 | 5.8 | 34.2 | 5.3 | 12.1 | 0.8 | 19.2 | 0.5 | 0.4 | 0.0 | 2.4 |
  | Y+ | 77.6 | 5.9 | 33.5 | 6.3 | 8.1 | 0.8 | 20.0 | 0.6 | 0.4 | 0.0 | 2.1 |
  | Y- | 77.4 | 5.9 | 33.5 | 6.2 | 8.0 | 0.8 | 20.0 | 0.6 | 0.4 | 0.0 | 2.1 |
  | Z+ | 35.3 | 3.0 | 9.3 | 2.5 | 4.3 | 0.6 | 14.3 | 0.7 | 0.0 | 0.0 | 0.6 |
  | Z- | 35.2 | 2.9 | 9.2 | 2.6 | 4.1 | 0.6 | 14.5 | 0.7 | 0.1 | 0.0 | 0.6 |
  | H0 | 55.6 | 5.7 | 19.6 | 0.0 | 18.7 | 0.5 | 8.5 | 0.3 | 0.1 | 0.0 | 2.1 |
  | H1 | 58.2 | 5.7 | 20.4 | 0.0 | 20.3 | 0.5 | 8.5 | 0.3 | 0.1 | 0.0 | 2.3 |

  - Network against host ends. These figures were measured on the RTL of `e6c1a5d` at seeds 12,
    112 and 212, with every torus run below 130 MB (`/usr/bin/time -v`).
    - The routers and links alone (`ck_net_tb`, one `ck_router`, six `ck_link` and `ck_pwr` per
      node) carry 66.1, 67.1 and 66.4 % of bisection capacity (`net_432_load_<seed>`). Their host
      inputs are fed with maximum packets by the interface's rules, 26 % ordered on D0 at the
      pair's host port and the rest adaptive DATA on A0 and A1 in turn, both inputs always
      offered a packet, to uniform random destinations. Their host outputs are taken at line
      rate. With 55 % offered they accept 55.0 % at every seed (`net_432_offered_55_<seed>`).
      No packet was lost, duplicated or reordered, and every header left each router on an
      output and VC that the reference model allows. Adaptive hops dropped to escape 9 to 10 %.
    - The full node accepts, against the offered load (offered load counts payload packets
      only, so RTS, CTS and ACK packets come on top), in % of bisection capacity:

      | offered | seed 12 | seed 112 | seed 212 |
      |---|---|---|---|
      | 30 % | 30.5 % | 30.4 % | 30.4 % |
      | 40 % | 38.7 % | 39.2 % | 39.2 % |
      | 45 % | 42.3 % | 41.7 % | 41.3 % |
      | 50 % | 43.4 % | 43.4 % | 42.5 % |
      | 55 % | 43.3 % | 44.3 % | 44.9 % |
      | 60 % | 45.2 % | 45.6 % | 45.5 % |
      | full (100 %) | 47.2 % | 49.1 % | 48.3 % |

      The RTS, CTS and ACK packets add about 1.5 % to what is offered, so the node carries
      the whole offer at 30 % and falls behind it from 40 % on. Between 45 and 55 % offered it
      accepts 41 to 45 %, less than the 47 to 49 % at full load, so accepted never peaks above
      the full-load figure and nothing degrades past saturation. The node carries more only
      with a deep backlog. With 45 to 55 % offered its command port is empty in 97 to 99 % of
      cycles and it holds 12 to 27 messages per node without a send completion, at full load 76
      with the port stalled in 99 % of cycles. With 60 % offered, more than one AXI read channel
      injects (58.1 %), it accepts 45.2 to 45.6 %.
    - At full load (`torus_432_offered_100_<seed>`, `+breakdown`), the mean node has an AXI read
      beat in 80.1, 83.6 and 82.1 % of cycles and a write beat in 80.1, 83.3 and 81.8 %,
      against about 93 % that 55 % needs. Each host output of the router holds a flit that
      `ck_eject` does not take in 16.8 to 19.0 % of cycles. A link input waits on an output
      joined elsewhere in 16.5 to 18.1 % of cycles, of which 11.7 to 13.2 points are for H0 or
      H1 and 4.8 to 4.9 for another link, so ejection backs up into the network. The host inputs
      wait on a joined output in 7.8 to 8.3 % of cycles, nearly all for X and Y links.
    - So the 7 points are lost at the host ends, not in the routers. The network bench takes
      both host outputs at line rate, up to two flits per cycle, where the interface writes
      through one AXI channel, so it does not tell how much of the ejection loss that single
      channel costs by itself and how much its implementation. The bench runs outside CI in
      `make torus`, because its own build took 16 minutes on a loaded machine.
    - A payload buffer per host output at ejection was measured and not landed. Each output
      had its own buffer of 16 flits, with an order queue that kept payload in header order on
      the write channel (about 8,300 flops). `torus_432_offered_100_<seed>` gave 48.1, 48.4
      and 47.8 % at seeds 12, 112 and 212, against 47.2, 45.7 and 48.3 % on `04f4d6a`, and 47.3,
      48.4 and 46.5 % with 8 flits per output. Host outputs holding a flit not taken fell from
      15.5 to 18.3 % of cycles to 9.4 to 10.9 %, AXI write and read beats stayed at 78 to 83 %,
      and link inputs still waited on a host output joined elsewhere in 10.0 to 11.4 % of
      cycles (11.6 to 12.8 % without). The gain is within the spread between seeds. Reads sat at
      their outstanding limit in under 1.5 % of cycles, and memory answers in 4 cycles.
    - The send side's queue head waits for a router host-input credit in 20 to 25 % of cycles,
      and because packets leave in cut order through one queue and one staging ring, it holds
      up every packet behind it, also those for the other host port or another VC. The network
      bench sends any queued packet that has a credit, and its ordered packets go to random
      destinations, where an eager message here sends up to 16 packets in a row to one
      destination on D0. A send side on which a packet without a credit does not block the
      others is the next step to measure (a similar change gave 46.9 % before the network bench
      existed).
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
    arrives in about 20 % of cycles of `torus_432_load_short` (mean over the nodes): the send
    side's queue of 8 packets is full in 15.4 % of cycles, 14.8 % with its head packet waiting
    for a host input credit, the staging buffer is full in 1.5 %, an RTS is being cut in 1.4 %
    and read data is on its way in 1.2 %. A full window, message table or tracker and a wait for
    CTS take no measurable share. Because that queue is shared by both host ports, a host input
    short of credits also holds up packets for the other port (about 11 % of cycles on each).
  - A first attempt landed two rules, by which the other VCs of an input may bid while the output
    it holds waits for a late flit, and an adaptive packet prefers the productive port whose link
    has fewer packets outstanding. They moved `make torus` from 47.2 % to 47.3 %. The switch
    allocator's timing change (old heads chosen a cycle ahead, parallel arbiters) and the
    network interface fixes that land with this design give 48.0 %.
  - The second attempt at this target measured the changes below on `torus_432_load_short` (seed
    12, and seed 15 where the result was close) and landed none of them. On the design they
    started from, the row gave 47.2 % on seed 12 and 46.4 % on seed 15, so the spread between
    seeds is as large as any change measured.

    | change | seed 12 | seed 15 | what moved |
    |---|---|---|---|
    | adaptive bid prefers a free output, then downstream room | 47.5 % | 45.3 % | output joined elsewhere 16.7 to 15.7 % of link-input cycles |
    | a second packet bids while its head has no output VC | 47.4 % | 47.3 % | breaks the starvation bound proof (`ck_swalloc_bound.prove` fails at step 49) |
    | both of the above | 48.0 % | 45.8 % | ordered row 31.4 to 32.6 % |
    | adaptive VCs leave two pool slots to the other VCs | 46.4 % | | dateline waits fall by a third, adaptive waits treble, escape drops 4.0 to 8.6 % |
    | at most four pool slots per VC | 42.2 % | | injection 0.914 to 0.817 flits per cycle |
    | send side: one packet queue per host port and one for DATA, a staging block per packet | 46.9 % | | heads without an output VC at the router's host inputs 19 to 31 % of cycles; ordered row 32.7 % |

    The interface change removed the blocking between host ports but moved the wait into the
    router's host inputs, which then wait on dateline and adaptive credits downstream. We took
    this to place the loss in the network, which the network bench above has since contradicted. Each input buffer is credited in 21 slots of one maximum
    packet each, whatever the packet's length, with one slot reserved per VC and two per escape
    VC, so 8 VCs share a pool of 9 slots. A pool counted in flits is not a candidate, because
    the requirements give the output units per-VC packet credits. The lower
    injection of the z = 1 layer is not built into the rules, because it reverses under small
    rule changes. Ordered traffic never uses the second dateline VC on a Z ring of two.
  - The third attempt starts from two what-if runs of `torus_432_load_short` that change no
    design: the PHY at 1 cycle each way instead of 20 (`+latency=1`, a short credit loop), and
    input buffers of twice the size with the same reservations (42 packet slots, 384 flits, on a
    copy). A per-link-input report of where the packet credits are (on the wire, held in the
    input buffer, on their way back, idle upstream) and how long a freed credit waits for its
    next use was written for `+breakdown` and taken out again, because its first run in
    `torus_432_load_short` used 24 GB and was stopped by the kernel. It most likely counted from
    the probes' values before reset. The double-size buffer was not built. The short credit loop
    was run on seed 12 only (seeds 15 and 16 did not finish), on `c2c0ccf`:

    | PHY each way | window after warm-up | accepted | escape entries |
    |---|---|---|---|
    | 20 cycles | 17,000 after 3,000 (the row as it stands) | 48.0 % | |
    | 1 cycle | 17,000 after 3,000 | 49.6 % | 6,702 |
    | 20 cycles | 3,000 after 2,000 | 45.4 % | 3,006 |
    | 1 cycle | 3,000 after 2,000 | 45.4 % | 3,858 |

    A credit loop shorter by 38 cycles gives at most 1.6 points, about the spread between
    seeds, and the target is 7 points away, so the first candidate is allocation, not the
    credit loop. One seed is weak evidence, and the other seeds and the double-size buffer
    still have to confirm it. The network bench above has since shown that the routers and links
    alone carry more than the target, which points away from both.
  - Fourth attempt. Every mechanism of the plan was built and measured on `torus_432_load_short`
    at seeds 12, 112 and 212 against `b054d32` at the same seeds (47.6, 47.0 and 47.0 %, mean
    47.2 %), with its router, allocator, input buffer, top and proof checks passing. None moved
    the mean by more than the spread between seeds, so no RTL of these lands. The baseline at
    seeds 112 and 212 is 2.1 and 1.3 points below its figures on `e6c1a5d`. The registered
    switch bid is the main router change since, and its own effect on the torus was not
    measured.

    | change | seed 12 | seed 112 | seed 212 | mean | what moved |
    |---|---|---|---|---|---|
    | VC choice by next hop: of two adaptive VCs with a credit, the one whose last packet takes the same turn at the next router | 47.7 % | 47.3 % | 47.4 % | 47.5 % | adaptive credit waits at link inputs 0.226 to 0.169 per cycle, escape entries 10,241 to 8,579 |
    | deeper adaptive bids: the second packet of A0 or A1 bids whenever its head cannot | 49.0 % | 45.9 % | 46.3 % | 47.1 % | link inputs without an output VC 9.5 to 11.5 % of cycles |
    | both of the above | 48.4 % | 47.5 % | 47.0 % | 47.6 % | over six seeds (12 to 512) 47.0 % against 46.9 % |
    | send side in which a packet without a host-input credit lets later ones pass (8 cut packets, oldest that can go leaves, cut order kept per host port for ordered packets and per transfer for DATA) | 47.8 % | 47.6 % | 46.8 % | 47.4 % | AXI read beats 80.3 to 80.7 %; the packets let through wait in the router's host inputs for dateline credits instead |
    | the same with at most 4 of the 8 packets per host port | 46.5 % | 45.8 % | 45.7 % | 46.0 % | AXI read beats 77.9 % |

    The deeper bid passes `ck_swalloc_bound.prove` with one ordered and one adaptive VC per input
    (abc pdr, 34 to 41 minutes), so the failure at step 54 of the earlier version was in that
    version's extra rule. The harness ages heads after 3 cycles, so the proof sees the wider
    bids only briefly. Two what-if runs that change no landed design, at the same seeds:

    | what-if | seed 12 | seed 112 | seed 212 | mean |
    |---|---|---|---|---|
    | PHY at 1 cycle each way instead of 20 (`+latency=1`) | 48.1 % | 48.1 % | 46.8 % | 47.7 % |
    | input buffers of 42 packet slots and 384 flits, same reservations | 50.1 % | 50.0 % | 49.8 % | 50.0 % |

    Only the larger buffer moves the figure (+2.8 points), and it still leaves 5 points to the
    target. It needs a bank of 512 rows in `ck_ibuf`, a per-VC bound of 31 packets in the link
    (whose 4-bit cumulative credit counters and proofs assume 10), and twice the input buffer
    macros. With it the AXI read beats rise from 80 to 87 % of cycles and the host outputs hold
    a flit not taken in 21 % of cycles instead of 17 %, so ejection becomes the next wait.
  - Where the packet credits of a link input are (`+breakdown`, mean over nodes and over the
    window of `torus_432_load_short`, seed 12, `b054d32`), out of 21 per input:

    | input | on the wire | in the buffer | of which head without an output VC | of which head waiting on a joined or held output | on the way back | idle upstream | cycles from free to return | from free to next use |
    |---|---|---|---|---|---|---|---|---|
    | X+ | 1.73 | 5.17 | 2.97 | 1.57 | 1.59 | 12.51 | 26.9 | 239 |
    | Y+ | 1.74 | 5.14 | 2.46 | 2.02 | 1.59 | 12.53 | 26.9 | 239 |
    | Z+ | 0.84 | 1.46 | 0.52 | 0.67 | 0.76 | 17.94 | 25.9 | 636 |

    The other inputs and seeds are within a few tenths. More than half of each link input's
    credits sit unused at its sender, while about three packets in the same buffer wait for a
    credit of the VC they need at the next hop, so the loss is in how the credits are split
    between VCs and in demand, not in credits in flight. With the 1-cycle PHY
    the wire and return shares fall to a third and the figure stays within the spread.
- `torus_432_errors_short` cannot show the loss under errors. At one error in 100,000 words its
  error window sees 6 to 10 errors, each costing one replay on one link, which is far less than
  the change between two windows without errors. With windows of 6,000 and 8,000 cycles after
  2,000 cycles of warm-up the row reports a gain (8.5 % on this design), because the first
  window still falls in the warm-up. Windows of 8,000 cycles after 4,000 give a gain of 0.6 %, and windows of 14,000
  after 5,000 give a loss of 1.6 %, where the same run with no error injected gives a loss of
  1.4 %. That run takes 50,000 cycles, about 10 minutes at 82 cycles per second, so the row keeps
  its windows and checks only that errors are replayed without loss, duplication or reordering.
  In `make torus` on this design the window with errors (85 words with injected errors, 2,322
  words replayed) accepted 47.2 % against 48.1 % in the window before it without errors, a loss
  of 2.0 %. On the design before it the same run gave a gain of 1.0 %, so the drift between
  windows is of the same size as the cost of the errors.
- Under a hot spot (`torus_432_hotspot_load`, a quarter of the messages to one node) every
  sender's command port is stalled in 99.8 % of cycles, because a command waits at the head of
  its queue until its connection's window has room, so traffic to the other nodes slows as well
  (0.216 flits per cycle per node accepted).
- The torus testbench numbers messages at acceptance, the specification at issue. The two agree
  because no torus test resets a connection with commands still queued.
- Because VC requests are formed from the previous cycle's credits, a bid for an output waits one
  more cycle after a packet is taken there, and a returned credit can be used two cycles later.
- Demand that arrives after a side has committed to low power still costs up to about 630 cycles,
  set by the PHY's 256-cycle entry limit.
- Planted test faults (`dv/mutants/mutants.tsv`, deliberate test bugs applied to copies): every row
  is killed except M21, which is proved equivalent, so no row is waived. M06 (a constant in
  `ck_route`) is killed by `ibuf_unit_seed1`, whose bench checks the escape entry bit of every
  bid, and has no effect at the ports of a router: that is proved with `ck_vcalloc`, its only
  reader, for every bid and arriving header (`dv/mutants/esc_enter.sby`), and that `ck_ibuf`
  stores routes unchanged is read from the RTL, not proved. M21 (a reset value in the link receiver) is proved equivalent by k-induction on the
  receiver (`make formal`, run by `.ci/run`); the step from the receiver to `ck_link` is argued from
  its readers, not proved. M27 is killed only through the design's own assertion in the eject unit
  bench that a connection reset is applied only on request, because no difference reaches the
  ports of `ck_icn`.
- A CTS or NACK still waits one cycle in the header stage when an ACK enters the response queue in
  the same cycle.
- Send message timeouts are detected up to 66 cycles late (receive timeouts are found in the cycle
  they fall due). A DATA block delivered twice to one tracker entry is not detected, because the
  entry keeps a count of blocks, not a map of up to 4,096 of them, and the network delivers every
  packet once.
- Formal gaps. The starvation bound is proved only at a small size, with heads on fixed outputs,
  outputs always enabled and tails read without gaps (see Formal proofs). At full size it rests on
  the specification's derivation and on the router benches' assertion. A variant with tails read
  late did not finish in 40 minutes, and the VC allocator's age rule is modelled in that harness,
  not proved against `ck_vcalloc`. The input buffer proofs are bounded at 8 and 9 steps, because the ninth step
  of the slot proof did not finish in several minutes. Link recovery after an ACK timeout, a
  repeated NAK or a keepalive is not covered, because those timers run 128 to 256 cycles.
- `make pnr` does not pass for every unit, so release 1.0 is not named. Two units miss after
  two attempts each, one misses at its first and one was never laid out:
  - `ck_swalloc` routes on `b054d32`, whose RTL lands, but fails setup at the slow corner by
    21.4 ps (setup -21.4 ps WC and +675.4 ps BC, hold +17.2 ps WC and +2.5 ps BC,
    `make pnr UNIT=ck_swalloc NUM_CORES=2`). The design before it failed by 143 ps on its paths
    from a `req` input to a `grant` or `take` output, because a request passed an arbiter at the
    input and one at the output in the same cycle. Each input's bid is now picked a cycle ahead
    and registered, which gained 122 ps. The margin left is thin because the unit run gives
    700 ps to the logic on each side of these paths and launches `req` from a flop clock 232 ps
    after the edge. An earlier fix that registered only each input's VC gained 31 ps and did not
    land.
  - `ck_csr_reduced` did not end detailed routing in either attempt (on `0cd5ef3` at the default
    settings, and on `04f4d6a` at `CORE_UTIL=30 PLACE_DENS=0.40`), both stopped with several
    thousand violations left after its first iteration. Its best figures are those of global
    routing: setup +497.2 ps and hold +5.1 ps at WC, no overflow.
  - `ck_inject_reduced` (37,645 cells after synthesis) was never laid out, because each layout
    of this size needs a machine of its own for three to four hours.
  - `ck_eject_reduced`, at its first attempt on `b054d32`, routes with no DRC violation and
    meets setup (+622.4 ps WC, +990.4 ps BC) but fails hold at the fast corner by 10.5 ps
    (+40.8 ps WC), from `h0_hdr_q[125]` to the write-data pin of the tracker macro, whose hold
    time is 50 ps. Its next run is the one with `HOLD_MARGIN_GRT=25` that made `ck_ibuf` and
    `ck_link` pass.
  `ck_ibuf` passes with hold repaired to a 25 ps margin after global routing
  (`HOLD_MARGIN_GRT=25`) and keeps 3.9 ps at the fast corner, on the write-data pins of its
  macros, which the library gives a 50 ps hold time. 4,344 of its 20,884 cells are hold
  buffers, 1,108 endpoints of them flops that hold their value through a multiplexer, because
  the library has no flop with an enable. `ck_link` passes the same way (`HOLD_MARGIN_GRT=25`),
  with the macro pins the worst hold endpoints at BC (+9.3 ps on `wd_in`). The reduced
  `ck_vcalloc` keeps one input port's logic of eight against the full output state, so the
  fanout on its inputs is lower than in the unit. `ck_pwr`, `ck_obuf` and `ck_xbar` were laid
  out on earlier commits, and their RTL, with every module and package part they use, is the
  same on `b054d32` (the `ck_obuf` run chose its reference flop by an older constraint rule).
  `ck_ibuf` was laid out on `e4ae9ea`, before each SRAM macro took its clock through one gate
  from the free clock, and its RTL has changed since, so its layout is not that of the design
  that lands.
- Each reduced top is linted, elaborated and simulated at its size: `inject_unit_reduced_random`,
  `eject_unit_reduced_nack` and `csr_reduced_first_cycle` run the unit benches at the tops'
  configurations, and `ck_vcalloc_reduced`, whose unit keeps the full configuration, is not
  simulated as a top (its tie-off of ports 1 to 7 is not exercised). At the reduced sizes
  Verilator finds 17 truncated connection indexes in `ck_inject` and 68 in `ck_eject` (6-bit
  connection and 8-bit tracker indexes into tables of 4 and 64 entries), which are waived for
  those tops only (`syn/pnr_reduced.vlt`). The index widths follow the full configuration, not
  the table sizes.
- `make gate-test` covers each unit netlist in its own run, not the whole block at once, which
  is too slow in both simulators. The flow synthesizes `ck_obuf` and `ck_ibuf` for port X+ only,
  so the two host outputs and the inputs other than X+ keep their RTL in that test. The
  library's sequential cells are replaced by the project's models of `DFFHQx4`, `DFFASRHQNx1`,
  `ICGx1` and `ICGx4` (`dv/gate/asap7_seq_cells.v`), because Verilator 5.052 builds the library's flop
  primitives as blocking updates, so an RTL flop on the same edge could take a netlist flop's new
  value. `make gate-reset` uses the library's own models in Icarus.
- The cover points, the torus stall probes and `top_power_gates` read internal signal and instance
  names, so a renamed signal breaks those testbench builds. The torus benches are not built with
  coverage.
- In simulation the reset synchronizer holds its output high until its input is first seen low,
  so that every flop of the block sees the asserting edge. Verilator fires no asynchronous reset
  for a reset that is low from time zero, so where the synchronizer's last stage started at zero a
  flop on a closed clock gate kept its random initial value. The register block and the power
  manager no longer open their clock gates during reset for that reason. A testbench must hold
  `rst_n` low over at least one clock edge. `csr_first_cycle` reads every register in the first
  cycle after a reset, and `top_first_cycle_regs` does so at the top level on six initial states
  (the rows `_s71` to `_s75` with it).
- The benches are verilated with `--unroll-count 4` and built at `-O1`, with each test's long
  sequence process at `-O0`. Verilator 5.052 keeps only the last turn's write of a loop that is
  not unrolled, in an initial block or in a task or always block that waits, when the loop
  assigns parts of one packed variable with `<=`. With these options that fault broke
  `csr_first_cycle` and `pwr_unit_random`, whose stimulus tasks now build each value in a local
  variable and assign it whole. We found no other such loop in the benches, by reading their
  syntax trees and by searching the generated C++ for a delayed write inside a loop, but no
  check in CI looks for one, so a new bench loop of that form would drive wrong stimulus.
- `.ci/run` runs on two cores in 62 minutes (3,747 s, 369 passed, 0 failed, on a clean clone of
  `8edb507` with an empty HOME under `taskset -c 0,1`, while layout, gate-level and torus runs
  held the other six cores). The work was builds 3,842 s, tests 1,399 s, lint, elab and proofs
  1,534 s and planted faults 705 s of held cores, and coverage 3 s. The same run on `52d7097`,
  with the same options but without the three reduced-size rows, took 40 minutes (2,415 s)
  while the other cores were loaded more heavily, so the time on a shared machine varies by a
  half. `8edb507` differs from the design that lands only in the torus bench's credit table
  and the gate-level test's file lists. Before these options a run on `e17ea2c` took 131
  minutes.
- Before the build options above, the work of `.ci/run` was cut as below on `e6c1a5d`.
  Each change was measured on the item it targets, in CPU seconds, because the shared machine
  ran several other jobs and its wall-clock times were three to four times the CPU times.

  | change | before | after | measured by |
  |---|---|---|---|
  | the 9-node torus rows run on the 32-node build, whose nodes beyond the torus of a row get no clock | 983 s for the 9-node build | no build, and the 9-node rows take about 40 % more CPU time (140 s against 101 s for three rows) | `torus_331_random`, `torus_421_tornado_load` and `torus_resets` on both builds, same output |
  | loops of more than four turns stay loops in the torus bench's own model (since then in every bench) | 68 MB of C++ in that model, its largest file over 1,240 CPU s at `-O2` (stopped unfinished) | 44 MB, its largest file 782 CPU s, the whole build 1,705 CPU s with the node block from ccache | the compile of the model with and without the flag |
  | the router, eject and link benches carry the assertions of `dv/formal`, and the assertion rows share their builds | 450, 94 and 87 s for the three assertion builds | no builds; the 31 router and assertion rows took 982 CPU s with the router's verilation, against 1,087 s on two cores before | `make test` of every router, eject and link row, all passed |
  | M01 to M07, M11, M12, M15 and M16 run an input buffer or allocator unit test instead of a router test, so each rebuilds a unit bench and not the router bench | about 135 s a row (36 minutes for the 16 router rows), and 379 s for M13, which recompiled every router object | 469 CPU s for the eleven rows together | `mutants.py find` and `run` of each row, all killed |

  The router bench's verilation alone takes 106 CPU seconds, so the five router rows left (M08,
  M09, M10, M13 and M14, which no unit test tried kills) cost most of the planted-fault
  time. A faster engine for `ck_swalloc_bound.prove` was not shown. On the loaded machine `abc
  pdr -c` passed in 1,600 CPU seconds, while the engine it has had used 1,566 CPU seconds
  without finishing when it was stopped, and `scorr` and `dc2` ahead of `pdr` showed no gain in
  45 minutes, so the engine was left as it is. The top
  bench was left as two builds. Its small-tracker variant differs in the configuration of every RTL unit, which is two thirds of the top bench's
  144 MB of C++, so one build with both configurations would save about a third of a build. Its
  test process is one 21 MB function that gcc compiles in 118 CPU seconds at `-O0`, and Verilator
  5.052 cannot be told to keep the test tasks out of it from a configuration file. With the rows
  added since, a two-core run of `78cd2ad` still had not ended after 140 minutes, and the build
  options above brought it under the limit.
- The new two-node rows for the link, power and host gaps (wake errors, partner reset with lost
  words and packets, `partner_fresh`, idle entry with a credit return outstanding, the longest
  wake delay, quiet and lightly loaded links, the `nack_sent` interrupt, a clearing write at the
  edge of an event, 1 MiB messages, connection resets with traffic and queued commands, reserved
  command bits, reset pulses of 1 and 2 cycles, receive timeouts at the edge) ran in the
  `.ci/run` of this design. Those that fail are listed under Known failures.
  `top_link_partner_fresh` failed because in a bring-up where both ends are fresh each end acted
  on the other's fresh TRAIN words and showed `partner_fresh` until the partner's first word after
  training arrived, a PHY trip after the partner came up. The bit is now set only on an end that
  has been up since its own reset (Partner reset), and the row passes. `top_link_quiet`
  and `top_link_light_load` measured 271 cycles of longest silence and 1.05 control words per
  single-packet message each way on `c2c0ccf`, before the early credit rule.
- Two connection-reset rows that were known failures pass since the fixes that followed that
  run. `top_sconn_reset_queued` failed in the design: the sender threw away the old
  generation's ACKs without counting them as `drop_pkt`. `top_rconn_reset_eager` failed in the
  bench: the reference model asked for an answer to each closed message, which gets none, and
  the test's reset did not fall where old messages were both complete and still arriving.
- `ck_eject` raises `drop_pkt` once a cycle and keeps up to 11 more drops pending (asserted in
  simulation). Dropped requests, dropped responses and answers that match no message at the
  sender can arrive in the same cycle, so more than one drop a cycle sustained over about a
  dozen cycles would lose counts. No test drives such a run.
- A REPLAY marker that arrives while the receiving end is still training only ends its training,
  so the words resent behind it draw a NAK and a second replay. Nothing is lost, but such a
  return costs an extra replay.
- The assertions of `ck_xbar` and `ck_inject_cmdq` sit in generate blocks in the middle of the
  module rather than at its end.
