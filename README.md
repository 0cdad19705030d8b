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
  per-VC credits and ACK in headers, CARRIER words only when the replay or credit deadline of 14
  cycles would pass, keepalive carriers, bring-up by training words, loss-of-sync and
  partner-reset recovery.
- Low-power idle per link port: entry after the programmed idle count through LP_REQ, LP_ACK,
  LP_NAK and LP_CANCEL words and the PHY power sideband, withdrawal of a request when demand
  arrives before entry, wake on demand or on the partner's wake, retraining
  and replay after wake, wake errors as an interrupt source. The power manager `ck_pwr` gates the
  clocks of each port's input and output unit and of the allocators, and idle SRAM banks and
  replay buffers sleep. Every SRAM macro's clock is gated by its own access.
- Router core: two-bank input buffers with per-VC packet lists and second-packet bids,
  lookahead dimension-order and minimal-adaptive routing, dateline VC pairs, escape VCs under the
  bubble rule, separable VC and switch allocation with age priority, output holds against
  starvation and outputs reserved ahead of a packet's tail, 8 x 8 crossbar, output units with
  per-VC packet credits, reservations and a shared pool.
- Network interface: four command queues, send connections with windows, generations and 16-bit
  sequence numbers; eager messages on the ordered class; rendezvous above `EAGER_MAX` in adaptive
  mode (RTS on the ordered class, CTS on the adaptive response class, DATA on the adaptive VCs
  alternating between H0 and H1, many transfers interleaved packet by packet); AXI4 8-beat reads
  split at 4 KB; poisoned flits for read errors. At the receiver a 256-entry tracker with
  per-connection lists, DATA placed at base plus offset in any order, AXI4 writes with WSTRB,
  completions and ACKs released in sequence per connection, NACK on a full tracker, response
  space reserved for every request credit so that responses always sink, sequence-gap detection
  and message timeouts at both ends.
- APB registers for configuration, connection tables, power idle count and state, error,
  power and performance counters and one interrupt, with the C header `sw/ck_icn_regs.h`.

The interface units `ck_inject` and `ck_eject` each run on a clock gated by their own idle
output and by every input that brings them work. Not yet built: the coverage target, formal proofs of
the block's own properties (`make formal` holds only the equivalence proof of one planted fault)
and `make pnr`. See Known issues.

## Layout

| folder | contents |
|---|---|
| `rtl/` | the design, `rtl/ck_icn.f` lists it in compile order; `rtl/lint_waivers.vlt` holds every lint waiver with its reason |
| `dv/` | testbenches: `dv/router`, `dv/link`, `dv/top` (two nodes), `dv/torus` (any torus up to 4 x 4 x 2) and unit benches; bus-functional models and the reference model in `dv/common`; rumur models in `dv/model`; the planted-fault table in `dv/mutants` |
| `doc/` | `interface.rst` (ports, formats, protocol, registers), `registers.rst`, `design_review.rst`, `flow.rst` (synthesis and power flow) |
| `sw/` | `ck_icn_regs.h`, the register header for software |
| `syn/` | Yosys elaboration script, flow configuration, constraints, timing and power scripts, macro declarations |
| `scripts/` | test runner, planted-fault script, SAIF activity reader |

## Running

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the behavioural build and on the ASAP7 macro build |
| `make elab` | Yosys (read_slang) elaboration, fails on any latch other than the clock gates', a combinational loop, or an undriven or multiply driven net |
| `make test` | builds each testbench once and runs every test in `dv/*/tests.list` in parallel with Verilator, assertions on, random initial state, fixed seeds; `make test TESTS=regex` runs a subset |
| `make formal` | SymbiYosys k-induction proof that planted fault M21 is equivalent, with a cover that shows the two copies differ |
| `make mutants` | applies each planted fault of `dv/mutants/mutants.tsv` to a copy and runs its test |
| `make torus` | the 200,000-cycle 4 x 4 x 2 runs of `dv/torus/long.list` (outside CI) |
| `make synth` | OpenROAD flow synthesis of the full-size design on ASAP7 with its SRAM macros, then OpenSTA at the slow corner (outside CI) |
| `make power` | OpenSTA power of the synthesized netlist with simulated activity, loaded and idle (outside CI) |
| `make model` | rumur models of the link retry, credit and low-power protocol (outside CI) |
| `.ci/run` | lint, elab, formal, test and mutants, ending with `N passed, N failed` (224 passed, 0 failed on the last run) |

The tools are Verilator 5.052, slang 11, Yosys 0.69 with read_slang, OpenROAD flow scripts with
OpenSTA, Python 3 and rumur. The torus testbench is built with C++ optimization and one Verilator
thread (`dv/torus/build.flags`), the other testbenches without optimization, because their
timing processes take gcc too long to optimize.

## Measured results

| figure | target | measured | measured by |
|---|---|---|---|
| header through the router at zero load | at most 4 cycles | 4 cycles | `router_latency` |
| command to first flit on a torus link, memory at minimum latency | at most 14 cycles | 10 cycles | `top_latency` |
| single router, uniform random maximum packets, lowest output | 85 % on every run | 88.0 % to 91.1 % over eight seeds, 20,000-cycle window | `router_throughput`, `router_throughput_2` to `_8` |
| AXI read data channel busy, injection at full load | 95 % | 100 % eager, 100 % with rendezvous | `inject_unit_throughput`, `inject_unit_rdv_throughput` |
| AXI write channel busy, both host outputs loaded | 95 % | 99.8 % | `eject_unit_throughput` |
| link words other than headers and payload, both directions at full rate | none needed | 0.00 %, no replay-buffer stall | `link_unit_full_rate` |
| sideword errors of 1 to 3 bits that change kind or sequence | none | none (exhaustive) | `crc_distance` |
| command to first flit after every link and host port was in low power | none set | 73 cycles | `top_idle_resume` |
| rumur models of link retry, credits and low power | no error | no error in six runs (0.96 M to 7.1 M states) | `make model` |
| demand to first flit when it arrives while the link asks for low power | none set | 4 cycles (the request is withdrawn) | `link_lp_late_demand`, `link_unit_lp_withdraw` |
| 4 x 4 x 2 torus, accepted load at full offered load, adaptive mode | 55 % of bisection capacity | 47.2 % over 190,000 cycles, no loss, duplication or deadlock (31.7 % ordered-only, 17,000 cycles) | `make torus` (`torus_432_load`), `torus_432_ordered_short` |
| 4 x 4 x 2 torus, throughput loss with one flit error per 100,000 flits on every link | at most 5 % | 1.4 % (47.3 % without and 46.6 % with errors, 100,000-cycle windows, same seed) | `make torus` (`torus_432_load_errors`) |
| setup slack at 2,777 ps, ASAP7 slow corner, before placement | at least 0 | -709 ps (722,901 cells, 153,185 um2) | `make synth` |
| idle power over power under load | at most 10 % | 47.2 % (19.8 mW loaded, 9.4 mW idle) | `make power` |
| torus simulation speed, 3 x 3 x 1 and 4 x 4 x 2 | none set | about 800 and 82 cycles per second on a loaded machine | `torus_331_random`, `make torus` |

## Known issues

- Timing is not met after three attempts. `make synth` gave -1,428 ps, then -725 ps, and on the
  current design -709 ps (4,900 failing endpoints at the input buffers' bids, 353 at the VC
  allocator's age counters and 136 at the output credit state, total negative slack -1.13 us). The
  remaining path starts at an output unit's credit state, checks the registered VC choice against
  the credits in `ck_vcalloc` (about 800 ps), runs through switch allocation (about 1,500 ps) and
  ends in the grant's update of the input buffer's bids (about 1,000 ps). The earlier loop through
  the power manager's clock enables is gone, and the counters of `ck_csr` now pass (+53 ps). A
  synthesis of `ck_router` alone (not a make target) had given +615 ps, and the cause of the
  difference from the block-level run is not known. The credit check has since moved into the
  registered VC choice and the bid update now follows the grant by a cycle, which takes that path
  apart. The figures above are from before that change, and no synthesis of it has finished yet.
- Idle power is 47.2 % of loaded power against the 10 % target (`make power` on the netlist of the
  -709 ps run, 2 x 2 x 2 torus activity, node 4, 40 % offered load 19.8 mW, idle with every port
  in low power 9.4 mW). The previous netlist, without the interface clock gates, gave 65.4 %, and
  the first figure from two-node activity 71.9 %. At idle, SRAM macro leakage is 3.2 mW (34.5 % of
  idle power), the links draw 2.3 mW, the output units 1.2 mW and `ck_inject` 1.1 mW, and 3.8 mW
  is sequential power of flops that stay on the free-running clock in the input and output units
  and the links. Leakage is 4.8 mW, about half of the idle figure, so the target needs SRAM banks
  powered down rather than asleep, and clock gates on the rest of each port, which the
  specification's power section would have to provide. The activity comes from the design as of
  the interface clock gates, one change older than the netlist.
- The 4 x 4 x 2 torus accepts 47.2 % of bisection capacity at full offered load against the target
  of 55 % (`make torus`). The routers hold injection back: link inputs hold a packet without a
  grant in 62 to 69 % of cycles while the X and Y links carry 0.47 to 0.48 flits per cycle. One
  AXI read and one write beat per cycle per node cap this message mix at 58.9 %. The short CI row
  `torus_432_errors_short` uses windows of 6,000 and 8,000 cycles, too short to give a meaningful
  loss figure (it reports a gain).
- The torus testbench numbers messages at acceptance, the specification at issue. The two agree
  because no torus test resets a connection with commands still queued.
- In the torus testbench's hierarchical build, random initial values can raise a gated clock
  before the first reset reaches the flops, so the testbench switches the design's assertions on
  only after eight cycles of reset.
- `router_second_bid` fails and is listed as a known failure. It expects the second packet of a VC
  to leave while its head waits on an output that its own input holds. The Router section says
  that an input holding an output makes no other bid until the hold becomes a grant.
- Demand that arrives after a side has committed to low power still costs up to about 630 cycles,
  set by the PHY's 256-cycle entry limit.
- Planted test faults (`dv/mutants/mutants.tsv`, deliberate test bugs applied to copies): every
  row is killed except M06 and M21. M06 is waived as equivalent with its reason, not proved. M21
  (a reset value in the link receiver) is proved equivalent by k-induction on the receiver (`make
  formal`, run by `.ci/run`); the step from the receiver to `ck_link` is argued from its readers,
  not proved. M27 is killed only through the design's own assertion in the eject unit bench,
  because no difference reaches the ports of `ck_icn`.
- A CTS or NACK still waits one cycle in the header stage when an ACK enters the response queue in
  the same cycle.
- Message timeouts are detected up to 66 cycles late. A block delivered twice to one tracker entry
  is not detected.
- `.ci/run` took 12.7 minutes on a clean clone with an empty HOME on 8 cores (224 passed, 0
  failed, with the known failure `router_second_bid` and the two waived planted faults reported),
  against an aim of ten minutes.
