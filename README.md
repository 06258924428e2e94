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

The crypto unit, `clm_crypto`, holds the key cache and one CCMP-128 and
GCMP-256 engine per direction. Its transmit engine sits between the MPDU
builder of `clm_tx_agg` and transmit staging, and its receive engine between
the drain of `clm_dma` and the host data writes.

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
make lint test elab formal mutants
```

`make lint` runs Verilator `-Wall` and slang on both builds, `make test` builds
and runs the CI suite and ends with one `N passed, N failed, N known failures`
line, and `make elab` has Yosys read both builds and check for latches, loops
and driver faults. `make formal` runs the eight SymbiYosys proofs of the six
required properties and prints one line per proof with its engine, method and
depth. `make mutants` applies each planted fault of `dv/mutants/mutants.tsv`
to a copy of the tree and runs its test. `make test-one T=<name>` runs one
test.

The CI suite runs every unit bench, model self-test and two-block loopback
test, every top-level test in the small build, and in the large build the
large-only tests and the tests named in `dv/top/ci_large.list`, which exercise
what only the large build has (four streams, 160 MHz, 11,454-octet MPDUs, its
table and staging sizes). `make test-full` runs every top-level test in each
build that `dv/top/tests.list` names (125 large-build runs more than CI) and
the jobs that `dv/full_only.list` keeps out of CI, worked example 1,
`loop_smoke` and `tx_life_carry_long`, whose medium is held busy for 36 ms.
They are kept out of CI because the large build simulates at about half the
speed of the small one, each of the three takes 250 CPU seconds or more, and CI
must finish on two cores.

Outside CI, `make test COVERAGE=1` instruments the unit benches and both top
builds, and `make coverage` then merges that run's data and checks lines,
branches and the test plan's cover points against 90%. `make model` runs the
Murphi models (needs `rumur`), `make synth` synthesizes the large build with
the OpenROAD flow on ASAP7, times the netlist after a coarse placement and
buffering and prints a table per unit, `make pnr` places and routes units of
the small build one at a time from the same config and SDC (`PNR_UNITS` names
them) and prints their figures with `syn/pnr_report.py`, `make gates` synthesizes
the small build and runs its netlist from unknown state in Icarus with the ASAP7
cell models (every control output must be known after reset, then a register
smoke test), and `make soak` runs the two-block soak at 2,500 MSDUs each way.

Each top-level test runs in a process of its own, so the C++ of a top build is
split into about 60 files that compile in parallel. The scheduler in
`dv/scripts/run_tests.sh` starts the builds first and then the longest ready
job on every free core, ordered by the CPU times of the last run (column 4 of
`dv/top/tests.list`, or `times.txt` of a previous run in the build folder), and
prints the CPU seconds of all jobs and the wall time at its end. Unit benches
build at `-O0`, except `clm_chan_access`, which names `-O2` in
`dv/unit/clm_chan_access/opt` because it simulates for minutes, and ccache is
used where it is installed.

A `.ci/run` of this tree on a clean clone with an empty HOME and an empty
ccache passed on 8 cores of this machine in 58.7 minutes while a synthesis and
a layout ran beside it (`make test` 43.2 minutes with 218 passed, 0 failed and
1 known failure, formal with 8 proofs passed, mutants 29 killed, 2 proved
equivalent, 1 waived). Its 350 CPU minutes are inflated by that load: the
unit bench of `clm_chan_access` took 1,595 CPU seconds for 72 million cycles,
where an unloaded run of the earlier tree took about 490 for 68.5 million. The
last unloaded run, of the earlier tree, used 132 CPU minutes, and the three
top-level tests added since cost about 500 CPU seconds in the small build, so
a two-core run is expected near 75 minutes. No two-core run was made.

The flow needs Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys
with Yices and Bitwuzla, Python 3 with scapy and cryptography, and tshark.
`.ci/run` installs the packages.

## Features

- Air-time unit: N_SYM for BCC and LDPC over every VHT-MCS, stream count and
  width of the build and every non-HT rate, preambles with 1 to 8 LTFs, PPDU
  and control-frame times, Duration fields and the largest PSDU for a time
  budget, pipelined at one request a cycle with a fixed 17-cycle latency.
- Transmit aggregator: planner trimmed by the TXOP, PPDU, A-MPDU, peer and
  window limits, MSDU chains of more than eight descriptors completed unsent in
  pieces of at most eight, plan rebuild after a merge that failed an MPDU (offered plans
  included, with a TXOP continuation waiting for the merge), A-MSDU builder
  with CCMP-128 and GCMP-256 protection in line (PN taken at first build and
  kept by retries, a session retry sent with its PN under a slot written since
  dropped with `TXS_KEY_REPLACED` before it is sized, plans of a rewritten key
  slot discarded and rebuilt, category-ring plans included, and an MPDU of a started PPDU whose key slot
  was written since it was sealed sent as zero-length delimiters), a fetch
  stage that reads the descriptors of up to 32 MPDUs ahead of the packer, up
  to eight in one read, and asks for each buffer as its descriptor lands,
  staging returns that run beside the builder with the copies of a stale plan
  evicted, and a framer with VHT delimiters, CRC-8, CRC-32 at 64 bits a cycle,
  padding, EOF padding, zero-length delimiters for late MPDUs and the
  control-frame port with responses first. The framer's output queue is a RAM
  of 256 words (large) or 64 (small), more than one symbol at the peak rate,
  and a VHT PSDU fills it before the PHY's first pull, so a PHY that pulls each
  symbol in one burst never waits. A plan made when the TXOP has no time left
  holds its first MPDU alone. A non-HT PPDU is started only
  once its MPDU is checked whole and under its key slot's present state, and
  only if the medium stayed idle from the win to its request. Otherwise the
  start is given back and contends again without a charge.
- Category rings: the frames behind one doorbell are read ahead, staged while
  the frame before them waits for its ACK and sent in one TXOP, each SIFS after
  the ACK of the one before, within the TXOP limit. A ring keeps a window of
  four frames in the scoreboard, a lost ACK retries that frame before any later
  one, completions leave in ring order, and a write of the ring's entry restarts
  it. The ring's next frame waits for the answer to the one before, kept per
  ring, and a ring RTS that gets no CTS charges only its own frame. A ring has
  a frame lifetime in a register of its own (`RING_LIFETIME_BK` to
  `RING_LIFETIME_VO`), which can change without a restart. A frame that
  solicits no response completes with `TXS_GROUP_SENT` only once it went on
  air whole.
- Receive deaggregator: delimiter scan with resynchronization on every
  4-octet boundary behind a header check, FCS per MPDU, header parse, address
  filter with the BSSID check for group data, station match in parallel,
  duplicate cache written only for staged MPDUs, staging and host buffer
  reserved at each delimiter. `RX_ENABLE` is taken at each receive start, and
  a PPDU already under way is received whole.
- Response generator: ACK, CTS (on the NAV alone) and compressed block ack at
  the non-HT reference rate lowered to the basic rate set, Duration, NAV with
  CF-End and the RTS rule. A session MPDU is acknowledged only when the reorder
  engine stores it or finds it a duplicate.
- Transmit scoreboard and receive reorder engine: one event a cycle through a
  read, compute and write pipeline with forwarding, modulo-4,096 windows of 64,
  retries, retry limit and a lifetime sweep (records cleared after reset), RTS failures charged to the plan,
  BlockAckReq, hole timeout held during a reception, setup count on drain
  results, in-order release. A transmit MPDU's lifetime runs from its first
  descriptor read (session entry `lifetime_us`, 0 for none), also for
  descriptors carried to a later plan however long their queue waits, and an expired
  MPDU is dropped whether it waits for retry, is staged or sits in a plan not
  yet started, and a waiting plan is withdrawn in the microsecond its first
  MPDU expires. An unanswered A-MPDU or BlockAckReq charges one attempt to every
  unacknowledged MPDU of the window, so a session whose peer has left drains
  at the retry limit, and a BlockAckReq is withdrawn only by a block ack at or
  past its SSN. An MPDU of a started PPDU, one sent as zero-length delimiters
  included, waits for the answer to its PPDU, an unanswered exchange is charged
  at its own response timeout, and completions and `CNT_STA_TX_OCTETS` take the
  MPDU as last sent. A write of a session entry completes the MPDUs it holds
  with `TXS_RETRY_LIMIT`, withdraws the earlier setup's BlockAckReqs and fences
  off the earlier setup's events by a setup count. No PPDU of the earlier setup
  starts after the register port takes the write. A session whose BlockAckReq goes
  unanswered is planned at its turns until a block ack comes, and a
  zero-length MPDU is charged once per exchange. The
  completion's `retries` is the MPDU's transmissions less one, and Retry is set
  only on an MPDU that was on air before. Receive completions of an earlier
  setup carry their own station and TID. Reorder slot records keep the rate, RSSI and TSF
  of each MPDU until its completion, and the drain is held back rather than
  lose a result. The reorder engine takes window and session parameters, so
  the proofs run it at window 8 and two sessions.
- Channel access: EDCA for four categories with internal collisions, EIFS,
  starts on slot boundaries, TXOP continuation, RTS/CTS, response timeouts with
  CW doubling, block acks matched by station and TID, 64-bit TSF and deficit
  round robin over each category's queues (a queue that sends an MPDU as
  zero-length delimiters gives up the rest of its turn), with the RTS Duration asked while
  counting down so that an RTS starts on the slot grid. `RTS_THRESHOLD` at
  0xFFFF, its reset value, turns RTS off. A control frame (ACK, CTS, block
  ack, RTS, BlockAckReq) whose start moment passes before the PHY takes it is
  withdrawn and counted in `CNT_LATE_START`, so a response goes out SIFS after
  the frame it answers or not at all.
- Crypto unit: CCMP-128 and GCMP-256 engines for each direction (two AES rounds
  a cycle, CBC-MAC and GHASH in 32-bit digits), key cache with two pairwise
  slots per station and four group slots written through the table window, PN
  allocation and replay counters per slot and TID. The transmit engine sits
  between the MPDU builder and staging, the receive engine between the drain
  and the host data writes. Received MPDUs are decrypted and their MIC checked
  at drain, and replay-checked at release in SN order (outside sessions as they
  drain). A key slot's state (next transmit PN, cipher, valid, generation)
  reads back through the table window, while the key stays write-only, and
  unprotected group data is dropped while a group key is valid.
- Host DMA: AXI4 manager with one ID per client, at most 32 reads, reads issued
  only with landing space reserved, descriptor bursts of eight, completion
  rings with phase bits, a completion ring halted by a write error before any
  further address (the failed completion is written first after the restart,
  at slot 0, and those behind it, a write already on the bus included, follow
  it), descriptor
  read errors completed per slot without halting the ring (A-MSDU chains split
  by the error completed as the specification gives), buffer read errors sent
  as zero-length delimiters and retried to the limit, receive buffer ring read
  errors completed per slot, a buffer ring restart that discards fetched
  buffers, an exact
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
  pipeline that takes one update a cycle. A receive completion waits while
  the station counters cannot take its event, so no count is lost under any
  load, and each completion counts for the station it was sent to or came
  from, category-ring frames included.

## Measured results

| figure | target | measured | measured by |
|---|---|---|---|
| RTS/CTS/ACK/block-ack time table, 40 entries | exact | all 40 exact | `make test` (`clm_airtime`, `py_airtime`) |
| worked examples 1 to 4 (523.6, 576, 458, 1,073.6 µs) | exact | exact, also for the design's 76,160-octet PSDU | `make test` (`clm_airtime`) |
| air-time result latency | 40 cycles | 17 cycles, fixed | `make test` (`clm_airtime`) |
| block-ack TXSTART after receive end, 64 MPDUs of 11,454 octets (7,991 in the small build) | 640 cycles with CCMP on | 39 cycles in both builds with CCMP on, every MPDU delivered decrypted; 39 with GCMP-256 and without protection | `make test` (`top_*_crypto_ba_latency`, `top_*_crypto_rx_peak_gcmp`, `top_*_ba_latency`) |
| transmit at the peak PHY rate, 1,500-octet MSDUs in A-MSDUs | 3,466.7 and 866.7 Mb/s PHY rate sustained | no zero-length delimiter and no underrun in 3 PPDUs, unprotected and with CCMP-128; MSDU rate on air 2,688.0 Mb/s (large) and 787.9 Mb/s (small) in both | `make test` (`top_*_tx_peak`, `top_*_crypto_tx_peak`) |
| transmit at the peak PHY rate with CCMP-128, 64-octet MSDUs in A-MSDUs | 3,466.7 and 866.7 Mb/s PHY rate sustained | no zero-length delimiter and no underrun in 3 PPDUs in both builds; MSDU rate on air 493.5 Mb/s (large) and 334.4 Mb/s (small) | `make test` (`top_*_crypto_tx_peak_64`) |
| receive at the peak PHY rate with GCMP-256, 64-octet MSDUs | every MPDU stored and delivered | four A-MPDUs of 64 MPDUs, all 256 acknowledged and delivered decrypted in both builds, block-ack TXSTART 39 cycles | `make test` (`top_*_crypto_rx_peak_gcmp_64`) |
| transmit data never runs dry inside a PPDU while the PHY pulls symbol bursts during heavy fetch (DR-10) | no underrun | 20 PSDUs, 104 MSDUs, 0 underruns and 0 zero-length delimiters at a host latency of 1,024 to 1,280 cycles, in both builds | `make test` (`top_*_tx_underrun_fetch`) |
| transmit at the peak PHY rate, 64-octet MSDUs without A-MSDU, every host read answered in exactly 1,280 cycles, a PHY that pulls each symbol in one burst | no underrun and no zero-length delimiter | 0 zero-length delimiters and 0 underruns in both builds, at most 21 (small) and 32 (large) host reads outstanding; MSDU octets over the data PPDU 311.5 Mb/s (small) and 468.1 Mb/s (large), 64 MSDUs in one PPDU | `make test` (`top_*_tx_peak_64`) |
| the same with 1,500-octet MSDUs, large build | no underrun and no zero-length delimiter | 0 zero-length delimiters and 0 underruns, at most 12 host reads outstanding, MSDU octets over the data PPDU 2,719.5 Mb/s | `make test` (`top_large_tx_peak_1500`) |
| host latency swept to 20 µs (DR-11) | late MPDUs sent as zero-length delimiters keeping the PSDU length, retried, no endless late loop | 170 MSDUs delivered once in both builds; at 5,760 to 6,400 cycles 4 late subframes (large) and 5 (small), 21 and 25 MSDUs retried, none dropped | `make test` (`top_*_tx_late_sweep`) |
| receive at the peak PHY rate with GCMP-256 | every MPDU stored and delivered | 64 MPDUs of the largest size delivered decrypted, the last completion 15,359 cycles after receive end | `make test` (`top_*_crypto_rx_peak_gcmp`) |
| crypto engine throughput per direction, 1,500- and 64-octet MSDUs | 433 MB/s (large), 108 MB/s (small) | CCMP-128 985.6 and 553.5 MB/s, GCMP-256 721.8 and 538.9 MB/s, unit bench only | `make test` (`clm_crypto`) |
| host read latency at peak rate, 64-octet MSDUs | stated | 1,280 cycles (4 µs), 55 to 58 cycles per MSDU against 59 needed | `make test` (`clm_dma`) |
| saturated AC_BE goodput, worked example 3, 32 PPDUs | within 1% of S_max at the measured mean backoff (198.84 Mb/s at 7.5) | large 193.56 Mb/s at a mean backoff of 9.32 slots, small 194.65 Mb/s at 8.94 slots, over 31 gaps, 0.01% from S_max in both; every gap is AIFS plus 0 to 15 slots and the mean lies within three standard errors of 7.5 | `make test` (`top_large_goodput_ex3`, `top_small_goodput_ex3`) |
| saturated AC_BE goodput, worked example 1, 32 PPDUs | within 1% of S_max at the measured mean backoff (896.73 Mb/s at 7.5) | 912.67 Mb/s at a mean backoff of 6.19 slots over 31 gaps, 0.01% from S_max; every gap is AIFS plus 0 to 15 slots (RTS is off at the threshold's reset value, 0xFFFF) | `make test-full` (`top_large_goodput_ex1`) |
| two-block error soak, 16 sessions, both directions at once, CCMP-128 downlink and GCMP-256 uplink, 5% bad FCS, 1% bad delimiters, 2% lost block acks, 1 SLVERR per 1,000 reads | 5,000 MSDUs, each delivered once and in order or reported dropped | 500 MSDUs (250 each way) over 143 PPDUs: 488 delivered once and in order and decrypted (240 and 248), 12 reported dropped at the retry limit (10 and 2), no duplicate, none out of order, no corrupted octet, none unaccounted; 287 CCMP-128 and 275 GCMP-256 MPDUs on air decrypted by the reference | `make test` (`loop_soak`) |
| two-block error soak at full length, as above, seed 32 | 5,000 MSDUs, each delivered once and in order or reported dropped | 2,500 MSDUs each way over 534 PPDUs and 20,683,820 cycles: ap to client 2,435 delivered once, in order and decrypted, 74 reported dropped at the retry limit; client to ap 2,417 delivered, 96 dropped; 9 and 13 MSDUs are counted both ways, delivered to the peer's host and completed at the retry limit; no duplicate, none out of order, no corrupted octet, none unaccounted; 2,641 CCMP-128 and 2,674 GCMP-256 MPDUs on air decrypted by the reference; 42 of 42 corrupted delimiters resynchronized; one start in the cycle the other block's preamble began, a collision in one slot; run on the tree before the category-ring bursts and the framer's start change (3,506 s) | `make soak` |
| resynchronization after a corrupted delimiter | 99% | 4 of 4 (100%) in `loop_soak`, and 1 corrupted delimiter not heard by the receiver and not counted | `make test` (`loop_soak`) |
| Murphi block-ack exchange | no error | 3,609,063 states, 22 s, no error | `make model` |
| Murphi reorder pipeline (without the timing stage) | no error | 1,419,911 states, 255 s on a loaded machine (70 s unloaded before), no error | `make model` |
| SymbiYosys proofs of the six required properties, window 8 and two sessions | proved, bounded proofs stating their depth | 8 proofs pass: five unbounded (k-induction or PDR) on the reorder step, the delimiter scan, channel access and the response generator, two bounded on the whole reorder engine at 10 and 15 cycles; the response starts within 122 cycles, a bound shown exact because 121 fails, with no assumption on when the air-time unit or the reorder engine answers | `make formal` |
| planted one-line faults | 30 rows, killed or proved equivalent, at most two waived | 32 rows (30 drawn over the first units, 2 for the crypto unit): 29 killed, M27 and M32 proved equivalent, M20 waived, the three settled without simulation | `make mutants` |
| line and branch coverage of the CI suite, both builds | 90% of lines and branches, every cover point hit | 99.2% of lines and 98.4% of branches, 49 of 50 cover points, over 178 of the 204 CI jobs (`c_rx_refused` is hit by `rx_slot_refused_stall`, run alone with `COVERAGE=1` in the small build and not part of that measurement), 26 top-level tests of 27 to 84 plain CPU-s each not run; those 178 jobs took 9,611 CPU-s instrumented against 5,341 plain | `make test COVERAGE=1`, `make coverage` |
| synthesis, large build | 320 MHz on ASAP7 | 1,000,756 cells, 125,991 flops, 1,202 macros, 558,950 µm²; at the slow corner after a coarse placement and buffering, worst setup slack +481.5 ps with no failing endpoint, inside the reorder engine (from `compute_forward_q` to `write_step_q`); the scoreboard has +933 ps, the aggregator +786 ps and the DMA +576 ps; run on the tree before the BlockAckReq hold, the non-HT ACK and the scoreboard's ACK rule, because the synthesis of this tree did not finish before it landed | `make synth` |
| synthesis of the transmit scoreboard alone (`clm_tx_ba`), large build | 320 MHz on ASAP7 | 164,219 cells, 207,545 µm²; at the slow corner after a coarse placement and buffering, worst slack -3.0 ps at one endpoint, the `tba_ca_fence` output, on a path from the `agg_tba_new_sn` input through the issue stage, against the port budgets; +576.7 ps inside the unit (the setup fence's counts) and +1,026.4 ps on the paths through the bitmap merge (`u_merge`) | the stock flow's `synth` target with `UNIT=clm_tx_ba` and `BUILD=large` on `syn/config.mk`, then `syn/timing.tcl` on its netlist with `DESIGN_NAME=clm_tx_ba` |
| synthesized small-build netlist from unknown state in Icarus with the ASAP7 cell models | every control output known after reset, then a register smoke test | passed: register port open at cycle 2,084, no unknown control output sample through cycle 2,584, `reg_smoke` passed; run on an earlier tree, before the RTS withdrawal of a held session plan and the changes since, and not run again | `make gates` |
| layout of `clm_resp`, small build | every net routed, no router DRC violation, no negative setup or hold slack at 320 MHz at the slow and fast corners | 2,211 instances, 2,656 nets routed, 0 DRC violations, worst setup slack +1,608.7 ps and hold slack +36.8 ps over the WC and BC corners | `make pnr PNR_UNITS=clm_resp` |
| layout of `clm_airtime`, small build | the same | 13,787 instances, 12,885 nets routed, 0 DRC violations, worst setup slack +970.6 ps and hold slack +36.6 ps over the WC and BC corners | `make pnr PNR_UNITS=clm_airtime` |
| layout of `clm_regs`, small build | the same | 36,885 instances, 35,858 nets routed, 0 DRC violations, 32.9% utilization, worst setup slack +974.7 ps and hold slack +36.9 ps over the WC and BC corners; run on the tree before this change's session fence, key and planner changes, which leave the register unit's own RTL as it was | `make pnr PNR_UNITS=clm_regs` |
| layout of `clm_chan_access`, small build | the same | 24,285 instances, 24,458 nets routed, 0 DRC violations, 33.4% utilization, worst setup slack +256.4 ps and hold slack +34.9 ps over the WC and BC corners (WC setup +256.4, hold +44.0; BC setup +800.3, hold +34.9); run on the tree before the session write hold, which changes how channel access follows a data start to its request; a layout of this tree was started and was still in detailed routing (376 violations left after the second repair pass) when this tree landed | `make pnr PNR_UNITS=clm_chan_access` |

Figures per unit from `make synth` (large build, slow corner, timed after a coarse
initial placement and buffering, not after the placed flow), on the same tree as
the synthesis row above:

| unit | cells | flops | macros | area (um2) | worst slack (ps) |
|---|---|---|---|---|---|
| u_tx_ba | 163,528 | 14,690 | 686 | 207,708 | 933 |
| u_rx_reorder | 69,679 | 6,850 | 332 | 128,379 | 481 |
| u_stage | 104,288 | 16,708 | 24 | 94,259 | above 984 |
| u_crypto | 259,722 | 20,337 | 51 | 45,237 | 726 |
| u_tx_agg | 136,659 | 20,361 | 34 | 25,764 | 786 |
| u_rx_deagg | 92,300 | 19,916 | 32 | 23,291 | above 984 |
| u_dma | 82,166 | 13,008 | 36 | 19,827 | 576 |
| u_chan_access | 39,592 | 5,728 | 3 | 6,111 | above 984 |
| u_regs | 33,705 | 5,375 | 4 | 5,671 | 962 |
| u_airtime | 14,738 | 2,137 | 0 | 2,059 | above 984 |
| top | 2,813 | 604 | 0 | 423 | above 984 |
| u_resp | 1,566 | 277 | 0 | 223 | above 984 |
| total | 1,000,756 | 125,991 | 1202 | 558,950 | 481 |

## Known issues

Each line is a missed target, an unbuilt feature, a failing test or a known
weakness, with its reason. The tests named here are in `dv/known_failures.txt`.

| item | reason |
|---|---|
| A key generation comes back after 256 writes of its slot spread over more than 104.9 ms | an MPDU held that long across exactly 256 writes passes the old-key check; the write wait is asserted (`a_lap_held`), but no test writes a slot 255 times within one period, so it is not exercised |
| The lifetime sweep takes the expired record of an MPDU that has already completed on every pass, and the merge then ignores it (found by reading) | a record keeps its expiry until the MPDU 64 SNs later overwrites it, and each such record costs the sweep at least three cycles, so once queues with lifetimes have completed a window of MPDUs a pass can exceed 2,000 cycles (small) or 17,000 (large) and a lifetime drop of an MPDU with no plan completes later; nothing is lost or duplicated; a live bit per record cleared when its MPDU resolves would skip them, not built |
| A TSF write that moves the TSF forward far enough that a descriptor read but not yet planned becomes 49,152 to 65,535 µs old makes it look read in the future, so its lifetime is extended (found by reading) | carried read stamps are TSF bits 15:0; the queue-table sweep holds a stamp found 32,768 to 49,151 µs old at 32,768 µs and leaves older ones alone, because those ages also come from a TSF written backwards, which the specification lets move every running lifetime |
| The descriptors after the eighth of an MSDU chain complete with `TXS_FETCH_ERROR` and cookie 0 although no read failed, and a category ring spends one plan on each piece of eight | they are dropped as descriptors without `first`, and a later plan that reads them again keeps no note of the chain they came from; a ring plan makes at most one drop, because the scoreboard ignores a ring record that comes before the ring's last drop has merged |
| A category-ring plan makes at most one drop, and only the long-chain cases of the `tx_agg` bench reach a second drop candidate in one ring plan (a failed descriptor followed by more than eight descriptors without `first`) | the scoreboard ignores a ring record that arrives before the ring's last drop has merged, so a second drop waits for the next plan; no test of its own covers it |
| A TXOP continuation carries a rebuilt plan only if its first MPDU is staged within 616 cycles of the block ack's `phy_mac_rxend` | the rebuild took 399 cycles in `top_large_tx_retry_cont` (merge 16, discard 25 with the planner working beside it, planning to header 120, refetch of the retried MPDU 262, read with a probe bound into the testbench that is not committed); a discard that meets the builder mid-MPDU on the category waits for that MPDU (about 250 cycles), and with a slower host the TXOP ends and the retry leads the next one |
| A data PPDU's start is not withdrawn once handed to the transmitter | control frames are withdrawn when their moment passes; a data request rises in the cycle after channel access found the medium idle, so the window is the time the PHY takes to accept it |
| A failing merge or a key write aimed at a non-HT plan in the about 5 cycles between its win and a give-back of its start is not seen by the plan buffers | the plan store ignores those events for a started plan; a stale key is still caught by the MPDU check at the next start, so the frame goes out under no wrong key but is charged one attempt, and a failed MPDU waits for the next plan |
| A clean queue of a category behind a session whose PPDUs carry only zero-length delimiters (failed buffer reads) waits on the contention window that those unanswered PPDUs doubled | a queue that sends an MPDU as zero-length delimiters gives up the rest of its deficit round-robin turn, but the window doubling is the EDCA rule for an exchange without an answer; in `host_read_err` the clean AC_BE ring completes its batch 1,252,333 cycles after its doorbell (small build), against 1,042,836 without errors and a bound of 1,500,000 |
| The completion of a category-ring frame that was planned once and whose descriptor read fails when it is read again to be built is not stated in the specification | `ring_group_refetch` accepts `TXS_FETCH_ERROR` with the frame's cookie and descriptor count or with cookie 0 and one MSDU; the read path was not traced |
| A planner report for another frame of a ring between a no-response ring PPDU and its end is checked only in the `clm_tx_ba` unit bench (`group void`) | in `ring_group_refetch` the failed descriptor reads fall between PSDUs, so the top-level test does not reach it |
| An RTS that opens a TXOP starts 25 cycles after the slot boundary | the station lookup in the aggregator on the way from the win to the PHY; the PHY model allows 32 |
| Staging eviction frees every staged copy of the stale plan, not only until the first MPDU fits | a rebuilt plan keeps no staged copies, so the evicted MPDUs are fetched from the host again |
| A transmit plan is not served while a completion waits for room in the completion ring | the scoreboard takes no plan request while a completion is held, so a full completion ring stops every category until the host consumes it |
| `tx_window_full` passes with the replan fix taken out | only the aggregator unit case `window_wake` catches that fault |
| A queue whose ring and planner are empty costs one planner request before it leaves its deficit round-robin list | only the planner's empty report drops a queue |
| The plaintext of a received MPDU that fails its MIC is written to its host buffer | the writes go out before the MIC is known; the completion says `RXS_MIC` and returns the buffer |
| An unprotected MPDU waits in the drain until the engine has returned every earlier protected MPDU | host writes stay in order; the peak-rate tests pass with this |
| A slow completion ring stalls the receive drain while flushed completions of an earlier setup wait, and completions of other sessions or of the present setup queued for the ring can bring the hold-back below the 24 that the interface specification gives | the drain holds back the next session MPDU so that no drain result is ever lost; the 24 are the places between the drain and the completion ring in both builds (8 drained MPDUs awaiting their results, 4 queued results, 4 flushed completions, 4 released completions and 4 in the replay check), and all but the 4 flushed places are shared with other completions |
| The first MPDU of a VHT PPDU longer than its peer's maximum holds staging space and a host buffer until its FCS | its station is known only after the TA match, so it is dropped at the FCS |
| Receive staging holds at most 64 MPDUs from delimiter to drain | entry headers are kept in a 64-entry flop queue so a bad header word loses no entry |
| Table writes to the deaggregator wait for the end of a PPDU (up to 5,484 µs), and station-table reads wait while the planner builds a plan | tables are written and read between uses |
| The GCM-256 standard vector is checked on the AES and GHASH units only | its AAD is not an MPDU header; GCMP-256 MPDUs are checked against Python `cryptography` |
| The deaggregator bench does not check the parsed security fields | only the top-level crypto tests cover them |
| The two-block soak runs CCMP-128 downlink and GCMP-256 uplink, not half the sessions on CCMP-128 and a quarter on GCMP-256 | keys belong to a station and a station with a key refuses plain data, so one peer pair cannot carry that mix; plain traffic runs in `loop_smoke` without the error mix |
| `stress_mix` drew no `TXS_KEY_REPLACED` completion on its seed, and in the small build `stress_rx` sends nothing on the session it sets up again | no MPDU was unacknowledged on air at the key write, and the peer had sent all 48 MPDUs of that session before its teardown |
| The `clm_chan_access` unit bench simulates 68.5 million cycles and costs about 490 CPU seconds at `-O2` (`make test-one T=clm_chan_access`) | most of it is the busy-medium and backoff-uniform tests, whose AIFS and backoff slots are fixed by the design; the bench is built at `-O2` (`dv/unit/clm_chan_access/opt`) |
| The four-address data rule and the TID of a non-QoS receive completion are not stated in the specification | `rx_four_addr` tests delivery with the TID from the QoS Control field at octet 30 |
| A planted fault that drops `!hold_replaced` from `life_expire_valid` (`clm_tba_life`) passes the scoreboard bench | the term looks redundant because a new record always issues after an expire offered in its own cycle (found by reasoning, not proved) |
| That the framer's events never overflow the two places kept free in the scoreboard's event queue is asserted (`p_agg_room`), not proved | the bound relies on the framer sending at most one event per subframe |
| The session ring restarts its window on the rule that the scoreboard queues every completion of a setup before any completion of a later setup, which is argued from the plan grants and not asserted directly | `a_session_rebase` catches a break of the rule only when the earlier window still holds a completed MPDU at the restart |
| The ring takes at most one transmit completion every two cycles, and none while a session ring steps its consumer index past MPDUs completed ahead of it | it keeps a restarted window from overtaking the last MPDUs of the earlier setup; the completion writer waits meanwhile, and `tx_peak_64` passes |
| The scoreboard merge's result select relies on one operation per event | it is asserted (`p_merge_one_op`) and not proved, and the equivalence proof of the merge against its earlier text assumes it |
| A plan made again after a session write that changes the TID uses the earlier TID's category (found by reading) | the rebuild reuses the request kept per category; no test writes a new TID into a session that holds a plan |
| A plan that takes longer than about 16 ms between reading its queue entry and writing it back could write back a read stamp that the carried-stamp sweep can no longer correct | the sweep corrects only stamps found 32,768 to 49,151 µs old, and the planner's own write wins; plans take microseconds, so this is argued and not asserted |
| In simulation the first clock edge can run the core on its random power-up state, when the reset synchronizer powers up low and the flop that releases the core powers up high | an asynchronous reset whose input starts low sees no edge in Verilator; silicon holds the flop in reset by level; every checker starts at the first reset |
| The test plan maps the cover points `c_stale_result` and `c_rx_flushed` to `rx_session_churn`, which hits neither | other tests hit both, so both count as hit |
| The Murphi models leave out the scoreboard's window move in the write stage and its flush rule, the release of MPDUs of an earlier setup first and the drain hold-back, and the reorder pipeline model leaves out the register stage added for timing | with the stage the model did not finish in five minutes; the unit benches cover these |
| The whole-engine reorder proofs are bounded at 10 and 15 cycles, with SSN fixed at 4,092 and SNs within 32 of it; the hole-timeout flush is proved on the reorder step only, and the proofs assume one setup per session | each further cycle roughly doubled the solver time; properties 1 to 3 are proved unbounded on the reorder step |
| Property 5 is proved where starts are issued (`clm_chan_access`, `clm_resp`), not at `mac_phy_txstart_valid` | the framer's delay before TXSTART is outside the proof; in simulation the framer checker asserts that a plan's request without `sifs_start` rises only if CCA, the NAV and receptions stayed idle from its win to the edge before it (`clm_tx_framer_chk`), and `tx_cca_slot` (VHT, CCA from two cycles before a slot boundary to five after it) and `tx_cca_nonht` (non-HT, CCA in each cycle from 8 before the request to the request) check it at the PHY |
| A non-HT session PPDU whose request is stopped because the register port took a write of its session entry in the cycle the framer checked its MPDU has already reported that MPDU as sent, so when the scoreboard takes that report ahead of the write, the MPDU's `TXS_RETRY_LIMIT` completion counts one transmission more than went on air (found by reading) | the framer reports a non-HT MPDU as it checks it, a cycle before its request rises, and the hold is seen only from the cycle after the take; the scoreboard takes the write ahead of the report unless it is short of completion room, and no test writes the entry in that cycle |
| A session setup is told from the next by a 4-bit count, so an event of an earlier setup that waits while 16 or more later writes of the same entry are taken can act on the newest setup | the count is carried with every queued event; a write waits for completion room and the events drain within microseconds, so 16 writes of one entry inside that time are not expected from a host |
| A session ring whose entry is written 16 or more times while the block holds descriptors of the ring that are not yet completed, with no completion of the ring written in between, can take the newest setup's completions for those of the setup its window holds | the ring restarts its window only at a completion whose 4-bit setup count differs from its window's; the specification asks for fewer than 16 such writes, and no test makes them |
| What becomes of a TXOP whose CTS has come back for a plan of a session written after its RTS request rose is not stated in the specification | `tx_session_write_rts` checks only that no PPDU of the earlier setup starts and that the next round completes; in its runs nothing is sent after such a CTS |
| A BlockAckReq whose request has risen by the cycle in which the register port takes a write of its session entry still goes on air with the earlier setup's SSN, so a new setup that starts at or before that SSN has its first SNs refused by the peer as old, and they complete with `TXS_RETRY_LIMIT` | a risen request is not withdrawn, as for data starts, and the PHY may take it in any later cycle; the window is that one cycle, and `tx_session_write_bar` sets the session up again behind a stale SSN only at takes 1 and 2 cycles before the request, where it is withdrawn |
| A BlockAckReq still queued in the scoreboard when a block ack at or past its SSN arrives is sent once more | only a BlockAckReq held in channel access is withdrawn in that case; the peer answers it and nothing is charged |
| The scoreboard's on-air marks, which keep the lifetime sweep off the MPDUs of a started PPDU, are argued correct and not asserted | they rely on one PPDU at a time, on the sweep and the plan store reading the same registered TSF, and on no plan starting in the cycle after an expiry was seen |
| A late MPDU of a non-HT PPDU that was not started is dropped at its lifetime only at the next plan of its queue or the session's next answer | the sweep leaves a late MPDU to the answer of its PPDU, and a PPDU that did not start gets none; the planner drops it at the next plan if it has expired |
| The builder fetches for one category at a time, so a plan of a higher category waits until the up to 32 MPDUs fetched for the category in hand are packed, about one host round trip | the fetch queues are shared by the categories and drained in plan order |
| A buffer read already offered to or taken by the DMA before the framer passes its MPDU still completes at host speed, and that MPDU is read again when planned again | only requests not yet offered are dropped, so the DMA needs no change; with slow hosts this costs reads, not order or data |
| With 64-octet MSDUs the builder stages about one MPDU every 80 cycles, against 74 at the large build's peak rate | `tx_peak_64` passes because the framer holds a VHT PSDU for 30 µs after TXSTART and the queue covers a symbol; a longer burst of such MPDUs would fall behind by 6 cycles an MPDU |
| The framer reads up to 2,048 octets (large) or 512 (small) ahead of the PHY, so at a low rate and a slow host more MPDUs go as zero-length delimiters than with a shallower queue | the queue is sized for the peak rate and no fill limit per rate is built |
| The framer's 30 µs fill hold relies on the PHY asking for the first symbol at least 36 µs after it takes TXSTART | the shortest VHT preamble less one symbol, stated in the interface specification |
| A TXOP-continuation plan started after a new contention keeps only the MPDUs the time left allowed when it was made, one when none was left | the plan is not rebuilt for the new TXOP; it never exceeds the TXOP limit |
| A refetch answered by an empty beat (the ring no longer valid), which fails every MPDU of that read, is reached by no test, and a descriptor whose refetch fails with SLVERR still asks for a buffer at its address and length | found by reading the fetch stage; the buffer read of such a descriptor is answered and its MPDU fails at the descriptor error |
| With `RX_ENABLE` clear the block takes no ACK or block ack either, so its own data exchanges fail and are retried | the enable gates every PPDU at its start, as the register map states |
| RB-10, RB-11 and RB-14 are reached only in the `clm_dma` and `tx_agg` unit benches | the benches drive the completion ring and the scoreboard's room directly; no top-level test fills a ring window with drops, restarts a ring after a carry read or restarts it twice under a waiting completion |
| A category ring retry that was on air with its PN before its slot was written is planned, sized and sent as zero-length delimiters (a non-HT PPDU is not started) before it completes with `TXS_KEY_REPLACED` | a ring retry learns its slot only from its refetched first descriptor, after the planner has taken it; session retries are dropped before they are sized |
| A key-replaced session retry that reaches the planner while its report of the one before still waits ends the plan, and the MPDUs behind it wait for the next plan (an empty plan is planned again at once) | the planner's drop report has one place, shared with too-long MSDUs and descriptor faults; the scoreboard offers a retry every five cycles, so this happens only while its event queue is short of room |
| An MPDU first sent in plaintext whose PN is then taken in a PPDU that passes it, and whose slot is written again before it is sent protected, is completed with `TXS_KEY_REPLACED` | the scoreboard keeps whether an MPDU was on air and whether it holds a PN, not whether it was on air with that PN; found by reading the builder, no test reaches it |
| No test writes a session entry with a new station while the session holds MPDUs (design review RC-8) | the register map counts the drops of such a write for the station before the write, as read from the scoreboard RTL, and no test checks the per-station counts of that case |
| The AES S-box is a constant table of about 570 cells, and 160 of them are about a third of the crypto unit's area | a tower-field S-box would be smaller but deeper; the crypto unit's layout was not attempted |
| The full design is timed at 320 MHz only after a coarse placement and buffering (`make synth`) | the placed flow is run on units only (`make pnr`), so wire delays after detailed placement and the clock-tree skew of the full design are not in the figure |
| The scoreboard synthesized alone misses its port budgets by 3.0 ps on a path from the `agg_tba_new_sn` input to the `tba_ca_fence` output | the path runs through the issue stage without a register, and a unit synthesis charges 0.3 of the period at each port; a synthesis of the same scoreboard with the merge's result select written as one AND-OR met it with +282.5 ps; in the whole block (`make synth`) the scoreboard has +933 ps |
| Layout exists only for `clm_resp`, `clm_airtime`, `clm_regs` and `clm_chan_access` (`make pnr`) | the units over 40,000 cells (the crypto unit, the transmit scoreboard, staging, the aggregator, the deaggregator, the DMA and the reorder engine) have no reduced-size or sub-unit layout, although each splits into sub-units (for example the crypto unit into its key cache and one engine per direction); the `clm_chan_access` layout was run on the tree before the session write hold, and its layout on this tree, with the BlockAckReq hold, the counter and the slot-grid changes and a new input port, did not finish before the tree landed |
| Coverage is not in CI | over 178 of the 204 CI jobs (`make test COVERAGE=1`, then `make coverage`) the RTL has 99.2% of its lines and 98.4% of its branches covered, every unit at least 97.6% and 95.6%, and 49 of the 50 cover points hit; the instrumented run needs about twice the CPU of the plain one (12,500 CPU-s estimated against 6,452, the top-level runs 2.6 times slower), so it would take CI past 120 minutes on two cores; Verilator 5.052 never counts an arm that is a `return` in a function, so 19 reachable lines and branches read as missed; the misses per unit are listed in the test plan |
| No test makes the scoreboard's fence meet a BlockAckReq offer in the cycle the medium turns busy (design review RD-3) | the drop in that cycle uses the fence itself, found by review and read, not simulated; the `clm_chan_access` bench turns the medium busy ten cycles after the fence |
| The `clm_tx_ba` bench model takes the SSN of a BlockAckReq sent again after `BAR_TIMEOUT` from its window start when the bench sees the request, and clears a finished BlockAckReq wait only at the session's next event | a window move while that request is queued, or a block ack that arrives as the wait ends, is modelled loosely; the RTL clears the wait at its sweep |
| The top-level PHY model answers a non-HT QoS data MPDU with an ACK also when it is sent with No Ack | no test sends one; 802.11 sends no ACK for it |
| `rx_slot_refused` fails: it expects a completion of the present setup that waits for a full receive completion ring to hold back the drain of later session MPDUs, which the interface specification does not state; the block drains them, so a BlockAckReq past them leaves no slot held and SNs 175 and 176 are stored and acknowledged where the test expects them refused | only completions of an earlier setup hold back the drain; in the test the buffer ring index reaches 22 while the ring is full (17 expected by the test), and the retries of 175 and 176 then find no buffer (`CNT_NO_BUFFER` 2); `rx_slot_refused_stall` reaches the refusal by stalling host memory and passes; nothing is lost or duplicated |
| CI runs worked example 1, `loop_smoke` and `tx_life_carry_long` only in `make test-full`, and 125 large-build runs of tests that CI runs in the small build | to keep CI inside its time on two cores; the large build simulates at about half the speed of the small one, and `loop_soak` keeps the two-block path in CI with protection and the error mix (`dv/full_only.list`, `dv/top/ci_large.list`) |
| `clm_tx_plan.sv` has 756 lines of logic, `clm_tx_plan_store.sv` 652, `clm_tx_framer_seq.sv` 621, `clm_tx_agg.sv` 614 and `clm_regs.sv` 609 (lines that are neither blank nor comments), over the specification's guide of about 600 | the category-ring window, the ring restart, the per-ring answer wait, the non-HT start give-back, the session write hold and the on-air marks added to them; the scoreboard top (592), the builder (589) and the DMA top are under the guide; the top `clm_lmac.sv` and the package `clm_pkg.sv` hold instances, wiring and types and no logic to split |
