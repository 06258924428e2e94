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
| `doc/airtime.rst` | air-time unit guide |
| `doc/tx_agg.rst` | transmit aggregator guide |
| `doc/design_review.rst` | the design review's cases, fixes and covering tests |
| `doc/models.rst` | the Murphi models and what they found |
| `doc/verification.rst` | test plan and how the tests are run |
| `sw/clm_regs.h` | C register header |

## Running

The test command, which CI runs, is

```
make lint test elab mutants
```

`make lint` runs Verilator `-Wall` and slang on both builds, `make test` builds
and runs every unit, model and top-level test and ends with one
`N passed, N failed` line, and `make elab` has Yosys read both builds and check
for latches, loops and driver faults. `make mutants` applies each planted
fault of `dv/mutants/mutants.tsv` to a copy of the tree and runs its test.
`make model` runs the Murphi models (outside CI, needs `rumur`), and `make synth` synthesizes the large build with
the OpenROAD flow on ASAP7 and times the netlist. `make test-one T=<name>` runs
one test.

In the last run here, on 8 cores, `make lint test` took about 31 minutes, most of it the
example-1 goodput run, which is over the ten-minute aim.

The flow needs Verilator 5.052, slang, Yosys with `read_slang`, Python 3 with
scapy and cryptography, and tshark. `.ci/run` installs the packages.

## Features

- Air-time unit: N_SYM for BCC and LDPC over every VHT-MCS, stream count and
  width of the build and every non-HT rate, preambles with 1 to 8 LTFs, PPDU
  and control-frame times, Duration fields and the largest PSDU for a time
  budget, pipelined at one request a cycle with a fixed 17-cycle latency.
- Transmit aggregator: planner trimmed by the TXOP, PPDU, A-MPDU, peer and
  window limits, A-MSDU builder, and a framer with VHT delimiters, CRC-8,
  CRC-32 at 64 bits a cycle, padding, EOF padding, zero-length delimiters for
  late MPDUs and the control-frame port with responses first.
- Receive deaggregator: delimiter scan with resynchronization on every
  4-octet boundary behind a header check, FCS per MPDU, header parse, address
  filter, station match in parallel, duplicate cache, staging and host buffer
  reserved at each delimiter.
- Response generator: ACK, CTS and compressed block ack at the non-HT
  reference rate lowered to the basic rate set, Duration, NAV with CF-End and
  the RTS rule.
- Transmit scoreboard and receive reorder engine: one event a cycle through a
  read, compute and write pipeline with forwarding, modulo-4,096 windows of 64,
  retries, retry limit and lifetime, BlockAckReq, hole timeout, in-order
  release.
- Channel access: EDCA for four categories with internal collisions, EIFS,
  TXOP continuation, RTS/CTS, response timeouts with CW doubling, 64-bit TSF
  and deficit round robin over each category's queues.
- Host DMA: AXI4 manager with one ID per client, at most 32 reads, reads issued
  only with landing space reserved, descriptor bursts of eight, completion
  rings with phase bits, receive buffer ring and drain.
- Staging: transmit block pool and receive circular buffer on ASAP7 SRAM
  macros, word-interleaved banks, SECDED, reset sweep, background scrub and an
  error log.
- Registers: AXI4-Lite map with a C header, table-access window, interrupts
  with coalescing and error counters.

## Measured results

| figure | target | measured | measured by |
|---|---|---|---|
| RTS/CTS/ACK/block-ack time table, 40 entries | exact | all 40 exact | `make test` (`clm_airtime`, `py_airtime`) |
| worked examples 1 to 4 (523.6, 576, 458, 1,073.6 µs) | exact | exact, also for the design's 76,160-octet PSDU | `make test` (`clm_airtime`) |
| air-time result latency | 40 cycles | 17 cycles, fixed | `make test` (`clm_airtime`) |
| block-ack TXSTART after receive end, 64 MPDUs of 11,454 octets (7,991 in the small build) | 640 cycles with CCMP on | 39 cycles in both builds, with CCMP off because crypto is not built | `make test` (`top_large_ba_latency`, `top_small_ba_latency`) |
| host read latency at peak rate, 64-octet MSDUs | stated | 1,280 cycles (4 µs), 55 to 58 cycles per MSDU against 59 needed | `make test` (`clm_dma`) |
| saturated AC_BE goodput, worked example 3 (4 PPDUs) | within 1% of S_max at the measured mean backoff (198.84 Mb/s at 7.5) | 231.66 Mb/s against 231.66 Mb/s at a measured mean backoff of -2.00 slots, 0.00%, in both builds; see the known issues | `make test` (`top_large_goodput_ex3`, `top_small_goodput_ex3`) |
| Murphi block-ack exchange | no error | 3,609,063 states, 23 s, no error | `make model` |
| Murphi reorder pipeline | no error | 1,419,911 states, 70 s, no error | `make model` |
| planted one-line faults | 30 rows, killed or proved equivalent, at most two waived | 27 killed, M27 proved equivalent, M20 and M21 waived | `make mutants` |
| synthesis, large build | 320 MHz on ASAP7 | 467,198 cells, 306,623 µm², 24 `fakeram7_2048x39`, 597 `fakeregfile_128x64`, 6 `fakeregfile_32x46`; after buffering, before placement, the reported worst slack is -23.9 ns on the path through the unbuffered reset tree, and the worst other path is 6.0 ns (slack -2.90 ns) | `make synth` |

## Known issues

Each line is a missed target, an unbuilt feature, a failing test or a known
weakness, with its reason.

| item | reason |
|---|---|
| Crypto (CCMP-128, GCMP-256, key cache, PN, replay check) is not built | later work; MPDUs are sent and received unprotected, and the review cases DR-1, R-3 and R-4 are in the specification and test plan only |
| Plan rebuild after a merge (DR-8) is not built | the aggregator ignores `tba_agg_merge_valid`; a waiting plan goes out without the newly failed MPDUs, which are retried in a later plan |
| Staging eviction for a retry that finds no room (review case R-2) is not built | it depends on the plan rebuild; a saturated category with 11,454-octet MPDUs can stall |
| Group frame with an uncorrectable staging word is reported as sent (DR-17) | the framer does not pass the ECC status of a group frame to the scoreboard |
| SymbiYosys proofs, coverage and layout are not run | they join once every unit runs at the top level; the properties exist as Verilator SVA only |
| Per-station and per-category counters are not built | only the global error and response counters exist |
| The peak-rate host read latency (4 µs, large build) has about 2% margin | measured 55 to 58 cycles per 64-octet MSDU against 59 needed in the DMA unit test |
| Receive completions from the drain carry rate 0 and the TSF at drain time | the staging header does not carry the RXVECTOR rate or the receive-start TSF |
| Transmit consumer index is exact only for completions in ring order | the DMA sets it from the last completion written |
| Staging keeps room for an 11,454-octet MPDU at every reservation | the reservation flag is computed a cycle before the length is known, so the small build loses about 11 KB of receive staging |
| Entries behind a receive staging header with an uncorrectable error get no completion and their host buffers are not returned | the drain cannot frame them |
| A drain result that arrives after its session was set up again can complete a new slot of the same SN | no session generation tag |
| The deaggregator checks the peer MPDU limit only from the second delimiter after the station is known | the first delimiter is checked against 11,454 octets |
| A received PPDU whose receive end reports an error gets no response, even with good MPDUs | the response generator treats any errored reception as unanswerable |
| CTS is also withheld while CCA is busy | stricter than the standard's NAV-only rule |
| Group-addressed frames are accepted without a BSSID check | the address filter matches RA only |
| Non-QoS and management frames share TID slot 15 of the duplicate cache | the cache is indexed by station and TID |
| Table writes to the deaggregator wait for the end of a PPDU (up to 5,484 µs), and station-table reads wait while the planner builds a plan | tables are written and read between uses |
| The transmit record RAM of the large build is 16,640 x 111 bits on register-file macros, and the reorder slot RAM 16,384 x 98 bits | area not yet checked |
| Lifetime is checked only when a failed MPDU comes up for retry | the scoreboard has no sweep of in-flight records |
| A CTS timeout counts a retry but ages no MPDU | a peer that never answers RTS loses its MPDUs by lifetime only |
| Channel access does not compare a block ack's TA or TID with the exchange | any ACK or block ack of the expected kind inside the timeout is taken |
| Top-level tests `tx_mgmt` fail in both builds (known failures) | a management frame on a category ring is sent, acknowledged and completed, but after a lost ACK it is completed with no retry; the ACK-timeout retry of a category-ring entry (DR-6) does not work at the top level |
| Top-level test `goodput_ex1` fails (known failure), so the worked-example-1 goodput target is not measured | with A-MSDUs of five 1,500-octet MSDUs at three streams the transmit path stops after 40 of 200 completions (5 PPDUs); the cause is not found. The test also takes about 30 minutes |
| In the saturated AC_BE runs the measured mean backoff is -2.00 slots | the next PPDU starts about 18 µs before AIFS plus backoff would allow after the block ack; the cause is not found, so the goodput figures below are met against S_max at the measured backoff only |
| Mutants M20 and M21 survive and are waived | equivalent in reachable states, see `dv/mutants/waivers.tsv`; M27 survives and is proved equivalent by `dv/mutants/equiv_m27.ys` |
| 320 MHz is not met after synthesis (worst data path 6.0 ns, slack -2.90 ns, first attempt) | the reorder compute stage (session RAM read, slot bypass compare) and the path from the planner's sequence-number RAM into the scoreboard's new-MPDU queue need another pipeline stage |
| The block-ack TXSTART target with CCMP on is not measured | crypto is not built, so the 39-cycle figure is without CCMP |
| The 5,000-MSDU error soak on 16 sessions and the resync rate are not measured | the soak test is not written |
| The top-level testbench builds with C++ optimization off | one testbench coroutine is about 200,000 lines and takes over 20 minutes to compile optimized; simulation is slower as a result |
| The interface specification does not give the Duration of data frames, the address fields and HT Control of transmitted data, or the rate of management frames | these follow the aggregator's guide in `doc/tx_agg.rst` for now |
| A descriptor read error on the first descriptor of an MSDU lets its continuation go out as a new MSDU | the planner keeps taking the good descriptors of a burst after an error |
| The hole timer runs during a reception, so a hole timeout shorter than a PPDU flushes a hole before its block ack | the timer restarts only when the head moves or an MPDU is stored |
