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
29 unit benches, 7 model tests, 131 top-level runs on the two top builds and
the two loopback runs (165 passed, 6 known failures), and the whole `.ci/run`
on a clean clone with an empty HOME took about 32 minutes. The longest runs are
the two-block soak, the example-1 goodput run and the channel-access bench.

The flow needs Verilator 5.052, slang, Yosys with `read_slang`, Python 3 with
scapy and cryptography, and tshark. `.ci/run` installs the packages.

## Features

- Air-time unit: N_SYM for BCC and LDPC over every VHT-MCS, stream count and
  width of the build and every non-HT rate, preambles with 1 to 8 LTFs, PPDU
  and control-frame times, Duration fields and the largest PSDU for a time
  budget, pipelined at one request a cycle with a fixed 17-cycle latency.
- Transmit aggregator: planner trimmed by the TXOP, PPDU, A-MPDU, peer and
  window limits, plan rebuild after a merge that failed an MPDU (offered plans
  included, with a TXOP continuation waiting for the merge), A-MSDU builder
  with CCMP-128 and GCMP-256 protection in line (PN taken at first build and
  kept by retries, plans of a rewritten key slot discarded and rebuilt), and a
  framer with VHT delimiters, CRC-8, CRC-32 at 64 bits a cycle,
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
  rings with phase bits, a completion ring halted by a write error, receive
  buffer ring read errors completed per slot, an exact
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
| receive at the peak PHY rate with GCMP-256 | every MPDU stored and delivered | 64 MPDUs of the largest size delivered decrypted, the last completion 15,359 cycles after receive end | `make test` (`top_*_crypto_rx_peak_gcmp`) |
| crypto engine throughput per direction, 1,500- and 64-octet MSDUs | 433 MB/s (large), 108 MB/s (small) | CCMP-128 985.6 and 553.5 MB/s, GCMP-256 721.8 and 538.9 MB/s, unit bench only | `make test` (`clm_crypto`) |
| host read latency at peak rate, 64-octet MSDUs | stated | 1,280 cycles (4 µs), 55 to 58 cycles per MSDU against 59 needed | `make test` (`clm_dma`) |
| saturated AC_BE goodput, worked example 3, 32 PPDUs | within 1% of S_max at the measured mean backoff (198.84 Mb/s at 7.5) | large 199.44 Mb/s at a mean backoff of 7.30 slots over 31 gaps, small 201.48 Mb/s at 6.62 slots, 0.00% from S_max in both | `make test` (`top_large_goodput_ex3`, `top_small_goodput_ex3`) |
| saturated AC_BE goodput, worked example 1, 32 PPDUs | within 1% of S_max at the measured mean backoff (896.73 Mb/s at 7.5) | 744.93 Mb/s at a mean backoff of 22.65 slots over 31 gaps, 0.00% from S_max, every TXOP start on the slot grid | `make test` (`top_large_goodput_ex1`) |
| two-block error soak, 16 sessions, both directions at once, 5% bad FCS, 1% bad delimiters, 2% lost block acks, 1 SLVERR per 1,000 reads | 5,000 MSDUs, each delivered once and in order or reported dropped | 500 MSDUs (250 each way): 481 delivered once and in order, 19 reported dropped (18 retry limit, 1 fetch error), no duplicate, no corrupted octet, none unaccounted | `make test` (`loop_soak`) |
| resynchronization after a corrupted delimiter | 99% | 7 of 7 (100%) in `loop_soak`, with one further case not counted because the next MPDU was not heard, and 61 of 61 in two one-way soaks of 2,500 MSDUs on an earlier tree | `make test` (`loop_soak`) |
| Murphi block-ack exchange | no error | 3,609,063 states, 23 s, no error | `make model` |
| Murphi reorder pipeline (without the timing stage) | no error | 1,419,911 states, 70 s, no error | `make model` |
| planted one-line faults | 30 rows, killed or proved equivalent, at most two waived | 32 rows (30 drawn over the first units, 2 for the crypto unit): 28 killed, M27 and M32 proved equivalent, M20 and M21 waived, in the last `.ci/run` | `make mutants` |
| synthesis, large build | 320 MHz on ASAP7 | 856,888 cells, 106,680 flops, 789 macros, 417,023 µm²; at the slow corner after a coarse placement and buffering every path meets 3.125 ns, worst slack +40 ps in the transmit scoreboard's merge stage (table below); the placed flow has not been run | `make synth` |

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
| Top-level tests `host_read_err` fail in both builds (known failures) | a descriptor read error still halts its transmit ring, and a buffer read error completes the MPDU at once with `TXS_FETCH_ERROR` instead of sending zero-length delimiters and retrying it to the limit, as the specification requires; the planner cannot yet skip a failed descriptor slot |
| A category-ring retry whose descriptor refetch fails is completed with `TXS_FETCH_ERROR` at once | no retry to the limit, as for the other refetch errors above |
| Top-level tests `cnt_station` fail in both builds (known failures) | CNT_NO_BUFFER counts received ACKs and block acks while no receive buffer is free, because the deaggregator raises the event at the delimiter, before the frame type is known; control frames use no buffer by the specification |
| A category ring sends one frame at a time | the transmit scoreboard keeps one MPDU per category ring, so the ring's next descriptor is fetched only after the previous completion is written, and frames behind one doorbell do not share a TXOP |
| Top-level tests `crypto_tx_ccmp` and `crypto_tx_gcmp` fail in the small build (known failures) | after a lost block ack and a lost SN 4091 the BlockAckReq is answered, but SN 4091 is never retried and transmit stops at 12 of 40 MSDUs; suspected, not shown: four MPDUs of 3,895 octets fill the 16 KB pool and the builder waits for a block held by a plan the merge made stale, whose discard frees blocks only through the idle builder |
| Staging eviction for a retry that finds no room (review case R-2) is not built | a category holds staging only for its current plan |
| A PPDU already started when its key is written, and a category-ring frame staged before the write, go out under the old key | the key write discards waiting session plans only; the peer fails their MIC and the retry completes with `TXS_KEY_REPLACED` |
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
| The testbench's own address goes on air as 01:11:00:00:00:02, which has the group bit set | the design takes the pairwise key for any frame to its own address, so the receive crypto tests pass; a real own address never has that bit |
| Not tested at the top level: a PPDU already started at a key write, SPP A-MSDU, four-address frames, protected data without QoS (the TID 15 replay counter), and `RXS_KEY_OLD` | no test written |
| Receive completions of session MPDUs carry rate, RSSI and TSF as 0 | carrying them needs 54 more bits in each reorder slot record, a RAM of sessions x 64 entries (about 885 kbit in the large build); MPDUs outside sessions carry them |
| A TXOP continuation carries a rebuilt plan only if it is staged within 576 cycles of the block ack's receive end | discard, replanning and refetch took 541 cycles in `top_large_tx_retry_cont`; with a slower host the TXOP ends and the retry leads the next one |
| The merge wait that holds a plan after its PPDU ends at the session's first merge | a lifetime-sweep merge landing before the block ack ends it early (found by reasoning) |
| An MPDU charged as late or by an RTS failure before it ever went on air is sent with Retry set | the session word marks only MPDUs of discarded plans as never on air |
| `tx_window_full` passes with the replan fix taken out | only the aggregator unit case `window_wake` catches that fault |
| A TXOP start or response handed to the transmitter just before a reception begins cannot be withdrawn | a response whose SIFS start is missed because the peer starts another PPDU is sent after that reception and holds the next response past 640 cycles (seen in `host_rx_ecc` before its testbench was fixed) |
| A peer that never answers keeps a BlockAckReq due, and a BlockAckReq already handed to channel access is sent even if a block ack has since cleared it | it is sent again every BAR_TIMEOUT until the session is torn down; channel access holds one BlockAckReq per category until sent |
| An RTS that opens a TXOP starts 25 cycles after the slot boundary | the control-frame path from the win to the PHY; the PHY model allows 32, and a plan rebuilt at the win waits for its own Duration |
| A queue whose ring and planner are empty costs one planner request before it leaves its deficit round-robin list | only the planner's empty report drops a queue, because descriptors the planner holds are not visible as ring work |
| Example-1 goodput runs at a mean backoff of 22.65 slots against 7.5 | the goodput is within 0.00% of S_max at the measured backoff; the extra slots are likely contention waiting for the next 76 KB plan to be staged, not investigated |
| Transmit frames from the category rings are not counted per station | the completion request carries no station and the scoreboard record holds none |
| Counters not checked against the model with a non-zero count: CNT_DROP, CNT_COLLISION, CNT_CTS_SENT, CNT_CTS_NAV, CNT_BA_SENT and CNT_TXOP_WON when a BlockAckReq follows | no test produces and checks those counts yet; CNT_REPLAY and CNT_MIC_FAIL are checked at one each by `crypto_replay_mic` |
| Rewriting a transmit session entry while completions of its earlier use are in flight counts them for the new station | the session-to-station map changes when the window command starts |
| The receive counter queue can overflow (assertion `a_rx_kept`) if receive completions change station every cycle beside transmit completions | the pipeline takes one update a cycle and merges only same-station events; no unit produces this pattern |
| A receive buffer ring entry write does not flush buffers already fetched | those buffers are still used after the ring restarts (found by reasoning) |
| A fifth drain result of an earlier session setup that finds four waiting gets no completion, so its host buffer is lost | drain results cannot be held back and that queue holds four; `rx_session_churn` sets sessions up again only after the drains finish, so no test reaches it |
| Completions of MPDUs of an earlier setup carry the station and TID of the current session entry | the drain result carries no station or TID |
| The first MPDU of a VHT PPDU longer than its peer's maximum holds staging space and a host buffer until its FCS | its station is known only after the TA match, so it is dropped at the FCS |
| Receive staging holds at most 64 MPDUs from delimiter to drain | entry headers are kept in a 64-entry flop queue so a bad header word loses no entry |
| Table writes to the deaggregator wait for the end of a PPDU (up to 5,484 µs), and station-table reads wait while the planner builds a plan | tables are written and read between uses |
| A planted fault that drops `!hold_replaced` from `life_expire_valid` (`clm_tba_life`) passes the scoreboard bench | the term looks redundant because a new record always issues after an expire offered in its own cycle (found by reasoning, not proved) |
| That the framer's events never overflow the two places kept free in the scoreboard's event queue is asserted (`p_agg_room`), not proved | the bound relies on the framer sending at most one event per subframe |
| The Murphi models were not run again after this landing's changes to the scoreboard pipeline (window move in the write stage, flush rule) and the reorder engine (MPDUs of an earlier setup released first) | `make model` was not run; the scoreboard bench and the reorder benches cover the changes |
| The Murphi reorder pipeline model leaves out the register stage added for timing | with it the model did not finish in five minutes here; the reorder unit test covers forwarding through the stage |
| The AES S-box is a constant table of about 570 cells, and 160 of them are 35% of the crypto unit's area | a tower-field S-box would be smaller but deeper |
| Files over the 600-line guideline: `clm_tx_ba.sv` (906 lines), `clm_chan_access.sv` (881), `clm_tx_build.sv` (781), `clm_tx_plan.sv` (695), `clm_rx_reorder.sv` (692), `clm_regs.sv` (687), `clm_tx_agg.sv` (657), `clm_dma_rx_drain.sv` (650), `clm_regs_count.sv` (638) | not split yet |
| Coverage, SymbiYosys proofs and layout are not run and have no make targets yet, although every unit now runs at the top level | not built this landing; the reorder unit has no window-size parameter for proofs at window 8, and the six properties exist as Verilator SVA only |
| The two-block soak in CI carries 500 MSDUs (250 each way), not the requirements' 5,000 | two full blocks simulate at about 5,000 cycles a second here, so 5,000 MSDUs take over an hour; `make soak` runs 2,500 each way outside CI and was not run to its end here |
| `.ci/run` takes about 32 minutes on 8 cores, over the ten-minute aim | the two-block soak, the example-1 goodput run and the channel-access bench with its mutants dominate |
| 320 MHz is met only at synthesis with a coarse placement (worst slack +40 ps, `make synth`); the placed and routed flow has not been run, and no `make pnr` target exists yet | the two earlier attempts missed it (best -294 ps in the transmit scoreboard's merge stage), and the merge stage was then pipelined; slack after routing and clock-tree insertion is not known |
