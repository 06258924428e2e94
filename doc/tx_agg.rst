Transmit aggregator
===================

``clm_tx_agg`` turns host descriptors into A-MPDUs of A-MSDUs and sends them,
together with control frames, on the PHY transmit port. It is built from five
modules: the planner (``clm_tx_plan`` with its tables in ``clm_tx_plan_tables``,
its limit checks in ``clm_tx_plan_fit``, its scoreboard records and ring SN
counters in ``clm_tx_plan_record`` and ``clm_tx_plan_sn``, and its air-time
sequencer ``clm_tx_plan_time``), the plan buffers (``clm_tx_plan_store``), the
MPDU builder (``clm_tx_build``) and the framer (``clm_tx_framer``, made of a
sequencer, ``clm_tx_framer_seq``, and an assembler, ``clm_tx_framer_asm``).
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
two SIFS, and the PPDU limit of 5,484 µs. A budget of zero means that the
category has no TXOP limit, and the PPDU limit alone applies.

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

A descriptor answered with a read error ends the plan. The planner also drops
the descriptors that follow it in the same burst, so the continuation of an
MSDU whose first descriptor failed never goes out as an MSDU of its own. The
plan keeps the MPDUs completed before the error.

Descriptors read past the trim point are not lost. The planner keeps, per
queue, the index of the first unplanned descriptor and the number already
read, and reads those again (``refetch``) before asking for new ones. A
category ring gives one MPDU per plan, and its station is the one named in
the MPDU's first descriptor.

A category ring plan also asks the scoreboard for its failed frames first.
When the scoreboard returns one, the plan holds that frame alone, with its SN
and record. The planner then reads the frame's first descriptor again
(``refetch`` at the record's index, one descriptor) to learn the station, and
takes no new descriptor, so the ring's saved position is left as it was.

A category ring frame takes its SN from a counter of its own flow. QoS data
counts per station and TID, and every other frame (data and management)
counts on one shared counter. The counters of a station restart at 0 when its
entry is written valid after being invalid or never written since reset, and
a write that leaves a valid entry valid (a new rate, for example) keeps them.
A ring frame dropped as too long spends its SN like a sent one.

The finished plan holds the TXVECTOR, whose PSDU length includes the VHT EOF
padding reported by the air-time unit, the Duration, the station and TID, and
one record per MPDU. Each new MPDU is reported on ``agg_tba_new_valid`` with
its SN and record, two cycles after the planner commits it, because the record
is registered again after the SN counter RAM. ``agg_ca_plan_valid`` rises once
the plan's first MPDU is staged, or has failed.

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

A plan is rebuilt when ``tba_agg_merge_valid`` names its session while the
plan waits to start and before it has been offered on ``agg_ca_plan_valid``,
so that the MPDUs an ACK or block ack has just failed go out in the next
aggregate. A plan already offered to channel access is sent as it is. A merge
also marks the plan being planned when its retries have already been read.
Such a plan is no longer offered on ``agg_ca_plan_valid`` and is never
started. It is discarded in three steps:

#. Each new MPDU of the plan is reported to the scoreboard as
   ``TBA_EV_LATE``, which turns it into a failed MPDU with its SN, its
   record and one more retry.
#. The staging blocks of every staged MPDU are returned, and an MPDU the
   builder is still fetching is returned when it is done.
#. The plan buffer is freed.

The plan is then built again. The scoreboard returns the failed MPDUs in SN
order, so the newly failed ones lead, the discarded MPDUs follow with their
SNs, and new MSDUs are taken after them while the limits allow. The aggregator
asks for the plan again itself, with the request that built it and ahead of
any request from channel access. A request from channel access for the same
category waits until that plan has been sent.

A merge that meets a plan being planned which then comes out empty (a full
window, for example) does not report the plan empty to channel access. The
aggregator plans the session again with the same request, so the room the
merge opened is used at once. Only an empty plan that no merge met is reported
on ``agg_ca_plan_empty_valid``.

A plan that has started is not rebuilt. Inside a TXOP, channel access starts
the next plan of the category as soon as the block ack is received, before the
merge reaches the aggregator, so the MPDUs that block ack failed are sent in
the PPDU after it.

Building
--------

The builder takes the planned MPDUs of every category in plan order, the
highest category first, as soon as they are planned. For each MPDU it reads
the descriptors again, asks for every buffer at once and writes the MPDU into
256-octet staging blocks, which it takes one at a time and chains in its link
table. The MAC header is built from the first descriptor and the plan, as the
interface specification gives it in its section on transmitted MPDUs, with a
zero Duration that the framer fills in.

A read error on any descriptor or buffer marks the MPDU failed. The blocks of a
failed MPDU, and of an MPDU that the framer passed while it was still being
fetched, are returned by walking the link table.

Framing
-------

The framer sends responses first, then RTS or BlockAckReq from channel access,
then the started plan. TXSTART is offered at once and the PSDU is prefetched
behind it. The ``sifs_start`` flag of a plan's TXVECTOR is the one channel
access gives with the start, so a plan built for a TXOP continuation and
started after a new contention opens its own TXOP. Data reach the PHY only
when 32 words are queued or the whole PSDU is, and from then on a word is
ready in every cycle that the PHY asks for one, provided the PHY takes on
average no more than the framer makes (about 0.6 words a cycle for 40-octet
MPDUs, close to one for 1,500 octets). The last word of a PSDU is flagged with
``mac_phy_tx_last`` and its octets past the PSDU length are zero.

Each staged MPDU goes out as a VHT delimiter (EOF in B0, the 14-bit length in
B2 to B15, CRC-8 and signature 0x4E), the MPDU with its Duration and Retry
bit filled in, the FCS and 0 to 3 zero octets. The delimiter's EOF bit is set
only when the plan holds one MPDU. Because every subframe starts on a 4-octet
boundary, staging words reach the PHY shifted by 0 or 4 octets only. An MPDU
that is not yet staged, or whose fetch failed, is replaced by one
zero-length delimiter for each 4 octets of its subframe, so the declared
length holds. After the last MPDU, EOF delimiters fill the PSDU and its last
0 to 3 octets are zero. A non-HT PSDU is one MPDU without a delimiter.

An uncorrectable staging word inverts the FCS of its MPDU. Each MPDU is
reported on ``agg_tba_event_valid`` as ``TBA_EV_SENT``, ``TBA_EV_LATE`` or
``TBA_EV_ERROR`` (status ``TXS_FETCH_ERROR``) with its SN, when the framer
reaches it. Staging blocks of a sent MPDU are returned as their last word is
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
``tba_agg_retry``                in     ``tba_retry_t``    a failed MPDU, or the last beat
``tba_agg_room``                 in     ``tba_room_t``     first new SN and room, valid with the last beat
``agg_tba_new``                  out    ``tba_new_t``      queue, SN and record of a new MPDU
``tba_agg_merge``                in     ``queue_t``        the queue of ``tba_agg_merge_valid``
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
pulling in bursts.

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
without A-MSDU, a first MPDU alone past the TXOP, a first MSDU dropped as
too long, retries ahead of new MPDUs,
a late fetch, a buffer read error, a descriptor read error on the first
descriptor of a chained MSDU, a plan rebuilt after a merge while it was written, a reset in mid-PPDU followed by
a full case, two categories planned together, and category ring frames in VHT and
non-HT. Further ring frames check the SN counters of two stations, two TIDs
and the shared counter, an SN spent by a ring frame dropped as too long (alone, and followed in
the same plan by a frame of the same flow), and
a station whose counters restart when its entry turns valid again. Station
reads are compared with a Python model of the table in both builds (a second,
idle instance is built small): reads back to back, a read meeting a write to
the same entry, indices outside the build, and reads after the mid-PPDU
reset, which forgets every earlier write. The builder must stage at least 1.35 octets per busy cycle with
1,500-octet MSDUs, and it reaches about 5.2 against a host that answers in 24
cycles.

The bound checkers ``clm_tx_framer_chk`` and
``clm_tx_agg_chk`` check the handshakes, that data never run dry inside a
PPDU, that each PSDU ends exactly at its declared length, that a control frame
is offered only with its address and that a plan marked for rebuild is never
offered or started.
