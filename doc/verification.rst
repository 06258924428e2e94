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

``make test`` builds and runs every test in parallel and prints one line per
test and a final ``N passed, N failed`` line. Tests named in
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
=====================  ======================================================

Assertions sit in checker modules in ``dv/chk`` that are bound to the design
in simulation. They cover every valid and ready handshake, FIFO bounds, the
invariants of each unit, the transmit-underrun rule, the rule that no
TXOP-starting frame starts while NAV or CCA is busy and no CTS while the NAV
is busy, the rule that
channel access starts nothing while the block transmits or owes a response,
and the rule that RREADY is high whenever RVALID is.

The event counters are checked at the top level against ``dv/model/counters.py``,
which counts from what the testbench sent: the peer's PSDUs, the responses the
PHY model dropped, the MSDUs queued and the faults planted. The tests
``cnt_rx``, ``cnt_tx``, ``cnt_pending`` and ``cnt_station`` read back every
counter of the build and compare it with the model. ``cnt_station`` covers
the counters the others leave at zero: a block ack from another station
ignored during an exchange, block acks received with no receive buffer free,
and MPDUs of a known station outside any session. ``irq_coalesce`` checks each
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
plus 40,000 cycles.

``key_write`` writes pairwise and group key slots through the table window in
both builds and compares the crypto unit's key cache (valid bit, generation,
key word and transmit PN) with what it wrote. No port shows the key cache, so
the testbench reads it by hierarchical reference. The test rekeys a slot,
writes it invalid, steps a generation past 15, and checks that reads of either
key table and a slot outside the build are refused and change nothing, and
that a reset clears every slot.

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
(``dv/model/drr.py``) and expects the model's service order exactly. It also
expects the two air times over the rounds in which both stations had work to
lie within one quantum and one PPDU of each other.

The channel-access bench covers the same rules with its own planner and
air-time models. Its cases include an RTS that must leave within 8 cycles of
the slot boundary, with the plan rebuilt before the win and at the win, a
queue whose ring is read out while the planner still holds its plans, a
merge that reaches a session between its plan request and its drop, and a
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

========================  ==================================================================
test                      case
========================  ==================================================================
``crypto_tx_ccmp``        40 MSDUs of 40 to 1,500 octets in A-MSDUs from SN 4,090, PNs from
                          just below a carry into PN2, the first block ack lost and SNs
                          4,091 and 1 lost once; every MPDU opened, MSDUs in order, PNs
                          consecutive in SN order, a retry on its first PN with Retry set
``crypto_tx_gcmp``        the same with GCMP-256 and no HT Control field
``crypto_rx_ccmp``        16 MPDUs from SN 4,088 with rising PNs, one lost to a bad FCS and
                          sent again with its first PN behind 8 new ones; delivered
                          decrypted in SN order, block-ack bitmaps checked
``crypto_rx_gcmp``        the same with GCMP-256 under key ID 1
``crypto_key_replace``    key ID 0 rewritten while SNs 2 and 5 wait for retry and SNs 8 to
                          15 are staged behind a busy medium; 2 and 5 complete with
                          ``TXS_KEY_REPLACED`` and are not sent again, 8 to 15 take new PNs
                          in SN order and nothing goes out under the old key
``crypto_key_switch``     the same case, rekeyed through key ID 1 and the station's
                          ``tx_key_id``; nothing is lost and every SN keeps its first PN and
                          key ID
``crypto_group``          6 group frames each on AC_BE (TID 0) and AC_VO (TID 6) under one
                          group key; PNs used once each and rising within each TID, every
                          frame completed with ``TXS_GROUP_SENT``
``crypto_rx_group``       group frames from the peer on TIDs 0 and 6 under one group key,
                          with the PNs of the two TIDs interleaved and one PN repeated; only
                          the repeat is dropped as a replay, because each group slot keeps a
                          counter per TID
``crypto_replay_mic``     a replayed PN, a corrupt MIC with a good FCS, an unprotected frame
                          and a frame naming an empty key slot, each released in SN order
                          with its status; CNT_REPLAY, CNT_MIC_FAIL and MIC_FAIL checked
``crypto_ba_latency``     block-ack TXSTART after 64 CCMP MPDUs of 11,454 octets (7,991 in
                          the small build), bound 640 cycles, and the 64 MPDUs delivered
``crypto_rx_peak_gcmp``   the same with GCMP-256 at the build's peak rate; staging holds far
                          less than the PSDU, so a full bitmap shows the drain kept up, and
                          the time from receive end to the last completion is printed
``crypto_tx_peak``        ``tx_peak`` with a CCMP key: no zero-length delimiter, no underrun,
                          every MPDU opened, MSDU rate on air printed
``crypto_tx_retry``        16 MSDUs under GCMP-256 and pairwise key ID 1, SNs 101 and 106 lost
                          once; each SN keeps its first PN and its sealed octets when sent
                          again, and every MSDU is acknowledged
========================  ==================================================================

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
through ``dv/top/check_rx_old_single.py``. ``rx_session_churn`` logs each
A-MPDU and each session table write in ``churn.txt``, and
``dv/top/check_rx_session_churn.py`` replays them with one recipient model
per setup.

======================  ==================================================================
test                    case
======================  ==================================================================
``rx_released_dup``     SNs 100 to 107 released, then 103 and 100 resent alone (ACK), SNs
                        166 to 169 moving WinStartR to 106, then 103 (old, no ACK), 106 and
                        107 (ACK) resent
``rx_first_limit``      a 3,895-octet peer whose first MPDU is 3,926 octets (dropped, one
                        bad delimiter counted, no bitmap bit), then an A-MPDU led by an
                        MPDU of exactly 3,895 octets
``rx_session_churn``    three sessions of one station, six rounds: one session set up
                        again while its drain results are in flight and while MPDUs are
                        held behind a hole, another torn down and set up again two rounds
                        later, with its A-MPDUs in between received outside a session.
                        Every good MPDU must complete once (in SN order within its setup,
                        or ``RXS_FLUSHED`` for a setup that ended), every block ack must
                        match the model, and every buffer taken must be completed
======================  ==================================================================

Goodput
-------

The goodput tests saturate AC_BE with 32 A-MPDUs of 10 MPDUs. The testbench
rings the doorbell 20 MPDUs at a time, so that two to four PPDUs are always
queued ahead of the completions. The checker takes the mean backoff from the
gaps between each block ack and the next data PPDU, less AIFS, over at least
30 gaps, and compares the goodput over whole exchanges with S_max recomputed
at that backoff. A test whose completions stop for 2,000,000 cycles fails
there rather than at its watchdog.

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

Two-block soak
--------------

The soak testbench in ``dv/loop`` joins a large build, as the access point,
and a small build, as its client, through a medium model. Each block's PHY
transmit port feeds the other block's receive port with the air times of the
reference documents, and each block has its own host-memory model. A block
sees CCA busy while the other block is on air. A PPDU that starts while the
other block transmits is heard by neither, as in a collision.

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
be checked. SLVERR is given to buffer data reads only, because a descriptor
read error halts its ring and the host model does not restart rings.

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

Review cases without a test yet
-------------------------------

These cases of the design review have no top-level test. R-2 waits for the
staging eviction, which is not built.

=====  ==================================================================
case   test to add
=====  ==================================================================
DR-1   receive rekey with MPDUs held in reorder
R-2    one saturated BE session of 11,454-octet MPDUs, a block ack
       reporting an early SN missing, the category keeps contending
R-3    key write with SNs 0 to 9 staged and 10 to 63 planned, every MPDU
       delivered at the receiver
=====  ==================================================================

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
reason. At most two rows may be waived, and a waived row must be equivalent
to the original line in every reachable state.
