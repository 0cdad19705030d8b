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
- Low-power idle per link port: entry after the programmed idle count through LP_REQ, LP_ACK and
  LP_NAK words and the PHY power sideband, wake on demand or on the partner's wake, retraining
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

Not yet built: the coverage and formal targets and `make pnr`. The network interface is not
clock gated. See Known issues.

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
| `make mutants` | applies each planted fault of `dv/mutants/mutants.tsv` to a copy and runs its test |
| `make torus` | the 200,000-cycle 4 x 4 x 2 runs of `dv/torus/long.list` (outside CI) |
| `make synth` | OpenROAD flow synthesis of the full-size design on ASAP7 with its SRAM macros, then OpenSTA at the slow corner (outside CI) |
| `make power` | OpenSTA power of the synthesized netlist with simulated activity, loaded and idle (outside CI) |
| `make model` | rumur models of the link retry, credit and low-power protocol (outside CI) |
| `.ci/run` | lint, elab, test and mutants, ending with `N passed, N failed` (191 passed, 0 failed on the last run) |

The tools are Verilator 5.052, slang 11, Yosys 0.69 with read_slang, OpenROAD flow scripts with
OpenSTA, Python 3 and rumur. The torus testbench is built with C++ optimization and Verilator
threads (`dv/torus/build.flags`), the other testbenches without optimization, because their
timing processes take gcc too long to optimize.

## Measured results

| figure | target | measured | measured by |
|---|---|---|---|
| header through the router at zero load | at most 4 cycles | 4 cycles | `router_latency` |
| command to first flit on a torus link, memory at minimum latency | at most 14 cycles | 10 cycles | `top_latency` |
| single router, uniform random maximum packets, lowest output | 85 % on every run | 87.7 % to 91.3 % over eight seeds, 20,000-cycle window | `router_throughput`, `router_throughput_2` to `_8` |
| AXI read data channel busy, injection at full load | 95 % | 100 % eager, 100 % with rendezvous | `inject_unit_throughput`, `inject_unit_rdv_throughput` |
| AXI write channel busy, both host outputs loaded | 95 % | 99.8 % | `eject_unit_throughput` |
| link words other than headers and payload, both directions at full rate | none needed | 0.00 %, no replay-buffer stall | `link_unit_full_rate` |
| sideword errors of 1 to 3 bits that change kind or sequence | none | none (exhaustive) | `crc_distance` |
| command to first flit after every link and host port was in low power | none set | 73 cycles | `top_idle_resume` |
| rumur models of link retry, credits and low power | no error | no error in five runs (1.2 M to 7.1 M states) | `make model` |
| 4 x 4 x 2 torus, accepted load at full offered load | 55 % of bisection capacity | 32.8 % in ordered-only mode, 17,000-cycle window | `torus_432_load_short` |
| 4 x 4 x 2 torus, throughput loss with one flit error per 100,000 | at most 5 % | -4.4 % (a gain) in ordered-only mode over 6,000 and 8,000-cycle windows, too short to settle | `torus_432_errors_short` |
| setup slack at 2,777 ps, ASAP7 slow corner, before placement | at least 0 | -1,428 ps (669,804 cells, 147,778 um2) | `make synth` |
| idle power over power under load | at most 10 % | 71.9 % (two-node activity, see Known issues) | `make power` |
| torus simulation speed, 3 x 3 x 1 | none set | about 1,200 cycles per second | `torus_331_random` |

## Known issues

- Timing is not met. `make synth` (run on the design before the last router and interface
  changes) gives a worst setup slack of -1,428 ps. Every failing path starts at the input
  buffer's joined-slot state, runs through switch allocation (about 2 ns) and ends in a register
  updated by the grant in the same cycle: the input buffer's bids, the VC allocator's age
  counters, the output credit state and the per-port counters of `ck_csr` (-1,194 ps). The
  allocator has since been reworked to arbitrate from registered state only, and a per-unit
  estimate puts the path at about 3.4 ns against 2.7 ns. A second step, registering the VC
  allocator's choices one cycle ahead, is not in the design. `make synth` has not been rerun on
  the current design. About 600 ps of the reported path is a serial buffer chain that placement
  would replace by a tree.
- Idle power is 71.9 % of loaded power against the 10 % target (`make power`). That run took
  its activity from the two-node top testbench, and its idle case never programs `PWR_IDLE`, so
  no port entered low power. The fake SRAM libraries charge energy on every clock edge, which
  gave 24 mW of the first estimate. The macro clocks are now gated by their access, and the
  per-port clock gating of `ck_pwr` is in the design, but neither is in a power figure yet. The
  torus testbench's power run (`dv/torus/tb_power.f`) has not been used for `make power`.
- The 4 x 4 x 2 torus accepts 32.8 % of bisection capacity in ordered-only mode against the
  target of 55 %. The 200,000-cycle runs of `make torus`, the adaptive-mode runs and the loss
  under link errors have not been completed. A 4 x 4 x 2 run simulates about 55 cycles per
  second on a loaded machine, so a 200,000-cycle run takes about an hour.
- Four torus tests fail and are listed as known failures in `dv/torus/tests.list`, none yet
  diagnosed. `torus_tracker_full`: once the trackers fill (257 messages open), no packet is
  delivered for 20,000 cycles. `torus_old_gen`: a 64 KB rendezvous after a connection reset at
  both ends stops with its packets from 25 on never delivered. `torus_resets`: after a node
  reset, a receive completion reports a sequence gap for a message that the reference model does
  not count as lost. `torus_transit_reset`: the messages of node 0 are accepted but never issued,
  and the testbench's watchdogs do not end the run, which stops at the runner's time limit.
  The rendezvous tests on 3 x 3 x 1 and 2 x 2 x 2 (random mixes, DATA arriving out of order, an
  eager completion held behind an earlier rendezvous, and adaptive packets dropping to escape)
  pass.
- In the torus testbench's hierarchical build, random initial values can raise a gated clock
  before the first reset reaches the flops, so the testbench switches the design's assertions on
  only after eight cycles of reset.
- `router_second_bid` fails: a second packet of a VC no longer leaves while its head waits on
  an output held by another input, since outputs are reserved ahead of a packet's tail.
  Throughput still meets the target on all eight seeds.
- `link_lp_crc_credit` fails. When a NAK crosses an LP_ACK, the side that sent LP_ACK ends its
  wait and stays up while the other side enters low power. The awake side then sees `lock` fall,
  retrains and raises a retrain interrupt, and the link is out for about 1,070 cycles (nothing is
  lost). During that retraining the link raises `lp_req` for its wake pulse while it sends
  TRAIN words, which the specification does not allow.
- Demand that arrives just after LP_REQ has left waits for both PHYs to enter and wake again,
  about 630 cycles plus the wake delay, instead of cancelling the entry. No test measures it.
- The network interface is not clock gated, because its command, APB and AXI inputs would each
  have to raise an enable in the cycle they arrive.
- A CTS or NACK still waits one cycle in the header stage when an ACK enters the response queue
  in the same cycle. The two-node burst of 64 rendezvous messages each way, written from the
  review case, is not yet a test.
- Planted test faults (`dv/mutants/mutants.tsv`, deliberate test bugs applied to copies): one
  row left the table because its line is gone, and the interface and the power manager drew one
  new row each, so the table holds 30 rows. M10 and M21 survive and are listed in the table's
  open column. M06 and M27 are waived as equivalent in effect, each with its reason, but neither
  is proved.
- Message timeouts are detected up to 66 cycles late. A block delivered twice to one tracker
  entry is not detected.
- `.ci/run` took 20.7 minutes on a clean clone with an empty HOME on 8 cores (191 passed, 0
  failed, with 6 known test failures and 2 open planted-fault survivors reported), against an aim
  of ten minutes. The testbenches are built once and tests and planted faults share the cores.
  The known failure `torus_transit_reset` alone runs to the runner's 900-second limit.
