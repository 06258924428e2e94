Crestone-LMAC interface specification
=====================================

Crestone-LMAC is the lower MAC of an 802.11ac radio. It connects to a baseband
PHY on one side and to host memory and a register bus on the other, and runs on
one 320 MHz clock (``clk``) with one active-low asynchronous reset
(``rst_n``). Every port is synchronous to ``clk``. Air times are counted in
clock cycles: a microsecond is 320 cycles, a long-GI symbol 1,280, a short-GI
symbol 1,152, a slot 2,880 and SIFS 5,120.

This document specifies what you see at the ports and registers. It is the
reference for the testbench and the reference model. Where the design and this
document disagree, this document decides.

Builds
------

One top module, ``clm_lmac``, is built in two configurations selected by the
parameter ``SMALL_BUILD``.

==============================  ===================  =================
item                            large (``0``)        small (``1``)
==============================  ===================  =================
spatial streams                 4                    2
channel widths                  20, 40, 80, 160,     20, 40, 80 MHz
                                80+80 MHz
stations                        128                  8
block-ack sessions, each way    256                  16
transmit staging                64 KB                16 KB
receive staging                 128 KB               32 KB
peak PHY rate                   3,466.7 Mb/s         866.7 Mb/s
==============================  ===================  =================

A table command outside the build (for example a station index of 8 in the
small build) is refused with ERROR. A station rate outside the build (for
example a 160 MHz rate in the small build), or a VHT rate that the standard
does not define (for example 20 MHz VHT-MCS 9 with one stream), must not be
written.

Ports
-----

==============================  =====  =================  ===========================================
port                            dir    type               meaning
==============================  =====  =================  ===========================================
``clk``                         in     1                  320 MHz clock
``rst_n``                       in     1                  asynchronous reset, active low
``mac_phy_txstart_valid``       out    1                  transmit start request
``mac_phy_txvector``            out    ``txvector_t``     TXVECTOR, held with the request
``phy_mac_txstart_ready``       in     1                  the PHY takes the request
``mac_phy_tx_valid``            out    1                  transmit data beat valid
``mac_phy_tx_data``             out    64                 octets of the PSDU, first octet in bits 7:0
``mac_phy_tx_last``             out    1                  last beat of the PSDU
``phy_mac_tx_ready``            in     1                  the PHY takes the beat
``phy_mac_txend``               in     1                  one-cycle pulse, the PPDU has left the air
``phy_mac_rxstart``             in     1                  one-cycle pulse, a PPDU header was decoded
``phy_mac_rxvector``            in     ``rxvector_t``     RXVECTOR, valid with ``phy_mac_rxstart``
``phy_mac_rx_valid``            in     1                  receive data beat valid
``phy_mac_rx_data``             in     64                 octets of the PSDU, first octet in bits 7:0
``mac_phy_rx_ready``            out    1                  high outside reset
``phy_mac_rxend``               in     1                  one-cycle pulse, end of the reception
``phy_mac_rxend_error``         in     ``rxend_error_e``  reason, valid with ``phy_mac_rxend``
``phy_mac_cca_busy``            in     1                  primary channel busy
``mac_mem_*``, ``mem_mac_*``    \      AXI4               host memory manager, see `Host memory`_
``host_reg_*``, ``reg_host_*``  \      AXI4-Lite          registers, see `Registers`_
``mac_host_irq``                out    1                  interrupt, level, active high
==============================  =====  =================  ===========================================

The packed types are defined in ``clm_pkg``. A 48-bit MAC address field holds
its first octet on air in bits 7:0.

PHY transmit
------------

TXVECTOR
^^^^^^^^

===============  =====  ======================================================================
field            bits   meaning
===============  =====  ======================================================================
``rate``         65:52  ``phy_rate_t``: format, MCS or non-HT rate, streams, width, GI, coding
``apep_length``  51:32  A-MPDU length before EOF padding, VHT only
``psdu_length``  31:9   PSDU octets, EOF padding included
``sifs_start``   8      start the PPDU SIFS after the last receive end
``tx_power``     7:0    transmit power index, passed through from the station table
===============  =====  ======================================================================

============  =====  =============================================================================
``rate``      bits   meaning
============  =====  =============================================================================
``format``    13:12  0 non-HT, 2 VHT
``mcs``       11:8   VHT-MCS 0 to 9, or the non-HT rate 0 to 7 (6, 9, 12, 18, 24, 36, 48, 54 Mb/s)
``nss_m1``    7:5    spatial streams less one
``bw``        4:2    0 20 MHz, 1 40 MHz, 2 80 MHz, 3 160 MHz, 4 80+80 MHz
``sgi``       1      short guard interval
``ldpc``      0      LDPC coding, else BCC
============  =====  =============================================================================

For a non-HT PPDU only ``format`` and ``mcs`` are used. Non-HT PPDUs are sent
at 20 MHz.

Start handshake
^^^^^^^^^^^^^^^

The block raises ``mac_phy_txstart_valid`` with the TXVECTOR and holds both
until ``phy_mac_txstart_ready``. With ``sifs_start`` clear the PHY starts the
preamble in the cycle after it takes the request. With ``sifs_start`` set the
preamble starts exactly 5,120 cycles after the last ``phy_mac_rxend``. The PHY
needs such a request at least 4,480 cycles before the preamble, so the block
issues every response within 640 cycles of the receive end. A request with
``sifs_start`` set that arrives later is an error of the block.

A control frame (ACK, CTS, block ack, RTS or BlockAckReq) whose moment passes
before the PHY takes its request is withdrawn. The block lowers
``mac_phy_txstart_valid`` without a transfer, sends no octet of the frame and
counts the request in ``CNT_LATE_START``. The moment has passed:

* for a request with ``sifs_start`` set, when the PHY has not taken it 632
  cycles after the last ``phy_mac_rxend``, so no such request is taken later
  than 640 cycles after the receive end it answers;
* for a request with ``sifs_start`` clear, in any cycle in which
  ``phy_mac_cca_busy`` is high, the NAV is not zero or a reception is in
  progress.

A response is therefore sent SIFS after the frame it answers, or not at all.
When the peer starts a new PPDU inside that SIFS, the owed response is
withdrawn and the new PPDU is answered as usual, within 640 cycles of its own
receive end. A withdrawn RTS or BlockAckReq contends again with its contention
window and retry counts unchanged. A data PPDU is not withdrawn once its
request is raised. The request of a non-HT data PPDU is raised only after its
MPDU has passed the checks given under `PSDU contents`_.

The block never raises a request with ``sifs_start`` clear while
``phy_mac_cca_busy`` is high or its NAV is not zero, except that a transmit
start inside its own TXOP, SIFS after the response that ends the previous
exchange, is also flagged ``sifs_start``. The request is registered from the
medium state of the cycle before it rises. A request that rises in the very
cycle ``phy_mac_cca_busy`` rises was therefore made on an idle medium, and the
two PPDUs collide as two backoffs that end in one slot do.

The request of a VHT data PPDU that opens a TXOP is registered in the edge in
which channel access found the medium idle at the slot boundary it won. The
request of a non-HT data PPDU rises a few cycles later, once its MPDU has
passed its checks. It is raised only when ``phy_mac_cca_busy`` was low, the NAV
zero and no reception in progress in every cycle from the win to the cycle
before the request rises. When the medium was busy in any of those cycles, the
start is given back. No request reaches the PHY, the plan and its MPDU stay as
they were, and the category contends again with its backoff, contention window
and retry counts unchanged. It therefore starts AIFS after the medium is idle
again, because its backoff has run out. The MPDU is charged no attempt, the ring's deficit
is not charged, ``CNT_TXOP_WON`` does not count the TXOP and ``CNT_LATE_START``
does not count the request.

After an exchange that gets no response, AIFS is counted from the end of the
response timeout.

A PPDU that starts a TXOP begins no earlier than AIFS of its access category
(SIFS plus AIFSN slots, from the category's EDCA register) after the medium
last became idle, or EIFS after an erroneous reception, and then on a slot
boundary. The gap from idle to the preamble start is therefore that time plus
a whole number of 2,880-cycle slots, and the preamble may start up to 32
cycles after the boundary. The medium is idle while ``phy_mac_cca_busy`` is
low, the NAV is zero and the block neither transmits nor receives. The block
counts as transmitting from the cycle it raises ``mac_phy_txstart_valid`` to
``phy_mac_txend``, for responses as for its own frames, so AIFS restarts
after every PPDU the block sends and the backoff holds meanwhile.

A TXOP continues only after the ACK or block ack that answers the block's own
frame, and only once that reception has ended. When that block ack fails an MPDU
of the session of the next plan, the continuation carries the rebuilt plan,
failed MPDUs first, if the rebuilt plan is ready for a start SIFS after the
block ack. The block waits for it until 616 cycles after ``phy_mac_rxend`` of
the block ack, so that the request is raised well before the 640-cycle bound.
Otherwise the TXOP ends and the rebuilt plan contends again. A
frame that solicits no response ends its TXOP. When the block owes a response at that point, the
response is sent and the TXOP ends without a continuation. A continuation is
sent without an RTS, whatever its PSDU length and its station.

The backoff of each category is drawn from a random source that is stepped
every cycle. When the own address register changes, the new address is folded
into that source and every category draws a new backoff from its present
contention window. Two blocks with different addresses that leave reset
together therefore draw from different sequences, and their first backoffs
are independent.

A category that wins the medium with both a BlockAckReq and a plan waiting
sends the BlockAckReq, unless its previous win sent one. The plan then goes
first and the BlockAckReq waits for the next win, so requests to peers that
have stopped answering take at most every other access of the category.

The rings of one category share it by deficit round robin. A ring that gains
work joins the tail of its category's list. The ring at the head adds
``DRR_QUANTUM`` microseconds to its deficit and sends PPDUs while the deficit
is above zero, and each data PPDU takes its PPDU time (preamble included) off
the deficit when its request is raised. RTS and BlockAckReq frames, and a
non-HT PPDU that is not started, are not charged. A ring whose deficit
is spent moves to the tail and keeps the remainder, which can be negative. A
ring leaves the list only when the planner finds nothing to send on it, and
it then starts again from a deficit of zero. Work that reaches a ring after
its plan was asked for keeps the ring in the list even when that plan comes
back empty. With equal quanta, rings that always have work therefore get the
same air time, within one quantum and one PPDU.

A ring at the head that sends an MPDU as zero-length delimiters, because its
data was late or its buffer read failed, gives up the rest of its turn. Its
next plan has already been asked for when this is known, so that plan is
still sent, and the ring then moves to the tail with a deficit of zero, or
with its own deficit when that is negative. The other rings of the category
therefore send while the failed MPDU waits for its retry.

Data
^^^^

After the request is taken the PHY pulls the PSDU in beats of 8 octets by
raising ``phy_mac_tx_ready``, usually in bursts of one OFDM symbol, and asks
for the octets of a symbol no earlier than one symbol time before that symbol
starts on air. The PSDU has ``ceil(psdu_length / 8)`` beats. The last one
carries ``mac_phy_tx_last`` and holds the remaining 1 to 8 octets from bit 0,
with the rest of the beat zero.
From the first beat of a PSDU to its last, ``mac_phy_tx_valid`` must be high in
every cycle in which ``phy_mac_tx_ready`` is high. A cycle that breaks this is
an underrun, and the PHY model fails the test.

``phy_mac_txend`` is pulsed when the last symbol of the PPDU has left the air,
which is the PPDU time after the preamble start. The block starts no other
PPDU before it.

PSDU contents
^^^^^^^^^^^^^

A non-HT PPDU carries one MPDU without a delimiter. A VHT PPDU carries an
A-MPDU, even for one MPDU. Each A-MPDU subframe is a 4-octet delimiter, the
MPDU and 0 to 3 octets of padding to a 4-octet boundary. The VHT delimiter has
EOF in bit 0, bit 1 reserved (zero), the MPDU length in bits 15:2, the CRC-8 of
bits 15:0 in bits 23:16 and the signature 0x4E in bits 31:24. The last
subframe of the A-MPDU is padded like the others. EOF padding follows the last
subframe up to ``psdu_length``: zero-length delimiters with EOF set, and then 0
to 3 octets of zeros. A VHT single MPDU has EOF set in its own delimiter.

An MPDU that is not whole in staging when its turn comes, or whose buffer read
failed, is replaced by zero-length delimiters with EOF clear for the whole
length of its subframe. The declared PSDU length therefore always holds.

A non-HT PPDU has no delimiters, so it is sent only whole. Its MPDU is checked
before the start request is raised, against its staging state, its buffer
reads and its key slot (see `Protected MPDUs`_). When the MPDU fails any of
these checks, the PPDU is not started, and the MPDU is handled as one sent as
zero-length delimiters. No request reaches the PHY and no octet of the PPDU is
sent. Channel access then ends the exchange without a transmission:

* a PPDU that would have opened a TXOP leaves the category with its backoff,
  contention window and retry counts unchanged, so the category contends
  again without a new backoff, and starts on the next slot boundary of the
  idle medium once its next plan is ready;
* a PPDU that would have continued a TXOP, or followed a CTS, ends the TXOP,
  and the category draws a new backoff from its unchanged contention window;
* ``CNT_TXOP_WON`` counts no TXOP for the PPDU, ``CNT_LATE_START`` does not
  count it, and the ring's deficit is not charged for it.

Control frames are sent as non-HT PPDUs. Their lengths are 14 octets (ACK,
CTS), 20 (RTS), 24 (BlockAckReq) and 32 (compressed block ack).

Transmitted MPDUs
^^^^^^^^^^^^^^^^^

The block builds the MAC header of every data and management MPDU it sends
from the MPDU's first descriptor, its station table entry and the
configuration registers. A frame from a session ring is sent to the session's
station, and its descriptors must carry the session's TID. A frame from a
category ring is sent to the station named in its first descriptor. The block acts as an access point when ``OWN_ADDR`` equals
``BSSID``, and as a client otherwise.

==================  =================================================================
field               value
==================  =================================================================
Frame Control       QoS data 0x88, data 0x08, management type 0 with the subtype of
                    the descriptor. Data frames set FromDS as an access point and
                    ToDS as a client. Retry is set on every transmission of an MPDU
                    that has been on air before. An MPDU charged an attempt before
                    it ever went on air (late data, a failed read, a missing CTS or
                    an unanswered exchange), and one whose plan was discarded, is
                    sent without Retry. Order is set on QoS data with HT Control
Duration            below
Address 1           the station's address, or the descriptor's DA for a
                    group-addressed or management frame
Address 2           ``OWN_ADDR``
Address 3           ``BSSID`` for an A-MSDU or a management frame, else the
                    descriptor's SA as an access point or its DA as a client
Sequence Control    the SN in bits 15:4, fragment number 0
QoS Control         TID in bits 3:0, ack policy Normal Ack (0) or No Ack (1, from
                    the descriptor's ``no_ack``) in bits 6:5, A-MSDU Present in bit
                    7, and a zero second octet
HT Control          4 zero octets, present only on QoS data whose descriptor sets
                    ``ht_control``
==================  =================================================================

A-MSDU subframe headers carry the descriptor's DA and SA and the MSDU length in
big-endian order. Every subframe except the last is padded with zero octets to
4 octets.

The Duration of a data or management MPDU is SIFS plus the air time of its
response, rounded up to a whole microsecond. The response is a 32-octet block
ack for a VHT PPDU of a session and a 14-octet ACK otherwise, both timed at the
highest rate of ``BASIC_RATES`` up to 24 Mb/s (6 Mb/s when none is set). Every
MPDU of one PPDU carries the same Duration. A frame from a category ring whose
first descriptor sets ``group`` or ``no_ack`` solicits no response and carries
a Duration of 0.

Every frame from a category ring, management frames included, is sent alone at
the rate of the station entry named in its first descriptor, with the
station's streams, width and guard interval.

Retries and lifetime
^^^^^^^^^^^^^^^^^^^^

Every MPDU counts the attempts charged to it. A session MPDU is held to the
long retry limit and a category ring frame to the short one (``RETRY``, where
0 is taken as 1 and a value above 15 as 15). One attempt is charged to an MPDU:

* when it is sent in a PPDU whose ACK or block ack does not report it, or that
  gets no response;
* when it is sent as zero-length delimiters, because its data was late or its
  buffer read failed, or when its non-HT PPDU is not started for these
  reasons;
* when an RTS for its plan gets no CTS, against the short limit (for a
  session every MPDU waiting in its window, for a category ring only the
  frame of that plan);
* when a PPDU or a BlockAckReq of its session gets no response while the MPDU
  waits unacknowledged in the window, also when it was not in that PPDU.

One exchange charges an MPDU at most one attempt. A PPDU or BlockAckReq that
gets no response is charged when its response timeout ends, however long the
PPDU is. An MPDU that a PPDU carries as zero-length delimiters is charged for
them, and the answer to that PPDU, a block ack or none, charges it nothing
more. Its last attempt is then the late or failed read, so an MPDU whose reads
fail on every attempt completes with ``TXS_FETCH_ERROR``.

A category ring frame that solicits no response (``group`` or ``no_ack`` in
its first descriptor) completes with ``TXS_GROUP_SENT`` at the transmit end of
the PPDU that carried it whole. A frame that went as zero-length delimiters,
or whose non-HT PPDU was not started, is not completed by that PPDU. It is
charged one attempt against the short limit, as above, and is sent again
without Retry in a later PPDU. At the limit it completes with
``TXS_FETCH_ERROR`` or ``TXS_RETRY_LIMIT`` by the rule above, so the host is
never told that a frame went out that did not.

An MPDU whose attempts reach its limit is completed with ``TXS_RETRY_LIMIT``,
or with ``TXS_FETCH_ERROR`` when the last attempt was a failed read. Because
the last rule charges every waiting MPDU, a session whose peer stops answering
completes its whole window after at most limit exchanges, even while
BlockAckReqs hold back its data. ``CNT_RETRY`` counts the attempts of the first
three kinds only.

The lifetime of an MPDU starts when the block first reads its descriptors to
plan it, also when that read was made for an earlier plan of its queue. Its
length is taken when the MPDU is first planned, from ``lifetime_us`` of the
session entry for a session MPDU and from the register of its category
(RING_LIFETIME_BK to RING_LIFETIME_VO) for a category ring frame. A length of
0 means no lifetime, and one above 32,767 is taken as 32,767. Lifetimes are
timed on TSF bits 15:0, so a TSF write moves every running lifetime with it. An MPDU
whose lifetime has ended is completed with ``TXS_LIFETIME`` and is never sent
again, so no PPDU starts after the lifetime of one of its MPDUs has ended. A
plan that has not started is withdrawn in the microsecond in which the first
of its MPDUs reaches the end of its lifetime, and is planned again without the
expired ones, which are completed as the plan is made. An MPDU that waits for
a retry with no plan is found by a sweep that visits every waiting MPDU within
2,000 cycles in the small build and 17,000 cycles in the large one, while no
completion or retry is being read, so its completion can come that much after
its lifetime ends. An MPDU of a PPDU that has started is sent, and is dropped
after its response if that fails it. The later frames of a category ring go
on in ring order behind a frame dropped at its lifetime. An expired MPDU that
was read but not yet planned is completed when its queue is next planned,
however long the queue has waited, also past the 65.5 ms wrap of TSF bits
15:0. No bound is given for that completion.

When the window of a session moves past a dropped MPDU, a BlockAckReq with the
new SSN is due, so that the peer releases the MPDUs it holds behind the gap.
While it is due, no MPDU of the session is planned until a BlockAckReq of the
session goes unanswered. From then until the next block ack of the session,
the session is planned as usual, failed MPDUs first, also while the
BlockAckReq is queued to be sent again. The BlockAckReq is sent again
``BAR_TIMEOUT`` after the one that went unanswered, and every MPDU the session
sends in that time restarts the wait. A session whose peer stops answering
therefore goes on sending its ring at each of its turns in the category, and
each window reaches the retry limit in turn instead of waiting for a block ack
that never comes. Once the BlockAckReq is no longer
due, because its block ack came or a block ack withdrew it, the session
contends again for every MPDU it held back, including new MPDUs of its ring
that were read before the drop. When the window moves past
another drop after the BlockAckReq was queued, a second one with the newer SSN
follows the block ack that answers the first. An ACK of a single MPDU of the
session withdraws no BlockAckReq, because it carries no SSN. The ``retries`` field of a
completion counts the MPDU's transmissions less one, for an acknowledged and a
dropped MPDU alike, so attempts charged without a transmission are not in it.
The completion of a category ring frame carries the SN the frame was given
when it was first planned, also when it never went on air.

Protected MPDUs
^^^^^^^^^^^^^^^

A data or QoS data MPDU is protected when its key slot is valid at the time
its plan is made. A frame to a station uses the station's pairwise slot,
2 x station + ``tx_key_id`` of the station entry. A group-addressed frame from
a category ring uses the group slot 2 x stations + ``key_id`` of its first
descriptor. The key ID of the security header is ``tx_key_id`` or ``key_id``
accordingly. Management frames are sent unprotected. The protection rules
(security header, AAD and nonce) are those of `Protection rules`_. A
protected MPDU is 16 octets longer with CCMP-128 and 24 octets longer with
GCMP-256, and the TXVECTOR lengths and the delimiters include these octets.

The PN of an MPDU is taken from its slot when the MPDU is first built and is
kept with the slot and its generation. Every later transmission of the MPDU
carries the same PN, so its ciphertext and MIC are the same each time. PNs are
taken in plan order, also for an MPDU that goes out as zero-length delimiters
before it is built. Failed MPDUs lead every plan of a session in SN order, so
PNs rise with SN within a session, also after a key write.

A write of the slot (``TBL_KEY_CTRL``) steps its generation, whether it clears
``valid``, loads a new key or changes the cipher. After a write, one rule
decides what becomes of each MPDU of that slot:

* An MPDU that has been on air with its PN is sent again only while its slot
  is valid with the generation under which it took that PN. After any write
  of the slot it is never sent again, neither in plaintext nor under the new
  key, and it is completed with ``TXS_KEY_REPLACED`` when its retry comes up,
  unless its lifetime or retry limit has completed it before.
* Any other MPDU, one never on air or one sent only in plaintext, takes the
  slot state of the next plan that carries it. That plan sizes it for the
  slot as it finds it, and the MPDU is protected with a fresh PN when the slot
  is valid and sent plain when it is not. Such an MPDU is never completed with
  ``TXS_KEY_REPLACED``.

A session retry is checked against this rule when its plan is made, before it
is sized. One that has been on air with a PN that its slot no longer holds is
completed without being planned, so it takes no place in any PPDU. A category
ring retry learns its slot only from its first descriptor, which the plan reads
again after the retry is taken, so it is sized under the slot state of its plan
before the PPDU length is taken. One that has been on air with its PN is then
sent as zero-length delimiters (a non-HT PPDU is not started) and completed
with ``TXS_KEY_REPLACED``.

A write also meets plans made before it. Every plan of the slot that has not
started, of a session or of a category ring, is planned again, plain plans of
data included, so no MPDU staged under the old slot state is sent, and the
discarded plan charges its MPDUs nothing. A PPDU that has started when its
slot is written is not planned again. Each of its staged data MPDUs, plain
ones included, is checked against the slot's valid bit and generation when
the framer reaches it, and an MPDU of it that is built after the write is
checked in the same way. One that fails the check is sent as zero-length
delimiters. Under the rule above, it is completed with ``TXS_KEY_REPLACED`` if
it has been on air with its PN. Otherwise it is left for retry, counts a retry
as a late MPDU does and is built under the slot state of its next plan. Every
later MPDU of that PPDU is not built in it either, so no MPDU of the session
takes a PN under the new key before every never-sent MPDU with a lower SN has
taken its own. A PN take that meets a slot write is discarded, and that PN
value is never sent.

The framer reaches the MPDU of a non-HT PPDU before the start request of that
PPDU is raised. An MPDU that fails the check there is not sent at all, and its
PPDU is not started, as `PSDU contents`_ describes. A category ring frame
staged under one key is therefore never sent after a write of its slot that
came before its start request. The request is raised at the earliest in the
cycle after the check, and a slot write in that cycle or later finds the PPDU
started, so the frame goes out as it was built.

PHY receive
-----------

``phy_mac_rxstart`` is pulsed once per PPDU with the RXVECTOR. The RXVECTOR
holds ``rate`` (as in the TXVECTOR, bits 44:31), ``psdu_length`` (bits 30:8)
and ``rssi`` (bits 7:0, signed dBm). The PHY then delivers the PSDU in beats of
8 octets on ``phy_mac_rx_valid`` and ``phy_mac_rx_data``, at most one beat per
cycle, with the last beat carrying 1 to 8 octets from bit 0. The PHY never
waits for ``mac_phy_rx_ready``, which the block raises when the staging sweep
after reset ends (`Reset`_) and then holds high.

``phy_mac_rxend`` is pulsed once per PPDU, no earlier than the cycle after the
last beat. A reception that fails in mid-PSDU ends early with
``phy_mac_rxend`` and a nonzero ``phy_mac_rxend_error``.

=======================  =====  ==============================================
``phy_mac_rxend_error``  code   meaning
=======================  =====  ==============================================
``RXEND_OK``             0      the whole PSDU was delivered
``RXEND_FORMAT_ERR``     1      format violation
``RXEND_CARRIER_LOST``   2      carrier lost in mid-PSDU
``RXEND_UNSUPPORTED``    3      unsupported rate
``RXEND_DECODE_ERR``     4      decoding error
=======================  =====  ==============================================

Any code but ``RXEND_OK`` makes the reception erroneous. The MPDU in progress
is dropped and counted, and channel access uses EIFS in place of AIFS before
its next backoff.

``phy_mac_cca_busy`` is the PHY's primary-channel busy indication. The block
treats the medium as busy while it is high, while a reception is in progress,
while the block transmits, and while its NAV is not zero.

Receive processing
^^^^^^^^^^^^^^^^^^

A delimiter is good when its CRC-8 and signature match and its length fits
both the peer's maximum MPDU and the rest of the PSDU. After a bad delimiter
the block examines every later 4-octet boundary and accepts a candidate only
when the header behind it has protocol version 0, an aggregatable type and an
RA that this block accepts. A signature octet inside a payload therefore never
hides the next intact delimiter.

The peer's maximum MPDU is known once a good MPDU of the PPDU has named its
station. Until then a delimiter is checked against 11,454 octets and the
station is looked up at the MPDU's FCS. An MPDU of a VHT PPDU that is longer
than its station's maximum is dropped at its FCS, is not acknowledged and is
counted as a bad delimiter. Its staging space and host buffer are returned,
and the scan goes on at the next delimiter, whose position its good FCS has
confirmed.

An MPDU is accepted when its FCS is good and its RA is the own address, or a
group address while group reception is enabled. A group-addressed data frame
is accepted only when its BSSID equals the ``BSSID`` register. The BSSID is
Address 3 with To DS and From DS clear, Address 2 with From DS set and
Address 1 with To DS set. A data frame with both bits set carries no BSSID and
is dropped, and no wildcard BSSID is accepted in data. Group-addressed
management frames are accepted from any BSS. Frames with another RA are dropped after their Duration
has updated the NAV.

A good MPDU outside a receive session, from a station in the station table,
is a duplicate when its Retry bit is set and its sequence and fragment numbers
equal the last ones kept for that station and kind. There is one record per
station for each QoS TID, one for data without QoS and one for management
frames. A duplicate is acknowledged as usual, is not stored and is counted.

Space in receive staging and one host receive buffer are reserved at each
delimiter. Without either the MPDU is dropped, not acknowledged and counted.
Such an MPDU is not kept, so it changes neither the duplicate record nor any
receive session. Its retry is taken as a new MPDU, and a retry of a kept MPDU
that finds no space is counted only in CNT_NO_BUFFER.

The staging space reserved for an MPDU is one 8-octet header word and
``ceil(length / 8)`` words for the length in its delimiter (the PSDU length
for a non-HT PPDU). Receive staging holds 4,096 words in the small build and
16,384 in the large build, and at most 64 MPDUs from their delimiter until the
drain has read their header. A delimiter finds room when both limits allow it
after every earlier reservation, including one made in the cycle before, so
staging fills to its last word. Words are freed as the drain reads them.

Responses
---------

At each receive end the block decides one response:

========================================================================  =======================
received                                                                  response
========================================================================  =======================
single MPDU (non-HT, or VHT with EOF set) to the own address, normal ack  ACK
RTS to the own address, NAV zero                                          CTS, whatever CCA shows
RTS to the own address, NAV not zero                                      none
A-MPDU with one good MPDU soliciting a block ack                          compressed block ack
BlockAckReq to the own address                                            compressed block ack
anything else                                                             none
========================================================================  =======================

The response depends only on the MPDUs whose FCS was good, so a reception
that ends with a nonzero ``phy_mac_rxend_error`` is answered for the MPDUs it
delivered whole before the error. A CTS is not sent when the NAV is set by the
time it would be handed to the transmitter.

A single QoS data MPDU of a receive session gets its ACK only when the reorder
engine stores it or finds it a duplicate inside the window (see Receive
reordering). An old or refused SN gets no ACK, so its originator sends it
again or, once the window has passed it, reports it dropped at its retry
limit.

The response is a non-HT PPDU at the non-HT reference rate of the received
PPDU, lowered to the highest basic rate not above it, or to the lowest basic
rate if none is. For VHT the reference rate follows the modulation and coding
of the MCS: 6 Mb/s for MCS 0, 12 for MCS 1, 18 for MCS 2, 24 for MCS 3, 36 for
MCS 4, 48 for MCS 5, and 54 for MCS 6 to 9. Its Duration is the received
Duration less SIFS and the response's own air time, in whole microseconds
rounded up, and never negative. ``mac_phy_txstart_valid`` for the response
rises within 640 cycles of ``phy_mac_rxend``, with ``sifs_start`` set.

The block-ack bitmap reflects every MPDU of the solicitation whose FCS was
good and that was stored or found to be a duplicate, including an MPDU that
ends one cycle before the receive end.

The block-ack SSN is the session's WinStartR, and bit k of the bitmap reports
SN WinStartR + k modulo 4,096. A hole timeout moves WinStartR to the first held
SN after the flushed hole and no further. The hole timer restarts when the
release head moves or an MPDU is stored while none is held. A hole is not
flushed while a PPDU is being received, from ``phy_mac_rxstart`` until the
receive-end summary, nor in the 4 cycles after, so a block ack always reports
the holes of its own reception. A hole whose timeout passed during a reception
is flushed just after its block ack has been read.

The NAV is set from the Duration of a good frame whose RA is not the own
address, when that value is longer than the NAV left. It counts down in
microseconds. A CF-End resets it, and so does the RTS rule: when an RTS set
the NAV and no reception starts within 2 x SIFS + CTS time + 2 slots of its
end, the NAV is reset.

Receive reordering
^^^^^^^^^^^^^^^^^^

Each receive session keeps WinStartR, a 64-bit scoreboard and a release head.
An MPDU changes this state only when its FCS is good. An SN is classified
modulo 4,096 against WinStartR. Below it, by up to 2,048, the SN is old and is
neither stored nor acknowledged. Inside the window it is stored, or
acknowledged as a duplicate if its scoreboard bit is set, which is also the
case once the MPDU has been released. This is the recipient scoreboard of the
standard, which keeps the bit of every SN from WinStartR to the window end
whether or not the reorder buffer still holds the MPDU. Beyond the window end by
less than 2,048 it first moves WinStartR to SN less ``win_size`` plus one. An
SN is stored only when it lies less than 64 ahead of the release head, so a
slot is never reused before its earlier SN is released. Any other SN is
refused and is not acknowledged, so the originator sends it again. A commit or
BlockAckReq that would leave the head 2,048 or more behind WinStartR, counted
as (WinStartR - head) modulo 4,096, does not move the window, and the MPDU is
refused. A head up to 64 ahead of WinStartR is not behind it. The head releases stored and dropped
slots in SN order, passes empty slots below WinStartR in one step, and waits at
a hole until a BlockAckReq moves the window past it or the session's hole
timeout expires. A timeout moves WinStartR up to the new head, so a flushed SN
is never acknowledged later. These rules were checked by the Murphi models
described in ``models.rst``.

Every write of a receive session entry is a new setup of that session, and
the block counts setups modulo 16. An MPDU stored in a session carries the
count it was stored under through staging to its drain result. A drain result
of an earlier setup changes no slot of the present one. It is completed with
``RXS_FLUSHED`` and ``in_session`` set, apart from the sequence order, so that
its host buffer comes back. Its station, TID, rate, RSSI and TSF fields are
those of the MPDU. No drain result is ever lost. While completions of an
earlier setup wait for the completion ring, the drain holds back the next
session MPDU once 24 of them wait, so a slow completion ring can stall the
drain of every MPDU behind them. Completions of the present setup do not hold
the drain back.

The MPDUs of the earlier setup whose drain result has already come are kept
at the setup. They are completed in SN order, with the status of their drain
result, before any MPDU of the present setup is released. Their station and
TID fields are those of the MPDU, so they name the earlier setup's peer even
when the present entry names another station or TID. Until such an MPDU is
completed, an MPDU of the present setup that falls on its slot (the same SN
modulo 64) is refused and is not acknowledged, so its originator sends it
again.

Protected receive
^^^^^^^^^^^^^^^^^

A received data or QoS data MPDU with Protected set is decrypted while it
drains, before its data is written to the host. An individually addressed
frame uses the pairwise slot 2 x station + key ID, so its transmitter must be
in the station table and the key ID of its security header must be 0 or 1. A
group-addressed frame uses the group slot 2 x stations + key ID. The cipher is
that of the slot, and the AAD and nonce follow `Protection rules`_.

The host buffer of a decrypted MPDU holds the MAC header as received, with
Protected still set, followed directly by the plaintext. The security header,
the MIC and the FCS are not written. The write still covers the received MPDU
length, with the strobes of the octets after the plaintext low, so those
buffer octets keep their contents. The completion ``length`` counts the MAC
header and the plaintext. Unprotected MPDUs, and protected frames that are not
data, are written whole as before.

The block-ack bitmap is set at the FCS, so a protected MPDU is acknowledged
whatever its decryption and replay check find. A decrypted MPDU with a good
MIC is then checked against the replay counter of its slot and TID. MPDUs of
a receive session are checked as they are released, in SN order, and other
MPDUs as they drain. Data without QoS uses the counter of TID 15, while its
nonce priority stays 0. Only these MPDUs are checked, so an MPDU dropped for
any other reason leaves the counter as it was.

==========================================================  ===================  =======================
case                                                        status               counted
==========================================================  ===================  =======================
MIC does not match                                          ``RXS_MIC``          ``CNT_MIC_FAIL``, IRQ
too short for the security header, one octet and the MIC    ``RXS_MIC``          ``CNT_MIC_FAIL``
no slot for the key ID, or the slot is not valid            ``RXS_NO_KEY``       not counted
PN not above the counter of its slot and TID                ``RXS_REPLAY``       ``CNT_REPLAY``
slot written again between decryption and the check         ``RXS_KEY_OLD``      not counted
unprotected data from a station with a valid pairwise slot  ``RXS_UNPROTECTED``  not counted
unprotected group data while any group slot is valid        ``RXS_UNPROTECTED``  not counted
==========================================================  ===================  =======================

A frame shorter than its MAC header, security header, one data octet and the
8-octet MIC is dropped at the drain without entering the engine. One with a
16-octet GCMP-256 MIC that is too short for it enters the engine and fails
its MIC.

Host memory
-----------

The block is an AXI4 manager with a 40-bit address and 128-bit data. Every
burst is INCR, of full 16-octet beats, at most 256 octets long, and never
crosses a 4 KB boundary. Each client has its own ID, and the host must answer
each ID in order. At most 32 reads are outstanding in all.

======  ======  ========================================
ID      dir     client
======  ======  ========================================
0       read    descriptor reads
1       read    transmit buffer data
2       read    receive buffer ring reads
0       write   receive data
1       write   transmit completions
2       write   receive completions
======  ======  ========================================

A read is issued only when its data has space reserved inside the block, so
``mac_mem_r_ready`` is high whenever ``mem_mac_r_valid`` is. ``mac_mem_b_ready``
is always high outside reset. Write data of a burst follows its address in
order.

The peak PHY rate of each build is held with 64-octet MSDUs when the host
answers reads within 4 µs (1,280 cycles).

``rst_n`` must be applied together with the reset of the host interconnect,
because AXI4 has no way to abandon transactions in flight.

Rings
^^^^^

Every ring is a power-of-two array of fixed-size entries in host memory,
described by a ring table entry (base address and size). Indices are 16-bit
counters that wrap at 65,536. An index names the slot ``index mod size``.

Transmit rings hold descriptors. There are four category rings (AC_BK,
AC_BE, AC_VI, AC_VO, ring numbers 0 to 3), for frames outside any block-ack
session, and one ring per transmit session (ring number 4 plus the session).
The host writes descriptors and then the ring's producer index. A descriptor
slot belongs to the block from the producer index until the completion of its
MPDU is written. The consumer index of a transmit ring, read from its
register, advances past a slot once the completions of its MPDU and of every
earlier slot of that ring are written.

This holds on a session ring across writes of its session entry. The MPDUs of
the earlier setup keep the slots from the consumer index up to the first
descriptor that the new setup takes. Their completions, which can be written
well after the write, pass those slots as usual, and the slots of the new
setup are passed only after them. The block tells the setups of a ring apart
by the count of writes of the session entry, kept modulo 16, so make fewer
than 16 writes of one session entry while the block holds descriptors of its
ring that are not yet completed.

A category ring sends its frames in ring order, one at a time on air, and
stages the next while the one before waits for its ACK. The block reads a
ring's descriptors ahead of its consumer index and holds at most four frames
of a ring that are not yet completed. When the ACK of a frame comes inside a
TXOP and the next frame of the ring is staged and fits the time left, that
frame is sent SIFS after the ACK, so frames posted behind one producer index
write share one TXOP within its limit. The next frame is planned for the TXOP
time left once the exchange in progress has ended, from the win to the end of
the response that the exchange allows for, and it is sent only if its own
exchange fits in what then remains. A frame that solicits no response
(``group`` or ``no_ack``) ends the TXOP at its transmit end, and the frame
after it contends again. A frame whose ACK is lost is sent again before any
later frame of its ring, and a later frame that was staged meanwhile is
planned again after it, without the Retry bit.

A frame of a category ring goes on air only after the answer to the ring's
frame before it has been merged into the scoreboard: its ACK, its ACK timeout,
or, for a frame that solicits no response, the end of its PPDU. While
completions wait for room in the transmit completion ring, that merge, and
with it the next frame, can come well after the answer. When it comes later
than a continuation allows, the TXOP ends and the next frame contends again.
The wait is kept per ring. Exchanges of other rings and sessions neither end
it nor replace it. A restart of the ring does not end it either, because the
answer to a PPDU of the old ring is still merged. A non-HT PPDU that is not
started has no answer and leaves nothing to wait for.

The completions of a category ring are written in ring order, also for a frame
completed without being sent (``TXS_TOO_LONG`` or ``TXS_FETCH_ERROR``) behind
one that is still waiting for its ACK. So the consumer index moves past each
slot in order, and you can post several frames behind one producer index
write. While the transmit completion ring is full, a frame planned in the same
plan behind a drop is not sent until you consume an entry and the drop's
completion is written. The block reads the descriptors of a frame it has
already planned again, to build or retry it, at any time until that frame's
completion is written. A category ring contends for the
medium while any slot from its consumer index up to its producer index is not
completed. A session ring contends while it holds descriptors that the block
has not yet read.

The transmit completion ring and the receive completion ring are written by
the block. Each entry carries a phase bit, which the block writes as 1 in the
first pass through the ring after reset and inverts on every pass. The host
consumes entries while their phase matches the pass it expects, then writes
the ring's consumer index. The block never overwrites an entry the host has
not consumed. It waits instead.

A completion write answered SLVERR or DECERR halts that completion ring. The
block sets CPL_WR_ERR in IRQ_RAW, and no new address of the ring appears on
the bus after the cycle of the failing response. Later completions wait. The
other rings go on, so transmit or receive stops only when its waiting
completions fill the block's queue. The completion whose write failed is
kept at the head of the ring's queue.

Up to three completion writes of the ring can follow the failed one with
their addresses on the bus by then. Because AXI4 cannot recall an address,
each of them still writes its entry into the ring memory, but its response
completes nothing (an error response is only counted in CNT_DMA_ERR). Its
completion waits with the others. The block sets
``halted`` in the ring's table entry once all of these writes have been
answered, so no write to the old ring is outstanding from then on. To restart
the ring, wait for ``halted``, clear the ring's memory and then write its ring
table entry, which clears ``halted`` and restarts its indices at zero. The
failed completion is then written first, at slot 0 with phase 1, and every
completion behind it follows in ring order, including those whose writes were
on the bus. Because you cleared the ring, each completion reaches you exactly
once.

A read error on a transmit ring holds up only the MPDU it belongs to, and the
ring goes on with the next slot. A descriptor read answered SLVERR or DECERR
ends the aggregate being planned before the MSDU that holds the descriptor,
and the descriptor is read again when its queue is planned next. When a
failed read comes before any new MSDU of a plan, the failed slot is completed
with ``TXS_FETCH_ERROR`` as given below. A descriptor that reads correctly when
it is read again is sent as usual.

A failed descriptor that starts an MSDU, or that follows a whole MSDU, is
completed alone with ``msdus`` 1 and ``cookie`` 0. A descriptor error can also
split an MSDU chain, and with it an A-MSDU:

* When the failed descriptor continues an MSDU whose first descriptor was
  read, that MSDU is completed whole, in one completion with
  ``TXS_FETCH_ERROR``, the ``cookie`` of its first descriptor and ``msdus``
  counting its descriptors up to and including the failed one.
* The descriptors without ``first`` that follow a failed descriptor, up to
  and including the next one with ``last``, have lost their first descriptor.
  They are completed together in one completion with ``TXS_FETCH_ERROR``,
  their count in ``msdus`` and ``cookie`` 0. A run of more than eight takes a
  completion for every eight, and one for the rest.
* The A-MSDU being formed ends with the MSDU before the failed one and is sent
  with the MSDUs it already holds. No part of the failed MSDU is sent.

On a session ring each of these completions takes the next SN of the session,
which it carries in ``sn``, and that SN is passed over like a dropped MPDU. On
a category ring it takes no SN, and ``sn`` is 0.

A buffer read answered SLVERR or DECERR sends its MPDU as zero-length
delimiters, keeping the declared length, and the MPDU counts a retry and is
fetched again for its next transmission, as a late MPDU does. A category ring
frame is treated the same way, and so is a category ring retry whose first
descriptor, read again to find its station, is answered with an error. That
frame is not sent, counts a retry and is planned again at once. An MPDU whose
retry limit is reached by a failed read completes with ``TXS_FETCH_ERROR``, and
one whose limit is reached by any other failure completes with
``TXS_RETRY_LIMIT``.

The receive buffer ring holds free host buffers. The host writes entries and
the ring's producer index. Each buffer receives one MPDU, so the host sets
the receive buffer size no smaller than the largest MPDU it allows.

A buffer ring entry whose read is answered SLVERR or DECERR is passed over,
and the ring goes on with the next entry. In its place the block writes a
receive completion with ``RXS_RING_ERR``, the ring slot number in
``buf_index`` and every other field zero, in ring order with the buffers
around it. The hardware index moves past the slot once that completion is
taken, so you can write the entry again and return the slot with the next
producer index.

A write of the receive buffer ring's table entry restarts the ring, whether
it disables the ring or enables it. The block discards every buffer it has
fetched from the old ring and not yet handed to the drain, together with
entries whose reads are still in flight, and never writes them. Discarded
entries whose read failed get no ``RXS_RING_ERR`` completion. A buffer that
the drain took before the write is written and completed as usual, which for
an MPDU held for reordering can be much later. A write with ``valid`` clear
keeps both indices readable, and the hardware index then counts exactly the
old slots the drain took. So, to move the ring, you disable it, read its
hardware index, take back every slot from there up to your producer index at
once, and enable the ring at its new base, which sets both indices to zero.

MPDUs that reserved a host buffer at their delimiter before the write keep
their reservation and are written to the first buffers of the new ring. The
block counts no free buffer, and drops new MPDUs for lack of one, until the
new ring has covered those reservations.

Transmit descriptor
^^^^^^^^^^^^^^^^^^^

A descriptor is 32 octets and names one buffer. An MSDU is a chain of
consecutive descriptors of one ring, the first with ``first`` set and the last
with ``last`` set. The first descriptor carries the addressing and flags for
the whole MSDU. The MSDU body starts at its LLC header, and the block builds the
802.11 header. For a management frame the buffer holds the frame body.

An MSDU has at most eight descriptors. A longer chain is never sent, and its
descriptors are completed in ring order:

* The first eight are completed together in one completion with
  ``TXS_TOO_LONG``, the ``cookie`` of the first descriptor and ``msdus`` 8.
* The descriptors after the eighth have no ``first`` of their own. They are
  completed as descriptors that have lost their first descriptor (see
  `Rings`_), with ``TXS_FETCH_ERROR``, ``cookie`` 0 and their count in
  ``msdus``, and one completion covers at most eight of them.

A chain of 17 descriptors therefore takes three completions, of 8, 8 and 1
descriptors, and the MSDU after it is planned as usual. On a session ring each
completion takes the next SN of the session. On a category ring the
``TXS_TOO_LONG`` completion takes an SN of the frame's flow as a sent frame
does, and the others take none.

=================  ========  =====================================================================
field              bits      meaning
=================  ========  =====================================================================
``first``          1         first descriptor of an MSDU
``last``           2         last descriptor of an MSDU
``kind``           4:3       0 QoS data, 1 data without QoS, 2 management
``group``          5         group-addressed frame, completed at the end of the PPDU that sends it
``no_ack``         6         no-ack policy
``ht_control``     7         add an HT Control field
``buf_addr``       47:8      buffer address
``buf_len``        63:48     buffer length in octets, 1 to 2,304
``station``        71:65     peer station index
``tid``            75:72     TID of QoS data
``mgmt_subtype``   79:76     subtype of a management frame
``da``             127:80    destination address
``key_id``         129:128   group key ID (0 to 3) of a group-addressed frame
``sa``             191:144   source address, for A-MSDU subframes
``cookie``         255:224   returned in the completion
=================  ========  =====================================================================

Other bits are reserved and must be zero. Octet ``k`` of the descriptor in
memory is bits ``8k+7:8k``.

Transmit completion
^^^^^^^^^^^^^^^^^^^

One completion of 16 octets is written per MPDU when it is acknowledged or
dropped, in the order MPDUs resolve.

=============  ========  ===============================================
field          bits      meaning
=============  ========  ===============================================
``cookie``     31:0      cookie of the MPDU's first descriptor
``sn``         43:32     sequence number
``status``     47:44     ``tx_status_e``, below
``retries``    51:48     transmissions less one, saturating at 15
``ring``       60:52     transmit ring number
``phase``      63        ring pass
``msdus``      79:64     descriptors of the MPDU
``tsf_low``    127:96    TSF bits 31:0 at completion
=============  ========  ===============================================

=====================  =====  =======================================================================================
status                 code   meaning
=====================  =====  =======================================================================================
``TXS_OK``             0      acknowledged
``TXS_RETRY_LIMIT``    1      dropped at the retry limit
``TXS_LIFETIME``       2      dropped past its lifetime
``TXS_FETCH_ERROR``    3      descriptor or buffer read answered SLVERR or DECERR, or descriptors without their first
``TXS_KEY_REPLACED``   4      key replaced after the MPDU was on air
``TXS_ECC``            5      group frame sent with an uncorrectable word
``TXS_TOO_LONG``       6      exceeds the PPDU limit alone, or the first eight descriptors of a longer chain
``TXS_GROUP_SENT``     7      frame sent whole, no acknowledgement expected
=====================  =====  =======================================================================================

Receive buffer entry
^^^^^^^^^^^^^^^^^^^^

=============  ========  ===============================================
field          bits      meaning
=============  ========  ===============================================
``addr_low``   31:0      buffer address bits 31:0, 16-octet aligned
``addr_high``  63:32     buffer address bits 39:32 in bits 7:0
``buf_index``  79:64     the host's name for the buffer
=============  ========  ===============================================

Each entry takes 16 octets of the ring.

Receive completion
^^^^^^^^^^^^^^^^^^

One completion of 16 octets is written per MPDU. MPDUs of a receive session
are completed in sequence order after reordering, others as they drain.

=================  ========  ======================================================
field              bits      meaning
=================  ========  ======================================================
``buf_index``      15:0      buffer holding the MPDU, from its ring entry
``length``         29:16     MPDU octets from the MAC header to the last body octet
``status``         35:32     ``rx_status_e``, below
``in_session``     36        the MPDU belongs to a receive session
``phase``          39        ring pass
``station``        46:40     transmitting station, when known
``station_known``  47        ``station`` names a station table entry
``tid``            51:48     TID
``sn``             63:52     sequence number
``rate``           77:64     ``phy_rate_t`` of the PPDU
``rssi``           87:80     signed dBm
``tsf_low``        127:96    TSF bits 31:0 at the receive start
=================  ========  ======================================================

The buffer of an unprotected MPDU receives the whole MPDU, FCS included, so
``length`` plus 4 octets are written. A decrypted MPDU is written as
`Protected receive`_ describes. A completion with a status other than
``RXS_OK`` returns its buffer. For ``RXS_FLUSHED``, ``RXS_MIC``,
``RXS_REPLAY``, ``RXS_KEY_OLD`` and ``RXS_NO_KEY`` no data is valid, and for
``RXS_ECC`` the buffer may hold part of the MPDU or nothing.

===================  =====  ===================================================
status               code   meaning
===================  =====  ===================================================
``RXS_OK``           0      delivered
``RXS_WRITE_ERR``    1      the data write was answered SLVERR or DECERR
``RXS_MIC``          2      MIC failure
``RXS_REPLAY``       3      replayed PN
``RXS_ECC``          4      uncorrectable staging word
``RXS_FLUSHED``      5      reported missing, the window moved past it
``RXS_KEY_OLD``      6      decrypted under a replaced key
``RXS_TOO_LONG``     7      longer than the receive buffer
``RXS_NO_KEY``       8      protected, with no valid key slot
``RXS_UNPROTECTED``  9      unprotected data from a station with a pairwise key
``RXS_RING_ERR``     10     buffer ring entry read failed, no MPDU
===================  =====  ===================================================

Tables
------

The host writes and reads whole table entries through the table-access window
of the register map. An entry is 128 bits, with the fields below from bit 0
and the rest zero. A unit applies a write between two uses of the entry, never
in the middle of one.

Station table (``TBL_STATION``, index 0 to stations less one):

=================  ========  ===============================================
field              bits      meaning
=================  ========  ===============================================
``qos``            0         the peer uses QoS data
``rate``           14:1      ``phy_rate_t`` for data to the peer
``amsdu_ok``       15        the peer accepts A-MSDUs
``max_ampdu_exp``  18:16     A-MPDU limit 2^(13+exp) less 1 octets
``max_mpdu``       20:19     0 3,895, 1 7,991, 2 11,454 octets
``aid``            32:21     association ID
``addr``           80:33     the peer's MAC address
``valid``          81        entry in use
``tx_key_id``      82        key ID (0 or 1) of the frames sent to the peer
=================  ========  ===============================================

Transmit and receive session tables (``TBL_TX_SESS``, ``TBL_RX_SESS``, index 0
to sessions less one):

===================  ========  ===============================================
field                bits      meaning
===================  ========  ===============================================
``lifetime_us``      15:0      transmit MPDU lifetime, 0 for none
``hole_timeout_us``  15:0      receive hole timeout
``ssn``              27:16     starting sequence number
``win_size``         34:28     window, 1 to 64
``tid``              38:35     TID
``station``          45:39     peer station index
``valid``            46        session in use
===================  ========  ===============================================

Writing an entry with ``valid`` set starts the session at ``ssn``. Writing it
with ``valid`` clear ends it. Transmit MPDUs still held are then completed as
dropped with ``TXS_RETRY_LIMIT``. The write also withdraws every BlockAckReq of
the earlier setup, and no event of the earlier setup charges, acknowledges or
completes an MPDU of the new one. The write of a transmit session entry counts
from the cycle in which the register port takes the ``TBL_CMD`` write (the later
of its AW and W handshakes). From the next cycle on, no PPDU with an MPDU of
the earlier setup is started: ``mac_phy_txstart_valid`` does not rise for it,
also not for an RTS exchange or a TXOP continuation already under way. Such a
start is given back without a charge. An RTS that protects a plan of the earlier
setup is withdrawn the same way before its request rises, so no TXOP is opened,
and the category contends again with its backoff and contention window as they
were. A start request that has risen by the cycle of the take goes on. A
BlockAckReq of the earlier setup that goes on air this way has its answer
ignored. Any other BlockAckReq of the earlier setup is withdrawn before its
request rises and is dropped, so it does not contend again. The scoreboard tells the setups
apart by a count of the writes of each entry, kept modulo 16, so this holds for an event
that waits while at most 15 later writes of the same entry are taken. Receive MPDUs held for reordering are
completed as described under Receive reordering: in SN order when their drain
result has come, and as ``RXS_FLUSHED`` when it comes later. Holes get no
completion. A session entry, or the entry of a category or session ring,
written with ``valid`` clear reads back as zero, apart from the read-only ring
fields. An entry of rings 260 to 262 written with ``valid`` clear reads back
its ``size_exp`` and ``base``.

Ring table (``TBL_RING``): the index is the ring number, 0 to 3 for category
rings, 4 to 4 + sessions less one for session rings, 260 for the transmit
completion ring, 261 for the receive buffer ring and 262 for the receive
completion ring. The numbers are the same in both builds.

===============  ========  ================================================
field            bits      meaning
===============  ========  ================================================
``size_exp``     3:0       2^size_exp entries, 4 to 15
``base``         43:4      base address, aligned to the ring's size in octets
``valid``        44        ring enabled
===============  ========  ================================================

A ring must be disabled (``valid`` clear) before its base or size is changed,
and its indices restart at zero when it is enabled. The frame lifetime of a
category ring is held in a register of its own (RING_LIFETIME_BK to
RING_LIFETIME_VO), so you can change it without restarting the ring.

A write of a category ring's entry restarts the ring, whether it disables the
ring or enables it, and both indices restart at zero. The block gives up every
frame of the old ring whose completion it has not yet queued when it takes the
write, and writes no completion for it. It discards the descriptors it has read
ahead and a plan of the ring that has not started. A frame already on air ends
its exchange, and its answer is ignored. Completions already queued are still
written to the completion ring and leave the new ring's hardware index alone.
The block tells them apart by a count of the ring's entry writes that wraps at
256, so make fewer than 256 writes of one ring's entry while a completion of
the ring waits for room in the completion ring.
To restart a ring without losing frames, wait until its hardware index equals
your producer index. Otherwise, treat every slot of the old ring after the last
completion you read as not sent.

Key table (``TBL_KEY`` and ``TBL_KEY_CTRL``): the index names a key slot.
Slot 2 x station + key ID holds the pairwise key of a station for key ID 0
or 1, and slots 2 x stations to 2 x stations + 3 hold the four group keys
(256 to 259 in the large build, 16 to 19 in the small one). A slot is
written whole in three writes. The two ``TBL_KEY`` writes stage the key,
with index bit 9 naming the half (0 for key octets 0 to 15, 1 for octets
16 to 31) and key octet 0 in data bits 7:0 of the first half. A CCMP-128 key
uses the first half only. The ``TBL_KEY_CTRL`` write then writes the slot
with the staged key and the fields below. The slot bits of a ``TBL_KEY``
write are not used, so the three writes of one slot must not be interleaved
with those of another.

=============  ========  ====================================================
field          bits      meaning
=============  ========  ====================================================
``tx_pn``      47:0      PN given to the slot's next transmitted MPDU
``cipher``     48        0 CCMP-128, 1 GCMP-256
``spp_amsdu``  49        the peer uses SPP A-MSDU, see the protection rules
``valid``      50        slot in use
=============  ========  ====================================================

Each ``TBL_KEY_CTRL`` write steps the slot's 8-bit key generation (modulo
256) and sets the slot's 16 receive replay counters to zero. The window
refuses a ``TBL_KEY_CTRL`` write or read of a slot outside the build. After
reset every slot is invalid and its generation is zero.

Time is divided into periods of 2^25 cycles (104.9 ms), counted from the
first clock edge after ``rst_n`` rises. For every slot the block keeps the
generation the slot had when the period before the current one began, which
is zero in the first two periods. A ``TBL_KEY_CTRL`` write whose step would
make the generation equal to that value is not taken. It waits with the
window's busy bit set and is tried again each time a period begins, so it can
wait across two period starts. For example, a slot that was not written in
one period and is written 255 times in the next takes its 256th write only
when the period after that begins.

A slot therefore takes at most 255 writes in any 2^25 consecutive cycles, and
its generation comes back to a value it had only more than 2^25 cycles later.
An MPDU held under a slot across any number of its writes in that time is
treated as built or decrypted under an old key, so a received one is released
with ``RXS_KEY_OLD``. Only an MPDU held for more than 104.9 ms while its slot
is written 256 times can meet its generation again.

A ``TBL_KEY_CTRL`` read returns the slot's state in the layout of the write,
with bits 3:0 of the generation added. The key itself cannot be read back, and the window
refuses a ``TBL_KEY`` read. An access point reads ``tx_pn`` of a group slot to
give its stations the group key's transmit sequence counter.

=============  ========  ====================================================
field          bits      read value
=============  ========  ====================================================
``tx_pn``      47:0      PN the slot gives its next transmitted MPDU
``cipher``     48        as written
``spp_amsdu``  49        as written
``valid``      50        as written
``key_gen``    54:51     bits 3:0 of the slot's generation
=============  ========  ====================================================

The read is ordered with the slot's PN takes, so it returns the PN after
every take accepted before it. ``tx_pn``, ``cipher`` and ``spp_amsdu`` of a
slot never written since reset are undefined.

.. include:: registers.rst

Protection rules
----------------

Transmitted MPDUs pass through the crypto unit as `Protected MPDUs`_
describes, and received ones as `Protected receive`_ describes. The rules
below are common to both directions.

* Data and QoS data MPDUs are protected with CCMP-128 (8-octet MIC) or
  GCMP-256 (16-octet MIC) as the standard defines them, with the 8-octet
  security header (PN, Ext IV set, key ID) after the MAC header. In the AAD,
  Frame Control has subtype bits 4 to 6, Retry, Power Management and More
  Data cleared and Protected set, and Order cleared in QoS data. Sequence
  Control keeps only the fragment number. QoS Control keeps the TID, and
  the A-MSDU Present bit only when the key slot has ``spp_amsdu`` set. The
  HT Control field is not part of the AAD. The nonce priority is the TID, or
  0 without QoS. Management frame protection is not supported.
* A PN is taken from the slot's ``tx_pn``, which then steps by one. A take
  from a slot that is not valid returns no PN and changes nothing.
* A replay check passes when the received PN is greater than the counter of
  its slot and TID, and the counter then takes that PN. Otherwise it reports
  a replay and the counter keeps its value. A check whose generation is not
  the slot's current one, or whose slot is not valid, reports an old key and
  touches no counter.

* Receive replay counters are kept per pairwise slot and TID and per group
  slot and TID. Protected group frames without a TID are sent through one
  category ring only, so that their PNs stay in order.
* When the first MPDU of a plan finds no staging room, staged copies are freed
  from the end of that category's plan until it fits. The evicted MPDUs keep
  their SN and PN and are fetched again.

Where requests meet
-------------------

===========================================================  ============================================================================================
case                                                         outcome
===========================================================  ============================================================================================
hardware sets an interrupt status bit as the host clears it  the bit stays set
counter increment and host read in one cycle                 the read returns the old value and the increment is kept
counter increment and host clear in one cycle                the increment is counted after the clear
TSF tick and host TSF write in one cycle                     the written value is kept and counts from the next microsecond
table write to an entry in use                               applied after the current use, the window's busy bit stays set until then
doorbell while the ring's descriptors are being read         the new producer index is taken, the read goes on
response due while a transmit start is waiting               the response goes first, the start waits
two categories reach zero backoff in one slot                the higher category transmits, the others double CW and draw again
block ack for a session whose next plan has not started      the plan is rebuilt with the failed MPDUs first
block ack for a session whose plan is on air                 merged, the plan goes on unchanged
block ack for a session whose BlockAckReq waits to be sent   merged; the BlockAckReq is withdrawn only when the block ack's SSN is at or past its own
block ack from another station or TID while one is due       ignored, the exchange takes the peer's block ack or times out
BlockAckReq and MPDUs of one session in one PPDU             applied in the order they were received
host buffer ring empty at a delimiter                        a data or management MPDU is dropped, not acknowledged, counted
buffer ring table write with buffers fetched or in flight    those buffers are never written, reserved MPDUs use the new ring
category ring table write with frames not yet completed      frames without a queued completion get none, the ring starts at 0
completion ring full                                         the block waits for the host, receive buffers run out first
receive completion while the station counters are busy       the completion waits, as `Counters`_ describes
key slot write and PN take in one cycle                      the write first, the take gets the new PN and generation
key slot write and replay check waiting                      the write first, checks wait 18 cycles while the counters clear
key slot write while a frame of that slot is in an engine    the frame keeps the key it read at its start and reports its generation
key slot write while a plan of the slot waits                the plan is planned again, its staged MPDUs are never sent
key slot write as the framer reaches a staged MPDU of it     the write first, the MPDU goes out as zero-length delimiters, or not at all in a non-HT PPDU
key slot write as the builder takes a PN of that slot        the write first, the PN is discarded and the MPDU is left for retry
key slot read and PN take in one cycle                       the read first, it returns the PN the take then gets
key slot write that would bring its generation back a lap    the write waits until a period start allows it, the busy bit stays set
===========================================================  ============================================================================================

Reset
-----

There is one clock domain and one reset, so a reset restarts the whole block.
While ``rst_n`` is low and during the sweep that follows it, no port accepts a
transfer. ``reg_host_aw_ready``, ``reg_host_w_ready`` and ``reg_host_ar_ready``
are low, and ``mac_mem_aw_valid``, ``mac_mem_w_valid``, ``mac_mem_ar_valid`` and
``mac_phy_txstart_valid`` are low. The sweep writes every staging word with a
valid codeword and clears every table and the per-station counters. It ends at
most 20,000 cycles after ``rst_n`` rises, and an access waiting at the register
port is then taken. ``mac_phy_rx_ready`` rises when the staging sweep ends, 256
cycles (16 in the small build) before the register port opens. After reset every table entry is invalid, every ring is
disabled and every register holds its reset value.

The transmit scoreboard then clears its MPDU records, one per cycle, for
1,280 cycles in the small build and 16,640 in the large one. A TBL_CMD on the
transmit session table in that time is taken, and BUSY stays set until the
clear ends and the scoreboard takes the entry. No data frame is sent before
then.

Errors
------

==========================================  ========================================================================================================
event                                       outcome at the ports
==========================================  ========================================================================================================
bad delimiter CRC, signature or length      resynchronization, counted
bad FCS                                     no bitmap bit, no buffer used, counted
PHY error or receive end in mid-MPDU        the MPDU is dropped and counted
no staging space or host buffer             the MPDU is dropped, not acknowledged, counted
duplicate, old SN, slot still held          duplicate acknowledged, none stored, refusal not acknowledged
receive data write SLVERR or DECERR         completion with ``RXS_WRITE_ERR``, other queues go on
transmit data read SLVERR or DECERR         zero-length delimiters (no non-HT PPDU) and a retry, ``TXS_FETCH_ERROR`` at the retry limit
descriptor read SLVERR or DECERR            completion with ``TXS_FETCH_ERROR`` for that slot, DESC_ERR, the ring goes on
receive buffer ring read SLVERR or DECERR   completion with ``RXS_RING_ERR`` for that slot, DESC_ERR, the ring goes on
completion write error                      that completion ring halts with CPL_WR_ERR, other rings go on
host data late                              zero-length delimiters (no non-HT PPDU), the MPDU is retried
CTS timeout                                 each waiting session MPDU, or the ring frame of the RTS, counts a retry against the short limit, CW doubled
ACK or block-ack timeout                    each MPDU on air counts a retry, each other waiting session MPDU an attempt, CW doubled, BlockAckReq due
BlockAckReq unanswered                      CW doubled, each waiting MPDU an attempt, the BlockAckReq is sent again BAR_TIMEOUT later
block ack from another TA or TID            ignored and counted, the response timeout runs on
retry limit or lifetime                     completion with ``TXS_RETRY_LIMIT`` or ``TXS_LIFETIME``, BlockAckReq due
uncorrectable transmit staging word         FCS forced bad and the MPDU retried, group frame completed with ``TXS_ECC``
uncorrectable receive staging word          completion with ``RXS_ECC``, also for a bad header word
==========================================  ========================================================================================================
