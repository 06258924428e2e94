Transmit aggregator
===================

``clm_tx_agg`` turns host descriptors into A-MPDUs of A-MSDUs and sends them,
together with control frames, on the PHY transmit port. It is built from five
modules: the planner (``clm_tx_plan`` with its state machine in
``clm_tx_plan_seq``, its tables in ``clm_tx_plan_tables``,
its descriptor intake in ``clm_tx_plan_desc``, the station limits and key slot
in ``clm_tx_plan_station``, the MPDU formation in ``clm_tx_plan_mpdu`` with its
limit checks in ``clm_tx_plan_fit``, its scoreboard records and ring SN
counters in ``clm_tx_plan_record`` and ``clm_tx_plan_sn``, and its air-time
sequencer ``clm_tx_plan_time``), the plan buffers (``clm_tx_plan_store``, with
the discard of stale plans in ``clm_tx_plan_discard`` and the marks of the
MPDUs on air for the scoreboard in ``clm_tx_plan_air``), the
MPDU builder (``clm_tx_build``, which checks the key slot and takes the PN in
``clm_tx_build_key`` and writes staging through ``clm_tx_build_write``) and
the framer (``clm_tx_framer``, made of a
sequencer, ``clm_tx_framer_seq``, and an assembler, ``clm_tx_framer_asm``).
The RA lookup of control frames sits in ``clm_tx_agg_lookup``.
Every port opens one cycle after ``rst_n`` rises and accepts nothing while it
is low.

Planning
--------

Channel access asks for the head plan of a category with
``ca_agg_plan_req_valid``. The request is taken only while that category's
plan buffer is free and no MPDU of the category is being built. The planner
reads the session and station entries, then asks the air-time unit for the
response, RTS and CTS times, the response Duration and three largest-PSDU
fits: the TXOP budget less SIFS and the response, the same less RTS, CTS and
two SIFS, and the PPDU limit of 5,484 µs. Channel access gives a category
without a TXOP limit the PPDU limit as its budget, and a continuation the TXOP
time left after the exchange in progress. A budget of zero leaves no time, so
such a plan holds its first MPDU alone, also when it is started later in a TXOP
of its own.

A session plan takes the session's failed MPDUs first, in the order the
scoreboard gives them, and then new MSDUs from the ring while the window has
room. MSDUs are grouped into A-MSDUs when the peer allows them (``amsdu_ok``)
and each MPDU holds at most eight descriptors. Every A-MSDU subframe but the
last is padded to 4 octets, so ten MPDUs of five 1,500-octet MSDUs at QoS
header length 30 make a 76,160-octet A-MPDU. The plan stops at the first MSDU
that would break a limit: the time fit (the RTS fit above the RTS threshold),
the peer's A-MPDU exponent, the peer's maximum MPDU length, ``max_mpdus`` and
the window room. The first MPDU of a plan may exceed the TXOP fit, up to the
PPDU limit, and is then sent alone. A first MSDU that no PPDU can carry (past
the PPDU limit, or the peer's MPDU or A-MPDU limit) takes an SN, is recorded
with the scoreboard and is reported one cycle after its record as
``TBA_EV_ERROR`` with status ``TXS_TOO_LONG``, and planning goes on with the
next MSDU. While that report waits for the framer's reports to pause, a second
such MSDU ends the plan instead.

A descriptor answered with a read error is a fault, and so is the last
descriptor of an orphan MSDU (descriptors without ``first`` that no MSDU opened,
which follow a failed descriptor). The planner drops a fault when no new MPDU of
the plan is open, the window has room and no earlier drop waits to be reported.
It records the fault with the scoreboard like a too-long MSDU and reports it as
``TBA_EV_ERROR`` with status ``TXS_FETCH_ERROR``, and planning goes on with the
rest of the burst. A ring plan makes at most one drop, and a second MSDU to be
dropped ends it, because the scoreboard ignores a ring record that comes before
the ring's last drop has merged. A ring frame planned after a drop of the same plan is
committed only once the drop's report has been taken and the scoreboard shows
``tba_agg_event_idle``. Until then the planner waits at the close of the plan,
for as long as the drop's completion waits for room in the completion ring. The record of a failed descriptor that continues an MSDU
covers that MSDU from its first descriptor and carries its cookie, and the
record of a lone failed descriptor or of an orphan MSDU carries cookie 0. A
fault takes the next window SN of its queue. A ring fault names no flow, so it
spends no flow counter and is recorded with flow SN 0. Any other fault ends the plan before the MSDU that holds it, the rest
of the burst is kept for the next plan of the queue, and the descriptor is read
again then. The plan keeps the MPDUs completed before the fault.

The planner closes a chain at its eighth descriptor when that descriptor is
not its last. The eight are handled as one MSDU that fits no MPDU, so as the
first MSDU of a plan they are dropped with ``TXS_TOO_LONG``, and anywhere else
they end the plan. The descriptors after them have no ``first``, so they form
an orphan MSDU, which is again closed at eight descriptors and dropped as a
fault. A chain of any length is therefore completed in pieces of at most eight
descriptors, and the descriptor count of an MSDU never passes eight.

Descriptors read past the trim point are not lost. The planner keeps, per
queue, the index of the first unplanned descriptor and the number already
read, and reads those again (``refetch``) before asking for new ones. A
category ring gives one MPDU per plan, and its station is the one named in
the MPDU's first descriptor. A write of a category ring's table entry
(``dma_agg_ring_restart_valid``) marks the descriptors carried for that ring as
lost, and the ring's next plan reads from the start of the new ring.

A category ring plan also asks the scoreboard for its failed frames first.
When the scoreboard returns one, the plan holds that frame alone, with its SN
and record. The planner then reads the frame's first descriptor again
(``refetch`` at the record's index, one descriptor) to learn the station, and
takes no new descriptor, so the ring's saved position is left as it was. When
that read fails, the station is not known and the frame is not planned. The
frame is reported as ``TBA_EV_LATE`` with status ``TXS_FETCH_ERROR``, so the
scoreboard counts a retry and drops it with that status at its limit. The plan
is not reported empty. Once the report is taken, the planner plans the
category again with the same request, so the frame is tried again while
channel access still waits for its plan.

The DMA answers every descriptor read of a category ring at any index, so a
ring plan reads ahead of the consumer index. The next frame of a ring is
planned and staged while the frame before it is still in its exchange, from
the descriptors carried by the plan before, and a frame planned behind a drop
is built before the drop's completion write has moved the consumer index.

Each ring record carries the station of the frame's first descriptor for the
station counters. It is marked unknown for a frame that solicits no response
(``group`` or ``no_ack``) and for a failed descriptor whose MSDU's first
descriptor was never read.

A category ring frame takes the next SN of its ring's window from the
scoreboard's room, as a session MPDU does, and is sent with an SN from a
counter of its own flow, which the plan record carries in ``air_sn``. QoS data
counts per station and TID, and every other frame (data and management)
counts on one shared counter. The counters of a station restart at 0 when its
entry is written valid after being invalid or never written since reset, and
a write that leaves a valid entry valid (a new rate, for example) keeps them.
A ring frame dropped as too long spends its flow SN like a sent one.

Each plan reads the state of its key slot from the crypto unit once the
station entry is known. A session plan uses the station's pairwise slot
(2 x station + ``tx_key_id``). A ring plan uses the same slot, or the group
slot 2 x stations + ``key_id`` when its first descriptor sets ``group``, and
a management frame is never protected. When the slot is valid every new MPDU
of the plan is counted 16 octets longer with CCMP-128 and 24 with GCMP-256
(security header and MIC), and the plan carries the slot, key ID and cipher
to the builder. A retried MPDU keeps the PN, slot and generation of its
record, and a session retry is sized for its slot as the plan finds it.

A session retry that has been on air with its PN is planned only while the
slot the plan reads is valid with the generation of that PN. Any other such
retry is not sized or planned. The planner reports it as ``TBA_EV_ERROR``
with status ``TXS_KEY_REPLACED`` through the drop report that too-long MSDUs
use, and planning goes on with the next retry. While that report waits, a
second such retry ends the plan, and a plan left empty by it is planned again
with the same request once the report is taken. The scoreboard offers a retry
beat every five cycles, so this happens only while its event queue holds the
first report back. A ring retry learns its slot
only after its first descriptor is read again, so the builder fails one that
was sent under another slot state.

The finished plan holds the TXVECTOR, whose PSDU length includes the VHT EOF
padding reported by the air-time unit, the Duration, the station and TID, and
one record per MPDU. Each new MPDU is reported on ``agg_tba_new_valid`` with
its SN and record, two cycles after the planner commits it, because the record
is registered again after the SN counter RAM. ``agg_ca_plan_valid`` rises once
the plan's first MPDU is staged, or has failed.

A new MPDU is timed from the first read of its first descriptor. The planner
stamps every descriptor with TSF bits 15:0 as its data arrives, and a
descriptor left for the next plan of its queue keeps its stamp in the queue
table. A carry holds two stamps, one for its leading descriptors and one for
those from the last burst read, so a carry that spans a new burst keeps both
times. The leading stamp belongs to the first descriptor left over. When the
leading descriptors span more than one read, the later ones belong to the MSDU
that this descriptor starts, because a plan reads a new burst only while it
is still taking MSDUs and an MSDU holds at most eight descriptors. A burst
read from a ring restarted under a waiting request is carried with the stamp
of that read.

A queue can wait longer than the 65.5 ms in which TSF bits 15:0 wrap, for
example while higher categories hold the medium. A sweep of the queue table
therefore visits one entry in every TSF microsecond, in cycles in which the
planner does not use the table port it needs, so it passes all 512 entries
in about 512 µs. A stamp found
between 32,768 and 49,151 µs old is written back as exactly 32,768 µs old,
so a carried stamp never reads as fresh however long its queue waits. Ages
from 49,152 µs up are left alone, because only a TSF written backwards
produces them. The sweep gives up its write when the planner writes the
same entry after the sweep read it.

The expiry of a new MPDU is the stamp of its first MSDU plus the lifetime of
its session, or of its category ring from the RING_LIFETIME register, taken
as the MPDU is opened. An MPDU that is already past its lifetime then, or
whose stamp is 32,768 to 49,151 µs old, gets the present TSF as its expiry
instead. Its plan is withdrawn at once, and the expiry stays comparable with
the TSF for the next 32 ms, long enough for the retry stream to drop the MPDU
with ``TXS_LIFETIME``.

Station table
-------------

The station table holds 128 entries in the large build and 8 in the small
build (``SMALL_BUILD``). A write or read whose index lies outside the build is
ignored, so such a write changes no entry and such a read returns zero. A
station read returns the whole ``sta_entry_t`` as last written, LSB-aligned in
128 bits with the rest zero, and zero for an entry not written since reset.
Reads are taken only while the planner is idle and no control-frame lookup
waits (``agg_reg_tbl_rd_ready``), one a cycle, and each is answered exactly
one cycle after it is taken, so answers come in request order. A read taken in
the same cycle as a write to the same entry returns the new entry.

Plan rebuild
------------

A plan is rebuilt when a merge fails or drops an MPDU of its queue
(``tba_agg_merge_valid`` with ``tba_agg_merge_failed``) while the plan waits
to start, whether or not it has been offered on ``agg_ca_plan_valid``. A
waiting plan is also rebuilt once the first of its MPDUs reaches the end of
its lifetime. The planner keeps the earliest expiry of the plan, from the
record of each retry and from the expiry it records for each new MPDU. The plan
buffers compare it with ``ca_agg_tsf_us`` in every cycle. The rebuilt plan's
retry stream drops the expired MPDUs with ``TXS_LIFETIME``, and a category
ring plan is discarded and rebuilt in the same way as a session plan. The
MPDUs that the ACK or block ack has just failed then go out in the next
aggregate. A failing merge also marks the plan being planned when its retries
have already been read. A plan started in the cycle of the merge, and any plan
already started, is sent as it is. While ``reg_agg_sess_hold`` names a session
whose entry write the register port has taken, every plan of that session is
marked, also one written during the hold and one whose start the framer gives
back for it. A marked plan is withdrawn from
``agg_ca_plan_valid``, is never started and is discarded in three steps:

#. Each new MPDU of the plan is reported to the scoreboard as
   ``TBA_EV_UNSENT``, which returns it to the retry pick with its SN and
   record and charges no retry. The plan's retries are still failed in the
   scoreboard and are not reported.
#. The chain of every staged MPDU is queued for return, and an MPDU the
   builder is still fetching is returned when it is done.
#. The plan buffer is freed once the builder has left the category.

The discard is the staging eviction of the interface specification. A new
plan's first MPDU is always the first one built, so when it lacks room the
only staged copies of its category are those of the stale plan it replaces.
Returning them makes room, and the evicted MPDUs come back from the scoreboard
with their SN and recorded PN and are fetched again. Blocks go back through a
return walk of their own (``clm_tx_build_free``), which takes chains from the
discard and from the builder and follows the link table one block at a time.
It runs while the builder waits for a block, because that block may be one
that only the discard can return. The discard queues up to eight chains for
the walk and goes on to the next MPDU, so the walk through a plan takes about
three cycles an MPDU while its blocks return behind it.

The plan is then built again. The aggregator asks for it itself as soon as the
plan is marked, with the request that built it and ahead of any request from
channel access. The planner reads the tables and the air times during the
discard and asks the scoreboard for retries once the buffer is free. The
scoreboard returns the failed MPDUs in SN order, so the newly failed ones lead,
the discarded MPDUs follow with their SNs, and new MSDUs are taken after them
while the limits allow. A returned MPDU that has never been on air has
``on_air`` clear in its retry beat and is sent without the Retry bit. A request
from channel access for the same category waits until that plan has been sent.

Every plan of a session carries the setup count that the scoreboard gives with
its retry beats (``tba_agg_retry.gen``). The planner keeps it in the plan
header (``setup_gen``) and tags its records and drop reports with it, the
discard tags its ``TBA_EV_UNSENT`` reports with it, and the framer takes it
with the PPDU start and tags every report of the PPDU. The scoreboard uses it
to tell the reports of a plan made before a write of the session entry from
those of the new setup, however late they arrive.

The planner's own copy of a session entry is written only while the planner
is idle, and a waiting table write goes ahead of the next plan. The scoreboard
takes the same write before it grants any plan. A plan whose session entry
write still waits at the planner when the scoreboard grants its retry read
therefore mixes the earlier entry (station, TID and lifetime) with the new
setup's window. The planner marks such a plan, which is then discarded and
built again like a plan met by a failing merge, or planned again if it came
out empty. The plan built again reads the new entry.

Any merge, failed or not, that meets a plan being planned which then comes out
empty (a full window, for example) keeps the plan from being reported empty.
The aggregator plans the session again with the same request, so the room the
merge opened is used at once. Only an empty plan that no merge met is reported
on ``agg_ca_plan_empty_valid``.

``agg_ca_plan_hold`` is high for a category while a plan of it is on its way:
from the end of a session PPDU until the merge of its response or its timeout
reaches the aggregator (``tba_agg_merge_answer``, so a sweep merge of the
session that lands first does not end the wait, and a later start also ends
it), while the category's plan is
discarded or asked for again, while the planner works for the category,
while the first MPDU of a new plan is not yet staged, and in the first cycle
of each offer, which channel access needs to register the plan's summary.
A non-HT plan whose PPDU the framer does not start holds nothing, because no
response or timeout of it ever merges. Channel access waits on the hold before
it continues a TXOP, so a continuation
carries the MPDUs that the block ack ending the previous PPDU failed. A continuation must be requested
within 640 cycles of that block ack's receive end. A rebuild that takes longer
ends the TXOP, and the rebuilt plan contends again.

The planner's and the discard's reports to the scoreboard wait while
``tba_agg_event_ready`` is low. The framer's reports never wait.

Building
--------

The builder takes the planned MPDUs of every category in plan order, the
highest category first, as soon as they are planned. It writes each MPDU into
256-octet staging blocks, which it takes one at a time and chains in its link
table. The MAC header is built from the first descriptor and the plan, as the
interface specification gives it in its section on transmitted MPDUs, with a
zero Duration that the framer fills in.

The builder's fetch stage (``clm_tx_build_fetch``) runs up to 32 MPDUs ahead
of the packer, all of one category, and reads their descriptors again. The
descriptors of MPDUs that follow on in the same ring are read together, up to
eight in one read. A read goes out when the next MPDU offered cannot join it
(it does not follow on, it would take the read past eight descriptors, or it
cannot be taken yet), and otherwise once no MPDU has been offered for four
cycles. Each buffer is asked for as soon as its descriptor is in, so the
buffer reads of later MPDUs are in flight while earlier ones are packed. Every
MPDU taken reserves room for its descriptors and buffer requests in the
builder's queues (32 of each), so the DMA's answers never wait for room. An
MPDU waits two host round trips, one for its descriptors and one for its
buffers. With 64-octet MSDUs and a host that answers in 1,280 cycles, the 32
MPDUs in flight stage one MPDU about every 80 cycles, so a PPDU of 64 such
MPDUs is staged before the end of its preamble.

The DMA hands each buffer over in 16-octet words from its first octet, and
the octets of the last word past the buffer end are zero. The builder zeroes
every octet past a word's ``bytes`` again before packing, so host data behind
a buffer never reaches staging, the crypto engine or the FCS.

A protected MPDU passes through the transmit engine of the crypto unit on its
way to staging. Once its descriptors are in, the builder reads its key slot
again. It compares the slot's generation with the plan's, and the protection
octets that the plan allowed for (the MPDU length less header, body and FCS)
with the slot's present cipher. The slot is as the plan found it when both
match.

==================================================  ====================================  ==========================================
MPDU                                                slot now                              action
==================================================  ====================================  ==========================================
on air with its PN                                  valid, with the generation of the PN  built with that PN
on air with its PN                                  not valid, or another generation      failed, reported with ``TXS_KEY_REPLACED``
never on air with a PN                              not as the plan found it              failed, reported late and left for retry
never on air with a PN                              as the plan found it, not valid       built plain
holds a PN of the slot's generation, never on air   as the plan found it, valid           built with that PN
no PN, or one of an older generation, never on air  as the plan found it, valid           a fresh PN is taken and recorded
==================================================  ====================================  ==========================================

An MPDU sent only in plaintext counts as never on air with a PN. A session
retry of the second row reaches the builder only when its slot is written
after its plan was made, because the planner drops the others.

A fresh PN is taken from ``agg_cry_pn_req`` and written into the MPDU's
scoreboard record (``agg_tba_key``) before the builder takes the next PN, so
the PN of every later retry is the first one. The builder ends the MAC header
in its own beats, sends header and body to the engine and packs the returned
beats (header with Protected set, security header, ciphertext and MIC) into
staging words. The engine's status on the last beat is checked. A key written
between the PN take and the engine's key read fails the MPDU too, with
``TXS_KEY_REPLACED`` if it was on air with its PN, and otherwise it is
reported late and left for retry. Plain MPDUs take the same packer without the engine.
An MPDU of a protected plan that the framer passes before it is built still
reaches the builder in its turn, which only takes and records its PN, so PNs
follow plan order.

A key write (``cry_agg_key_write_valid`` with its slot) marks a waiting
plan of that slot stale, of a session or a category ring, as a failing merge
does, and a plan being planned when the write comes is marked once it is
written, whatever its slot. The plan is discarded and built again, so the
MPDUs staged under the old key are never sent.

A started plan is not discarded. For it the builder reports with each staged
MPDU whether it was sealed and under which slot generation. When the framer takes the MPDU, the plan buffers compare that
generation with the slot's present one, read through ``agg_cry_frm_slot``. A
changed generation, an emptied slot, or a write to the slot in that cycle or
the one before (the slot read is registered) sends the MPDU as zero-length
delimiters. An MPDU never on air with a PN is reported ``TBA_EV_LATE``, stays
for retry and is built under the slot state of its next plan. One on air with
its PN is reported ``TBA_EV_ERROR`` with ``TXS_KEY_REPLACED``. Its blocks are queued for the
return walk ahead of the discard.

A read error on any descriptor or buffer marks the MPDU failed. A read of a
ring that is no longer valid is answered by one empty descriptor, which the
builder counts for every descriptor of that read, and it asks for no buffer of
them and reports their MPDUs failed. The blocks of a failed MPDU, and of an
MPDU that the framer passed while it was still being fetched, are handed to
the return walk.

The plan buffers see the category busy while the builder holds any MPDU of
it, fetched or being packed. A plan of another category therefore waits until
those MPDUs are packed. The discard of a stale plan does not wait for them. It
reports and returns its MPDUs at once, and only the freeing of the plan buffer
waits until the builder has handed back its fetched MPDUs, which are marked
passed. A discard that waited for them could hang, because they may wait for
blocks that only the discard returns.

Before a buffer request goes to the DMA, the fetch stage looks up whether its
MPDU is marked passed. The request of a passed MPDU is dropped instead of
sent, unless it is already offered, and the packer writes zeros of the
buffer's length in place of its data and reports the MPDU failed. Its blocks
are handed back as for any passed MPDU. Only the buffer reads already sent are
waited for, so a PPDU that passes many MPDUs on a slow host does not hold the
category busy for their reads before the plan can be made again.

Framing
-------

The framer sends responses first, then RTS or BlockAckReq from channel access,
then the started plan. TXSTART of a VHT plan is offered at once and the PSDU is
prefetched behind it. The plan buffers pass a start to the framer in the cycle
channel access gives it, so an idle framer registers the request of a VHT plan
in the edge in which channel access found the medium idle, and the request
never rises after the block has seen CCA busy. A non-HT plan holds one MPDU and
has no delimiter to send in its place, so its TXSTART is offered only after the
framer has taken that MPDU's record and the plan buffers have checked its
staging state and key slot. When the MPDU is not staged whole or fails the
check, the framer offers no TXSTART, reports the MPDU as usual and ends the
plan at once with a transmit end flagged ``withdrawn``, which channel access
takes as an exchange that sent nothing. The request of a non-HT plan that opens
a TXOP rises a few cycles after the win, so the framer notes CCA, the NAV and
receptions from the cycle it takes the plan. When any was busy up to the cycle
it takes the MPDU record, it raises no TXSTART and reports no MPDU, ends the
plan with a withdrawn transmit end, and pulses ``frm_pln_requeue_valid``. The
plan buffers then clear the plan's started flag, so the plan is offered again
with its MPDU staged as it was and contends again. The request of a plan whose
session is held on ``reg_agg_sess_hold`` is masked in the cycle it would rise,
and a request already shown to the PHY goes on. The framer then takes no record,
reports no MPDU, ends the plan with a withdrawn transmit end and pulses
``frm_pln_requeue_valid`` with ``frm_pln_requeue_stale``, so the plan buffers
discard the plan. A non-HT plan whose session is held when its record is taken
ends the same way. The ``sifs_start`` flag of a
plan's TXVECTOR is the one channel access gives with the start, so a plan built
for a TXOP continuation and started after a new contention opens its own TXOP.
The framer queues PSDU words for the PHY in a RAM of 256 words in the large
build and 64 in the small one, more than one OFDM symbol at the build's peak
rate (195 and 49 words). Data reach the PHY only when the queue is full or holds
the whole PSDU. For a VHT plan the framer queues only the first 32 words until
30 µs after the PHY takes TXSTART, which leaves the builder that time to stage
the MPDUs that the rest of the queue reaches, and fills the queue before the
PHY can ask for the first symbol (at least 36 µs after the take). A TXOP
continuation (``sifs_start``) is offered once its first MPDU is staged and
starts a SIFS after the block ack, so the first 32 words can reach MPDUs the
builder has not staged yet. During those 30 µs the plan buffers therefore hold
back such an MPDU of a continuation until it is staged, and the framer waits
for it. An MPDU still not staged when the 30 µs end goes out as zero-length
delimiters, as in any other plan. It refills
the queue at about 0.6 words a cycle with 40-octet MPDUs and close to one with
1,500 octets, while the peak rate takes at most 195 words in a 1,152-cycle
symbol. A PHY that pulls each symbol in one burst, one symbol before it goes on
air, therefore finds a word ready in every cycle from the first beat to the
last. The last word of a PSDU is flagged with ``mac_phy_tx_last`` and its octets
past the PSDU length are zero.

Each staged MPDU goes out as a VHT delimiter (EOF in B0, the 14-bit length in
B2 to B15, CRC-8 and signature 0x4E), the MPDU with its Duration and Retry
bit filled in, the FCS and 0 to 3 zero octets. The delimiter's EOF bit is set
only when the plan holds one MPDU. Because every subframe starts on a 4-octet
boundary, staging words reach the PHY shifted by 0 or 4 octets only. An MPDU
that is not yet staged, or whose fetch failed, is replaced by one
zero-length delimiter for each 4 octets of its subframe, so the declared
length holds. After the last MPDU, EOF delimiters fill the PSDU and its last
0 to 3 octets are zero. A non-HT PSDU is one MPDU without a delimiter, and it
is sent only whole.

An uncorrectable staging word inverts the FCS of its MPDU. Each MPDU is
reported on ``agg_tba_event_valid`` with its SN when the framer reaches it:
``TBA_EV_SENT`` when sent, ``TBA_EV_LATE`` when late, ``TBA_EV_LATE`` with
status ``TXS_FETCH_ERROR`` when a read of it failed, and ``TBA_EV_ERROR`` with
status ``TXS_KEY_REPLACED`` when its key was replaced. Staging blocks of a sent MPDU are returned as their last word is
used.

Control frames are built from ``ctrl_frame_t``. BlockAckReq and block ack
carry a control field of 0x0004 with the TID in bits 15 to 12, and the
starting sequence control is the SSN shifted left by 4.

Channel access names the receiver of every RTS and BlockAckReq by its
station index in ``station``. The aggregator holds the frame until it has read
that station's address through the station table port, which takes the lookup
in any cycle in which the planner does not read the table, and puts the
address in the RA. A frame withdrawn while the medium is busy is looked up
again when it is offered next, and an unwritten station gives a zero RA.

=========  ======  =====================================================
frame      octets  fields after Frame Control and Duration
=========  ======  =====================================================
ACK        14      RA
CTS        14      RA
RTS        20      RA, TA
BAR        24      RA, TA, BAR control, starting sequence control
BA         32      RA, TA, BA control, starting sequence control, bitmap
=========  ======  =====================================================

Ports
-----

The unit's ports follow the connection tables of the design guide. The ones
the design guide does not list are given here.

===============================  =====  =================  ===============================================
port                             dir    type               meaning
===============================  =====  =================  ===============================================
``tba_agg_retry``                in     ``tba_retry_t``    a failed MPDU, or the last beat, with the setup count
``tba_agg_room``                 in     ``tba_room_t``     first new SN and room, valid with the last beat
``agg_tba_new``                  out    ``tba_new_t``      queue, SN, record and setup count of a new MPDU
``tba_agg_merge``                in     ``queue_t``        the queue of ``tba_agg_merge_valid``
``tba_agg_merge_failed``         in     1                  the merge failed or dropped an MPDU
``tba_agg_merge_answer``         in     1                  the merge is of a response or its timeout
``ca_agg_tsf_us``                in     16 bits            TSF bits 15:0, for plan lifetimes
``tba_agg_event_ready``          in     1                  room for planner and discard reports
``tba_agg_event_idle``           in     1                  every report merged and every completion taken
``agg_ca_plan_hold``             out    ``AC_NUM``         a plan of the category is on its way
``agg_stg_alloc_ac``             out    ``ac_e``           category of the block asked for
``agg_stg_wr_addr``              out    ``stg_tx_addr_t``  builder write address
``agg_stg_wr_data``              out    64 bits            builder write data
``agg_stg_rd_addr``              out    ``stg_tx_addr_t``  framer read address
``stg_agg_rd_data``              in     ``stg_rd_t``       read data and the uncorrectable flag
``agg_stg_free_block``           out    block number       block returned
``agg_stg_free_ac``              out    ``ac_e``           its category
``agg_rsp_ctrl_ready``           out    1                  response taken
``agg_ca_ctrl_ready``            out    1                  RTS or BlockAckReq taken
``reg_agg_tbl_rd_valid``         in     1                  station read request
``reg_agg_tbl_rd_index``         in     ``TBL_INDEX_W``    station index
``agg_reg_tbl_rd_ready``         out    1                  station read taken
``agg_reg_tbl_rd_valid``         out    1                  station read answer, one cycle after it is taken
``agg_reg_tbl_rd_data``          out    ``TBL_DATA_W``     ``sta_entry_t`` in the low bits, the rest zero
===============================  =====  =================  ===============================================

The parameter ``SMALL_BUILD`` (default 0) selects the small build's station
table.

Verification
------------

The framer test (``tx_framer``) feeds plans, control frames and staging
contents from a testbench model and checks every PSDU octet against frames
built in Python with scapy and zlib. It covers every tail length, blocks
chained over several staging blocks, EOF padding with a partial last word,
late and failed MPDUs, a forced bad FCS, non-HT MPDUs, each control frame, a
response ahead of a waiting start, and 100 random A-MPDUs, with the PHY
pulling in bursts. Non-HT plans whose MPDU is late, failed its read or lost
its key must end with a withdrawn transmit end, their scoreboard report and no
TXSTART, and the framer must send the next plan as usual. A non-HT plan that
sees the medium busy for two cycles before its record arrives, or in the cycle
it is taken, must end with a withdrawn transmit end and a requeue pulse, no
scoreboard report, no block return and no TXSTART. Its MPDU is sent in the
next group.

The whole-unit test (``tx_agg``) uses simple models of the scoreboard, host
DMA, staging and the air-time unit. Its checker plans each case again in
Python from the limits and compares the A-MPDU length, every delimiter, header
and A-MSDU subframe, the Duration and the scoreboard records. The first case
is the first worked example of the reference slides, which must come to
76,160 octets. The other cases trim at the PPDU limit, the TXOP limit with
and without RTS, the A-MPDU exponent, the maximum MPDU length, ``max_mpdus``
and the window. A further case asks with the window full and merges a block
ack that opens it while the plan is being planned, and expects the plan built
with the new room. Further cases send descriptor chains with odd lengths, MPDUs
without A-MSDU, the same two kinds with nonzero host octets behind every buffer
(the bench's DMA model hands them over in the last word, as the AXI beat
carries them), a first MPDU alone past the TXOP, a first MSDU dropped as
too long, retries ahead of new MPDUs,
a late fetch, a buffer read error, a descriptor read error on the first
descriptor of a chained MSDU, a failed first descriptor of a plan that is
dropped while planning goes on, a chain split inside the first MSDU of a plan,
a plan rebuilt after a merge while it was written and one
rebuilt after it was offered (held from the merge until it is offered again),
a session plan whose entry write is held while it is offered and while its
start is taken, as a TXOP start and as a SIFS start (no request may rise, the
start must come back withdrawn with no report, and the plan must be made
again),
an eviction case in which a 20-block pool holds the plan's first MPDU while
the builder waits for a block of the second and a merge fails an older MPDU,
with the scoreboard's queue short of room one cycle in four, a reset in mid-PPDU followed by
a full case, two categories planned together, and category ring frames in VHT and
non-HT. Further ring frames check the SN counters of two stations, two TIDs
and the shared counter, a ring retry whose descriptor refetch fails, an SN spent by a ring frame dropped as too long (alone, and followed in
the same plan by a frame of the same flow), and
a station whose counters restart when its entry turns valid again. Directed
cases checked in the bench post chains of 9 and 17 descriptors among single
MSDUs on a session ring and on a category ring, plan each queue until its last
slot has a record, and compare the records and drop reports with the
descriptor limit. Two more directed cases plan one session MPDU for a station
at a non-HT rate and one for a station at a VHT rate. The first plan must
solicit an ACK and the second a block ack, each with the Duration of that
response, and after either PPDU the category must wait until the answer is
merged. The
bench holds the scoreboard busy for 3,000 cycles after every ring drop, as a
full completion ring does, and fails a ring record that arrives in that time.
The checker compares the station of every ring record with the case's
descriptors. Station
reads are compared with a Python model of the table in both builds (a second,
idle instance is built small): reads back to back, a read meeting a write to
the same entry, indices outside the build, and reads after the mid-PPDU
reset, which forgets every earlier write. The last three cases key the crypto unit that the bench
instantiates: A-MSDUs under CCMP-128, single MPDUs under GCMP-256 of which two
go out late, and retries that keep their PN, are dropped by the planner
because they were sent under a replaced key, or take a fresh PN. The checker opens every protected
MPDU with the reference model and Python ``cryptography`` and compares its PN,
and the PNs recorded with the scoreboard, with the PNs it expects in plan order.
Three more cases write the key slot under a waiting ring frame, under a
waiting ring retry that was sent before, and under a session PPDU on air. For
the ring cases the bench waits until the plan is withdrawn and offered again,
and the checker expects the frame returned unsent and uncharged, then sent
whole under the new key, and the retry sent empty and dropped with
``TXS_KEY_REPLACED``. Two session cases then write the slot with ``valid``
clear and with a new key before the plan. With the slot cleared, a retry sent
with its PN must be dropped with ``TXS_KEY_REPLACED`` before it is sized,
while a retry whose PN was taken but never sent and one sent in plaintext go
out plain at their plain length. With the new key, a never-sent retry and one
sent in plaintext, both planned plain before, go out protected with fresh PNs
and are never dropped. A last case leads a session with two retries sent under
an older key. The bench offers retry beats back to back, so the second arrives
while the first drop waits, ends the first plan, and the plan made again drops
it. The bench forgets a session retry once it is reported dropped as key
replaced, as the scoreboard does.
The builder must stage at least 1.35 octets per busy cycle with
1,500-octet MSDUs, and it reaches about 5.2 against a host that answers in 24
cycles.

The bound checkers ``clm_tx_framer_chk`` and
``clm_tx_agg_chk`` check the handshakes, that data never run dry inside a
PPDU, that each PSDU ends exactly at its declared length, that a control frame
is offered only with its address, that a plan marked for rebuild is held and
never offered or started, and that only the framer reports while the
scoreboard's queue is short of room.
