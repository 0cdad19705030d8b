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

## Features

- Six torus links with CRC-32 sidewords that tell sequenced, poisoned and link-control words
  apart, 8-bit sequence numbers and go-back-N replay from a 64-word buffer with replay markers.
  Cumulative per-VC credits and the ACK ride in headers. A freed credit leaves in a CARRIER in
  the transmitter's first idle cycle, and an ACK change waits until its 14-cycle deadline.
  Keepalive carriers, bring-up by training words, loss-of-sync and partner-reset recovery.
- Low-power idle per link port, entered after the programmed idle count through LP_REQ, LP_ACK,
  LP_NAK and LP_CANCEL words and the PHY power sideband. A request is withdrawn when demand
  arrives before entry. Wake comes on demand, on the partner's wake or on a cleared enable bit,
  with retraining and replay after wake and wake errors as an interrupt source. A link in low
  power stops its whole clock. `ck_pwr` gates the clocks of each port's input and output unit
  and of the allocators, idle SRAM banks and replay buffers sleep, and every SRAM macro takes its
  clock through one gate from the free clock. `ck_inject` and `ck_eject` run on clocks gated by
  their own idle outputs, and the register block clocks its registers only on a write or an
  event.
- Router core with two-bank input buffers, per-VC packet lists and second-packet bids,
  lookahead dimension-order and minimal-adaptive routing, dateline VC pairs and escape VCs under
  the bubble rule. Separable VC and switch allocation with age priority, output holds against
  starvation, outputs reserved ahead of a packet's tail, an 8 x 8 crossbar and output units with
  per-VC packet credits, reservations and a shared pool. VC requests are registered a cycle ahead
  of switch allocation, and the switch allocator registers each input's bid a cycle ahead, so in
  the cycle of a grant a request passes only the output's age arbiter. Adaptive packets prefer
  the productive port whose link has fewer packets outstanding downstream.
- Network interface with four command queues and send connections with windows, generations and
  16-bit sequence numbers. Eager messages go on the ordered class. Above `EAGER_MAX` in adaptive
  mode a message goes by rendezvous (RTS on the ordered class, CTS on the adaptive response
  class, DATA on the adaptive VCs alternating between H0 and H1), and many transfers interleave
  packet by packet. AXI4 reads of 8 beats are split at 4 KB, the AR request leaves from a
  register and every R beat is registered before it is staged. Read errors poison their flits.
- At the receiver a 256-entry tracker with per-connection lists places DATA at base plus offset
  in any order by AXI4 writes with WSTRB and releases completions and ACKs in sequence per
  connection. A full tracker answers NACK, and response space is reserved for every request
  credit, so responses always sink. Sequence gaps and message timeouts are detected at both ends.
  A receive connection reset closes the connection's incomplete entries. Requests and
  responses whose connection is disabled, of another node or of another generation are dropped
  and counted at both ends.
- APB registers for identification (block ID and release 0.9), configuration, connection tables,
  power idle count and state, error, power and performance counters (up to three dropped packets
  counted in a cycle) and one interrupt, with the
  C header `sw/ck_icn_regs.h`. A write completes with no wait state and a read with one.

## Repository

| folder | contents |
|---|---|
| `rtl/` | the design, listed in compile order in `rtl/ck_icn.f`, and the lint waivers with their reasons in `rtl/lint_waivers.vlt` |
| `dv/` | unit, router, link, two-node (`dv/top`) and torus (`dv/torus`) testbenches, the bus-functional and reference models (`dv/common`), cover points (`dv/cover`), proof harnesses (`dv/formal`), gate-level benches (`dv/gate`), rumur models (`dv/model`) and the planted-fault table (`dv/mutants`) |
| `doc/` | interface specification, registers, design review, test plan, implementation and test flow, measurements and investigations |
| `sw/` | `ck_icn_regs.h`, the register header for software |
| `syn/` | elaboration script, synthesis and layout configurations, constraints, report and power scripts, macro declarations |
| `scripts/` | test and coverage runner, planted-fault script, SAIF activity reader |

## Running

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the behavioural and the ASAP7 macro builds, for the block and each reduced layout top |
| `make elab` | Yosys (read_slang) elaboration of the block and each reduced layout top, failing on any latch other than the clock gates', a combinational loop, or an undriven or multiply driven net |
| `make test` | every test of `dv/*/tests.list` in Verilator, assertions on, random initial state, fixed seeds (`TESTS=regex` runs a subset) |
| `make coverage` | the suite on the coverage builds, failing below 90 % of the RTL's lines or branches or on a cover point not hit (`MERGE_ONLY=1` checks the data of the last run) |
| `make formal` | the SymbiYosys proofs of `dv/formal` and the equivalence proofs of planted faults M06 and M21 |
| `make mutants` | each row of `dv/mutants/mutants.tsv` applied to a copy and run against its test |
| `make torus` | the 4 x 4 x 2 rows of `dv/torus/long.list` (200,000-cycle runs, patterns, offered-load sweep, network alone), outside CI |
| `make synth` | OpenROAD flow synthesis of the full-size block on ASAP7 with its SRAM macros and OpenSTA at the slow corner, outside CI |
| `make pnr UNIT=name` | OpenROAD flow layout of one unit or reduced-size top at both corners and a check of its reports, outside CI |
| `make gate` | `gate-test` (the two-node test with each unit's netlist in turn) and `gate-reset` (the whole block's netlist leaving reset in Icarus), outside CI |
| `make power` | OpenSTA power of the synthesized netlist with simulated activity, loaded and idle, outside CI |
| `make model` | rumur models of the link retry, credit and low-power protocol, outside CI |
| `.ci/run` | lint, elab, test, coverage, formal and mutants on one pool of cores, ending with `N passed, N failed` |

The tools are Verilator 5.052, slang 11, Yosys 0.69 with read_slang, SymbiYosys, the OpenROAD
flow scripts with OpenSTA, Icarus Verilog, Python 3 and rumur. Build options and run times are
given under CI time and build options in Measurements and investigations.

## Measured results

Each figure is given with the commit it was measured on. The rows of `make test` pass in the
`.ci/run` of `3652430`, whose RTL is that of the present design. The torus rows were measured on
`1650040` and were not rerun. The RTL has changed since in `ck_csr` (ID register `a9ceaac`,
two-stage read `c0b47dc`), `ck_inject` (staging write gate `87b1f66`, R beat load `c1897aa`,
response connection check `1fc4070` and `28471a0`) and `ck_link` (cleared enable as a wake cause
`eb53208` and `28471a0`, wake probe count `c2cfa3e`).
Earlier figures and the runs behind each row are in Measurements and investigations.

| figure | target | measured | on | measured by |
|---|---|---|---|---|
| header through the router at zero load | at most 4 cycles | 4 cycles | `a571ace` | `router_latency` |
| 1-byte command to first flit on a torus link | at most 14 cycles | 13 cycles | `df3423b` | `top_latency` |
| 256-byte command to first flit on a torus link | at most 14 cycles | 12 cycles | `df3423b` | `top_latency` |
| lowest output of one router, uniform random maximum packets | 85 % on every run | 87.8 % to 90.8 % over eight seeds | `b054d32` | `router_throughput`, `_2` to `_8` |
| AXI read data channel busy, eager, full load | 95 % | 100 % | `a82206e` | `inject_unit_throughput` |
| AXI read data channel busy, rendezvous, full load | 95 % | 100 % | `a82206e` | `inject_unit_rdv_throughput` |
| AXI write channel busy, both host outputs loaded | 95 % | 100 % | `d773277` | `eject_unit_throughput` |
| link words other than headers and payload at full rate | none needed | 0.00 % | `a82206e` | `link_unit_full_rate` |
| sideword errors of 1 to 3 bits that change kind or sequence | none | none, exhaustive | `a571ace` | `crc_distance` |
| command to first flit after every port was in low power | none set | 73 cycles | `a82206e` | `top_idle_resume` |
| rumur models of retry, credits and low power | no error | no error, six runs | `f464dd6` | `make model` |
| rumur link models with the early credit rule | no error | no error, three runs | `46d899e` | `make model` |
| link control words per 9-flit packet at light load | none set | 1.98 | `46d899e` | `link_light_load` |
| longest silence of an idle link with `PWR_IDLE` at zero | under 1,024 cycles | 271 cycles | `46d899e` | `link_idle_keepalive` |
| demand to first flit while the link asks for low power | none set | 4 cycles | `f464dd6` | `link_lp_late_demand` |
| 4 x 4 x 2 torus, accepted at full offered load, adaptive | 55 % of bisection | 47.5 % | `1650040` | `torus_432_load` (`make torus`) |
| 4 x 4 x 2 routers and links alone, host ports at line rate | none set | 58.8 % (seed 12) | `1650040` | `net_432_load_12` |
| routers and links alone with ideal single-channel host ends | none set | 52.2 % (mean of three seeds) | `1650040` | `net_432_axi_b128_load_<seed>` |
| throughput loss with one flit error per 100,000 on every link | at most 5 % | none (1.3 % gain) | `1650040` | `torus_432_load_errors` (`make torus`) |
| setup slack at 2,777 ps, slow corner, before placement | at least 0 | +361.2 ps | `c2cfa3e` | `make synth` |
| idle power over power under load | at most 10 % | 14.1 % (5.51 mW idle, 38.98 mW load) | `c2cfa3e` | `make power` |
| idle power of the standard cells alone over power under load | none set | 5.9 % | `c2cfa3e` | `make power` |
| idle power without the leakage of sleeping macros over load, outside OpenSTA's model | none set | 6.2 % | `c2cfa3e` | `make power` |
| RTL line coverage, every bench but the torus | 90 % | 98.3 % (2,993 of 3,044) | `3652430` | `make coverage` |
| RTL branch coverage, every bench but the torus | 90 % | 98.2 % (1,062 of 1,082) | `3652430` | `make coverage` |
| test plan cover points hit | all | 90 of 90 | `3652430` | `make coverage` |
| `.ci/run`, clean clone, two cores | aimed at 30 min, within 120 min | 62 min | `8edb507` | `.ci/run` |
| `.ci/run`, clean clone, empty HOME, eight cores | none set | 13 min, 426 passed, 0 failed | `3652430` | `.ci/run` |

The two-core run of `8edb507` had 369 rows, and the run of `3652430` had the 427 rows of the
present design, one of them the known failure `link_unit_lp_ack_linger`. Accepted load under adversarial patterns is given under Accepted load per pattern in the
test plan.

## Layout

`make pnr` lays out each unit alone from one configuration (`syn/pnr.mk`) and one SDC
(`syn/constraints.sdc`), on ASAP7 at the WC and BC corners and 2,777 ps. The block has 709,871
cells after `make synth`, so it is not laid out whole. `ck_inject`, `ck_eject`, `ck_vcalloc` and
`ck_csr` are past 40,000 cells and are laid out at reduced sizes through the tops of
`syn/pnr_reduced.sv`, and the other units at full size.

The present constraints (`7ea1454`) time every port of a unit from the clock pin of one of its
own flops. The earlier constraints timed the inputs the same way but the outputs and the
block's host-side inputs from the ideal edge. `ck_xbar` has no flops, so its ports keep the
ideal edge under both. Slack is in picoseconds.

| unit | on | RTL since | constraints | settings | cells | setup WC / BC | hold WC / BC | result |
|---|---|---|---|---|---|---|---|---|
| `ck_pwr` | `fa7465c` | unchanged | present | default | 1,769 | +628.2 / +1,008.5 | +7.5 / +2.6 | pass |
| `ck_obuf` | `fa7465c` | unchanged | present | default | 9,906 | +389.9 / +1,170.5 | +29.4 / +3.1 | pass |
| `ck_xbar` | `58b7a99` | unchanged | ideal edge | `CORE_UTIL=12` | 16,272 | +447 / +873 | +183 / +112 | pass |
| `ck_link` | `c2cfa3e` | unchanged | present | `CORE_UTIL=25 PLACE_DENS=0.45 HOLD_MARGIN_GRT=25` | 17,567 | +1,085.3 / +1,213.7 | +41.7 / +7.2 | pass |
| `ck_ibuf` | `fa7465c` | unchanged | present | `CORE_UTIL=35 HOLD_MARGIN_GRT=25` | 20,077 | +210.1 / +806.9 | +27.5 / +5.1 | pass |
| `ck_swalloc` | `fa7465c` | unchanged | present | default | 31,627 | +7.1 / +710.8 | +18.3 / +2.5 | pass |
| `ck_vcalloc_reduced` | `fa7465c` | unchanged | present | `SYNTH_HIERARCHICAL=0` | 10,615 | +775.4 / +1,101.1 | +17.2 / +2.4 | pass |
| `ck_csr_reduced` | `ae49be4` | unchanged | present | `CORE_UTIL=30 PLACE_DENS=0.40 HOLD_MARGIN_GRT=25` | 38,777 | +630.7 / +1,333.9 | +57.4 / +15.6 | pass |
| `ck_eject_reduced` | `fa7465c` | unchanged | present | `HOLD_MARGIN_GRT=25` | 50,317 | +497.3 / +1,134.6 | +42.7 / +1.9 | pass |
| `ck_inject_reduced` | `28471a0` | unchanged | present | `CORE_UTIL=30 PLACE_DENS=0.45` | 42,710 | +145.9 / +1,054.9 | +18.3 / -28.6 | fails hold at BC |

A pass means every net routed, no DRC violation and no negative slack at either corner. The
reduced tops, each run's command and run time, and the earlier runs are under Layout in
Implementation and test flow.

## Gate-level simulation

`make gate-test` runs the two-node test `single` (8 KB each way) once per unit, with the unit's
netlist from the layout flow's synthesis in place of its RTL in both nodes. Every run that
passed ended with TEST PASSED, after 1,958 cycles with the netlists of `b054d32` and 1,951 with
those of `fa7465c`, `28471a0` and `c2cfa3e`, on the RTL of each commit. Build and run are wall-clock
times.

| unit | netlist of | RTL since | cells | instances per node | build | run | result |
|---|---|---|---|---|---|---|---|
| `ck_pwr` | `b054d32` | unchanged | 1,496 | 1 of 1 | 797 s | 8 s | pass |
| `ck_obuf` | `b054d32` | unchanged | 8,228 | 6 of 8 | 551 s | 3 s | pass |
| `ck_xbar` | `b054d32` | unchanged | 13,389 | 1 of 1 | 999 s | 6 s | pass |
| `ck_swalloc` | `b054d32` | unchanged | 28,677 | 1 of 1 | 1,474 s | 13 s | pass |
| `ck_ibuf` | `b054d32` | unchanged | 15,374 | 1 of 8 | 1,304 s | 13 s | pass |
| `ck_link` | `c2cfa3e` | unchanged | 12,320 | 6 of 6 | 389 s | 5 s | pass |
| `ck_csr` | `fa7465c` | unchanged | 48,530 | 1 of 1 | 240 s | 3 s | pass |
| `ck_vcalloc` | `b054d32` | unchanged | 79,371 | 1 of 1 | 540 s | 5 s | pass |
| `ck_eject` | `fa7465c` | unchanged | 110,413 | 1 of 1 | 398 s | 3 s | pass |
| `ck_inject` | `28471a0` | unchanged | 164,452 | 1 of 1 | 823 s | 4 s | pass |

`make gate-reset` passes on the netlist of the whole block from `make synth` of `c2cfa3e`
(709,871 cells, 25 macro models) in Icarus. Every control output of `ck_icn` is known from the
first cycle of reset through the 71 cycles checked.

## Formal proofs

`make formal` runs the SymbiYosys proofs of `dv/formal`. Each harness drives one unit, or a pair
of units, from free inputs under the specification's rules and checks assertions on shadow
state. A bounded proof finds no violation up to its depth, and k-induction holds at every depth.
Each proof has a cover task that shows the checked behaviour is reached. The concurrent forms of
these properties (`dv/formal/*_sva.svh`) run in the link, router and eject unit testbenches.

| proof | property | engine | depth | result |
|---|---|---|---|---|
| `ck_link.bmc` | over a channel that drops words and flips sideword bits, with lost ACKs and NAKs, every sequenced word is delivered once and in order, no credit is handed out twice or before it is freed, and a NAK is answered by a replay within 7 cycles on a clean channel | smtbmc bitwuzla | bounded, 17 | pass |
| `ck_eject.bmc` | with `MSG_TIMEOUT` of 0 to 3 cycles changing at any time, completions and ACKs leave in sequence per connection, and a tracker entry is freed only while allocated and allocated only while free | smtbmc bitwuzla | bounded, 14 | pass |
| `ck_ibuf.slots` | every slot is in exactly one of the free map, the read stage or a VC list, credits equal occupancy plus packets in flight, reservations hold, escape VC at most 2 | smtbmc yices | bounded, 8 | pass |
| `ck_ibuf.flits` | each packet's flits leave together, in order and once | smtbmc yices | bounded, 9 | pass |
| `ck_swalloc.prove` | at most one grant per output, grants only to a free or freeing input and output, every grant has taken its credit | smtbmc yices | k-induction, 4 | pass |
| `ck_vcalloc.bmc` | escape entry only when the downstream escape VC is empty, continuing on escape needs a credit, class kept, escape packets stay on escape | smtbmc bitwuzla | bounded, 12 | pass |
| `ck_swalloc_bound.prove` | with two inputs of two VCs asking for two outputs, every waiting head is granted within 31 cycles | abc pdr | unbounded | pass |
| `ck_escape_ring.prove` | a two-node ring never holds more than its capacity less one packet, and credit counts match the packets downstream | smtbmc bitwuzla | k-induction, 8 | pass |
| `esc_enter` | planted fault M06 is equivalent at the outputs of `ck_route` with `ck_vcalloc` | abc pdr | unbounded | pass |
| `nak_reset` | planted fault M21 is equivalent at the outputs of `ck_link_rx` | smtbmc | k-induction | pass |

The last two are SymbiYosys miters of the original and the faulty copy (see Planted faults in
Measurements and investigations). The sizes of the harnesses and the gaps of the proofs are under
Formal proofs there.

## Known issues

A section named below is one of Measurements and investigations unless another document is named.

- The torus accepts 47.5 % of bisection capacity against 55 % (`torus_432_load`, `make torus`),
  because one AXI channel per node caps even ideal host ends at 52.2 % and the staging buffer
  holds the full node near 49 % (see Ceiling with ideal host ends and What caps the full node).
- Idle power is 14.1 % of loaded power against 10 % (`make power` on `c2cfa3e`), because the 25
  fake SRAM macros leak 3.22 mW whatever their state (see Power).
- `ck_inject_reduced` fails hold at BC by 28.6 ps (`make pnr` on `28471a0`, best 22.8 ps on the
  earlier `fa7465c`), at the write data pins of a staging macro, whose 50 ps hold time the repair
  before detailed routing covers with too little margin, and a repair to a 30 ps margin did not
  converge. So not every unit passes and release 1.0 is not named (see Reduced sizes in
  Implementation and test flow).
- `ck_swalloc` meets setup at WC by only 7.1 ps (`make pnr` on `fa7465c`). An equivalent
  restructure that gains 227 ps on the worst path was not taken, because it would need a new
  layout (see Results under Layout in Implementation and test flow).
- `make gate-test` runs each unit netlist alone, not the whole block, because the block's
  netlist is too slow in both simulators (see Gate-level simulation in Implementation and test
  flow).
- In `make gate-test` the host outputs and the inputs other than X+ keep their RTL, because
  `ck_obuf` and `ck_ibuf` are synthesized for port X+ only.
- `make gate-test` uses the project's models of the sequential cells (`dv/gate/asap7_seq_cells.v`),
  because Verilator 5.052 builds the library's flop primitives as blocking updates.
- `.ci/run` takes 62 minutes on two cores against the half-hour aim, because the bench builds
  take most of it (see CI time and build options).
- `torus_432_errors_short` checks only that errors are replayed without loss, because its window
  sees 6 to 10 errors (see Throughput under link errors).
- Under a hot spot (`torus_432_hotspot_load`) every sender's command port is stalled in 99.8 % of
  cycles, because a command waits at its queue's head for window room (see Hot spot).
- The torus testbench numbers messages at acceptance and the specification at issue. They agree
  because no torus test resets a connection with commands still queued.
- A bid for an output waits one more cycle after a packet is taken there, because VC requests are
  formed from the previous cycle's credits.
- Demand that arrives after a side has committed to low power costs up to about 630 cycles,
  because of the PHY's 256-cycle entry limit.
- A CTS or NACK waits one cycle in the header stage when an ACK enters the response queue in the
  same cycle.
- Send message timeouts are detected up to 66 cycles late.
- A DATA block delivered twice to one tracker entry is not detected, because the entry counts
  blocks and the network delivers every packet once.
- A REPLAY marker that arrives during training only ends the training, so the words behind it
  draw a NAK and a second replay.
- A PHY that keeps `lp_ack` high for more than 4,096 cycles after `lp_req` falls leaves its
  link in WAKE with no wake error, because the wake timer saturates before the link checks it
  in training (`link_unit_lp_ack_linger`, run as a known failure).
- A PHY that misses its entry limit and whose link is then not up within 4,096 cycles gives two
  wake errors for one wake, where Wake error gives one report per wake (found by reading the
  RTL, not simulated).
- A link can send LP_REQ after the last payload word has refused the entry, because an unsent
  request is dropped only on demand, and the link then stays out of low power for the partner's
  512-cycle timeout.
- Planted fault M21 is proved equivalent, not killed, and M06 and M27 are killed only in a unit
  bench, because neither changes the ports of a router or of `ck_icn` (see Planted faults).
- `make mutants` alone passes M21 on the presence of the proof its waiver names, because the
  proof itself runs in `make formal`, which `.ci/run` runs in the same pool.
- The starvation bound is proved only at a small size, so at full size it rests on the
  specification's derivation and the router benches' assertion (see Formal proofs).
- The input buffer proofs are bounded at 8 and 9 steps, because the ninth step of the slot proof
  did not finish in several minutes.
- The proofs do not cover link recovery after an ACK timeout, a repeated NAK or a keepalive,
  because those timers run 128 to 256 cycles.
- The link proofs hold `enter_low` at zero, so the replay dropped at low-power entry is checked
  only in simulation (see Seed sweep).
- No top-level test sustains more than one dropped packet a cycle, because requests that match
  no state pass the check stage at most every other cycle (`eject_unit_drop_load` drives that
  case).
- A header in the first cycle after a block reset is offered only in the ejection unit bench
  (`eject_unit_first_cycle`, `eject_unit_first_cycle_traffic`), because in the block the router
  leaves reset with the interface and has nothing for a host output in that cycle.
- `top_rconn_first_cycle` cannot hold a header at a host output, so it places its RCONN_RESET
  write from the previous trial's error and needs 3 hits within 10 trials (it took 4 at every
  seed tried).
- The cover points, the torus stall probes, `top_power_gates` and `top_rconn_first_cycle` read
  internal names, so a renamed signal breaks those builds (see Internal names).
- A testbench must hold `rst_n` low over a clock edge, because Verilator fires no asynchronous
  reset for a reset low from time zero (see Reset in simulation).
- No check in CI looks for the bench loop that Verilator 5.052 miscompiles, so a new one would
  drive wrong stimulus (see Loops in the benches).
