Verification plan
=================

The block is verified against one transaction-level reference model in Python
(``dv/model``), written from the interface specification without reading the
RTL. Expected values come from that model or from an independent
implementation (zlib for CRC-32, scapy for frames, tshark for dissection,
cryptography for CCMP and GCMP), never from the design. Where the model and
the design disagree, the specification decides which one is fixed.

Running the tests
-----------------

``make test`` builds and runs the CI suite in parallel and prints one line per
test and a final ``N passed, N failed`` line. The CI suite runs every unit
bench, model self-test and two-block test, every top-level test in the small
build, and in the large build the large-only tests and those named in
``dv/top/ci_large.list``, which exercise what only the large build has (four
streams, 160 MHz, 11,454-octet MPDUs, its table and staging sizes).
``make test-full`` runs every top-level test in each build that
``dv/top/tests.list`` names, and the jobs that ``dv/full_only.list`` keeps out
of CI: worked example 1 in the large build (about 500 CPU seconds), the
plain-traffic two-block run ``loop_smoke`` (about 250) and
``tx_life_carry_long`` in the small build (about 250), which holds the medium
busy for 36 ms. ``loop_soak`` keeps the two-block path in CI with protection
and the error mix. The large
build simulates at about half the speed of the small one, and CI must finish on
two cores, so the large runs of the other tests are left to ``make test-full``
too. Tests named in
``dv/known_failures.txt`` are counted apart and do not fail the run. Each is
also listed in the README's known issues with its reason. ``make test-one
T=<name>`` runs one test, where the name is a unit bench (for example
``clm_crc32_64``), a model self-test (``py_airtime``) or a top-level test
(``top_large_<test>`` after ``top_build_large``).

Every SystemVerilog test runs under Verilator with assertions on, from random
initial state (``--x-initial unique`` and ``+verilator+rand+reset+2``), on a
fixed seed, with a cycle watchdog, and ends with one ``PASS`` or ``FAIL`` line.

Levels
------

=====================  ======================================================
level                  what it covers
=====================  ======================================================
library                each FIFO, skid buffer, arbiter, CRC, SECDED, reset
                       synchronizer and RAM wrapper against its own model
unit                   each unit with models of its neighbours, directed and
                       random, with backpressure, errors and reset in traffic
model self-tests       the reference model against the reference slides'
                       figures and against scapy and tshark
top level              both builds through the PHY model and the host-memory
                       model, checked against the reference model
Murphi                 the block-ack exchange and the reorder pipeline
                       (``make model``, outside CI)
formal                 SymbiYosys proofs of ordering, release, delimiter,
                       medium and response-time properties (``make formal``)
=====================  ======================================================

Assertions sit in checker modules in ``dv/chk`` that are bound to the design
in simulation. They cover every valid and ready handshake, FIFO bounds, the
invariants of each unit, the transmit-underrun rule, the rule that no
TXOP-starting frame starts while NAV or CCA is busy (in channel access, and in
the framer, whose request without ``sifs_start`` rises only after an edge that
saw the medium idle) and no CTS while the NAV is busy, the rule that
channel access starts nothing while the block transmits or owes a response,
and the rule that RREADY is high whenever RVALID is.

The checks start at the first reset. Before it the state is random, and the
core reset, taken from a flop, can power up released, so the first clock edge
can run the core on power-up state. The benches hold assertions off until the
first reset, and every check in a checker is an assertion, so it is held off
with them. The RAM FIFO bench has an instance in that state, whose first edge
pops a word that was never pushed.

The register bench drives the counter block's worst load: a receive
completion of another station every cycle, a transmit completion every fourth
cycle, session timeouts and host reads of station counters. It holds each
receive completion until the counters take it, as the DMA does, and compares
every station counter with its own count of the events. The same bench
rewrites a transmit session entry while completions of its earlier use still
arrive. The DMA bench holds the counters' ready low at random while the drain
completes protected MPDUs too short for their MIC, and the reorder bench sets
up a session entry for another station and TID while MPDUs of the first setup
wait behind a hole. The DMA bench also fails a transmit completion write while
the writes behind it are on the bus, and checks that no completion address
follows the failing response and that the failed completion is written at
slot 0 after the restart, followed by every later one. It writes a transmit
session entry again while completions of the earlier setup are still to come,
with the new SSN far from the earlier SNs, inside their window and equal to
the earlier SSN (that one written three times), and writes it twice before
any completion of three setups arrives. It checks the consumer index after
every completion. The deaggregator bench sends PPDUs with RX_ENABLE
clear, set during a PPDU and cleared during one, and retries of MPDUs that
were dropped for want of a host buffer or staging space.

The event counters are checked at the top level against ``dv/model/counters.py``,
which counts from what the testbench sent: the peer's PSDUs, the responses the
PHY model dropped, the MSDUs queued and the faults planted. The tests
``cnt_rx``, ``cnt_tx``, ``cnt_pending`` and ``cnt_station`` read back every
counter of the build and compare it with the model. ``cnt_station`` covers
the counters the others leave at zero: a block ack from another station
ignored during an exchange, block acks received with no receive buffer free,
and MPDUs of a known station outside any session.

A second group of counter tests takes its expected counts from what the PHY
model saw on air as well as from the stimulus. A PSDU the block sends with
``sifs_start`` clear starts a TXOP of its category, and a data PSDU or
BlockAckReq that the peer did not answer is a response timeout, a missed
exchange and a retry of every MPDU in it. The retries field of a completion is
taken as its MPDU's transmissions on air less one, so an MPDU that a
BlockAckReq recovers counts none, and zero-length delimiters standing in for
an MPDU are not a transmission of it. ``cnt_station``, ``cnt_tx`` and
``tx_foreign_ba`` take their retries from the air in the same way.
``cnt_responses`` replays the peer's
PPDUs through the response table and the NAV rule: an RTS with the NAV idle,
an RTS under a NAV set by a frame to another station, A-MPDUs with a lost MPDU,
with every FCS bad and cut by a PHY error, a BlockAckReq, a single MPDU outside
any session and its duplicate, and an A-MPDU that finds three of six host
buffers. ``cnt_drops`` sends four MPDUs to a silent peer at a retry limit of 3
and counts the TXOPs of the BlockAckReqs that follow, ``cnt_lifetime`` does the
same with a lifetime of 300 us, ``cnt_collision`` has AC_VI and AC_BE end
their backoff in one slot once, and ``cnt_category`` sends data and management
frames, a no-ack and a group frame, a lost ACK and a drop on the AC_VO ring and
checks the per-station counters of their first descriptor's station.
``rx_replay_nonqos`` checks that protected data without QoS has its own replay
counter, ``rx_key_old`` that session MPDUs decrypted before a key write and
released after it complete with ``RXS_KEY_OLD``, and ``rx_ring_restart``
rewrites the receive buffer ring entry idle and in mid-reception.
``irq_coalesce`` checks each
completion interrupt against the completion writes seen on the AXI B channel,
with the count alone, the timer alone and both at once.

The host tests plant their faults from the testbench and check every
completion against what the PHY model sent. ``host_rx_ecc`` plants two-bit
errors in receive staging header words by forcing the injection input for one
cycle at the entry close, because a register write cannot be timed to that
word, and checks the rate, RSSI and receive-start TSF of each completion.
``host_write_err`` uses the host-memory model's error range on a receive
buffer and on a completion slot, ``host_scrub`` and ``host_tx_ecc`` use
ECC_INJECT and read the error log and counts. ``host_scrub`` also lets the
scrub find errors while the log is full. The host-memory model can also fail
single beats of a read, which ``host_ring_err`` uses on two receive buffer
ring entries and ``host_read_err`` on one descriptor and one buffer of a
transmit session ring, while two categories and two sessions send. The other
three queues must finish their batch within twice their time without errors
plus 40,000 cycles. ``tx_read_err_chain`` fails one descriptor inside an
A-MSDU chain of a session ring, and one descriptor and one buffer of a category
ring, and checks the status, cookie, descriptor count and SN of every
completion and both consumer indices.

``key_write`` writes pairwise and group key slots through the table window in
both builds and reads each slot's state back through the window (valid bit,
cipher, SPP flag, generation and transmit PN), comparing it with what it
wrote. The test rekeys a slot, writes it invalid, steps a generation past 15,
and checks that a read of a key half and a write of a slot outside the build
are refused and change nothing, and that a reset clears every slot.

The aggregator tests ``tx_retry_cont``, ``tx_retry_next`` and ``tx_peak`` run
in both builds. ``tx_retry_cont`` arms a two-bit staging error with ECC_INJECT
before the first MPDU of an AC_VI session is built, so the block ack misses SN
0, and expects SN 0 with Retry set at the head of the TXOP continuation.
``tx_retry_next`` does the same on AC_BE, which has no TXOP limit, and expects
SN 0 with Retry set at the head of the next A-MPDU. ``tx_peak`` sends three
A-MPDUs of eight A-MSDUs of 1,500-octet MSDUs at the build's peak rate.
``check_tx_peak.py`` parses every data PSDU with the reference model, fails on
a zero-length delimiter without EOF or a bad FCS, and prints the MSDU rate on
air and over the run. The PHY model fails either test on an underrun.

``tx_mgmt`` sends two management frames on the AC_VO ring and drops the ACK of
the second, so it must be sent again and completed with one retry.
``tx_window_full`` rings the doorbell once for 80 MSDUs of 60 to 200 octets on
one session with ``max_mpdus`` at 64. The first A-MPDU fills the window, and
the test expects all 80 completions, each with status OK, its own cookie once
and the SN of its ring position.

``tx_drr_two`` shares AC_BE between two stations of one TID, with
``DRR_QUANTUM`` at 300 µs and ``max_mpdus`` at 4. Station 1 gets 32 MSDUs of
1,500 octets and station 2 gets 80 of 300, so their PPDUs differ in length.
The PHY model answers both peer addresses, each with its own recipient
scoreboard. ``check_tx_drr_two.py`` names the station of every data PPDU,
gives each station's own PPDU times to the reference model
(``dv/model/drr.py``), with a flag on each PPDU that carries a zero-length
delimiter without EOF, and expects the model's service order exactly. It also
expects the two air times over the rounds in which both stations had work to
lie within one quantum and one PPDU of each other.

A peer answers a single QoS data MPDU with Normal Ack, in a non-HT PPDU as in
a VHT one, with an ACK. While a session of its TID is open, the peer also
scores the MPDU, so the block ack that answers a later BlockAckReq reports it.

The channel-access bench covers the same rules with its own planner and
air-time models. Its cases include an RTS that must leave within 8 cycles of
the slot boundary, with the plan rebuilt before the win and at the win, a
queue whose ring is read out while the planner still holds its plans, a
merge that reaches a session between its plan request and its drop, a
queue that yields its turn after an MPDU sent as zero-length delimiters, and a
TXOP continuation that waits for a plan the aggregator holds, up to the SIFS
deadline.

The PHY model also checks channel access in every top-level test. It shadows
the EDCA and EIFS registers that the test writes and tracks when the medium
last became idle: CCA, its own model of the NAV from the frames it sent, and
the block's own transmissions and receptions. A PPDU whose request has
``sifs_start`` clear must start AIFS of its category plus a whole number of
slots after that point, as the interface specification states. The category
comes from the TID of the first QoS data MPDU or BlockAckReq. Other frames
(RTS, management) are held to the shortest AIFS of the four. After an
erroneous reception EIFS takes the place of AIFS. Only the lower bound is
checked when the idle time began at reset or at the end of the modelled NAV,
because the NAV counts whole microseconds. Each such start is logged as a
``TXOP`` line in ``phy_events.txt``.

A request with ``sifs_start`` clear that rises while CCA is busy fails the
test when CCA was already busy in the cycle before, because the block could
see it when it registered the request. A request that rises in the very cycle
CCA rises was registered before the block could see CCA. Another station's
backoff ended in the same slot, so the two PPDUs collide, as 802.11 allows.
The model counts such a start, logs it as a ``SAMESLOT`` line and measures its
AIFS from the idle time before CCA rose. ``tx_cca_slot`` sets AIFSN 2 and a
contention window of zero so that every start falls on the first slot boundary
after AIFS, then raises CCA from two cycles before that boundary to five cycles
after it. No request may rise after the cycle CCA rose, and a request that
rises in that cycle must come at the same cycle as with an idle medium.
``tx_cca_nonht`` does the same for a non-HT ring frame, whose request rises a
few cycles after the boundary, once its MPDU is checked. It measures that edge
with an idle medium, then raises CCA for 3,000 cycles from 8 cycles before it
to the edge itself. In both builds that edge came 5 cycles after AIFS, so CCA
rose between the win and the request in the trials 1 to 4 cycles before it. A request may rise only at the edge CCA rises or at least AIFS after CCA
falls. Each frame must go out once, with Retry clear, and
complete with ``TXS_OK`` and ``retries`` 0, and ``CNT_TXOP_WON`` must count one
TXOP per frame, with ``CNT_RETRY`` and ``CNT_LATE_START`` at zero. The bound
framer checker asserts in every top-level test that a plan's request without
``sifs_start`` never rises after a cycle since the plan's win that saw CCA, the
NAV or a reception busy.

Protected traffic
-----------------

The crypto tests run in both builds. Their expected values come from
``dv/model/crypto.py``, which builds the AAD, nonce and security header and
calls Python cryptography's AESCCM and AESGCM. On transmit the checker opens
every data MPDU that the PHY model recorded with the key its slot held when
the PSDU was requested, so a frame sent under a replaced key is told apart from
a wrong MIC, and tshark reads the Protected bit, key ID and PN of each MPDU
again. On receive the testbench writes the peer's MPDUs in plain form and runs
``dv/top/crypto_peer.py``, which seals them with the reference model, before
the PHY model sends them. The checker then compares each host buffer with the
MAC header and plaintext, and each completion with the status the interface
specification gives.

============================  ==================================================================
test                          case
============================  ==================================================================
``crypto_tx_ccmp``            40 MSDUs of 40 to 1,500 octets in A-MSDUs from SN 4,090, PNs from
                              just below a carry into PN2, the first block ack lost and SNs
                              4,091 and 1 lost once; every MPDU opened, MSDUs in order, PNs
                              consecutive in SN order, a retry on its first PN with Retry set
``crypto_tx_gcmp``            the same with GCMP-256 and no HT Control field
``crypto_rx_ccmp``            16 MPDUs from SN 4,088 with rising PNs, one lost to a bad FCS and
                              sent again with its first PN behind 8 new ones; delivered
                              decrypted in SN order, block-ack bitmaps checked
``crypto_rx_gcmp``            the same with GCMP-256 under key ID 1
``crypto_key_replace``        key ID 0 rewritten while SNs 2 and 5 wait for retry and SNs 8 to
                              15 are staged behind a busy medium; 2 and 5 complete with
                              ``TXS_KEY_REPLACED`` and are not sent again, 8 to 15 take new PNs
                              in SN order and nothing goes out under the old key
``crypto_key_switch``         the same case, rekeyed through key ID 1 and the station's
                              ``tx_key_id``; nothing is lost and every SN keeps its first PN and
                              key ID
``crypto_group``              6 group frames each on AC_BE (TID 0) and AC_VO (TID 6) under one
                              group key; PNs used once each and rising within each TID, every
                              frame completed with ``TXS_GROUP_SENT``
``crypto_rx_group``           group frames from the peer on TIDs 0 and 6 under one group key,
                              with the PNs of the two TIDs interleaved and one PN repeated; only
                              the repeat is dropped as a replay, because each group slot keeps a
                              counter per TID
``crypto_replay_mic``         a replayed PN, a corrupt MIC with a good FCS, an unprotected frame
                              and a frame naming an empty key slot, each released in SN order
                              with its status; CNT_REPLAY, CNT_MIC_FAIL and MIC_FAIL checked
``crypto_ba_latency``         block-ack TXSTART after 64 CCMP MPDUs of 11,454 octets (7,991 in
                              the small build), bound 640 cycles, and the 64 MPDUs delivered
``crypto_rx_peak_gcmp``       the same with GCMP-256 at the build's peak rate; staging holds far
                              less than the PSDU, so a full bitmap shows the drain kept up, and
                              the time from receive end to the last completion is printed
``crypto_tx_peak``            ``tx_peak`` with a CCMP key: no zero-length delimiter, no underrun,
                              every MPDU opened, MSDU rate on air printed
``crypto_tx_retry``           16 MSDUs under GCMP-256 and pairwise key ID 1, SNs 101 and 106 lost
                              once; each SN keeps its first PN and its sealed octets when sent
                              again, and every MSDU is acknowledged
``crypto_tx_peak_64``         ``crypto_tx_peak`` with 64-octet MSDUs in A-MSDUs
``crypto_rx_peak_gcmp_64``    four A-MPDUs of 64 GCMP-256 MPDUs of 64-octet MSDUs from the
                              peer, every MPDU acknowledged and delivered decrypted, block-ack
                              TXSTART bound 640 cycles
``crypto_key_on_air``         the pairwise key written while an A-MPDU of that key is on air;
                              MPDUs not yet sent go out as zero-length delimiters, never-sent
                              ones are delivered later under the new key with the model's fresh
                              PNs in SN order, the ones the started PPDU sent empty first
                              (R-3), and MPDUs on air before complete with ``TXS_KEY_REPLACED``
``crypto_key_plain``          a key written to the empty pairwise slot while a plain A-MPDU is
                              on air; no MPDU goes out plain after the write, the rest are sent
                              under the new key with PNs in SN order, every MSDU acknowledged
``crypto_rx_group_plain``     unprotected group data from the peer, accepted before a group
                              key is installed and dropped with ``RXS_UNPROTECTED`` after it
``crypto_key_gen_wrap``       session MPDUs decrypted under a key are held for reorder while
                              the slot is written 16 times; they must complete as
                              ``RXS_KEY_OLD``
``crypto_group_rekey``        a protected group frame staged on AC_BE behind a busy medium and
                              its CCMP-128 group slot rewritten before it goes on air, two more
                              frames behind it; the test checks that the frame's buffer was read
                              before the write. The write plans the frame again, so the first
                              PPDU after it carries the frame whole and no PPDU goes without a
                              frame. The three go out in ring order, one PPDU each, under the
                              new key with its first three PNs, Retry clear, each completed once
                              with ``TXS_GROUP_SENT`` and ``retries`` 0
``crypto_group_rekey_gcmp``   the same with the slot rewritten under GCMP-256, so the frame
                              goes out 8 octets longer than it was staged
``crypto_group_rekey_nonht``  the same at the non-HT rate of 24 Mb/s. Every PSDU holds one
                              whole frame under the new key, the three in ring order with its
                              first three PNs. ``CNT_TXOP_WON`` counts three TXOPs, one
                              per frame sent, and ``CNT_LATE_START`` none
``tx_key_invalid_retry``      small build. SNs 0 to 3 of a session go out under CCMP-128, the
                              block ack is lost and the peer loses SNs 1 and 2. With the retry
                              held by a busy medium, SNs 4 to 7 are queued and the slot is
                              written with ``valid`` clear. Then SNs 8 to 11 go out under a new
                              key, their block ack and SNs 9 and 10 are lost, the slot is
                              cleared again inside the response timeout and SNs 12 and 13 are
                              queued. No SN that was on air with its PN goes out again under
                              another slot state, in plaintext or under another key, and each
                              completes with ``TXS_KEY_REPLACED`` unless a block ack reported
                              it. No zero-length run after a write has the size of those SNs,
                              so none takes a place in a PPDU. The SNs queued behind each write
                              go out plain and are acknowledged
``tx_key_valid_late``         small build. Four session MSDUs with the pairwise slot empty, the
                              buffers of SNs 1 and 2 late, so the first A-MPDU carries them as
                              zero-length delimiters. A key is written while a busy medium
                              holds their retry. Then the slot is cleared, eight MSDUs of 1,500
                              octets are queued with the buffers from SN 6 on late, and a key
                              is written while their A-MPDU is on air, before those buffers
                              arrive. Every MPDU that was not on air before a write goes out
                              under the new key with its first PNs in SN order, Retry clear,
                              and completes with ``TXS_OK`` and ``retries`` 0, never
                              ``TXS_KEY_REPLACED``
============================  ==================================================================

Transmit under host latency
---------------------------

=======================  ==================================================================
test                     case
=======================  ==================================================================
``tx_underrun_fetch``    several categories and sessions staging at once at a host latency
                         of 1,024 to 1,280 cycles while the PHY model pulls transmit data
                         in bursts of one symbol at the build's rate; an assertion fails
                         the test if transmit data is not valid while the PHY is ready
                         between TXSTART and the last beat of the PSDU (DR-10)
``tx_late_sweep``        host latency stepped from 8 cycles to 20 µs with category-ring
                         and session traffic; the PSDU length matches the TXVECTOR and
                         the delimiters, late MPDUs go out as zero-length delimiters and
                         are retried, every MSDU is delivered once or dropped at its retry
                         limit, and a cycle watchdog ends an endless late loop (DR-11)
=======================  ==================================================================

Session setups, BlockAckReqs and symbol bursts
----------------------------------------------

These transmit tests replay the air through the originator and recipient models
of ``dv/model/baseq.py``. The peak-rate pair runs the host-memory model with
every read answered exactly 1,280 cycles after its address and no bus stalls,
and the PHY model pulling each data symbol as one burst of
``ceil(N_DBPS / 64)`` beats from one symbol before it (195 beats in the large
build and 49 in the small one at VHT-MCS 9 with short GI). They report the
goodput of the MSDU octets from the first data preamble to the end of the last
data PPDU, and the most host reads outstanding.

==============================  ==================================================================
test                            case
==============================  ==================================================================
``tx_session_end_held``         small build, eight MSDUs of 200 octets on a session of TID 1 at
                                SSN 500, window 16, held behind a busy medium. Once every
                                descriptor is read the entry is written with ``valid`` clear.
                                All eight complete once with ``TXS_RETRY_LIMIT``, the consumer
                                index reads 8, and no data or BlockAckReq of the session goes
                                on air after the write
``tx_session_reset_bar``        small build, retry limit 1, four MSDUs at SSN 1000 to a silent
                                peer. The unanswered A-MPDU drops them, the medium is held busy
                                while the BlockAckReq is due, and the entry is written again at
                                SSN 2000. No BlockAckReq with an SSN outside the new window goes
                                on air after the write
``tx_session_reset_timeout``    small build, retry limit 1, ``BAR_TIMEOUT`` 300 µs, the same
                                four MSDUs until a BlockAckReq goes unanswered. 5 µs after it
                                the entry is written at SSN 2000, the peer answers again and
                                four MSDUs follow. They are sent and complete with ``TXS_OK``,
                                as the model gives
``tx_session_rewrite_sweep``    small build, retry limit 1, a contention window of 0, 300-octet
                                MSDUs on TID 0. In each of 30 rounds four MSDUs are sent and the
                                entry is written again with an SSN 1,024 past them, at a point
                                of their exchange: at the doorbell and 48 to 200 cycles after
                                it, once their descriptors or buffers are read behind a busy
                                medium, 24 cycles before to 8 after the start request, on air,
                                at and after the PPDU end, after the block ack, while a lost
                                block ack times out, and with the last MPDU late from the host
                                or its buffer read answered SLVERR, seven rounds under a TXOP
                                limit of 3,000 µs. New MSDUs are posted at once. Every MSDU
                                completes once under the SN its setup gives it, with
                                ``TXS_RETRY_LIMIT`` when held at the write, ``TXS_OK`` when a
                                block ack ended 256 cycles before the write (either in
                                between), and ``retries`` one less than the PPDUs that carried
                                it. No PPDU starts with an MPDU of a setup after the cycle in
                                which the register port took the write that ended it, so a
                                write aimed before the start request stops that start, no MPDU
                                is sent again after an answer acknowledged it, no BlockAckReq of an
                                earlier setup follows the write, and the consumer index
                                reaches every posted slot after each round
``tx_session_rewrite_unsent``   the checks of ``tx_session_rewrite_sweep`` over eight rounds in
                                which a planned A-MPDU of six or twelve MSDUs waits behind a
                                busy medium when the entry is written, so that its MPDUs are
                                returned unsent, and a plan of the new setup follows. The
                                medium is freed 0 to 80 µs after the write, the entry is
                                written a second time 200 cycles or 3 µs after the first, or
                                MSDUs posted just before the write are planned under the new
                                setup
``tx_session_write_start``      VHT-MCS 7 on one stream at 80 MHz, 200-octet MSDUs on TID 6 with
                                window 16, every category at AIFSN 2 with a contention window
                                of 0. In each round three MSDUs are staged behind a busy
                                medium, the next setup (SSN 1,000 on) is loaded into the table
                                window, and the medium goes idle on a multiple of 2,880 cycles.
                                Two rounds without a write measure the time from the idle
                                medium to the start request and check that it repeats. In 13
                                more rounds the register port takes TBL_CMD 0 to 12 cycles
                                before the predicted request, and three MSDUs of the new setup
                                follow. No PPDU whose request rises after the take carries an
                                MPDU of the earlier setup. The held MPDUs complete once with
                                ``TXS_RETRY_LIMIT`` and ``retries`` 0, or ``TXS_OK`` when their
                                PPDU was requested in the cycle of the take. The new MSDUs are
                                sent once under their setup's SNs and complete with ``TXS_OK``,
                                and the peer's window of each setup takes no SN twice
``tx_session_write_rts``        both builds, every category at AIFSN 2 with a contention window
                                of 0, the own address written and written back so every backoff
                                is drawn again, ``RTS_THRESHOLD`` 100, VHT-MCS 7 on one stream
                                at 80 MHz, TID 6 with window 16. In each round three MSDUs of
                                200 octets are staged behind a busy medium, the medium is freed
                                on a slot boundary and the entry is written again, SSN 1,000
                                on, so that the register port takes it at a cycle set from a
                                calibration round: 4 cycles before to 300 after the RTS request,
                                around the RTS end, while the CTS is awaited and received, and
                                from the CTS receive end to 4 cycles after the A-MPDU's request.
                                No RTS or data PPDU of the earlier setup has its request rise
                                after the take, and every MSDU completes once, with
                                ``TXS_RETRY_LIMIT`` when held at the take
``tx_session_write_txop``       the setup of ``tx_session_write_rts`` without RTS, ``MAX_MPDUS``
                                3 and a TXOP limit of 1,000 µs, six MSDUs a round, so that a
                                second A-MPDU continues the TXOP SIFS after the first block ack.
                                The take is placed on the first A-MPDU, in the SIFS before its
                                block ack, during it, 0 to 256 cycles after its receive end and
                                24 cycles before to 4 after the continuation's request, with the
                                same checks
``tx_session_write_other``      two sessions of AC_VO (TIDs 6 and 7) with three MSDUs each a
                                round, posted in alternating order, and the entry of the TID 6
                                session written while its plan waits, 12 cycles before to 1
                                after the first request, at the first block ack's receive end
                                and just before the second request. The TID 7 session sends
                                every MSDU once and completes it with ``TXS_OK``, and the
                                checks above hold for the written session
``tx_session_write_bar``        the setup of ``tx_session_write_rts`` without RTS. In each round
                                the peer does not answer the A-MPDU of three 200-octet MSDUs,
                                so a BlockAckReq follows the block-ack timeout. A round without
                                a write measures the time from the idle medium to its request,
                                and the register port then takes TBL_CMD 2 cycles after to 12
                                before that moment and 16, 1,000 and 10,000 before, SSN 1,000
                                on. No BlockAckReq request rises after the take, one that has
                                risen by the take goes on air, the held MSDUs complete once with
                                ``TXS_RETRY_LIMIT`` and three MSDUs of the new setup with
                                ``TXS_OK``. Two more rounds, 1 and 2 cycles before the request,
                                set the session up again 3 and 1 SNs before the stale SSN, and
                                their MSDUs also complete with ``TXS_OK``. A last round without
                                a write repeats the measured time
``tx_session_write_rts_count``  the setup of ``tx_session_write_rts``, with the register port
                                taking the entry write 5,000, 300, 32 and 16 cycles before the
                                RTS request of the calibration round and at every cycle from 12
                                before to 2 after it. ``CNT_LATE_START`` and the per-category
                                counters are read before and after each round. Over a round
                                ``CNT_TXOP_WON(AC_VO)`` rises by the start requests with
                                ``sifs_start`` clear that rose, ``CNT_LATE_START`` by the
                                requests that fell untaken, and no other per-category counter
                                changes. No request rises after the take, each near take lands
                                on its cycle, every MSDU completes as in ``tx_session_write_rts``
                                and a last round without a write sends its A-MPDU under the new
                                setup
``tx_nonht_session_ack``        both builds, station 0 at 24 Mb/s, a transmit session of TID 6
                                window 16 and four MSDUs of 60 to 1,500 octets, each answered by
                                the peer with an ACK. Every MPDU goes alone in a non-HT PPDU with
                                Normal Ack, Retry clear and a Duration of SIFS and an ACK at
                                24 Mb/s, and is sent once. At the reset retry limit and at a long
                                limit of 1, every MSDU completes with ``TXS_OK`` and ``retries``
                                0, no BlockAckReq is sent, and ``CNT_RETRY``, ``CNT_DROP``,
                                ``CNT_RESP_TIMEOUT``, ``CNT_FOREIGN`` and ``BA_MISSED`` stay 0.
                                When the ACK of SN 1 is lost, one BlockAckReq follows, SN 1 is
                                not sent again, every MSDU completes with ``TXS_OK`` and
                                ``retries`` 0, and ``CNT_RETRY``, ``CNT_RESP_TIMEOUT`` of AC_VO
                                and ``BA_MISSED`` read 1
``tx_bar_after_drop``           small build, retry limit 1, ``MAX_MPDUS`` 3, TXOP limit
                                3,000 µs, six MSDUs at SSN 40 with every buffer read of SN 40
                                answered SLVERR. SN 40 completes with ``TXS_FETCH_ERROR`` and
                                41 to 45 with ``TXS_OK``, a BlockAckReq with an SSN past 40 is
                                sent within 100,000 cycles of the last completion, and the
                                peer's reorder model releases 41 to 45 in order
``tx_peak_64``                  64 MSDUs of 64 octets without A-MSDU behind one doorbell, window
                                64, TXOP limit 2,000 µs, VHT-MCS 9 with short GI and LDPC on 4
                                streams at 160 MHz or 2 at 80 MHz. No underrun and no
                                zero-length delimiter, every MSDU acknowledged once
``tx_peak_1500``                large build, ``tx_peak_64`` with 1,500-octet MSDUs
``tx_life_on_air``              small build, six MSDUs of 178 to 1,402 octets on TID 6 at SSN 268
                                with a lifetime of 112 µs, at VHT-MCS 3 on 2 streams. No MPDU
                                completes while a PPDU carrying it is on air, one that the
                                block ack reports completes with ``TXS_OK``, and no PPDU starts
                                past the lifetime of one of its MPDUs
``tx_bar_sweep_wait``           large build, ``BAR_TIMEOUT`` 60 µs, short limit 1 and long limit
                                3, twelve MSDUs of 1,500 octets at SSN 2584 in A-MPDUs of four at
                                VHT-MCS 1 on 4 streams at 80 MHz, SN 2589 lost once. Each block
                                ack comes more than 60 µs after the last MPDU of its PPDU left
                                the framer. Every completion's status and ``retries`` and
                                ``CNT_RETRY`` match the model, and no BlockAckReq is sent
==============================  ==================================================================

Mixed traffic
-------------

Two randomized tests run in both builds on fixed seeds. Their peers behave as
originators do: each PPDU waits for an idle medium and the NAV of the block's
last frame, then a backoff of whole slots, and missing SNs are sent again
with Retry set until four tries. A BlockAckReq passes the SNs given up once
no earlier SN is pending. The idle wait is 47 µs in ``stress_mix``, 4 µs past
AIFS of AC_BE so that the two never start on one slot boundary, and 20 µs in
``stress_rx``, where the block sends responses only.
The PHY model logs every MPDU its two peers score, every BlockAckReq they
take and every block ack or ACK they answer, lost or not.

``stress_mix`` runs four transmit sessions (two per station, 26 MSDUs each,
runs of 64-octet MSDUs among sizes up to 2,304 octets, A-MSDUs to station 1)
and two receive sessions from station 1 (40 MPDUs each) at once. The peers
lose 4% of the data MPDUs and 3% of their block acks, the host holds its
16-entry transmit completion ring for up to 300 µs at a time, the CCMP key of
station 2 is rewritten once both of its sessions have delivered, and station 2
then stops answering for 1,600 µs with its second batch queued, at a retry
limit of 3. The test fails at its watchdog of 2,500,000 cycles.
``check_stress_mix.py`` opens every data MPDU on air with the key its slot
held when the PSDU was requested, names its MSDUs by the cookie in their first
octets and replays what each peer scored through the recipient model of
``dv/model/baseq.py``. It requires that the completions cover every queued
MSDU exactly once in SN order, that the peer releases each MSDU at most once
and in ring order, that an MSDU completed ``TXS_OK`` was released by the peer
and reported by a response the block received, that ``TXS_KEY_REPLACED`` goes
only to an MPDU on air before the key write and never sent after it, and that
every SN keeps its MSDUs and its PN, with Retry set exactly from its second
transmission and PNs rising with SN under each key. The receive side is
checked as ``stress_rx`` is.

``stress_rx`` sends A-MPDUs from three peers on four receive sessions (48
MPDUs each) with 5% bad FCS, 1% bad delimiters, 3% of the SNs never sent,
acknowledged SNs sent again and BlockAckReqs past the SNs given up. One
session is torn down after 12 PPDUs and set up again 100 SNs further on six
PPDUs later. In the small build that session's 48 MPDUs have all been sent
before the teardown, so its new setup carries none, and in the large build it
carries ten. ``check_stress_rx.py`` keeps one recipient model per setup and
requires every block ack and ACK to match it octet for octet, at the
response rate and within 640 cycles, and every receive completion to match
the model's release order, with the host buffer equal to the MPDU the peer
sent. MPDUs held at a teardown may complete as ``RXS_FLUSHED``.

Drops, category rings and late starts
-------------------------------------

These transmit tests run in both builds. Each logs what it queued, and its
checker reads the PHY model's record of every PSDU on air and the completion
ring, with expected values from the originator and recipient models of
``dv/model/baseq.py`` and the air-time model. The helpers are in
``dv/top/tx_air.py``.

=========================  ==================================================================
test                       case
=========================  ==================================================================
``tx_lifetime_loss``       20 MSDUs with a lifetime of 1,000 µs and a retry limit of 15, the
                           peer losing SNs 3 and 9 on every transmission. No PPDU holding
                           them is requested after the first read of their descriptor plus
                           the lifetime, both complete with ``TXS_LIFETIME`` no earlier, a
                           BlockAckReq passes them, and the peer's reorder model releases
                           every other SN in order
``tx_ring_lifetime``       ten QoS data frames without a session on the AC_BE category ring,
                           whose RING_LIFETIME_BE holds 1,000 µs, the peer losing frames 1
                           and 7 on every transmission. The ring model of
                           ``dv/model/baseq.py`` replays every transmission: no frame is
                           requested after its lifetime, a later frame goes only once the
                           one ahead of it is acknowledged or past its lifetime, and the
                           completion ring holds the model's completions in ring order
``tx_life_carry_long``     small build, outside CI. Three QoS data frames on the AC_BE ring
                           behind a busy medium, read in one burst with no ring lifetime,
                           then RING_LIFETIME_BE set to 1,000 µs once the first is planned.
                           The medium stays busy for 36 ms, longer than the lifetime plus
                           half the range of a 16-bit microsecond stamp. The first frame
                           goes out and is acknowledged, the two read behind it complete
                           with ``TXS_LIFETIME`` and never go on air, and a fourth frame read
                           after the wait goes out as usual
``tx_silent_peers``        two sessions to a station that goes silent mid-traffic and one
                           to a station that keeps answering, all on AC_BE. Every MSDU of
                           the silent sessions completes once, within a bound computed from
                           the retry limit, the timeouts, the DRR quantum and CWmax, and the
                           busy session's MSDU rate after the drain is at least 90% of its
                           rate before the silence, less one A-MPDU
``ring_burst_txop``        eight frames of 1,500 octets on AC_VO behind one doorbell, sent in
                           one TXOP of at most 1,504 µs, each SIFS after the previous ACK
``ring_burst_lost_ack``    the same with the third ACK lost: that frame is sent again with
                           Retry set in a new TXOP before the fourth, and completes with one
                           retry
``ring_drop_cpl_full``     an AC_VO descriptor read answered SLVERR and a good frame behind
                           it while the 16-entry completion ring is full for 300 µs. No slot
                           is written before the host consumes it, the error completes with
                           ``TXS_FETCH_ERROR``, and the good frame goes on air and completes
                           once, after it
``ring_refetch_err``       a non-HT AC_VO frame whose ACK is lost and whose descriptor then
                           answers SLVERR. It is not sent again, completes with
                           ``TXS_FETCH_ERROR`` and no retry, and the frame behind it is sent
``tx_group_empty``         three group frames on a VHT AC_VO ring and three on a non-HT
                           AC_BE ring at a retry limit of 3. The first read of slot 0 and
                           every read of slot 1 answer SLVERR. On AC_VO slot 0 goes once as
                           zero-length delimiters and then whole, and slot 1 goes three times
                           as zero-length delimiters. On AC_BE no PPDU is started for a failed
                           read. Slots 0 and 2 complete with ``TXS_GROUP_SENT``, slot 1 with
                           ``TXS_FETCH_ERROR``, all with ``retries`` 0, and no frame goes on
                           air with Retry set. A unicast frame in AC_VO slot 3, read in one
                           descriptor burst with slot 2, must not change how slot 2 is
                           answered, and completes with ``TXS_OK``
``ring_rewrite``           the AC_VO entry written again at a new base with two frames once
                           the second of eight frames is on air. Old frames complete only
                           as a leading run in ring order, the new frames complete once
                           with ``TXS_OK`` in ring order, and the hardware index reads 2
``ring_cpl_halt``          completion slot 2 answers DECERR under an eight-frame AC_VO
                           burst. The ring halts after two completions, and after the host
                           clears and restarts it the failed entry is written at slot 0 and
                           the last five follow in ring order
``rx_late_start``          the peer starts a second A-MPDU 32 cycles after the first ends.
                           No transmit request rises while it is on air, and one block ack
                           for both A-MPDUs starts within 640 cycles of its end
``tx_retry_bit``           two unanswered RTS frames, peer losses, and host reads of up to
                           30,000 cycles that make MPDUs late. Retry is set exactly on MPDUs
                           whose SN was on air before
``tx_retries_field``       six MSDUs lost 0, 1, 2 or every time at a retry limit of 3. Each
                           completion's ``retries`` is its transmissions on air less one, and
                           the transmissions and statuses match the originator model
``tx_chain_long``          a session ring and the AC_BE ring, each with chains of 9 and 17
                           descriptors among single MSDUs, without A-MSDU. Every chain
                           completes in ring order in pieces of at most eight descriptors,
                           the first with ``TXS_TOO_LONG`` and its cookie, the rest with
                           ``TXS_FETCH_ERROR`` and cookie 0, and none of it goes on air.
                           The single MSDUs go on air with the SN of their ``TXS_OK``
                           completion, session SNs follow ring order, and both consumer
                           indices end at their producer index
=========================  ==================================================================

The category ring burst tests below log every frame they queue, every
completion the host takes and every slot it hands back. ``dv/top/ring_model.py``
walks the frames in ring order and gives each its transmissions, flow SN,
Retry bit, Duration and completion, and checks the TXOPs from the air-time
model: a continuation starts SIFS after the ACK of the frame before, never
after a lost ACK or a frame that solicits no response, a TXOP of more than one
frame ends within ``TXOP_LIMIT`` (first preamble to the end of the last ACK),
and a TXOP ends after an ACK only when the next frame and its ACK do not fit
the time left. No completion slot may be written before the host hands back
its previous entry.

==========================  ==================================================================
test                        case
==========================  ==================================================================
``ring_burst_retry_mid``    ten frames on AC_VO on TIDs 6 and 7, the ACKs of PSDUs 2, 5 and 6
                            lost, so one frame is sent twice and one three times, each
                            before every later frame
``ring_burst_drop_race``    a burst of eight with two failed descriptor reads and a chain past
                            11,454 octets, started with three slots free in a 16-entry
                            completion ring that the host then holds full for 300 µs
``ring_burst_txop_split``   twelve frames of 200 to 2,304 octets at VHT-MCS 4 against a
                            300 µs TXOP limit, one of them past the limit alone
``ring_burst_group_mix``    three group frames and a no-ack frame among six acknowledged ones,
                            one ACK lost
``ring_group_empty``        a group frame whose buffer reads fail for 200 µs and one whose
                            data comes 40 µs late; a group frame completes
                            ``TXS_GROUP_SENT`` only after it went out whole, once
``ring_burst_key_write``    eight CCMP-128 frames, the pairwise slot rewritten while the third
                            waits for its lost ACK; nothing goes out under the old key after
                            the write, first transmissions under each key take its PNs in ring
                            order, and the frame on air before the write completes
                            ``TXS_KEY_REPLACED``
``ring_nonht_rekey``        four protected frames at 24 Mb/s staged behind a busy medium, the
                            pairwise slot and the group slot (to GCMP-256) rewritten before
                            the medium frees; none goes out under its old key
``ring_lifetime``           AC_VO frames with a ring lifetime of 1,000 µs behind a medium busy
                            for 2,500 µs and behind a silent peer complete ``TXS_LIFETIME``
                            within the sweep bound of their lifetime's end and are never
                            requested after it; frames inside their lifetime go out as usual
``ring_burst_ring_write``   the AC_VO ring entry written invalid in mid-burst and valid again
                            at a new base; nothing completes twice and the new ring's frames
                            go out and complete in ring order
``ring_rts_fail``           five frames with RTS on AC_VO at a short limit of 3, the second to
                            a station that never sends a CTS and the others to the peer.
                            Only the second is charged: its RTS frames that get no CTS and
                            its unanswered data together make three attempts, it completes
                            ``TXS_RETRY_LIMIT`` with ``retries`` 0, the other four go on air
                            once and complete ``TXS_OK`` in ring order, ``CNT_RETRY`` reads
                            3 and ``CNT_RTS_FAIL`` counts its RTS frames
``ring_cpl_full_retry``     six AC_VO frames (frame 3 no-ack) and one AC_VI frame with a
                            four-entry completion ring that the host holds full for 150 µs,
                            and the ACK of AC_VO frame 4 lost once while the ring is full.
                            Each ring's frames go on air in the model's order, the retry
                            ahead of every later frame of its ring, and complete in ring
                            order after the host frees the ring
``ring_rekey_staged``       six CCMP-128 frames on AC_VO at one PPDU per TXOP. The medium is
                            held busy from the ACK of the second and the pairwise slot is
                            rewritten while the third, staged meanwhile, waits. The third is
                            sent whole under the new key, no PSDU carries zero-length
                            delimiters, every frame goes out once with ``retries`` 0, and
                            ``CNT_RETRY`` reads 0
``ring_group_refetch``      two rounds of a frame whose first ACK is lost, a group frame of
                            800 octets and a frame whose descriptor answers SLVERR from the
                            end of the lost PSDU or the request of the group PSDU on, at a
                            short limit of 3. Each group frame goes out whole once and
                            completes ``TXS_GROUP_SENT`` once, the failed frames never go out
                            and complete ``TXS_FETCH_ERROR`` in ring order
``ring_drop_key_mix``       protected AC_VO frames behind drops of another kind (a group
                            chain too long, then unicast; a unicast chain too long, then
                            group; a management chain too long, then unicast). Every sent
                            frame decrypts with the reference under its own kind's key and
                            key ID, none goes out in plaintext, PNs rise per key in ring
                            order and the drops complete ``TXS_TOO_LONG``
``ring_restart_waiting``    the completion ring filled by AC_BE drops so that an AC_VO plan
                            waits, the AC_VO entry rewritten at a new base and eight frames
                            posted there before the host frees the completion ring. Given-up
                            frames are never requested after the write, the eight go out
                            once and complete ``TXS_OK`` in ring order, and the consumer
                            index ends at 8
==========================  ==================================================================

Corner cases
------------

Each corner case of the requirements is a top-level test in both builds. The
receive tests are checked by the reorder model in ``dv/model/rxcheck.py``,
which rebuilds every peer PSDU and replays it, and the transmit tests by
``dv/model/txcheck.py``.

=======================  ==================================================================
test                     case
=======================  ==================================================================
``corner_sn_wrap_rx``    a full receive window from SN 4,040 to 7, with 4,094 to 1 lost on
                         both sides of the wrap, retried together with SNs 8 to 20 that move
                         the window
``corner_sn_wrap_tx``    40 MSDUs from SN 4,070, with the peer losing 4,094, 0 and 3 once,
                         each retried once with Retry set and completed with one retry
``corner_bar_past``      SNs 4,080 to 4,095 with 4,082 lost and the rest held, a
                         BlockAckReq to SN 10 past every held MPDU, then the late 4,082
                         (old) and SNs 10 to 12
``corner_eof_pad``       A-MPDUs of 3 and 2 MPDUs and two VHT single MPDUs at the widest
                         rate of the build, each checked octet by octet from the end of the
                         last subframe to the padded PSDU length
``corner_sig_payload``   signature octets in every 4-octet slot of payloads, a planted
                         delimiter with a good CRC, and one followed by a QoS data header
                         for another receiver, behind corrupted delimiters and behind good
                         ones, then retries of the lost MPDUs
=======================  ==================================================================

Receive sessions and limits
---------------------------

These receive tests run in both builds and are checked against the reorder
model. ``rx_released_dup`` and ``rx_first_limit`` replay the peer's PPDUs
through ``dv/top/check_rx_old_single.py``. ``dv/top/check_rx_slot_refused.py``
replays both ``rx_slot_refused`` tests with the drain held while a completion
waits for the ring or host memory takes no write. It checks every block ack,
the completions in both passes of the ring, each buffer against the stored
copy, the indices of both receive rings at each read, and the counters. A
refusal counts in no counter. ``rx_session_churn`` logs each
A-MPDU and each session table write in ``churn.txt``, and
``dv/top/check_rx_session_churn.py`` replays them with one recipient model
per setup.

==========================  ==================================================================
test                        case
==========================  ==================================================================
``rx_released_dup``         SNs 100 to 107 released, then 103 and 100 resent alone (ACK), SNs
                            166 to 169 moving WinStartR to 106, then 103 (old, no ACK), 106 and
                            107 (ACK) resent
``rx_first_limit``          a 3,895-octet peer whose first MPDU is 3,926 octets (dropped, one
                            bad delimiter counted, no bitmap bit), then an A-MPDU led by an
                            MPDU of exactly 3,895 octets
``rx_slot_refused``         SNs 94 to 110 into a 16-entry completion ring that the host leaves
                            full, so one completion waits and the drain of 111 and 112 is
                            held. A BlockAckReq to 120, then 121, 175 and 176, of which 175
                            and 176 fall on the slots of 111 and 112 and must be refused. The
                            host then consumes the ring, the peer sends 120, 175 and 176
                            again and a BlockAckReq to 175 releases them. Only 23 buffers are
                            posted, one for each MPDU that is delivered
``rx_slot_refused_stall``   the same window, with host memory taking no address from before
                            111 and 112 arrive until after 175 and 176 are refused, and a
                            64-entry completion ring
``rx_session_churn``        three sessions of one station, six rounds: one session set up
                            again while its drain results are in flight and while MPDUs are
                            held behind a hole, another torn down and set up again two rounds
                            later, with its A-MPDUs in between received outside a session.
                            Every good MPDU must complete once (in SN order within its setup,
                            or ``RXS_FLUSHED`` for a setup that ended), every block ack must
                            match the model, and every buffer taken must be completed
==========================  ==================================================================

Buffer tails, TXOP use, receive enable and completion halts
-------------------------------------------------------------

The buffer tail tests fill the host memory around every transmit buffer with
nonzero octets and place each buffer at an arbitrary octet address, so a
beat's octets past the end of a buffer can only reach the air through a
fault. ``dv/top/buffer_tail.py`` rebuilds every MPDU on air from the
descriptors with the frame model (MAC header, the buffers' octets in order,
A-MSDU subframe headers with each descriptor's DA and SA, zero padding and
FCS). It seals a protected MPDU with the crypto model and cryptography at the
PN its SN takes, compares it octet by octet, and opens it to compare the
plaintext as well. tshark reads the FCS status, addresses, SN, TID and A-MSDU
Present of each, and every padding octet of a VHT PSDU must be zero. The other
tests below run in the small build, and ``cpl_halt_inflight`` in both.

========================  ==================================================================
test                      case
========================  ==================================================================
``tx_buf_tail_ring``      three QoS data frames of 200 octets on AC_VO, each in two buffers
                          (the first one 75 octets long), to a station at non-HT 54 Mb/s
``tx_buf_tail_session``   30 MSDUs of 40 to 301 octets in one buffer each on a session
                          without A-MSDU at VHT-MCS 7, two streams, 80 MHz, under CCMP-128,
                          half of them with HT Control
``tx_buf_tail_amsdu``     12 MSDUs of 37 to 257 octets, each with its own DA and SA, on a
                          session to a peer with ``amsdu_ok``, under GCMP-256
``tx_txop_used``          a TXOP limit of 91 µs in every category, two frames of 60 to 120
                          octets on the AC_VO ring at 6 Mb/s and three MSDUs of a TID 6
                          session at VHT-MCS 0, one stream, 20 MHz, each exchange longer
                          than the TXOP alone. A PPDU whose exchange (PPDU, SIFS and
                          response) passes the limit carries one MPDU, and a continuation
                          ends its exchange within the limit
``rx_dup_no_buffer``      QoS data SN 3294 at 54 Mb/s outside any session, sent and retried
                          while the receive buffer ring is empty (no ACK), then retried
                          with 16 buffers posted, then SN 3295. Both get an ACK SIFS after
                          their end and complete ``RXS_OK`` with the frame in their buffer,
                          CNT_NO_BUFFER counts the two drops and CNT_DUPLICATE none
``rx_disabled``           CTRL holds TX_ENABLE only and a station sends one QoS data MPDU
                          to the own address. No ACK, no receive data or completion write
``cpl_halt_inflight``     24 short session MSDUs behind one doorbell, the completion write
                          of slot 9 answered SLVERR once while later writes follow. No
                          completion address rises after the failing response. The host
                          takes slots 0 to 8, clears and restarts the ring, and the failed
                          entry is written at slot 0 with phase 1 ahead of every later
                          completion, so each MSDU is completed exactly once.
                          CPL_WR_ERR is set and CNT_DMA_ERR counts one error
``cpl_halt_twice``        the case of ``cpl_halt_inflight``, with the failed entry answered
                          SLVERR again at slot 0 after the first restart. The host takes
                          nothing from the second halt, clears and restarts the ring once
                          more, and the entry comes back at slot 0 with the rest behind
                          it. Each MSDU is completed exactly once with ``TXS_OK``, in the
                          order the block first wrote the completions, and CNT_DMA_ERR
                          counts two errors
``cnt_tx_octets_rekey``   three MSDUs of 300 octets to station 0 under CCMP-128 at VHT-MCS
                          7, one stream, 80 MHz, the last two late. The slot is written with
                          GCMP-256 after the first PPDU, and the two go out in 354 octets.
                          CNT_STA_TX_OCTETS must read the MPDUs as sent (346 + 354 + 354)
========================  ==================================================================

Goodput
-------

The goodput tests saturate AC_BE with 32 A-MPDUs of 10 MPDUs. The testbench
rings the doorbell 20 MPDUs at a time, so that two to four PPDUs are always
queued ahead of the completions. The checker takes the backoff from the gaps
between each block ack and the next data PPDU, over at least 30 gaps, and
compares the goodput over whole exchanges with S_max recomputed at the mean
backoff. Because that comparison alone would pass at any backoff, the checker
also bounds the gaps. A run with no failed exchange must show every gap as
AIFS plus k whole slots and at most 32 cycles, with k from 0 to CW (15 for
AC_BE), and the mean of k within three standard errors of CW/2, the standard
error being that of a uniform draw over 0 to CW. A test whose completions stop
for 2,000,000 cycles fails there rather than at its watchdog.

Run time
--------

``run_one.sh`` prints the cycles and wall time of each top-level test and its
speed in cycles per second, in the verdict line and at the end of
``run.log``. The testbench helpers (register and table access, host memory,
air-time and frame functions) are static methods of classes, because a class
method is compiled once where a module or package task is inlined at every
call site. This keeps the test dispatch coroutine small enough to compile the
top level at ``-O2``. ``run_tests.sh`` builds both top levels while the unit
benches run, then runs the top-level tests longest first, ordered by the
optional weight in the fourth column of ``dv/top/tests.list``.

Unit benches are compiled at ``-O0``, because most of them simulate for
seconds and gcc time outweighs simulation speed. A bench that simulates for
minutes names its own level on the first line of an ``opt`` file in its
folder, and ``dv/unit/clm_chan_access/opt`` asks for ``-O2``. ``UNIT_OPT`` in
the environment overrides both, for example ``UNIT_OPT=-O0 make test-one
T=clm_chan_access``.

Two-block soak
--------------

The soak testbench in ``dv/loop`` joins a large build, as the access point,
and a small build, as its client, through a medium model. Each block's PHY
transmit port feeds the other block's receive port with the air times of the
reference documents, and each block has its own host-memory model. A block
sees CCA busy while the other block is on air. A PPDU that starts while the
other block transmits is heard by neither, as in a collision. The CCA rule of
the PHY model applies: a start requested in the cycle the other block's
preamble begins is counted as a collision in one slot, and one requested
later while CCA is busy is an error.

Each host sets up 16 transmit and 16 receive sessions with the other block,
one per TID from 0 to 15, with starting SNs spread so that several windows
cross SN 4,095. MSDUs of 64 to 400 octets are written into the session rings
as room frees up, and every MSDU body carries its host, session and index.
The access point sends at VHT-MCS 9 and the client at VHT-MCS 8, both with two
streams at 80 MHz and without A-MSDUs. Each host gives its block 1,000 receive
buffers, more than 16 windows can hold, so that a held MPDU never costs a
later one its buffer.

The medium model and the host models plant errors on fixed seeds:

======================  ===================================================================
error                   rate
======================  ===================================================================
bad FCS                 5% of MPDUs, one bit flipped anywhere in the MPDU
corrupted delimiter     1% of MPDU delimiters, one bit flipped
lost block ack          2% of block acks, not heard by the originator while CCA stays busy
SLVERR                  one per 1,000 reads at each host model, on transmit buffer data
======================  ===================================================================

The MPDU behind a corrupted delimiter is sent intact, so that its reception can
be checked. SLVERR is given to buffer data reads only. Descriptor read errors
are covered by ``host_read_err`` and the aggregator unit test.

``dv/loop/check_loop_soak.py`` works from the run log, which records every
queued MSDU, every PSDU as the PHY pulled it, every planted error, and every
completion with the delivered MPDU. It parses the PSDUs with the reference
model and checks each delivered MPDU with zlib. It requires that:

* every queued MSDU is completed exactly once at its sender;
* every MSDU completed as acknowledged is delivered;
* every delivered MSDU has a good FCS and its exact body, and is delivered once
  and in queue order within its session;
* an MSDU reported dropped (retry limit, lifetime or read error) is not
  delivered after the drop was reported;
* after each corrupted delimiter, the next MPDU is reported in the block ack
  that answers the PPDU, in at least 99% of the cases. Every miss is listed
  with its PSDU offset and cause.

A resync case is left out of the rate when the other block did not hear the
PPDU, when no MPDU follows the corrupted delimiter, when the block ack takes
none of the PPDU's MPDUs, or when the next MPDU's SN lies below the block-ack
window, where it is never acknowledged.

The receive sessions have a hole timeout of 3,000 µs. The run ends once every
MSDU is completed at its sender and each acknowledged one is delivered, or once
every MSDU is completed and nothing has been delivered for 1,200,000 cycles, in
which case the checker reports what is missing. The testbench fails when
neither host sees a completion for 3,000,000 cycles, and at its cycle
watchdog. ``loop_smoke`` sends 32 MSDUs each way without errors, and ``loop_soak`` sends 2,500 each way (5,000 in all) with the full
mix. Both share one build, which ``dv/loop/run_loop.sh`` makes at the default
C++ optimization in about four minutes. The plusarg ``+traffic=down`` or
``+traffic=up`` runs one direction only. A one-way run of 2,500 MSDUs with the
full mix takes about 11,000,000 cycles, and two blocks simulated at about 4,000
cycles per second on the shared 8-core machine where it was run.

Once the crypto unit is at the top level, half of the soak's sessions will run
CCMP-128 and a quarter GCMP-256, and the rest will stay unprotected.

Targets
-------

================================================  ====================================  ======================
target                                            figure                                measured by
================================================  ====================================  ======================
air-time result latency                           40 cycles                             ``clm_airtime`` test
block-ack TXSTART after 64 MPDUs of 11,454        640 cycles after receive end          top-level test
octets with CCMP
saturated AC_BE goodput, worked examples 1, 3     within 1% of S_max at the measured    top-level test
                                                  mean backoff
error soak over 5,000 MSDUs on 16 sessions        delivered once and in order or        ``loop_soak``
                                                  reported dropped, resync 99%
================================================  ====================================  ======================

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs through Yosys's ``read_slang``
front end, two at a time, and prints one line per proof with its engine, its
method and depth, and its result, then a ``N passed, N failed, N known
failures`` line. A failed or undecided proof fails the target, and so does a
missing ``sby``, ``yosys``, ``yosys-abc``, ``yices-smt2`` or ``bitwuzla``. A proof listed as
``formal_<proof>`` in ``dv/known_failures.txt`` is reported but does not fail
the run. The whole run took 4 minutes 33 seconds of wall time on the shared
8-core machine where it was run, under a load of about 30.

Each proof is a checker module in ``dv/formal`` that is bound to the unit and
keeps whatever shadow state its properties need. The proof tools take
immediate assertions only, so each property is an immediate ``assert`` there
and each input constraint an ``assume``. The same properties are written again
as concurrent SVA in ``dv/chk`` and run in the unit benches under Verilator.
The reorder engine is built with ``WINDOW`` at 8 and ``SESSIONS`` at 2, where
its RAM wrappers are flop models. Reset is asserted in the first cycle of every
proof and released for good after it.

======================  ========  =======================  ===============  ===========================
proof                   property  unit                     engine           method and depth
======================  ========  =======================  ===============  ===========================
``reorder_step``        1, 2, 3   ``clm_rx_reorder_step``  smtbmc bitwuzla  k-induction, depth 1, full
``reorder_store``       1         ``clm_rx_reorder``       smtbmc bitwuzla  bounded, 10 cycles
``reorder_release``     1, 2, 3   ``clm_rx_reorder``       smtbmc bitwuzla  bounded, 15 cycles
``deagg_delimiter``     4         ``clm_rx_deagg_scan``    smtbmc yices     k-induction, depth 8, full
``deagg_units``         4         ``clm_rx_deagg_scan``    smtbmc yices     k-induction, depth 10, full
``medium_chan_access``  5         ``clm_chan_access``      abc pdr          pdr, unbounded, full
``medium_cts``          5         ``clm_resp``             abc pdr          pdr, unbounded, full
``response_bound``      6         ``clm_resp``             abc pdr          pdr, unbounded, full
======================  ========  =======================  ===============  ===========================

The properties are numbered as in the requirements:

1. Every sequence number in a window is released once or reported dropped.
2. Release follows sequence order across the 4,096 wrap.
3. Nothing is released past a hole before the hole timeout or a BlockAckReq.
4. The deaggregator never emits an MPDU from a failed delimiter.
5. There is no TXSTART while the NAV or CCA is busy, except the SIFS starts
   that the interface specification allows.
6. Responses start within a bound.

Receive reordering
^^^^^^^^^^^^^^^^^^

``reorder_step`` proves properties 1 to 3 on the event step of the engine for
every session word and every event. It assumes that the session word it reads
is well formed, and proves that the word it writes is well formed again, so
the assumption holds for every word that the step itself produces. A session
word is well formed when its head lies at most one window ahead of WinStartR
or less than half the sequence space behind it, every held slot's SN lies below
the window end and has its bitmap bit set when it lies inside the window, every
done slot is held, and the window size lies between 1 and 8. The proof then
shows that a stored MPDU only takes a free slot, that only a held and drained
head slot is released and the head then moves on by exactly one, that the head
never moves backward, and that the head passes an empty slot only below
WinStartR or on a hole timeout (timeout set, not held off by a reception, age
at least the timeout). It also shows that WinStartR moves only to a
BlockAckReq's SN, to SN minus the window plus one for a later SN, or to the new
head of a timeout flush, and never past a held slot.

``reorder_store`` and ``reorder_release`` check the whole engine, with its
arbiter, forwarding and slot RAM, against shadow state kept per session and
slot. A store must find its slot free. A release must name a slot that holds an
SN stored and drained and not yet released, and that SN. Releases must rise
modulo 4,096, and a release that skips SNs must stay within the WinStartR that
a BlockAckReq, a later SN or a timeout flush last wrote. These two runs are
bounded. The first release can come 13 cycles after reset, and each further
cycle of depth took about twice as long as the one before, so
``reorder_release`` ends at 15 cycles. The pipeline forwards from the two
stages ahead of the read, so every pair of events that can meet on one session
word falls within four cycles, and the 15 cycles hold every such pattern after
the first setup. A hole timeout needs the microsecond tick, which comes 320
cycles after reset, so the timeout path is proved by ``reorder_step`` and
checked in simulation only.

===================================================  =============================================
assumption                                           reason
===================================================  =============================================
each session is set up once, valid, with SSN 4,092,  one setup per session, SSN placed so that the
station 0 and TID 0                                  window straddles 4,095
requests and bitmap reads name a session of the      table and session indices of the build
build, one bitmap read waits at a time
offered, committed and BlockAckReq SNs lie within    keeps the solver within the time limit
32 of SSN minus 8
a drain result names a stored, not yet drained SN    the drain reports each stored MPDU once
of the present setup, in the cycle after
``ror_dma_result_ready``
payload fields of drain results zero, no table       no property reads them
reads
===================================================  =============================================

Deaggregator
^^^^^^^^^^^^

The ``deagg`` proofs run on the delimiter scan, where every MPDU starts. The
checker recomputes the delimiter CRC-8 bit by bit and keeps its own count of
the PSDU octets left and of the peer's largest MPDU. ``deagg_delimiter``
proves that an MPDU starts only at a delimiter whose CRC-8 and signature match
and whose length fits the peer's maximum and the rest of the PSDU, that the
single MPDU of a non-HT PPDU starts only when its length is 1 to 11,454
octets, and that staging and a host buffer are reserved only after such a
start. ``deagg_units`` proves that no MPDU starts at a zero-length delimiter
and that the scan passes on as MPDU data only the units that the MPDU's own
delimiter length gives it, so no unit after a failed delimiter is passed on
before a good one. The peer's largest MPDU is assumed to be 3,895, 7,991 or
11,454 octets, the values a station table entry may hold. Helper assertions tie
the scan's own counters to the checker's, which makes both proofs inductive.

Channel access and responses
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``medium_chan_access`` proves that channel access hands the aggregator a start
without ``sifs_start``, or an RTS or BlockAckReq, only while CCA is idle and the
NAV is zero, and that a start with ``sifs_start`` comes only inside an exchange
that the block opened with such a start. ``medium_cts`` proves that the
response generator offers a CTS only while the NAV is zero. ACK and block-ack
responses are exempt. All inputs are free in both proofs.

``response_bound`` proves that the response generator hands its frame to the
framer, or drops a CTS because the NAV was set, within 122 cycles of the
receive-end summary. The proof assumes only these bounds on its neighbours:

=============================  ===========================================
assumption                     value
=============================  ===========================================
air-time request taken         within 16 cycles
air-time answer                within 40 cycles, the air-time unit's budget
block-ack bitmap               1 to 8 cycles after the request, before or
                               after the air-time request is taken
framer ready                   within 64 cycles of a valid frame
=============================  ===========================================

The bound is exact. With a bound of 121 the proof fails.

Planted faults
^^^^^^^^^^^^^^

Each proof was run against a copy of the RTL with one line changed, and each
failed:

======================  ======================================================  ===========================
proof                   fault                                                   failed assertion
======================  ======================================================  ===========================
``reorder_step``        release of a held head slot whose drain result has      ``no_held_skipped``
                        not come
``reorder_step``        hole timeout taken while the age is below the timeout   ``hole_passed_legally``
``reorder_store``       no forwarding from the compute stage to the read stage  ``store_over_free_slot``
``reorder_release``     slot record never written by a drain result             ``release_of_stored``
``deagg_delimiter``     delimiter CRC-8 compared with zero, not with the octet  ``start_at_good_delimiter``
``deagg_units``         MPDU unit count rounded with 7, not 3                   ``helper_left``
``deagg_units``         resync accepts a zero-length delimiter (the RTL before  ``start_with_length``
                        its fix)
``medium_chan_access``  CCA left out of the free-medium decode                  ``txop_start_idle``
``medium_chan_access``  a start after the win flagged ``sifs_start``            ``sifs_start_in_txop``
``medium_cts``          CTS drop tests the ACK kind                             ``cts_nav_idle``
``response_bound``      bitmap answer taken only after the air-time answer      ``response_bound``
``response_bound``      bitmap answer dropped while the air-time request        ``response_bound``
                        waits (the RTL before its fix)
======================  ======================================================  ===========================

Simulation
^^^^^^^^^^

The concurrent SVA twins are bound in the unit benches. The reorder engine
twin checks only sessions that have been set up once since reset, because a
later setup hands the slots of the earlier one to orphan releases, which the
proof leaves out.

=======================================  =========================================  =======================
checker                                  properties                                 bench
=======================================  =========================================  =======================
``clm_rx_reorder_prf_chk``               1, 2, 3 (engine, as ``reorder_store``      ``clm_rx_reorder``
                                         and ``reorder_release``)
``clm_rx_reorder_step_prf_chk``          1, 2, 3 (step, as ``reorder_step``)        ``clm_rx_reorder``
``clm_rx_deagg_scan_prf_chk``            4                                          ``clm_rx_deagg``
``clm_chan_access_prf_chk``              5 (channel access)                         ``clm_chan_access``
``clm_chan_access_chk``                  5 (``p_start_idle``, ``p_ctrl_idle``)      ``clm_chan_access``
``clm_resp_chk``                         5 (``a_cts_idle_nav``), 6                  ``clm_resp``
                                         (``a_response_bound``, 640 cycles)
=======================================  =========================================  =======================

All four benches pass with the twins bound. In those runs the reorder bench
released SNs past a moved WinStartR 2,666 times, across SN 4,095 8 times and
after a hole flush 6 times (cover points ``c_release_skips``,
``c_release_wraps`` and ``c_hole_flushed``). The deaggregator bench started
249 MPDUs through the twin (``c_resync_good_start``) and the channel-access
bench made 32 SIFS starts (``c_sifs_start``).

Review cases without a test yet
-------------------------------

These cases of the design review have no top-level test. R-2 is covered in
the ``tx_agg`` unit bench by its eviction case.

=====  ==================================================================
case   test to add
=====  ==================================================================
DR-1   receive rekey with MPDUs held in reorder
R-2    one saturated BE session of 11,454-octet MPDUs, a block ack
       reporting an early SN missing, the category keeps contending
R-3    key write with SNs 0 to 9 staged and 10 to 63 planned, every MPDU
       delivered at the receiver
=====  ==================================================================

Coverage
--------

The coverage figures come from the CI tests themselves. You run the tests
once with the instrumentation on, then merge and check their data:

.. code-block:: shell

   make test COVERAGE=1
   make coverage

With ``COVERAGE=1``, ``run_one.sh`` builds with Verilator's
``--coverage-line`` and ``--coverage-user``, and each measured test writes
``coverage.dat`` in its own folder. ``make test`` without it builds nothing
instrumented, which is how CI runs.
``dv/coverage/coverage.vlt`` turns off line and branch points in ``dv/``, so
only the design is counted, while the cover statements of the checkers stay
in.

==================  ============  ============================================
build               instrumented  measured tests
==================  ============  ============================================
unit benches        yes           every bench in ``dv/unit``
small top level     yes           every ``top_small_*`` test
large top level     yes           every ``top_large_*`` test
two-block loopback  no            none
Python models       no            none
==================  ============  ============================================

The loopback bench stays plain. Its two blocks are the two builds, whose
code the top-level tests of each build already measure.

The instrumentation roughly doubles the CPU time of ``make test``, and most
of that is in the top-level runs, which slow down by almost three times. The
figures below compare a ``make test COVERAGE=1`` on two jobs with the plain
CI run of the same test lists on eight jobs. Both used a compiler cache, the
plain run an empty one and the instrumented run the machine's shared one, so
the instrumented build figures can be low.

================================  ==========  ==============  ============
jobs                              count       plain (CPU-s)   instrumented
================================  ==========  ==============  ============
unit benches, build and run       30          1,376           1,651
small top build                   1           542             831
large top build                   1           585             1,394
small top-level tests             123         1,792           4,715
large top-level tests             14          157             264
================================  ==========  ==============  ============

The 26 jobs that the instrumented run left out are estimated from these
ratios, 2.63 for the small top-level tests and 1.68 for the large ones, and the
loopback jobs are plain in both runs. The plain run's 6,452 CPU-s of
``make test`` then come to about 12,500 CPU-s instrumented, about 100 CPU
minutes more, which would take the CI run from 137 to about 240 CPU minutes
and past 120 minutes on two cores. The instrumented large top build alone
takes 23 minutes of one core before its first test can start. Coverage
therefore stays outside CI.

``make coverage`` runs nothing. It reads ``results.txt`` of the last
``make test`` in the same build folder, merges the data file of every
measured test with ``verilator_coverage``, and prints lines and branches per
folder of ``rtl/`` and in total, then every cover point with its hit count.
Points are merged by source position over instances, builds and tests.

===========  ==================================================================
figure       what is counted
===========  ==================================================================
lines        each source line of ``rtl/`` spanned by a line or branch point,
             covered when one of those points was reached
branches     each arm of an ``if``, ``case`` or conditional operator
cover point  each ``cover property`` in ``dv/chk``, hits summed over all tests
===========  ==================================================================

Code that no bench elaborates has no points and is not counted. The missed
lines and branches are written to ``coverage/missed.txt`` in the build
directory.

The check fails when any of the following holds:

* ``results.txt`` or the data file of a measured test is missing, unless
  that test is a known failure, so a plain ``make test`` fails the check;
* a line of the merged data file cannot be parsed;
* a line or branch figure, per folder or in total, is under 90%;
* a cover point has no hit, or is not built into any bench.

A miss that is written down in ``dv/known_failures.txt`` is reported as known
and does not fail the check. Its name is ``coverage_line_<folder>``,
``coverage_branch_<folder>``, ``coverage_line_total``,
``coverage_branch_total`` or ``coverage_cover_<label>``. A listed miss that
is met again is named in the report, so that you can take it out of the list.

Excluded code is listed in ``dv/coverage/exclusions.tsv``, one row per
region, with the file, the line or range and the reason. A row that matches
no point fails the check, so the list cannot go stale.

The test plan's cases are cover points in ``dv/chk/clm_lmac_cover_chk.sv``,
which is bound to the top level and watches the units' events and a few
internal states. The unit checkers hold a few more.

===========================================  =========================================================================  ==================================
cover point                                  case                                                                       planned in
===========================================  =========================================================================  ==================================
``c_rx_release_wrap``                        release steps from SN 4,032 to 4,095 into SN 0 to 63                       ``corner_sn_wrap_rx``
``c_tx_bitmap_wrap``                         a block ack whose bitmap is set past SN 4,095                              ``corner_sn_wrap_tx``
``c_bar_past_held``                          a BlockAckReq moves the window while slots are held                        ``corner_bar_past``
``c_vht_eof_pad``                            EOF padding after the last MPDU of a VHT PPDU                              ``corner_eof_pad``
``c_signature_in_payload``                   a resync candidate with a good CRC-8 and signature fails the header check  ``corner_sig_payload``
``c_key_replaced``                           a completion with key-replaced status                                      ``crypto_key_replace``
``c_tx_retried_ok``                          an MPDU acknowledged after a retry                                         ``corner_sn_wrap_tx``
``c_tx_retry_limit``                         an MPDU dropped at the retry limit                                         ``tx_rts_noanswer``, ``loop_soak``
``c_tx_fetch_error``                         a buffer read error completes an MPDU                                      ``tx_slverr``, ``loop_soak``
``c_tx_group_sent``                          a group frame completes at its transmit end                                ``crypto_group``
``c_tx_late_zero_delimiters``                a late MPDU sent as zero-length delimiters                                 review case DR-11
``c_rts_sent``                               RTS above the length threshold                                             ``tx_txop_rts``
``c_rts_fail``                               no CTS after an RTS                                                        ``tx_rts_noanswer``
``c_bar_sent``                               BlockAckReq after a block-ack timeout                                      ``tx_lost_ba``
``c_txop_continuation``                      a plan requested inside a TXOP                                             ``tx_retry_cont``
``c_internal_collision``                     EDCA internal collision                                                    ``tx_collision``
``c_response_timeout``                       CTS, ACK or block-ack timeout                                              ``tx_mgmt``
``c_foreign_ack_ignored``                    a block ack from another station ignored                                   ``tx_foreign_ba``, ``cnt_station``
``c_ack_sent``                               ACK started                                                                ``rx_released_dup``
``c_block_ack_sent``                         block ack started                                                          ``crypto_rx_ccmp``
``c_cts_withheld_nav``                       CTS withheld because the NAV is set                                        none named
``c_rx_bad_fcs``                             MPDU with a bad FCS                                                        ``crypto_rx_ccmp``
``c_rx_cut``                                 MPDU cut by a PHY error                                                    ``rx_errors``
``c_rx_no_space``                            no staging space or host buffer                                            ``cnt_station``
``c_rx_duplicate``                           duplicate or old MPDU                                                      ``rx_released_dup``
``c_rx_refused``                             slot still held by an older SN                                             ``rx_slot_refused_stall``
``c_rx_other_bss``                           group data of another BSS dropped                                          none named
``c_hole_flushed``                           hole timeout moves the head                                                ``rx_hole``
``c_stale_result``, ``c_rx_flushed``         drain result of an earlier setup                                           ``rx_session_churn``
``c_rx_mic_fail``, ``c_rx_replay``           MIC failure, replay at release                                             ``crypto_replay_mic``
``c_rx_key_old``                             an MPDU decrypted under an older key generation                            review case DR-1
``c_tx_ecc_uncorrectable``                   uncorrectable transmit staging word                                        ``host_tx_ecc``
``c_rx_ecc_uncorrectable``                   uncorrectable receive staging word                                         ``host_rx_ecc``
``c_ecc_log_full``                           a record finds the error log full                                          ``host_scrub``
``c_desc_read_error``                        descriptor read error                                                      ``host_read_err``
``c_rx_ring_read_error``                     receive buffer ring read error                                             ``host_ring_err``
``c_rx_write_error``, ``c_cpl_write_error``  receive data and completion write errors                                   ``host_write_err``
===========================================  =========================================================================  ==================================

Measured coverage
^^^^^^^^^^^^^^^^^

The last instrumented run of this tree ran 178 of the 204 CI jobs with
``COVERAGE=1``, each started through ``run_one.sh`` as ``make test`` starts
it: all 30 unit benches, 123 of the 144 small top-level tests, 14 of the 19
large ones, both loopback jobs, the model self-tests and both top builds, and
every one passed. It ran on two jobs, the unit benches first and then the
shortest tests, and was stopped for time. The 26 jobs left out are 21 small and
5 large top-level tests of 27 to 84 CPU-s each in the plain run, and the
figures moved by 0.2% or less over the last 60 jobs that ran. The figures below come from ``make
coverage`` over those tests, with the exclusions of
``dv/coverage/exclusions.tsv`` applied.

==============  ==============  =======  ==============  ========
unit            lines           line %   branches        branch %
==============  ==============  =======  ==============  ========
airtime         237/237         100.0    110/110         100.0
chan_access     703/720         97.6     334/345         96.8
crypto          758/760         99.7     575/577         99.7
dma             839/843         99.5     409/415         98.6
lib             127/127         100.0    83/83           100.0
regs            602/612         98.4     321/330         97.3
resp            130/130         100.0    63/64           98.4
rx_deagg        677/678         99.9     275/277         99.3
rx_reorder      343/346         99.1     147/151         97.4
stage           248/248         100.0    133/137         97.1
top             5/5             100.0    3/3             100.0
tx_agg          2,058/2,068     99.5     1,117/1,126     99.2
tx_ba           740/755         98.0     349/365         95.6
total           7,467/7,529     99.2     3,919/3,983     98.4
==============  ==============  =======  ==============  ========

Verilator 5.052 never counts a ``case`` or ``if`` arm whose statement is a
``return`` in a function, although the arm runs, so those arms show as missed
whatever the tests do. This holds for ``tid_to_ac`` in ``clm_dma_ring``,
``tid_ac`` in ``clm_tba_pkg``, ``entry_exists`` in ``clm_regs_window``, ``dup_slot`` in
``clm_rx_deagg_commit``, ``shift_out`` and ``clamp_window`` in
``clm_rx_reorder_step`` and ``clip_limit`` in ``clm_tba_merge``, 19 lines
and 19 branches in all. They are reachable and are left in the figures
rather than excluded.

The other misses are reachable code that no CI test reaches:

=============  ==========================================================================
unit           missed conditions (file and line)
=============  ==========================================================================
chan_access    the RTS paths of ``clm_chan_access`` (369 to 383, a Duration answer with
               the medium busy, and a match already there), a TXOP continuation that
               finds no plan (413), a transmit end with ``aborted`` set (438), a zero
               quantum in ``clm_ca_drr`` (156), a TXOP left above the need by more than
               ``CYC_MAX`` in ``clm_ca_txop`` (101), a match during the RTS wait in
               ``clm_ca_ctrl`` (184), the idle count at its ceiling and an LFSR fold of
               zero in ``clm_ca_backoff`` (76, 188)
crypto         ``clm_crypto_front`` header count short of ``HDR_BEATS`` (134), the
               generation lap turn of ``clm_crypto_keys`` (308), which needs 255 writes
               of one slot in a period
dma            a drained MPDU no longer than its FCS and a data read that ends short of
               the entry's last word in ``clm_dma_rx_drain`` (201, 261)
regs           the pending count saturating in ``clm_regs_coalesce`` (50), the transmit
               hold merge in ``clm_regs_count`` (257), and a counter read index past the
               flat counters (647)
resp           an air-time error answer, which sends Duration 0 (``clm_resp`` 225)
rx_deagg       a non-HT receive start that is not taken as one MPDU and leaves the scan
               idle in ``clm_rx_deagg_scan`` (391)
rx_reorder     a store refused on an orphan slot (152, review case DR-2) and a hole flush
               whose new head is at the window start or past the window in
               ``clm_rx_reorder_step`` (244)
stage          the saturating error-log counts of ``clm_stage_log`` (97, 102, 105), and a
               receive entry of zero words in ``clm_stage_rx`` (409)
tx_agg         in ``clm_tx_build`` an MPDU whose descriptors are empty or failed (477,
               598, 601), a crypto status error at the end of an MPDU
               (``clm_tx_build_key`` 171, 172), a fetch pad start (``clm_tx_build_fetch``
               282), a free-list stall (``clm_tx_build_free`` 94) and a planner that
               gives up (``clm_tx_plan_seq`` 110)
tx_ba          the pending count saturating (``clm_tba_count`` 43), a drop of a failed,
               unsent or late entry, and a late or error event on an entry in none of the
               listed states in ``clm_tba_merge`` (176, 192, 198), retry-read and drop
               stalls and an expired retry in ``clm_tba_retry`` (122, 138, 146), and a
               drop issued from the drop queue of ``clm_tba_issue`` (356, 358)
=============  ==========================================================================

Of the 50 cover points, 49 are hit in that run. ``c_rx_refused`` (a store
refused because its slot is still held by an older SN, review case DR-2) was
reached by no test of it. ``rx_slot_refused_stall``, run alone with
``COVERAGE=1`` in the small build, hits it twice. The figures above were not
measured again with that test.

Mutants
-------

``dv/mutants/mutants.tsv`` lists one-line faults planted on purpose to test
the tests. These are deliberate test bugs, applied only to a copy of the tree
by ``dv/mutants/run.py``, never to the product. ``dv/mutants/draw.py`` draws
each unit's lines with ``shuf`` and picks the fault from a fixed list of
operators. A mutant is killed when its test fails or its cycle watchdog fires.
A mutant that does not build, or whose line has gone, leaves the table.

``make mutants`` runs every row of the units whose own tests pass. A survivor
fails the run unless it is waived in ``dv/mutants/waivers.tsv`` with its
reason. A row with an equivalence proof in ``dv/mutants/equivalent.tsv`` is
settled by running that proof, and a waived row is reported as waived, both
without simulating the mutant, because the run could not change their
outcome; the check that their line still holds its old text runs for them
too. At most two rows may be waived, and a waived row must be equivalent
to the original line in every reachable state.
