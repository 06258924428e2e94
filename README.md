# Crestone-LMAC

Crestone-LMAC is the lower MAC of an 802.11ac radio, in synthesizable
SystemVerilog. It sits between a baseband PHY and host memory and runs on one
320 MHz clock. One top module, `clm_lmac`, is built as a large access-point
build (4 streams, 160 and 80+80 MHz, 128 stations, 256 block-ack sessions each
way) or a small client build (2 streams, 80 MHz, 8 peers, 16 sessions) by the
parameter `SMALL_BUILD`.

```
                 +------------------------------------------------------------+
   AXI4-Lite --->| clm_regs  (configuration, tables, doorbells, interrupts)   |
                 +------------------------------------------------------------+
                       |  cfg, table writes                 |
  +--------+     +-----v------+   +-----------+   +---------v-+   +----------+
  |        |<----| clm_tx_agg |<--| clm_tx_ba |<--|clm_chan_  |   |clm_      |
  |        |     | plan/build |   | scoreboard|   | access    |   |airtime   |
  |  PHY   |     | framer     |   +-----------+   | EDCA, TSF |   |N_SYM,    |
  |        |     +-----^------+                   +-----^-----+   |Duration  |
  | TX/RX  |           |  staging                       |         +----------+
  | vector |     +-----+------+   +-----------+   +-----+-----+
  | 64-bit |---->|clm_rx_deagg|-->|clm_rx_    |   | clm_resp  |
  | stream |     | delimiters |   | reorder   |-->| ACK, CTS, |
  |  CCA   |     | FCS, filter|   +-----------+   | block ack |
  +--------+     +-----+------+         |         +-----------+
                       v                v
                 +------------+   +-----------------------------+
                 | clm_stage  |<->| clm_dma (AXI4 manager)      |---> host memory
                 +------------+   +-----------------------------+
```

## Documents

| document | contents |
|---|---|
| `doc/interface.rst` | ports, PHY and host interfaces, descriptor and completion layouts, tables, registers, reset and errors |
| `doc/registers.rst` | register map, included in the interface specification |
| `doc/design.rst` | units and the connections between them |
| `doc/design_review.rst` | the design review's cases, fixes and covering tests |
| `doc/models.rst` | the Murphi models and what they found |
| `doc/verification.rst` | test plan and how the tests are run |
| `sw/clm_regs.h` | C register header |

## Running

The test command, which CI runs, is

```
make lint test elab
```

`make lint` runs Verilator `-Wall` and slang on both builds, `make test` builds
and runs every unit, model and top-level test and ends with one
`N passed, N failed` line, and `make elab` has Yosys read both builds and check
for latches, loops and driver faults. `make model` runs the Murphi models
(outside CI, needs `rumur`), and `make synth` synthesizes the large build with
the OpenROAD flow on ASAP7 and times the netlist. `make test-one T=<name>` runs
one test.

The flow needs Verilator 5.052, slang, Yosys with `read_slang`, Python 3 with
scapy and cryptography, and tshark. `.ci/run` installs the packages.

## Features

## Measured results

## Known issues
