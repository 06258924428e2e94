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
and runs every unit, model, top-level and two-block loopback test and ends with
one `N passed, N failed, N known failures` line, and `make elab` has Yosys read
both builds and check for latches, loops and driver faults. `make formal` runs
the eight SymbiYosys proofs of the six required properties and prints one line
per proof with its engine, method and depth. `make mutants` applies each
planted fault of `dv/mutants/mutants.tsv` to a copy of the tree and runs its
test. `make test-one T=<name>` runs one test.

Outside CI, `make test COVERAGE=1` instruments the unit benches and the small
top build, and `make coverage` then checks their lines, branches and the test
plan's cover points against 90%,
`make model` runs the Murphi models (needs `rumur`), `make synth` synthesizes
the large build with the OpenROAD flow on ASAP7, times the netlist after a
coarse placement and buffering and prints a table per unit, `make pnr` places
and routes units of the small build one at a time from the same config and
SDC (`PNR_UNITS` names them), and `make soak` runs the two-block soak at 2,500
MSDUs each way.

In the last runs here, on 8 cores, `make test` ran 199 tests on the final
RTL (29 unit benches, 7 model tests, the two top builds with 159 top-level
runs, and the two loopback runs): 189 passed and the 10 known failures failed. The two
checkers moved to the new read-error rule after that run (`tx_framer`,
`top_*_cnt_tx`) were run again on its builds and pass. The test stage took
34.5 minutes, and `make elab formal mutants` on a clean clone took 12.2 minutes
more, so a whole `.ci/run` takes about 50 minutes. The longest runs are the
two-block soak, the goodput runs and the channel-access bench.

The flow needs Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys
with Yices and Bitwuzla, Python 3 with scapy and cryptography, and tshark.
`.ci/run` installs the packages.

## Features

- Air-time unit: N_SYM for BCC and LDPC over every VHT-MCS, stream count and
  width of the build and every non-HT rate, preambles with 1 to 8 LTFs, PPDU
  and control-frame times, Duration fields and the largest PSDU for a time
  budget, pipelined at one request a cycle with a fixed 17-cycle latency.
- Transmit aggregator: planner trimmed by the TXOP, PPDU, A-MPDU, peer and
  window limits, plan rebuild after a merge that failed an MPDU (offered plans
  included, with a TXOP continuation waiting for the merge), A-MSDU builder
  with CCMP-128 and GCMP-256 protection in line (PN taken at first build and
  kept by retries, plans of a rewritten key slot discarded and rebuilt, and a
  staged MPDU whose key slot was written since it was sealed sent as
  zero-length delimiters), staging returns that run beside the builder with
  the copies of a stale plan evicted, and a framer with VHT delimiters, CRC-8, CRC-32 at 64 bits a cycle,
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
  results, in-order release. Reorder slot records keep the rate, RSSI and TSF
  of each MPDU until its completion, and the drain is held back rather than
  lose a result. The reorder engine takes window and session parameters, so
  the proofs run it at window 8 and two sessions.
- Channel access: EDCA for four categories with internal collisions, EIFS,
  starts on slot boundaries, TXOP continuation, RTS/CTS, response timeouts with
  CW doubling, block acks matched by station and TID, 64-bit TSF and deficit
  round robin over each category's queues, with the RTS Duration asked while
  counting down so that an RTS starts on the slot grid.
- Crypto unit: CCMP-128 and GCMP-256 engines for each direction (two AES rounds
  a cycle, CBC-MAC and GHASH in 32-bit digits), key cache with two pairwise
  slots per station and four group slots written through the table window, PN
  allocation and replay counters per slot and TID. The transmit engine sits
  between the MPDU builder and staging, the receive engine between the drain
  and the host data writes. Received MPDUs are decrypted and their MIC checked
  at drain, and replay-checked at release in SN order (outside sessions as they
  drain).
- Host DMA: AXI4 manager with one ID per client, at most 32 reads, reads issued
  only with landing space reserved, descriptor bursts of eight, completion
  rings with phase bits, a completion ring halted by a write error, descriptor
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
  pipeline that takes one update a cycle.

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
| host latency swept to 20 µs (DR-11) | late MPDUs sent as zero-length delimiters keeping the PSDU length, retried, no endless late loop | 170 MSDUs delivered once in both builds; at 5,760 to 6,400 cycles 4 late subframes (large) and 5 (small), 21 and 25 MSDUs retried, none dropped | `make test` (`top_*_tx_late_sweep`) |
| receive at the peak PHY rate with GCMP-256 | every MPDU stored and delivered | 64 MPDUs of the largest size delivered decrypted, the last completion 15,359 cycles after receive end | `make test` (`top_*_crypto_rx_peak_gcmp`) |
| crypto engine throughput per direction, 1,500- and 64-octet MSDUs | 433 MB/s (large), 108 MB/s (small) | CCMP-128 985.6 and 553.5 MB/s, GCMP-256 721.8 and 538.9 MB/s, unit bench only | `make test` (`clm_crypto`) |
| host read latency at peak rate, 64-octet MSDUs | stated | 1,280 cycles (4 µs), 55 to 58 cycles per MSDU against 59 needed | `make test` (`clm_dma`) |
| saturated AC_BE goodput, worked example 3, 32 PPDUs | within 1% of S_max at the measured mean backoff (198.84 Mb/s at 7.5) | large 199.44 Mb/s at a mean backoff of 7.30 slots over 31 gaps, small 201.48 Mb/s at 6.62 slots, 0.00% from S_max in both | `make test` (`top_large_goodput_ex3`, `top_small_goodput_ex3`) |
| saturated AC_BE goodput, worked example 1, 32 PPDUs | within 1% of S_max at the measured mean backoff (896.73 Mb/s at 7.5) | 744.93 Mb/s at a mean backoff of 22.65 slots over 31 gaps, 0.00% from S_max, every TXOP start on the slot grid | `make test` (`top_large_goodput_ex1`) |
| two-block error soak, 16 sessions, both directions at once, 5% bad FCS, 1% bad delimiters, 2% lost block acks, 1 SLVERR per 1,000 reads | 5,000 MSDUs, each delivered once and in order or reported dropped | 500 MSDUs (250 each way): 481 delivered once and in order, 19 reported dropped (18 retry limit, 1 fetch error), no duplicate, no corrupted octet, none unaccounted | `make test` (`loop_soak`) |
| resynchronization after a corrupted delimiter | 99% | 7 of 7 (100%) in `loop_soak`, with one further case not counted because the next MPDU was not heard, and 61 of 61 in two one-way soaks of 2,500 MSDUs on an earlier tree | `make test` (`loop_soak`) |
| Murphi block-ack exchange | no error | 3,609,063 states, 22 s, no error | `make model` |
| Murphi reorder pipeline (without the timing stage) | no error | 1,419,911 states, 255 s on a loaded machine (70 s unloaded before), no error | `make model` |
| SymbiYosys proofs of the six required properties, window 8 and two sessions | proved, bounded proofs stating their depth | 8 proofs pass: five unbounded (k-induction or PDR) on the reorder step, the delimiter scan, channel access and the response generator, two bounded on the whole reorder engine at 10 and 15 cycles; the response starts within 107 cycles of the air-time and bitmap answers | `make formal` |
| planted one-line faults | 30 rows, killed or proved equivalent, at most two waived | 32 rows (30 drawn over the first units, 2 for the crypto unit): 28 killed, M27 and M32 proved equivalent, M20 and M21 waived, on a clean clone of the final tree | `make mutants` |
| synthesis, large build | 320 MHz on ASAP7 | 856,888 cells, 106,680 flops, 789 macros, 417,023 µm²; at the slow corner after a coarse placement and buffering every path meets 3.125 ns, worst slack +40 ps in the transmit scoreboard's merge stage (table below), on an earlier tree before the reorder slot records grew | `make synth` |
| layout of `clm_resp`, small build | every net routed, no router DRC violation, no negative setup or hold slack at 320 MHz at the slow and fast corners | 2,211 instances, 2,656 nets routed, 0 DRC violations, worst setup slack +1,608.7 ps and hold slack +36.8 ps over the WC and BC corners | `make pnr PNR_UNITS=clm_resp` |
| layout of `clm_airtime`, small build | the same | 13,787 instances, 12,885 nets routed, 0 DRC violations, worst setup slack +970.6 ps and hold slack +36.6 ps over the WC and BC corners | `make pnr PNR_UNITS=clm_airtime` |

Figures per unit from `make synth` (large build, slow corner, timed after a coarse
initial placement and buffering, not after the placed flow):

| unit | cells | flops | macros | area (um2) | worst slack (ps) |
|---|---|---|---|---|---|
| u_tx_ba | 122,605 | 10,709 | 414 | 128,120 | 40 |
| u_stage | 104,452 | 16,708 | 24 | 94,264 | 982 |
| u_rx_reorder | 54,196 | 5,336 | 204 | 79,834 | 642 |
| u_crypto | 218,817 | 14,751 | 51 | 39,915 | 690 |
| u_rx_deagg | 95,109 | 19,906 | 32 | 23,440 | above 1148 |
| u_dma | 75,249 | 11,864 | 36 | 18,849 | 1041 |
| u_tx_agg | 97,346 | 13,525 | 21 | 18,503 | 905 |
| u_chan_access | 37,646 | 5,624 | 3 | 5,908 | above 1148 |
| u_regs | 32,892 | 5,255 | 4 | 5,543 | 1100 |
| u_airtime | 14,308 | 2,137 | 0 | 2,018 | above 1148 |
| top | 2,736 | 588 | 0 | 409 | above 1148 |
| u_resp | 1,532 | 277 | 0 | 219 | above 1148 |
| total | 856,888 | 106,680 | 789 | 417,023 | 40 |

## Known issues

Each line is a missed target, an unbuilt feature, a failing test or a known
weakness, with its reason.

| item | reason |
|---|---|
| Top-level test `host_read_err` fails in the large build (known failure) | AC_BE, whose ring has no read errors, does not finish within the test's wait (1.12 million cycles for its clean batch, because a category ring sends one frame at a time), while the ring with the errors completes every slot; the test passes in the small build |
| A category-ring retry whose descriptor refetch fails is not tested at the top level | only the aggregator unit case `ring_retry_lost` covers it |
| A category ring sends one frame at a time | the transmit scoreboard keeps one MPDU per category ring, so the ring's next descriptor is fetched only after the previous completion is written, and frames behind one doorbell do not share a TXOP |
| Top-level test `tx_retry_cont` fails in the large build (known failure, a regression: it passed before the staging return walk) | the retry leads a new TXOP instead of continuing the first one; likely cause, not shown: a discard now ends only once the builder has left the category, and in the large build the builder can still be building the stale plan when the 576-cycle continuation wait ends. Every MPDU is still delivered once |
| Staging eviction frees every staged copy of the stale plan, not only until the first MPDU fits | a rebuilt plan keeps no staged copies, so the evicted MPDUs are fetched from the host again |
| Top-level test `crypto_key_on_air` fails in both builds (known failure): a key written under a running PPDU loses MPDUs and stalls the session | the MPDUs not yet sent do go out as zero-length delimiters keeping the PSDU length, but those never on air (SNs 4 to 7 in the test) complete `TXS_KEY_REPLACED` instead of being sent again with fresh PNs, and the later SNs 11 to 15 are never sent; cause not found |
| An MPDU whose key slot became invalid or changed cipher since planning is completed with `TXS_KEY_REPLACED` even if it never went on air, and a key write in the same cycle as the builder's slot check can do the same to a never-sent MPDU | its planned length no longer holds; the same-cycle case was found by reasoning |
| The builder's PN write into the scoreboard record is not checked against reuse of the record by SN + 64 | found by reasoning, no test |
| Key tables are write-only and no register shows a slot's generation | `top_*_key_write` reads the key cache by hierarchical reference |
| The crypto unit's 4-bit key generation wraps after 16 writes of one slot | an MPDU held across exactly 16 rewrites of its slot would pass the old-key check |
| The GCM-256 standard vector is checked on the AES and GHASH units only | its AAD is not an MPDU header; GCMP-256 MPDUs are checked against Python `cryptography` |
| The plaintext of a received MPDU that fails its MIC is written to its host buffer | the writes go out before the MIC is known; the completion says `RXS_MIC` and returns the buffer |
| CNT_MIC_FAIL does not count a protected MPDU too short for its security header, one octet and the MIC | the drain completes it with `RXS_MIC` without passing it to the engine, whose failures the counter counts |
| An unprotected MPDU waits in the drain until the engine has returned every earlier protected MPDU | host writes stay in order; the peak-rate tests pass with this |
| `RXS_UNPROTECTED` checks unicast data only | an unprotected group data frame is not checked against the group keys |
| The deaggregator bench does not check the parsed security fields | only the top-level crypto tests cover them |
| Other testbench station addresses have the group bit set on air (the second round-robin peer 03:11:00:00:00:02, the foreign station of `tx_foreign_ba` and the station of `cnt_station`) | only the own address was changed to a unicast one |
| Not tested at the top level: SPP A-MSDU, four-address frames, a category-ring frame staged before a key write, and the NAV reset by CF-End or by the RTS rule | no test written; the NAV reset is covered by the `clm_resp` unit bench only |
| The receive slot-record RAM is 54 bits wider per record (about 108,000 µm² instead of 72,000 µm² in the large build, from the RAM wrapper's tiling table) | rate, RSSI and TSF are kept per slot until release, because an MPDU can wait in its slot without a time limit when the hole timeout is 0; not yet measured by `make synth` |
| A TXOP continuation carries a rebuilt plan only if it is staged within 576 cycles of the block ack's receive end | discard, replanning and refetch took 541 cycles in `top_large_tx_retry_cont`; with a slower host the TXOP ends and the retry leads the next one |
| The merge wait that holds a plan after its PPDU ends at the session's first merge | a lifetime-sweep merge landing before the block ack ends it early (found by reasoning) |
| An MPDU charged as late or by an RTS failure before it ever went on air is sent with Retry set | the session word marks only MPDUs of discarded plans as never on air |
| `tx_window_full` passes with the replan fix taken out | only the aggregator unit case `window_wake` catches that fault |
| A TXOP start or response handed to the transmitter just before a reception begins cannot be withdrawn | a response whose SIFS start is missed because the peer starts another PPDU is sent after that reception and holds the next response past 640 cycles (seen in `host_rx_ecc` before its testbench was fixed) |
| A peer that never answers keeps a BlockAckReq due, and a BlockAckReq already handed to channel access is sent even if a block ack has since cleared it | it is sent again every BAR_TIMEOUT until the session is torn down; channel access holds one BlockAckReq per category until sent |
| An RTS that opens a TXOP starts 25 cycles after the slot boundary | the control-frame path from the win to the PHY; the PHY model allows 32, and a plan rebuilt at the win waits for its own Duration |
| A queue whose ring and planner are empty costs one planner request before it leaves its deficit round-robin list | only the planner's empty report drops a queue, because descriptors the planner holds are not visible as ring work |
| Example-1 goodput runs at a mean backoff of 22.65 slots against 7.5 | the goodput is within 0.00% of S_max at the measured backoff; the extra slots are likely contention waiting for the next 76 KB plan to be staged, not investigated |
| Top-level tests `cnt_category` fail in both builds (known failures): transmit frames from the category rings are not counted per station | the counters take a station from the completion request, and the rule is in the register guide, but the planner and scoreboard do not fill it yet |
| CNT_DROP of session MPDUs has no passing non-zero top-level check, and ECC_COUNTS and ECC_LOST are checked against fixed values in `host_scrub`, not against the counter model | `cnt_drops` expects retry-limit drops from a silent peer, which never come (line below) |
| Rewriting a transmit session entry while completions of its earlier use are in flight counts them for the new station | the session-to-station map changes when the window command starts |
| The receive counter queue can overflow (assertion `a_rx_kept`) if receive completions change station every cycle beside transmit completions | the pipeline takes one update a cycle and merges only same-station events; no unit produces this pattern |
| An MPDU cut by receive end before any of its octets is scanned counts in CNT_NO_BUFFER by the frame type of the MPDU before it | it reaches the header parse without a first word (found by reasoning, no test) |
| A slow completion ring stalls the receive drain while flushed completions of an earlier setup wait | the drain holds back the next session MPDU so that no drain result is ever lost |
| Completions of MPDUs of an earlier setup that are released ahead of the new setup carry the new entry's station and TID | the slot record keeps neither, and 11 more bits per record (180 kbit in the large build) were not spent |
| The first MPDU of a VHT PPDU longer than its peer's maximum holds staging space and a host buffer until its FCS | its station is known only after the TA match, so it is dropped at the FCS |
| Receive staging holds at most 64 MPDUs from delimiter to drain | entry headers are kept in a 64-entry flop queue so a bad header word loses no entry |
| Table writes to the deaggregator wait for the end of a PPDU (up to 5,484 µs), and station-table reads wait while the planner builds a plan | tables are written and read between uses |
| A planted fault that drops `!hold_replaced` from `life_expire_valid` (`clm_tba_life`) passes the scoreboard bench | the term looks redundant because a new record always issues after an expire offered in its own cycle (found by reasoning, not proved) |
| That the framer's events never overflow the two places kept free in the scoreboard's event queue is asserted (`p_agg_room`), not proved | the bound relies on the framer sending at most one event per subframe |
| The Murphi models leave out the scoreboard's window move in the write stage and its flush rule, the release of MPDUs of an earlier setup first and the drain hold-back | they were run again unchanged on the tree before the reorder changes above and pass; the scoreboard and reorder unit benches cover these changes |
| The Murphi reorder pipeline model leaves out the register stage added for timing | with it the model did not finish in five minutes here; the reorder unit test covers forwarding through the stage |
| The AES S-box is a constant table of about 570 cells, and 160 of them are 35% of the crypto unit's area | a tower-field S-box would be smaller but deeper |
| Files over the 600-line guideline: `clm_tx_ba.sv` (906 lines), `clm_chan_access.sv` (881), `clm_tx_build.sv` (769), `clm_tx_plan.sv` (724), `clm_tx_plan_store.sv` (724), `clm_regs.sv` (687), `clm_rx_reorder.sv` (685, 564 of logic), `clm_tx_agg.sv` (667), `clm_regs_count.sv` (648), `clm_dma.sv` (615), `clm_dma_rx_drain.sv` (603) | not split yet; the package and the top are long by nature |
| Coverage is below 90% and not in CI | the first figure covers only the unit benches `bench_models`, `clm_airtime`, `clm_arb_rr`, `clm_chan_access`, `clm_rx_reorder`, `tx_agg` and `tx_framer` and the small top test `ba_latency`: 88.3% of lines and 83.9% of branches, with `dma`, `regs`, `resp` and `tx_ba` under 80% and 43 of the 49 cover points not hit; the instrumented small top build takes about 1,500 CPU-s, so the rest of the suite did not run in the time here |
| The two-block soak in CI carries 500 MSDUs (250 each way), not the requirements' 5,000 | two full blocks simulate at about 5,000 cycles a second here, so 5,000 MSDUs take over an hour; `make soak` runs 2,500 each way outside CI and was not run to its end here |
| `.ci/run` takes about 50 minutes on 8 cores, over the half-hour aim | the two-block soak, the goodput runs and the channel-access bench with its mutants dominate |
| 320 MHz is met at synthesis with a coarse placement (worst slack +40 ps on an earlier tree, before the reorder slot records, staging returns and read-error handling changed, `make synth`), and after layout only for `clm_resp` and `clm_airtime` (`make pnr`) | `make synth` was not run on the current tree; the other units, several of them over 40,000 cells, have no reduced-size layout yet, so no placed-and-routed figure exists for them, and the gate-level checks of `make pnr` (one top-level test on the netlist, reset from X in Icarus) are not built |
| Transmit MPDU lifetime is never applied, and top-level tests `cnt_lifetime` fail in both builds (known failures) | the planner records every MPDU with `no_expiry` set and no expiry time, so the lifetime sweep never drops one; the specification does not yet say when a lifetime starts |
| Top-level tests `cnt_drops` fail in both builds (known failures) | the test expects retry-limit drops from a silent peer, but an unanswered BlockAckReq is only sent again, so the MPDUs are never retried; the test must make the peer drop the SNs instead |
| A session MPDU sent to a peer that never answers is never dropped | the BlockAckReq is sent again every BAR_TIMEOUT and the data is not retried, so neither the retry limit nor the lifetime ends it |
| `cnt_tx` does not compare response timeouts and missed block acks after its buffer read errors | the retries of the MPDU whose reads fail go out as zero-length delimiters alone or beside other MPDUs, which the stimulus does not fix |
| The completion's `retries` field is given as transmissions less one, but an MPDU dropped at its limit reports its failures | `cnt_category` and `tx_rts_noanswer` see retries equal to the failures counted; the specification must say which |
| A category-ring drop (too long, or a failed descriptor) followed by a frame in the same plan relies on the drop's report reaching the scoreboard before the frame's record | found by reasoning; when completion room is short the new record is served first and is ignored |
| After a key write under a started PPDU, the MPDUs it sends empty take fresh PNs only in a later plan, after later SNs of that PPDU took theirs, so the receiver's in-order replay check can drop those later SNs (review case R-3) | found by reasoning, no test |
| A plain MPDU staged under a plan whose slot was invalid when planned goes out plain if a key is written before its turn | only sealed MPDUs carry a generation to compare; found by reasoning |
| `tx_late_sweep` counts late subframes but cannot name their SNs | consecutive late MPDUs run together as one stretch of zero-length delimiters, so retries are checked by the end result only (every MSDU once, or dropped at its retry limit) |
| The whole-engine reorder proofs are bounded at 10 and 15 cycles, with SSN fixed at 4,092 and SNs within 32 of it | the first release comes at cycle 13 and each further cycle roughly doubled the solver time; properties 1 to 3 are proved unbounded on the reorder step only |
| The hole-timeout flush is proved on the reorder step only, and the reorder proofs assume one setup per session | the microsecond tick comes 320 cycles after reset, past every bounded run; releases left over from an earlier setup are covered by `rx_session_churn` in simulation only |
| `clm_resp` drops a bitmap answer that arrives while it is still waiting for its air-time request to be taken | safe only because the air-time unit takes the response's request at once and the reorder engine answers 3 or more cycles later; `response_bound` assumes both |
| Property 5 is proved where starts are issued (`clm_chan_access`, `clm_resp`), not at `mac_phy_txstart_valid` | the framer's delay before TXSTART is outside the proof |
