Crypto unit
===========

``clm_crypto`` protects MPDUs with CCMP-128 or GCMP-256 on transmit and
decrypts and checks them on receive. It holds the key cache, hands out
transmit PNs and runs the receive replay check. Each direction has its own
engine, so the transmit fetch and the receive drain never wait for each
other. The rules that a peer or the host can see (key table, AAD, nonce, PN
and replay counters) are in the interface specification. This guide covers
the unit's own ports and pipelines.

Engines
-------

An engine takes a frame as a stream of 64-bit beats and returns it in the
same order. It has a counter pipeline and a separate MAC pipeline, each with
its own AES unit. An AES unit runs two rounds per cycle and expands the
round keys as it goes, so it needs the forward cipher only. A 16-octet block
takes 5 cycles with AES-128 and 7 with AES-256. A new block can start in the
cycle the previous one ends.

The front end stores the MAC header beats, reads the frame's key slot once,
and builds the nonce, the AAD blocks and, for CCMP, the B0 block. It then
cuts the body into 16-octet blocks. The counter pipeline encrypts one counter
block per data block, plus one more at the start of the frame, which masks
the MIC. For CCMP-128 the counters run from 0, for GCMP-256 from 1, and
GCMP-256 uses AES-256 for every block. The MAC pipeline runs CBC-MAC over
B0, two AAD blocks and the plaintext blocks for CCMP-128. For GCMP-256 it
first encrypts the zero block with AES-256 to get the hash key, then runs
GHASH over two AAD blocks, the ciphertext blocks and the length block. GHASH
multiplies by 32-bit digits and takes 4 cycles per block. The output stage
XORs each data block with its key stream, feeds the MAC pipeline (plaintext
for CCMP-128 transmit and receive, ciphertext for GCMP-256), and sends the
beats on. The last data beat of a frame waits for the MIC.

The counter pipeline runs ahead of the MAC pipeline by up to four key-stream
blocks and can start the next frame while the MAC pipeline finishes the
current one. The MAC pipeline is the bottleneck for CCMP-128, with 3 more
blocks per frame than the data. The counter pipeline is the bottleneck for
GCMP-256 on long frames.

Ports
-----

===================================  =====  ===================  ==============================================
port                                 dir    type                 meaning
===================================  =====  ===================  ==============================================
``clk``                              in     1                    320 MHz clock
``rst_n``                            in     1                    active-low asynchronous reset
``reg_cry_tbl_wr_valid``             in     1                    key table write
``reg_cry_tbl_wr``                   in     ``tbl_wr_t``         ``TBL_KEY`` or ``TBL_KEY_CTRL`` entry
``cry_reg_tbl_wr_ready``             out    1                    the write is taken
``reg_cry_tbl_rd_valid``             in     1                    slot state read (``TBL_KEY_CTRL``)
``reg_cry_tbl_rd_index``             in     10                   the slot
``cry_reg_tbl_rd_ready``             out    1                    the read is taken
``cry_reg_tbl_rd_valid``             out    1                    answer strobe, 2 cycles after the read
``cry_reg_tbl_rd_data``              out    128                  ``key_read_t``: PN, cipher, flags, generation
``agg_cry_tx_valid``                 in     1                    transmit beat from the MPDU builder
``agg_cry_tx``                       in     ``cry_in_t``         the beat
``cry_agg_tx_ready``                 out    1                    the beat is taken
``cry_stg_tx_valid``                 out    1                    protected beat toward transmit staging
``cry_stg_tx``                       out    ``cry_out_t``        the beat
``stg_cry_tx_ready``                 in     1                    the beat is taken
``dma_cry_rx_*``, ``cry_dma_rx_*``   \-     \-                   the same for the receive engine
``agg_cry_pn_req_valid``             in     1                    take a PN
``agg_cry_pn_req_slot``              in     9                    key slot
``cry_agg_pn_req_ready``             out    1                    the take is accepted
``cry_agg_pn_valid``                 out    1                    answer strobe, 2 cycles after the take
``cry_agg_pn``                       out    ``pn_rsp_t``         slot valid, generation, PN
``agg_cry_key_slot``                 in     9                    slot looked up by the planner
``cry_agg_key_state``                out    ``key_state_t``      its valid bit, cipher and generation
``agg_cry_bld_slot``                 in     9                    slot looked up by the MPDU builder
``cry_agg_bld_state``                out    ``key_state_t``      the same for the builder
``agg_cry_frm_slot``                 in     9                    slot of the plan the framer sends
``cry_agg_frm_state``                out    ``key_state_t``      the same for the framer's check
``dma_cry_key_station``              in     7                    station looked up by the receive drain
``cry_dma_key_valid``                out    2                    valid bits of its slots for key IDs 0 and 1
``cry_dma_group_key_valid``          out    1                    any group slot valid
``ror_cry_replay_valid``             in     1                    replay check
``ror_cry_replay``                   in     ``replay_req_t``     slot, TID, generation, PN
``cry_ror_replay_ready``             out    1                    the check is accepted
``cry_ror_replay_answer_valid``      out    1                    answer strobe, 2 cycles after the check
``cry_ror_replay_answer``            out    ``replay_answer_e``  pass, replay or old key
``cry_reg_event``                    out    1                    pulse per received MPDU that failed its MIC
===================================  =====  ===================  ==============================================

The types are defined in ``clm_crypto_pkg``. Every stream holds a beat until
it is taken. No port is ready while ``rst_n`` is low or in the first cycle
after it rises, and a reset drops every frame, take and check in flight.
Answers have no ready and must be taken when they arrive. The slot
lookups are combinational reads of flops, with no handshake, and show a slot
write two cycles after the write is taken. Takes and checks
are accepted one per cycle, except that a ``TBL_KEY_CTRL`` write goes first
and holds replay checks off for 18 cycles while it clears the slot's
counters.

Frame format
------------

A frame starts with its MAC header, one to five beats with ``header`` set,
of which only the last may be partial. The body follows in new beats. The
frame information (``cry_frame_t``) is read from the first beat.

================  ================================================================
field             meaning
================  ================================================================
``key_slot``      key slot of the frame
``key_gen``       transmit: the generation returned with the frame's PN
``key_id``        transmit: key ID written in the security header
``pn``            transmit: the PN taken for the MPDU, receive: the received PN
``length``        transmit: data octets, 1 or more, without security header and MIC,
                  receive: body octets after the security header, MIC included
================  ================================================================

========  =============================================  ==============================================
engine    body in                                        body out
========  =============================================  ==============================================
transmit  plaintext                                      security header beat, ciphertext, MIC
receive   ciphertext and MIC, without security header    plaintext
========  =============================================  ==============================================

Every input and output beat carries ``bytes``, the valid octets from bit 0
(1 to 8). Only the last beat of the header and the last beat of the body may
hold fewer than 8. The MIC follows the ciphertext directly. A transmitted
header has Protected set, and a received header leaves the engine as it came.
The last output beat of a frame carries ``status`` and ``key_gen``, the
generation of the key that was used.

The receive engine takes the MIC length from the cipher of the slot, which it
learns only when it reads the key, so a received frame gives the length of
its whole body. A body no longer than its MIC is run as one data octet and
ends with ``CRY_MIC_FAIL``.

===================  ============================================================
status               meaning
===================  ============================================================
``CRY_OK``           protected, or decrypted with a good MIC
``CRY_MIC_FAIL``     receive: the MIC does not match, the plaintext is not valid
``CRY_NO_KEY``       the slot is not valid, the output data is not valid
``CRY_KEY_CHANGED``  transmit: ``key_gen`` is not the slot's generation
===================  ============================================================

A frame with ``CRY_KEY_CHANGED`` is encrypted with the slot's current key and
must not be sent, because its PN belongs to the old key. A frame of a slot
without a key is processed as CCMP-128 with an unknown key, so its output has
an 8-octet MIC.

Key cache
---------

The key cache holds the slots of the key table in three RAMs behind the RAM
wrappers, with the valid bits, ciphers, SPP flags and generations in flops:

=========  =============================================  ======================
RAM        contents                                       entries (large/small)
=========  =============================================  ======================
key        cipher, SPP A-MSDU flag, key                   260 / 20
PN         next transmit PN                               260 / 20
replay     last accepted PN, per slot and TID             4,160 / 320
=========  =============================================  ======================

A ``TBL_KEY_CTRL`` write, a slot state read and the PN takes share one
read-then-write pipeline, in that order of priority, so a take after a slot
write always sees the new PN and generation, and a state read sees every take
before it. A state read passes the pipeline without a write and holds PN takes
off for its one cycle. Replay
checks have a pipeline of their own. Both forward the word written in the
previous cycle, so back-to-back requests to one slot or counter are answered
as if they came one at a time. The engines read the key RAM at the start of
each frame, the transmit engine first when both ask in one cycle, then in
turn.

Two more generation vectors in flops hold each slot's generation at the last
two turns of a free-running 25-bit cycle timer. A ``TBL_KEY_CTRL`` write whose
step would make the generation equal to the older of the two is held off
(``ctrl_lap_full``) until the timer turns, which is the lap rule of the
interface specification. The checker asserts that no committed write breaks
it.

Measured results
----------------

The unit test (``make test-one T=clm_crypto``) runs the large build, and
``clm_crypto_small`` runs the same test on the small build. The vectors come
from ``dv/unit/clm_crypto/gen.py``, which builds every frame with the
reference model and Python ``cryptography`` (AESCCM and AESGCM) and first
checks the typed-in standard vectors of ``dv/tests/cases`` against the
model. The bench drives both engines at once with 30% random gaps on every
input and output, and checks the following.

===================================  =================================================================
check                                contents
===================================  =================================================================
standard vectors                     FIPS 197 AES-128 and AES-256 examples and GCM test case 16
                                     (256-bit key) on the AES and GHASH units, the standard's CCMP
                                     vector through the transmit engine
random MPDUs                         234 transmit and 232 receive in all, 1 to 2,304 data octets,
                                     data and QoS data with three and four addresses, with and
                                     without A-MSDU Present and HT Control, both ciphers, two slots
                                     with SPP A-MSDU, 32 MIC failures
key writes                           two slots rewritten between each of three batches, a slot
                                     written while frames of other slots are in flight, a slot
                                     written after a frame of it has started (the frame keeps the
                                     old key, in each direction)
statuses                             a PN taken under an old generation, a slot without a key in
                                     each direction
slot state reads                     valid bit, cipher, SPP flag, generation and next PN of every
                                     slot in use, after a run of PN takes
PN takes and replay checks           against the model's key cache, back to back on one slot and
                                     one counter among them
reset                                in mid-traffic, then a table write in the first cycle after it
===================================  =================================================================

Throughput is measured without backpressure over 12 back-to-back QoS data
MPDUs of one size, from the end of the first frame to the end of the last,
and counts data octets only. Both directions and both builds measured the
same.

=====================  ===============  ========================================
cipher                 MSDU (octets)    measured, each direction
=====================  ===============  ========================================
CCMP-128               1,500            985.6 MB/s
CCMP-128               64               553.5 MB/s
GCMP-256               1,500            721.8 MB/s
GCMP-256               64               538.9 MB/s
=====================  ===============  ========================================

Every figure is above the 433 MB/s peak of the large build and the 108 MB/s
of the small one.
