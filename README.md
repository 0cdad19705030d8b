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

Filled in at the end of each landing from the test results below.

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
| `.ci/run` | lint, elab, test and mutants, ending with `N passed, N failed` |

The tools are Verilator 5.052, slang 11, Yosys 0.69 with read_slang, Python 3 and rumur.
