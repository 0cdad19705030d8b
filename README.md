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
  per-VC credits and ACK in headers and carrier words, keepalive carriers, bring-up by training
  words, loss-of-sync recovery and partner-reset recovery (poisoned filler, credit counts rebuilt
  from one training word).
- Router core: two-bank input buffers with per-VC packet lists and second-packet bids,
  lookahead dimension-order and minimal-adaptive routing, dateline VC pairs, escape VCs under the
  bubble rule, separable VC and switch allocation with age priority and output holds against
  starvation, 8 x 8 crossbar, output units with per-VC packet credits, reservations and a shared
  pool.
- Network interface: four command queues, send connections with windows, generations and 16-bit
  sequence numbers, eager messages on the ordered class, AXI4 8-beat reads split at 4 KB, a
  staging buffer that takes a beat and gives a flit every cycle, poisoned flits for read errors;
  at the receiver a 256-entry tracker with per-connection lists, AXI4 writes with WSTRB,
  completions in sequence per connection, ACK and NACK, sequence-gap detection and message
  timeouts at both ends.
- APB registers for configuration, connection tables, counters and one interrupt, with the C
  header `sw/ck_icn_regs.h`.

Not yet built: the rendezvous and adaptive message transfers in the network interface (every
message is sent eager), the power manager, the 4 x 4 x 2 torus testbench, synthesis, layout,
coverage and formal targets. See Known issues.

## Layout

| folder | contents |
|---|---|
| `rtl/` | the design, `rtl/ck_icn.f` lists it in compile order; `rtl/lint_waivers.vlt` holds every lint waiver with its reason |
| `dv/` | testbenches: `dv/router`, `dv/link`, `dv/top` and unit benches, bus-functional models and the reference model in `dv/common`, the rumur model in `dv/model`, the mutant table in `dv/mutants` |
| `doc/` | `interface.rst` (ports, formats, protocol, registers), `design_review.rst` |
| `sw/` | `ck_icn_regs.h`, the register header for software |
| `syn/` | Yosys elaboration script and macro declarations |
| `scripts/` | test runner and mutant script |

## Running

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the behavioural build and on the ASAP7 macro build |
| `make elab` | Yosys (read_slang) elaboration, fails on any latch other than the clock gate's, a combinational loop, or an undriven or multiply driven net |
| `make test` | builds and runs every test in `dv/*/tests.list` with Verilator, assertions on, random initial state, fixed seeds; `make test TESTS=regex` runs a subset |
| `make mutants` | applies each planted fault of `dv/mutants/mutants.tsv` to a copy and runs its test |
| `make model` | rumur model of the link retry and credit protocol (outside CI) |
| `.ci/run` | lint, elab, test and mutants, ending with `N passed, N failed` (118 passed, 0 failed on the last run, with 3 known test failures and 7 open survivors reported) |

The tools are Verilator 5.052, slang 11, Yosys 0.69 with read_slang, Python 3 and rumur.

## Measured results

Figures from the tests named, run with `make test` on the design as it stands.

| figure | target | measured | test |
|---|---|---|---|
| header through the router at zero load | at most 4 cycles | 4 cycles | `router_latency` |
| command to first flit on a torus link, memory at minimum latency | at most 14 cycles | 10 cycles | `top_latency` |
| single router, uniform random maximum packets, lowest output | 85 % | 85.3 % (seed 1) | `router_throughput` |
| AXI read data channel busy, injection at full load | 95 % | 100 % | `inject_unit_throughput` |
| AXI write channel busy, both host outputs loaded | 95 % | 99.8 % | `eject_unit_throughput` |
| sideword errors of 1 to 3 bits that change kind or sequence | none | none (exhaustive) | `crc_distance` |
| rumur model of link retry and credits | no error | no error in 3 runs (1.2 M, 4.6 M and 1.0 M states, 3 minutes) | `make model` |
| 4 x 4 x 2 torus, accepted load and loss under errors | 55 %, 5 % | not run | none yet |
| idle power over power at 40 % load | 10 % | not run | none yet |

## Known issues

- The rendezvous (RTS, CTS, adaptive DATA) is not built in the network interface, so every
  message is sent eager on the ordered class and arriving RTS, CTS or DATA packets are dropped
  and counted. The router core itself routes adaptive and escape VCs.
- The power manager is not built. `phy_tx.lp_req` is held low and `link_wake_replay` is listed as
  a known failure because no low-power state can be entered.
- `top_node_reset` fails: after node 1 is reset in mid-traffic, a request it sends carries a
  sequence number that the reference model does not expect, and the data of two messages are
  then matched to the wrong messages. Not yet diagnosed, so it may be in the design or in the
  reference model.
- The router throughput target is met with little margin: 85.3 % on the listed seed. In
  development runs of the same test on other seeds the lowest output ranged from 83.5 % to
  88.6 %, below 85 % on two seeds of ten.
- Carrier words take about a fifth of the link's words when both directions run at full rate,
  because an ACK or credit change forces a carrier after two cycles without a header. This was
  counted in a development run of `link_unit_full_rate`, which does not report it. It will cost
  torus throughput.
- `lost_packet` counts only the packet cut at each end of a partner reset; whole packets dropped
  from the replay buffer are counted as `lost_word`.
- The interface issues at most 64 messages at a time over all connections, so one sender cannot
  fill a receiver's 256 tracker entries. The NACK test runs on a build with a 32-entry tracker.
  A single stream to one destination keeps the AXI read channel 89 % busy (8 of 9 cycles).
- Message timeouts are detected up to 66 cycles late.
- Resetting a transit node can lose messages between two other nodes. The receiver reports the
  sequence gap and both ends time out, but the three-node test of this case is not written.
- The 4 x 4 x 2 torus run, synthesis and timing at 360 MHz, power, layout, coverage and formal
  proofs have not been run. Allocation timing in one 2.78 ns cycle is the main timing risk.
- Planted test faults (`dv/mutants/mutants.tsv`, deliberate test bugs applied to copies): 29 of
  the 30 are drawn, the power manager's one waits for that unit. Six survivors have no killing
  test yet and are listed in the table's open column (M09, M16, M17, M20, M21, M26), one (M27)
  is thought equivalent but not proved, and one (M06) is waived as equivalent with its reason.
  `make mutants` reports the open rows as known issues.
- `top_nack_window` fails: with the 32-entry tracker full, no NACK is sent and no message
  completes, even after completions are released. Reading `ck_eject_msg` shows one cause: a
  header, a NACK included, waits while a completed entry of its connection, or any completed
  entry in the NACK's case, waits in the release stage for the completion port. Request ejection
  can so wait on the completion port, against the protocol rule. Not yet fixed, and the hang after
  the release is not yet explained.
- `.ci/run` took 17 minutes on a clean clone (9 for lint, elab and tests, 8 for the planted
  faults), above the ten-minute aim, because every planted fault needs a testbench build.
- Test binaries are built without C++ optimization, because the testbenches' timing processes
  become single functions that gcc takes over half an hour to optimize. The top-level tests run
  at several hundred cycles per second.
