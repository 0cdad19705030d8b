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
  split at 4 KB, with the AR request sent from a register and every R beat registered before it is staged; poisoned flits for read errors. At the receiver a 256-entry tracker with
  per-connection lists, DATA placed at base plus offset in any order, AXI4 writes with WSTRB,
  completions and ACKs released in sequence per connection, NACK on a full tracker, response
  space reserved for every request credit so that responses always sink, sequence-gap detection
  and message timeouts at both ends. A receive message also times out when its write responses
  do not return, and its entry is freed once they do. A receive connection reset closes the
  connection's incomplete entries, which take no more DATA, leave without a completion and are
  freed once their writes are back.
- APB registers for identification (block ID and release, now 0.9), configuration, connection
  tables, power idle count and state, error, power and performance counters (up to three dropped
  packets counted in one cycle) and one interrupt, with the C header `sw/ck_icn_regs.h`. A write
  completes with no wait state and a read with one, because every read source is registered
  before the read data is merged.

The interface units `ck_inject` and `ck_eject` each run on a clock gated by their own idle
output and by every input that brings them work. `make formal` proves the properties listed under
Formal proofs, `make coverage` measures line, branch and cover-point coverage, and `make pnr`
lays out one unit at a time. What is missing or missed is under Known issues.

## Layout

| folder | contents |
|---|---|
| `rtl/` | the design, `rtl/ck_icn.f` lists it in compile order; `rtl/lint_waivers.vlt` holds every lint waiver with its reason |
| `dv/` | testbenches: `dv/router`, `dv/link`, `dv/top` (two nodes), `dv/torus` (any torus up to 4 x 4 x 2, uniform and adversarial traffic, and the same torus of routers and links alone) and unit benches; bus-functional models and the reference model in `dv/common`; cover points in `dv/cover`; proof harnesses in `dv/formal`; gate-level benches and SRAM models in `dv/gate`; rumur models in `dv/model`; the planted-fault table in `dv/mutants` |
| `doc/` | `interface.rst` (ports, formats, protocol, registers), `registers.rst`, `design_review.rst`, `test_plan.rst` (cover points), `flow.rst` (synthesis, layout, gate-level and power flow), `results.rst` (torus throughput, power, CI time, benches, proofs and planted faults in detail) |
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
| command to first flit on a torus link, memory at minimum latency | at most 14 cycles | 13 cycles (1-byte command, 12 for 256 bytes; 11 and 10 before the AXI read port registers) | `top_latency` |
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
| 4 x 4 x 2 torus, accepted load at full offered load, adaptive mode | 55 % of bisection capacity | 47.5 % over 190,000 cycles, no loss, duplication or deadlock (on `1650040`, see the note under this table); 47.8 % on `b054d32`, before the AXI read port registers; over 17,000 cycles 46.7, 47.5 and 45.6 % at seeds 12, 112 and 212 with the AXI read port registers (`0f40ae4`), against 47.6, 47.0 and 47.0 % without them (`35d69db`); 48.0 % over 190,000 cycles on `c2c0ccf`, before the early credit rule | `make torus` (`torus_432_load`), `torus_432_load_short`, `torus_432_ordered_short` |
| 4 x 4 x 2 torus, accepted against offered load, adaptive mode, 17,000 cycles, seeds 12, 112 and 212 | none set | accepted 30.4 to 30.5 % with 30 % offered, 38.7 to 39.2 % with 40 %, 41.3 to 42.3 % with 45 %, 42.5 to 43.4 % with 50 %, 43.3 to 44.9 % with 55 %, 45.2 to 45.6 % with 60 % and 47.2 to 49.1 % at full load, never above the full-load figure (on the RTL of `e6c1a5d`) | `torus_432_offered_<load>_<seed>` in `dv/torus/long.list` |
| 4 x 4 x 2 torus at full offered load, host ends, mean over nodes | none set | AXI read beats in 80.1, 83.6 and 82.1 % of cycles, write beats in 80.1, 83.3 and 81.8 %, each host output holding a flit the interface does not take in 16.8 to 19.0 % of cycles (seeds 12, 112, 212, on the RTL of `e6c1a5d`) | `torus_432_offered_100_<seed>` |
| 4 x 4 x 2 torus of routers and links alone, host ports fed and drained at line rate | none set | 58.8 % (seed 12) and 61.1 % (seed 112) of bisection capacity at full offered load on `1650040`; 66.1, 67.1 and 66.4 % on the RTL of `e6c1a5d`, before the registered switch bid, and 55.0 % at all three seeds with 55 % offered there; no loss, duplication, reordering or illegal route | `net_432_load_<seed>`, `net_432_offered_55_<seed>` in `dv/torus/long.list` |
| 4 x 4 x 2 torus of routers and links alone with host ends of one AXI read and one AXI write channel per node (one payload flit a cycle each way, ejection buffer of B flits) | none set | at full offered load 48.2 % at B = 0, 52.1 % at B = 32 and 52.2 % at B = 128 and 512 (mean of seeds 12, 112, 212, best row 52.8 %); 55.0 % accepted with 55 % offered at B = 32 and above; on `1650040` | `net_432_axi_b<B>_load_<seed>`, `net_432_axi_b<B>_offered_55_<seed>` in `dv/torus/long.list` |
| 4 x 4 x 2 torus, adversarial patterns, adaptive mode, 17,000 cycles | none set | accepted flits per cycle per node: tornado 0.667, transpose 0.662 (24 nodes send), complement 0.529, nearest neighbour 0.968, hot spot 0.212; no loss, duplication or deadlock (on `1650040`, see the note under this table) | `torus_432_<pattern>_load` in `dv/torus/long.list` |
| 4 x 4 x 2 torus, throughput loss with one flit error per 100,000 flits on every link | at most 5 % | -1.3 % (no loss): 47.3 % without and 47.9 % with errors (100,000-cycle windows, same seed, 89 words with injected errors, 2,248 words replayed, on `1650040`); 2.0 % on an earlier design, within the drift between windows | `make torus` (`torus_432_load_errors`) |
| setup slack at 2,777 ps, ASAP7 slow corner, before placement | at least 0 | +491.0 ps (705,506 cells, 151,318 um2) on `097d4ee`, before the register read stage, the drop count and the staging and R beat changes; +352.3 ps on `b054d32`, before the AXI read port registers | `make synth` |
| idle power over power under load | at most 10 % | 14.1 % on `097d4ee`, before the register read stage, the drop count and the staging and R beat changes (38.42 mW load, 5.41 mW idle); 14.1 % on `b054d32` | `make power` |
| idle power of the standard cells alone over power under load | none set | 5.7 % (2.19 mW), same run | `make power` |
| idle power without the leakage of the 24 of 25 macros asleep, over load (outside OpenSTA's model) | none set | 6.0 % (2.32 mW), same run | `make power` |
| RTL line and branch coverage, every bench but the torus | 90 % each | 98.2 % of lines (2,955 of 3,009), 98.0 % of branches (1,039 of 1,060), 268 runs, on `fe538fb` | `make coverage` |
| test plan cover points | every point hit | 84 of 84 | `make coverage` |
| `.ci/run` on a clean clone with an empty HOME, two cores (`taskset -c 0,1`) | within 120 minutes, aimed under 100 | 62 minutes (3,747 s), 369 passed, 0 failed, on `8edb507`, other cores loaded (see Known issues) | `.ci/run` |
| `.ci/run` on a clean clone with an empty HOME, eight cores | none set | 27 minutes (1,607 s), 385 passed, 0 failed, on `fa40e06`, beside two layouts; 10 minutes (591 s) on `fe538fb` beside one layout | `.ci/run` |
| torus simulation speed, 3 x 3 x 1 and 4 x 4 x 2 | none set | about 610 and 103 cycles per second on a loaded machine | `torus_331_random`, `make torus` |

Cells and area per unit, from `make synth` of `097d4ee`, whose RTL differs from the landing design
in `ck_csr`, `ck_eject` and `ck_inject` (see the note below the table). The worst setup path of
the block runs inside `ck_inject`, from its command queue to a message FIFO of its fetch stage
(+491.0 ps). The slack of a unit is that of the worst setup path ending in it.

| unit | cells | area (um2) | worst slack (ps) |
|---|---|---|---|
| `ck_inject` | 160,779 | 24,184 | +491 |
| `ck_ibuf` (8) | 121,862 | 59,486 | +931 |
| `ck_eject` | 110,286 | 17,456 | +985 |
| `ck_vcalloc` | 78,166 | 8,325 | +556 |
| `ck_link` (6) | 74,151 | 21,102 | +1,559 |
| `ck_obuf` (8) | 62,283 | 8,919 | +656 |
| `ck_csr` | 49,726 | 6,535 | +1,146 |
| `ck_swalloc` | 27,723 | 2,961 | +519 |
| `ck_xbar` | 13,389 | 1,507 | +1,218 (path through it) |
| `ck_router` wiring and clock gates | 4,119 | 505 | +554 |
| `ck_pwr` | 1,496 | 201 | +1,679 |
| `ck_icn` wiring, reset synchronizer | 1,526 | 137 | +1,057 |
| total | 705,506 | 151,318 | +491 |

`ck_swalloc` and `ck_ibuf`, whose RTL is that of `b054d32`, came out 1,678 and 581 cells smaller than
in the synthesis of `b054d32`. Why the flow's synthesis differs between the two runs was not traced.
Since `097d4ee` the register block reads in two stages, `ck_eject` counts up to three drops a
cycle, each staging bank's write data is gated by its own write and the R beat register loads only
on a beat taken. `make synth`, `make power` and `make gate-reset` were not rerun on them.

Units laid out by `make pnr UNIT=name` (ASAP7, corners WC and BC, 2,777 ps), at full size or,
past 40,000 cells, through the reduced-size tops of `syn/pnr_reduced.sv`. Every port of a unit,
host-side ports included, is timed from the clock pin of one of the unit's own flops (see Unit
ports in the implementation and test flow notes, which also give each run's command, design and
run time). The runs before `7ea1454` timed the outputs and the block's host-side inputs from the
ideal clock edge, and were not rerun with the present constraints.

| unit | cells | area (um2) | utilisation | setup WC / BC (ps) | hold WC / BC (ps) | result |
|---|---|---|---|---|---|---|
| `ck_pwr` | 1,769 | 219 | 44 % | +459 / +922 | +7.5 / +2.6 | routed, no DRC violation, report passes (`c5dd21a`, whose `ck_pwr` lands) |
| `ck_obuf` | 9,905 | 1,315 | 46 % | +386 / +1,082 | +11 / +2.9 | routed, no DRC violation, report passes (a commit before `6fd34c9` whose `ck_obuf` lands) |
| `ck_xbar` | 16,272 | 1,736 | 14 % | +447 / +873 | +183 / +112 | routed, no DRC violation, report passes (`58b7a99`, whose `ck_xbar` lands, `CORE_UTIL=12` for its 4,258 pins) |
| `ck_link` | 17,492 | 3,981 | 28 % | +765.5 / +1,034.9 | +43.4 / +0.8 | routed, no DRC violation, report passes (`097d4ee`, whose `ck_link` lands, `CORE_UTIL=25 PLACE_DENS=0.45 HOLD_MARGIN_GRT=25`) |
| `ck_ibuf` | 20,077 | 7,908 | 37 % | +89.9 / +718.0 | +27.5 / +5.1 | routed, no DRC violation, report passes (`e681407`, whose `ck_ibuf` lands, `CORE_UTIL=35 HOLD_MARGIN_GRT=25`, 3,389 hold buffers) |
| `ck_swalloc` | 28,677 after synthesis | | | -21.4 / +675.4 | +17.2 / +2.5 | routed, fails setup at WC (`b054d32`, whose `ck_swalloc` lands, earlier constraints; with the present constraints on `7ea1454` +14.3 ps setup and +6.1 ps hold after global routing, and detailed routing killed for lack of memory at 8 violations) |
| `ck_vcalloc_reduced` (input port 0 of 8) | 10,615 | 1,110 | 42 % | +702 / +1,038 | +17 / +2.4 | routed, no DRC violation, report passes (`3c58291`, whose `ck_vcalloc` lands; the same figures as on `0cd5ef3`) |
| `ck_csr_reduced` (4 + 4 connections) | 38,777 | 4,650 | 37 % | +630.7 / +1,333.9 | +57.4 / +15.6 | routed, no DRC violation, report passes (`ae49be4`, whose `ck_csr` lands, `CORE_UTIL=30 PLACE_DENS=0.40 HOLD_MARGIN_GRT=25`, with the present constraints) |
| `ck_eject_reduced` (4 receive connections, 64 tracker entries) | 50,686 | 7,633 | 47 % | +620.7 / +976.6 | +40.3 / +6.3 | routed, no DRC violation, report passes (`b054d32`, whose `ck_eject` lands; second attempt, `HOLD_MARGIN_GRT=25`) |
| `ck_inject_reduced` (4 send connections, 4 transfer entries) | 48,222 | 9,184 | 28 % | +63.1 / +748.5 | -192.9 / -143.9 | routed, no DRC violation, fails hold at both corners from the host-side inputs (`6f9948c`, earlier constraints, `CORE_UTIL=25 PLACE_DENS=0.40 HOLD_BUFFERS=50`); with the present constraints on `c1897aa`, whose `ck_inject` lands, +66.9 ps setup and +5.1 ps hold after global routing without overflow (`CORE_UTIL=30 PLACE_DENS=0.45`), detailed routing not ended when this landed |

`make gate-test` runs the two-node top-level test `single` (8 KB each way) once per unit, with
the unit's synthesized netlist in place of its RTL in both nodes, the platform's combinational
cell models, the project's SRAM models and the project's models of the sequential cells the
netlists use (see Known issues). Every netlist was made afresh from the RTL of `b054d32`, and
those of `ck_inject` and `ck_link`, which have changed since, again from the RTL that lands.
Every run that passed ended with TEST PASSED after 1,958 cycles. The units were run
one target at a time (`make gate-test-<unit>`), on a machine that other jobs loaded.

| unit | cells | macros | instances per node on the netlist | build | run | result |
|---|---|---|---|---|---|---|
| `ck_pwr` | 1,496 | 0 | 1 of 1 | 797 s | 8 s | pass |
| `ck_obuf` | 8,228 | 0 | 6 of 8 (the link outputs) | 551 s | 3 s | pass |
| `ck_xbar` | 13,389 | 0 | 1 of 1 | 999 s | 6 s | pass |
| `ck_swalloc` | 28,677 | 0 | 1 of 1 | 1,474 s | 13 s | pass |
| `ck_ibuf` | 15,374 | 2 | 1 of 8 (input X+) | 1,304 s | 13 s | pass |
| `ck_link` | 12,389 | 1 | 6 of 6 | 827 s | 3 s | pass (RTL of `fe538fb`, whose `ck_link` lands; the netlist of `b054d32` passed too) |
| `ck_csr` | 50,643 | 0 | 1 of 1 | 1,819 s | 15 s | pass |
| `ck_vcalloc` | 79,371 | 0 | 1 of 1 | 540 s | 5 s | pass |
| `ck_eject` | 111,073 | 1 | 1 of 1 | 803 s | 4 s | pass |
| `ck_inject` | 160,830 | 2 | 1 of 1 | 1,645 s | 4 s | pass (RTL of `c689e55`, whose `ck_inject` lands; the netlist of `b054d32` passed too, build 528 s) |

`make gate-reset` on the netlist of the whole block from `make synth` of `097d4ee`
(705,506 cells, 25 macro models), in Icarus, as on `b054d32` before it: every control output of `ck_icn` is known from the first cycle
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

The size of each harness, the derivation of the starvation bound and the gaps of the proofs are
given under Formal proofs in Measurements and investigations.

## Known issues

A section named below is one of Measurements and investigations unless another document is named.

- The 4 x 4 x 2 torus accepts 47.5 % of bisection capacity against the 55 % target (`make torus`,
  `torus_432_load`, on `1650040`, and 48.0 % at best on `c2c0ccf`). The target cannot be met with
  the specified host interface. The same routers and links with host ends that behave like one
  ideal AXI read and one ideal AXI write channel per node accept at most 52.2 % (mean of three
  seeds, best row 52.8 %), because one payload flit a cycle at each end caps a node at 58.1 % and
  the write channel's back-pressure reaches the senders (see Ceiling with ideal host ends). In the
  full node the 64-slot staging buffer sets the limit at about 49 %, because each payload beat
  holds its slot for 76 to 79 cycles, about 48 of them waiting at the send queue's head for a
  host-input credit (`torus_432_offered_50_<seed>` with `+occupancy`, see What caps the full node).
- The registered switch bid (`54295d2`) lowered the routers and links alone from 66.1 % to 58.8 %
  of bisection capacity at full offered load (`net_432_load_12`), and the ceiling with ideal host
  ends from 54.7 % to 52.6 % at the same seed, while the single router still meets its 85 % target.
  The bid was registered for the clock (see Ceiling with ideal host ends).
- The AXI read port registers add two cycles to each payload read, and `torus_432_load_short` gave
  46.6 % on average over seeds 12, 112 and 212 with them against 47.2 % without, within the spread
  between seeds.
- Idle power is 14.1 % of loaded power against the 10 % target (`make power` on `097d4ee`, before
  this design's register and staging changes), because idle power is nearly all leakage and the 25 fake SRAM macros leak 3.22 mW whatever
  their state (see Power).
- `make pnr` does not pass for every unit, so release 1.0 is not named (see Layout in Implementation
  and test flow).
  - `ck_swalloc` routes on `b054d32` but fails setup at WC by 21.4 ps under the earlier
    constraints. With every port timed from its own flop (`7ea1454`) global routing left +14.3 ps
    of setup, on the path from `req` to the registered pick, and +6.1 ps of hold. Detailed routing
    reached 8 violations and was then killed by the kernel for lack of memory, so the unit has no
    routed figure with the present constraints.
  - The layouts of `ck_pwr`, `ck_obuf`, `ck_link`, `ck_ibuf`, `ck_vcalloc_reduced` and
    `ck_eject_reduced` were made with the earlier constraints, which timed outputs and host-side
    inputs from the ideal edge, and `ck_eject` has changed since its layout. They were not rerun.
  - `ck_inject_reduced` failed hold on `6f9948c` under the earlier constraints. With the present
    constraints the flow's hold repair stalled on one pin in two runs, which the staging write-data
    gate and the R beat register's load enable removed, and a third run at `CORE_UTIL=35` ended
    global routing with 192 overflows. On `c1897aa`, whose `ck_inject` lands, at `CORE_UTIL=30
    PLACE_DENS=0.45`, global routing ended without overflow at +66.9 ps setup and +5.1 ps hold,
    and detailed routing (9,434 violations after its first iteration, 16 GB) had not ended when
    this landed.
  - `ck_vcalloc_reduced` keeps one input port's logic of eight against the full output state, so the
    fanout on its inputs is lower than in the unit.
- `make gate-test` covers each unit netlist in its own run, not the whole block at once, which is
  too slow in both simulators (see Gate-level simulation in Implementation and test flow).
- In `make gate-test` the two host outputs and the inputs other than X+ keep their RTL, because the
  flow synthesizes `ck_obuf` and `ck_ibuf` for port X+ only.
- `make gate-test` replaces the library's sequential cells by the project's models
  (`dv/gate/asap7_seq_cells.v`), because Verilator 5.052 builds the library's flop primitives as
  blocking updates. `make gate-reset` uses the library's own models in Icarus.
- Early credits move `torus_432_load_short` by about one point and not at every seed, which is
  within the spread between seeds (see Early credits).
- The register on `in_free_valid` inside `ck_ibuf` is not needed by the clock but stays, because the
  router's port timing specifies it.
- `torus_432_errors_short` cannot show the loss under errors, because its window sees only 6 to 10
  errors, so it checks only that errors are replayed without loss, duplication or reordering (see
  Throughput under link errors).
- Under a hot spot (`torus_432_hotspot_load`) every sender's command port is stalled in 99.8 % of
  cycles, because a command waits at the head of its queue until its connection's window has room
  (see Hot spot).
- The torus testbench numbers messages at acceptance, the specification at issue. The two agree
  because no torus test resets a connection with commands still queued.
- Because VC requests are formed from the previous cycle's credits, a bid for an output waits one
  more cycle after a packet is taken there, and a returned credit can be used two cycles later.
- Demand that arrives after a side has committed to low power still costs up to about 630 cycles,
  set by the PHY's 256-cycle entry limit.
- A CTS or NACK still waits one cycle in the header stage when an ACK enters the response queue in
  the same cycle.
- Send message timeouts are detected up to 66 cycles late (receive timeouts are found in the cycle
  they fall due).
- A DATA block delivered twice to one tracker entry is not detected, because the entry keeps a count
  of blocks, not a map of up to 4,096 of them, and the network delivers every packet once.
- A REPLAY marker that arrives while the receiving end is still training only ends its training, so
  the words resent behind it draw a NAK and a second replay. Nothing is lost, but it costs an extra
  replay.
- Planted fault M21 is proved equivalent, not killed. M06 is killed only in a unit bench and M27
  only by the design's own assertion, because neither changes the ports of a router or of `ck_icn`
  (see Planted faults).
- The starvation bound is proved only at a small size (see Formal proofs), so at full size it rests
  on the specification's derivation and on the router benches' assertion.
- The input buffer proofs are bounded at 8 and 9 steps, because the ninth step of the slot proof did
  not finish in several minutes.
- Link recovery after an ACK timeout, a repeated NAK or a keepalive is not covered by the proofs,
  because those timers run 128 to 256 cycles.
- Lint waives 17 truncated connection indexes in `ck_inject` and 68 in `ck_eject` for the reduced
  tops only (`syn/pnr_reduced.vlt`), because the index widths follow the full configuration, not the
  table sizes.
- The cover points, the torus stall probes and `top_power_gates` read internal signal and instance
  names, so a renamed signal breaks those testbench builds. The torus benches are not built with
  coverage.
- A testbench must hold `rst_n` low over at least one clock edge, because Verilator fires no
  asynchronous reset for a reset that is low from time zero (see Reset in simulation).
- No check in CI looks for a bench loop of the form that Verilator 5.052 miscompiles, so a new one
  would drive wrong stimulus (see Loops in the benches).
- `.ci/run` takes 62 minutes on two cores (3,747 s on `8edb507`), and the time on a shared machine
  varies by a half (see CI time and build options).
- The top bench stays two builds, and no faster engine for `ck_swalloc_bound.prove` was shown (see
  CI time and build options).
- The two-node rows for the link, power and host gaps ran in `.ci/run`, and those that failed there
  pass since their fixes (see Two-node rows for the link, power and host gaps).
- The two-node link rows with errors can end with no command checked after a recovery or replay, and
  then fail, because that check needs an empty command port at the moment. Nine seeds did so on
  `35d69db` (see Seed sweep). With the AXI read port registers the timing moved and those four rows
  (`top_link_sync_loss_s51_s100001`, `_s52_s100015`, `top_link_latency_max_s45_s100047`,
  `top_link_errors_2000_rdv_s43_s100049`) pass, so they are ordinary rows.
- A link can send its LP_REQ although the last payload word, arriving a cycle later, has already
  refused the entry, because the specification drops an unsent request only on demand. The partner
  then answers LP_ACK and waits out its 512-cycle timeout. Nothing is lost, but the link stays out
  of low power for that time (seen on `link_lp_entry_credit` at seed 100002 before that test changed).
- Four reset rows still place their reset at a fixed time and do not check that it hit traffic in
  flight: `top_rx_timeout` (its SCONN_RESET may come before the RTS leaves), `top_reset_node0`,
  `top_reset_both` and `top_node_reset`. `eject_unit_first_cycle` passes even if no header is
  offered in the first cycle after reset.
- No test offers a command on a send connection in the first cycle after its connection reset, and
  no top-level test sustains more than one dropped packet a cycle, because requests that match no
  state pass the check stage at most every other cycle and one response is taken a cycle. The
  ejection unit bench drives that case (`eject_unit_drop_load`).
- The link proofs hold `enter_low` at zero, so the replay dropped at low-power entry is checked only
  in simulation, by the rows of the seeds that found it (see Seed sweep).
