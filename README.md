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
| `doc/crypto.rst` | crypto unit guide |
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
and runs every unit, model, top-level and two-block loopback test and ends with
one `N passed, N failed, N known failures` line, and `make elab` has Yosys read
both builds and check for latches, loops and driver faults. `make mutants`
applies each planted fault of `dv/mutants/mutants.tsv` to a copy of the tree
and runs its test. `make model` runs the Murphi models (outside CI, needs
`rumur`), and `make synth` synthesizes the large build with the OpenROAD flow
on ASAP7, times the netlist after a coarse placement and buffering, and prints
a table per unit. `make soak` runs the two-block soak at 2,500 MSDUs each way,
outside CI. `make test-one T=<name>` runs one test.

In the last run here, on 8 cores shared with a synthesis run, `make test` ran
29 unit benches, 6 model tests, 87 top-level runs on the two top builds and
the two loopback runs in about 21 minutes, and the whole `.ci/run` took
about 31 minutes. The longest runs are the two-block soak (about 17 minutes)
and the example-1 goodput run (about 11 minutes).

The flow needs Verilator 5.052, slang, Yosys with `read_slang`, Python 3 with
scapy and cryptography, and tshark. `.ci/run` installs the packages.

## Features

- Air-time unit: N_SYM for BCC and LDPC over every VHT-MCS, stream count and
  width of the build and every non-HT rate, preambles with 1 to 8 LTFs, PPDU
  and control-frame times, Duration fields and the largest PSDU for a time
  budget, pipelined at one request a cycle with a fixed 17-cycle latency.
- Transmit aggregator: planner trimmed by the TXOP, PPDU, A-MPDU, peer and
  window limits, plan rebuild after a merge for a plan not yet offered, A-MSDU
  builder, and a framer with VHT delimiters, CRC-8, CRC-32 at 64 bits a cycle,
  padding, EOF padding, zero-length delimiters for late MPDUs and the
  control-frame port with responses first.
- Receive deaggregator: delimiter scan with resynchronization on every
  4-octet boundary behind a header check, FCS per MPDU, header parse, address
  filter with the BSSID check for group data, station match in parallel,
  duplicate cache, staging and host buffer reserved at each delimiter.
- Response generator: ACK, CTS (on the NAV alone) and compressed block ack at
  the non-HT reference rate lowered to the basic rate set, Duration, NAV with
  CF-End and the RTS rule. A session MPDU is acknowledged only when the reorder
  engine stores it or finds it a duplicate.
- Transmit scoreboard and receive reorder engine: one event a cycle through a
  read, compute and write pipeline with forwarding, modulo-4,096 windows of 64,
  retries, retry limit and a lifetime sweep, RTS failures charged to the plan,
  BlockAckReq, hole timeout held during a reception, setup count on drain
  results, in-order release.
- Channel access: EDCA for four categories with internal collisions, EIFS,
  starts on slot boundaries, TXOP continuation, RTS/CTS, response timeouts with
  CW doubling, block acks matched by station and TID, 64-bit TSF and deficit
  round robin over each category's queues.
- Crypto unit: CCMP-128 and GCMP-256 engines for each direction (two AES rounds
  a cycle, CBC-MAC and GHASH in 32-bit digits), key cache with two pairwise
  slots per station and four group slots written through the table window, PN
  allocation and replay counters per slot and TID. It is instantiated, but no
  MPDU passes through it yet (see the known issues).
- Host DMA: AXI4 manager with one ID per client, at most 32 reads, reads issued
  only with landing space reserved, descriptor bursts of eight, completion
  rings with phase bits, a completion ring halted by a write error, an exact
  transmit consumer index for completions out of ring order, receive buffer
  ring and drain.
- Staging: transmit block pool and receive circular buffer on ASAP7 SRAM
  macros, word-interleaved banks, SECDED, reset sweep, background scrub and an
  error log. Receive entries keep their start and length in flops, so an
  uncorrectable header word costs only its own entry, and reservations take
  the length the delimiter gives. An uncorrectable word in an MPDU on air
  forces a bad FCS on it.
- Registers: AXI4-Lite map with a C header, table window, completion
  interrupts coalesced by count and by time, and error, per-category and
  per-station counters, the per-station ones in a RAM behind a read-modify-write
  pipeline that takes one update a cycle.

## Measured results

| figure | target | measured | measured by |
|---|---|---|---|
| RTS/CTS/ACK/block-ack time table, 40 entries | exact | all 40 exact | `make test` (`clm_airtime`, `py_airtime`) |
| worked examples 1 to 4 (523.6, 576, 458, 1,073.6 µs) | exact | exact, also for the design's 76,160-octet PSDU | `make test` (`clm_airtime`) |
| air-time result latency | 40 cycles | 17 cycles, fixed | `make test` (`clm_airtime`) |
| block-ack TXSTART after receive end, 64 MPDUs of 11,454 octets (7,991 in the small build) | 640 cycles with CCMP on | 39 cycles in both builds, with CCMP off because no MPDU passes through the crypto unit yet | `make test` (`top_large_ba_latency`, `top_small_ba_latency`) |
| transmit at the peak PHY rate, 1,500-octet MSDUs in A-MSDUs | 3,466.7 and 866.7 Mb/s PHY rate sustained | no zero-length delimiter and no underrun in 3 PPDUs; MSDU rate on air 2,688.0 Mb/s (large) and 787.9 Mb/s (small) | `make test` (`top_large_tx_peak`, `top_small_tx_peak`) |
| crypto engine throughput per direction, 1,500- and 64-octet MSDUs | 433 MB/s (large), 108 MB/s (small) | CCMP-128 985.6 and 553.5 MB/s, GCMP-256 721.8 and 538.9 MB/s, unit bench only | `make test` (`clm_crypto`) |
| host read latency at peak rate, 64-octet MSDUs | stated | 1,280 cycles (4 µs), 55 to 58 cycles per MSDU against 59 needed | `make test` (`clm_dma`) |
| saturated AC_BE goodput, worked example 3, 32 PPDUs | within 1% of S_max at the measured mean backoff (198.84 Mb/s at 7.5) | large 201.97 Mb/s at a mean backoff of 6.46 slots over 31 gaps, small 195.48 Mb/s at 8.65 slots, 0.00% from S_max in both | `make test` (`top_large_goodput_ex3`, `top_small_goodput_ex3`) |
| saturated AC_BE goodput, worked example 1, 32 PPDUs | within 1% of S_max at the measured mean backoff (896.73 Mb/s at 7.5) | 759.93 Mb/s at a mean backoff of 20.88 slots over 31 gaps, 0.00% from S_max; the test fails on the TXOP-start check, see the known issues | `make test` (`top_large_goodput_ex1`) |
| two-block error soak, 16 sessions, both directions at once, 5% bad FCS, 1% bad delimiters, 2% lost block acks, 1 SLVERR per 1,000 reads | 5,000 MSDUs, each delivered once and in order or reported dropped | 500 MSDUs (250 each way): 481 delivered once and in order, 19 reported dropped (18 retry limit, 1 fetch error), no duplicate, no corrupted octet, none unaccounted | `make test` (`loop_soak`) |
| resynchronization after a corrupted delimiter | 99% | 7 of 7 (100%) in `loop_soak`, with one further case not counted because the next MPDU was not heard, and 61 of 61 in two one-way soaks of 2,500 MSDUs on an earlier tree | `make test` (`loop_soak`) |
| Murphi block-ack exchange | no error | 3,609,063 states, 23 s, no error | `make model` |
| Murphi reorder pipeline (without the timing stage) | no error | 1,419,911 states, 70 s, no error | `make model` |
| planted one-line faults | 30 rows, killed or proved equivalent, at most two waived | 32 rows (30 drawn over the first units, 2 for the crypto unit): 28 killed, M27 and M32 proved equivalent, M20 and M21 waived | `make mutants` |
| synthesis, large build | 320 MHz on ASAP7 | 780,513 cells, 95,847 flops, 785 macros, 405,990 µm²; at the slow corner after a coarse placement and buffering the worst slack is -294 ps (a 3.42 ns path) in the transmit scoreboard, and every other unit meets 3.125 ns (table below) | `make synth` |

Figures per unit from `make synth` (large build, slow corner, timed after a coarse
initial placement and buffering, not after the placed flow):

| unit | cells | flops | macros | area (um2) | worst slack (ps) |
|---|---|---|---|---|---|
| u_tx_ba | 119,580 | 11,033 | 414 | 127,555 | -294 |
| u_stage | 78,327 | 11,956 | 24 | 90,731 | 919 |
| u_rx_reorder | 49,112 | 4,484 | 202 | 78,583 | 515 |
| u_crypto | 211,452 | 14,491 | 51 | 39,172 | 798 |
| u_rx_deagg | 83,436 | 18,025 | 32 | 22,064 | above 1312 |
| u_dma | 64,905 | 10,148 | 36 | 17,433 | above 1312 |
| u_tx_agg | 87,638 | 12,299 | 19 | 16,809 | 849 |
| u_regs | 32,323 | 5,255 | 4 | 5,512 | 1117 |
| u_chan_access | 35,326 | 5,159 | 3 | 5,508 | 1252 |
| u_airtime | 14,279 | 2,137 | 0 | 2,004 | above 1312 |
| top | 2,557 | 583 | 0 | 395 | 1163 |
| u_resp | 1,578 | 277 | 0 | 224 | above 1312 |
| total | 780,513 | 95,847 | 785 | 405,990 | -294 |

## Known issues

Each line is a missed target, an unbuilt feature, a failing test or a known
weakness, with its reason.

| item | reason |
|---|---|
| No MPDU passes through the crypto unit, so frames are sent and received unprotected | the builder, planner, scoreboard, drain and reorder release are not yet connected to the engines, the PN port or the replay check; the review cases DR-1, R-3 and R-4 have no top-level test |
| Planner MPDU lengths leave out the security header and MIC, and the plan and record `key_slot` fields are 3 bits against a 9-bit slot number | both are needed before the builder can protect frames |
| The station entry names no transmit key ID | the pairwise slot (2 x station + key ID) cannot be chosen yet |
| Key tables are write-only and no register shows a slot's generation | `top_*_key_write` reads the key cache by hierarchical reference |
| The crypto unit's 4-bit key generation wraps after 16 writes of one slot | an MPDU held across exactly 16 rewrites of its slot would pass the old-key check |
| The block-ack TXSTART target with CCMP on is not measured | crypto is not in the data path, so the 39-cycle figure is without CCMP |
| The GCM-256 standard vector is checked on the AES and GHASH units only | its AAD is not an MPDU header; GCMP-256 MPDUs are checked against Python `cryptography` |
| Top-level tests `tx_retry_cont` and `tx_retry_next` fail in both builds (known failures) | a plan is rebuilt after a merge only if channel access has not yet been offered it; withdrawing an offered plan stopped saturated AC_BE traffic, cause not found; a TXOP continuation starts at the block ack's receive end, before the merge arrives |
| A plan rebuilt after a merge charges each of its new MPDUs one retry and sets their Retry bit | the discard reports unsent MPDUs to the scoreboard as late so that they return in SN order; repeated rebuilds can drop MPDUs never sent |
| Top-level tests `tx_rts_noanswer` fail in both builds (known failures) | the silent station's MPDUs are dropped after two RTS failures, not three, because of the rebuild charge above |
| Top-level tests `tx_txop_rts` fail in both builds (known failures) | the RTS of a TXOP starts 44 cycles after the slot boundary, because its Duration is asked of the air-time unit after the win; the small build also stops after 10 of 12 MSDUs |
| Top-level tests `tx_collision` fail in both builds (known failures) | after each category's first PPDU the transmit path stops at 8 of 16 completions; cause not found |
| Staging eviction for a retry that finds no room (review case R-2) is not built | a category holds staging only for its current plan; untested |
| A window-full session can still be parked by channel access | a merge's queue event that arrives after the planner reported the session empty, but before channel access dropped it, is not relisted (race in `clm_ca_drr`, found by reading the code) |
| `tx_window_full` passes with the replan fix taken out | only the aggregator unit case `window_wake` catches that fault |
| A category-ring retry whose descriptor refetch returns a read error is planned with no station read | its rate and address are those of an earlier plan (found by reading the code) |
| The aggregator's late reports enter the scoreboard's event queue without backpressure, and the scoreboard signals a merge even when nothing failed | the queue gives the aggregator no ready signal; a rebuild can fire with no failed MPDU |
| A TXOP start handed to the transmitter just before a reception begins cannot be withdrawn | a PHY that holds the request through the reception would send it ahead of the response that reception needs (found by reasoning) |
| A peer that never answers keeps a BlockAckReq due, and a BlockAckReq already handed to channel access is sent even if a block ack has since cleared it | it is sent again every BAR_TIMEOUT until the session is torn down; channel access holds one BlockAckReq per category until sent |
| A test of two stations sharing one category under deficit round robin is not written | the PHY model answers one peer address only |
| Descriptor and buffer-ring read errors halt their ring, a failed refetch completes with `TXS_FETCH_ERROR` without retry to the limit, and the test `host_read_err` is not written | the per-descriptor error report and refetch retry are not built |
| Group frame with an uncorrectable staging word is reported as sent (DR-17) | the framer does not pass the ECC status of a group frame to the scoreboard |
| Top-level tests `host_rx_ecc` fail in both builds (known failures) | after a session MPDU is dropped with `RXS_ECC`, the block ack for the next A-MPDU of that session is not started and `a_response_bound` fires; cause not found |
| Receive completions of session MPDUs carry rate, RSSI and TSF as 0 | the reorder engine builds them and its slot record does not keep the staging entry's fields; MPDUs outside sessions carry them |
| Receive staging holds at most 64 MPDUs from delimiter to drain | entry headers are kept in a 64-entry flop queue so a bad header word loses no entry |
| Per-station transmit octets read 0, so `cnt_pending` fails in both builds (known failures) | the transmit completion request carries no MPDU length to the counters |
| CNT_REPLAY and CNT_MIC_FAIL read 0, and ignored foreign ACKs and block acks are not counted | crypto is not in the data path; `foreign_ignored` reaches the register block, which does not count it |
| Per-station counters count only MPDUs of sessions | receive completions of other MPDUs are written inside the DMA, and a category-ring frame names its station only in its descriptor |
| CNT_NO_BUFFER counts received ACKs and block acks while no receive buffer is free | control frames use no buffer by the specification |
| Rewriting a transmit session entry while completions of its earlier use are in flight counts them for the new station | the session-to-station map changes when the window command starts |
| The receive counter queue can overflow (assertion `a_rx_kept`) if receive completions change station every cycle beside transmit completions | the pipeline takes one update a cycle and merges only same-station events; no unit produces this pattern |
| Setup or teardown discards MPDUs whose drain result has already arrived, without completions or buffer return, and a fifth stale drain result of an earlier setup is lost | the session word is reset at setup; the stale-result queue holds four |
| Flushed completions of an earlier setup carry the station and TID of the current session entry | the drain result carries no station or TID |
| The reorder answer for a released SN still inside the window is "duplicate", so it is acknowledged | the reference model answers "old" for any SN behind the release head; the specification does not settle which and no test covers it |
| The deaggregator checks the peer MPDU limit only from the second delimiter after the station is known | the first delimiter is checked against 11,454 octets |
| Session setup and teardown under full traffic (DR-5) has no top-level test | the reorder unit test covers teardown and setup with drain results in flight |
| The Murphi reorder pipeline model leaves out the register stage added for timing | with it the model did not finish in five minutes here; the reorder unit test covers forwarding through the stage |
| Table writes to the deaggregator wait for the end of a PPDU (up to 5,484 µs), and station-table reads wait while the planner builds a plan | tables are written and read between uses |
| Two coverage gaps in the scoreboard bench: a new MPDU written to a record the lifetime sweep is reading, and a full BlockAckReq queue | planted faults in both places pass the bench |
| The AES S-box is a constant table of about 570 cells, and 160 of them are 35% of the crypto unit's area | a tower-field S-box would be smaller but deeper |
| `clm_regs.sv` (977 lines) and `clm_tx_plan.sv` (about 770) are over the 600-line guideline | not split yet |
| SymbiYosys proofs, coverage and layout are not run | they join CI once the crypto unit runs at the top level; the reorder unit has no window-size parameter for the proofs at window 8, and the properties exist as Verilator SVA only |
| Top-level test `goodput_ex1` fails (known failure) | every A-MSDU PPDU of the example is above the RTS threshold, and each RTS starts 46 cycles off the slot grid for the same reason as `tx_txop_rts`; the goodput itself is within 0.00% of S_max at the measured backoff |
| The two-block soak in CI carries 500 MSDUs (250 each way), not the requirements' 5,000 | two full blocks simulate at about 5,000 cycles a second here, so 5,000 MSDUs take over an hour; `make soak` runs 2,500 each way outside CI and was not run to its end here (an earlier tree ran 10,000,000 cycles of it with no assertion) |
| `.ci/run` takes about 31 minutes on 8 cores, over the ten-minute aim | the two-block soak (about 17 minutes), the example-1 goodput run (about 11 minutes) and the channel-access bench with its mutants (about 8 minutes each) dominate; the top testbench itself now simulates about 8 times faster than before |
| 320 MHz is not met after two attempts; best figure a worst path of 3.42 ns (slack -294 ps, 458 endpoints), all in the transmit scoreboard | the merge stage of its session-word pipeline (bitmap alignment into the session word, and the BlockAckReq push data) needs one more register; the placed flow has not been run, so these figures come from a coarse placement |
