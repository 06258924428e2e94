Registers
---------

You reach the registers through the AXI4-Lite subordinate port. Every
register is 32 bits wide and sits on a 4-octet boundary of a 16-bit address
space. The C header ``sw/clm_regs.h`` carries the same offsets, fields and
reset values as the tables below.

Access rules
^^^^^^^^^^^^

A read or write of an address that is not listed answers SLVERR. A read then
returns zero and a write changes nothing. An address that exists only in the
large build (the transmit session rings 20 to 259) also answers SLVERR in the
small build.

A write must set all four byte strobes. A write with any other strobe pattern
answers SLVERR and changes nothing. Writes to read-only registers answer OKAY
and are ignored. Reads of write-only registers return zero. The protection
bits are ignored.

The port takes one read and one write at a time. When a read and a write are
accepted in the same cycle, the read is served first and returns the value
held before the write. Most reads answer in the cycle after the address is
taken. A read of a ring index register waits for the host DMA and takes a few
cycles more. While ``rst_n`` is low, and in the first cycle after it rises,
the port accepts nothing.

The access column uses these codes.

======  ==========================================================
code    meaning
======  ==========================================================
RO      read-only, written by hardware
RW      read and write, held until the host writes it again
W1C     read, and a written 1 clears that bit
WO      write-only, reads zero
RC      read-only counter, any write clears it
POP     read-only, a read returns the oldest record and removes it
======  ==========================================================

Register summary
^^^^^^^^^^^^^^^^

==========  =====================  ======  ============  ==============================================
offset      name                   access  reset         description
==========  =====================  ======  ============  ==============================================
0x0000      ID                     RO      0x434C4D41    block identification, ASCII "CLMA"
0x0004      VERSION                RO      0x00010000    major version in bits 31:16, minor in 15:0
0x0008      BUILD                  RO      see below     build configuration
0x0100      OWN_ADDR_LO            RW      0x00000000    own MAC address, octets 0 to 3
0x0104      OWN_ADDR_HI            RW      0x00000000    own MAC address, octets 4 and 5
0x0108      BSSID_LO               RW      0x00000000    BSSID, octets 0 to 3
0x010C      BSSID_HI               RW      0x00000000    BSSID, octets 4 and 5
0x0110      CTRL                   RW      0x00000000    transmit, receive and group enables
0x0114      BASIC_RATES            RW      0x00000015    basic rate set, one bit per non-HT rate
0x0118      RTS_THRESHOLD          RW      0x0000FFFF    PSDU length in octets above which RTS is sent, 0xFFFF for never
0x011C      RETRY_LIMIT            RW      0x00000407    short and long retry limits
0x0120      MAX_MPDUS              RW      0x00000040    most MPDUs in one A-MPDU, 1 to 64
0x0124      ACK_TIMEOUT            RW      0x0000002D    ACK and CTS timeout in microseconds
0x0128      BA_TIMEOUT             RW      0x0000002D    block-ack timeout in microseconds
0x012C      BAR_TIMEOUT            RW      0x000003E8    wait before an unanswered BlockAckReq is sent again, microseconds
0x0130      EIFS                   RW      0x0000005E    EIFS in microseconds
0x0134      RX_BUF_SIZE            RW      0x00003000    size of every host receive buffer in octets
0x0138      DRR_QUANTUM            RW      0x00000800    deficit round-robin quantum in microseconds
0x0140      EDCA_BK                RW      0x00000A47    EDCA parameters of AC_BK
0x0144      EDCA_BE                RW      0x00000A43    EDCA parameters of AC_BE
0x0148      EDCA_VI                RW      0x0BC00432    EDCA parameters of AC_VI
0x014C      EDCA_VO                RW      0x05E00322    EDCA parameters of AC_VO
0x0160      RING_LIFETIME_BK       RW      0x00000000    frame lifetime of the AC_BK category ring
0x0164      RING_LIFETIME_BE       RW      0x00000000    frame lifetime of the AC_BE category ring
0x0168      RING_LIFETIME_VI       RW      0x00000000    frame lifetime of the AC_VI category ring
0x016C      RING_LIFETIME_VO       RW      0x00000000    frame lifetime of the AC_VO category ring
0x0150      ECC_SCRUB              RW      0x00000100    staging scrub interval in clock cycles
0x0154      ECC_INJECT             WO      0x00000000    flip one or two bits of the next staging write
0x0200      TSF_LO                 RW      0x00000000    TSF bits 31:0
0x0204      TSF_HI                 RW      0x00000000    TSF bits 63:32
0x0300      TBL_TABLE              RW      0x00000000    table selected by the access window
0x0304      TBL_INDEX              RW      0x00000000    entry index within the table
0x0308      TBL_CMD                WO      0x00000000    start an entry write or read
0x030C      TBL_STATUS             RO      0x00000000    busy, done and error of the last command
0x0310      TBL_DATA0              RW      0x00000000    entry bits 31:0
0x0314      TBL_DATA1              RW      0x00000000    entry bits 63:32
0x0318      TBL_DATA2              RW      0x00000000    entry bits 95:64
0x031C      TBL_DATA3              RW      0x00000000    entry bits 127:96
0x0400      IRQ_STATUS             W1C     0x00000000    latched events that are enabled
0x0404      IRQ_MASK               RW      0x00000000    interrupt enables, 1 lets the event drive the interrupt
0x0408      IRQ_RAW                RO      0x00000000    latched events before the mask
0x040C      IRQ_ERR_RING           RO      0x00000000    ring of the last descriptor read error
0x0410      IRQ_COAL_TX            RW      0x00000001    transmit completion coalescing
0x0414      IRQ_COAL_RX            RW      0x00000001    receive completion coalescing
0x0418      ECC_LOG                POP     0x00000000    oldest staging error record
0x041C      ECC_LOG_SYNDROME       RO      0x00000000    syndrome of the record last read from ECC_LOG
0x0500      CNT_BAD_FCS            RC      0x00000000    MPDUs received with a bad FCS
0x0504      CNT_BAD_DELIM          RC      0x00000000    bad delimiters (CRC-8, signature or length)
0x0508      CNT_PHY_ERR            RC      0x00000000    MPDUs dropped by a PHY error or early receive end
0x050C      CNT_NO_BUFFER          RC      0x00000000    data and management MPDUs dropped for lack of staging space or a host buffer
0x0510      CNT_DUPLICATE          RC      0x00000000    duplicate MPDUs received, and session MPDUs with an old SN
0x0514      CNT_RETRY              RC      0x00000000    transmitted MPDUs that failed and counted a retry
0x0518      CNT_DROP               RC      0x00000000    transmit MPDUs dropped at the retry limit or lifetime
0x051C      CNT_ACK_SENT           RC      0x00000000    ACK responses started
0x0520      CNT_CTS_SENT           RC      0x00000000    CTS responses started
0x0524      CNT_BA_SENT            RC      0x00000000    block-ack responses started
0x0528      CNT_CTS_NAV            RC      0x00000000    CTS responses withheld because the NAV was busy
0x052C      CNT_LATE_START         RC      0x00000000    transmit starts withdrawn because their moment had passed
0x0540      ECC_COUNTS             RO      0x00000000    corrected and uncorrectable staging words
0x0544      ECC_LOST               RO      0x00000000    staging error records lost to a full log
0x0548      CNT_ECC_UNCORR         RC      0x00000000    uncorrectable staging words found
0x054C      CNT_REPLAY             RC      0x00000000    received MPDUs released as replayed
0x0550      CNT_MIC_FAIL           RC      0x00000000    received MPDUs that failed their MIC check
0x0554      CNT_DMA_ERR            RC      0x00000000    host memory requests answered SLVERR or DECERR
0x0600      CNT_TXOP_WON(a)        RC      0x00000000    TXOPs won by category a, at 0x0600 + 4 x a
0x0610      CNT_COLLISION(a)       RC      0x00000000    internal collisions lost by category a
0x0620      CNT_RTS_FAIL(a)        RC      0x00000000    RTS frames of category a that got no CTS
0x0630      CNT_RESP_TIMEOUT(a)    RC      0x00000000    ACK and block-ack timeouts of category a
0x0640      CNT_FOREIGN(a)         RC      0x00000000    responses of category a ignored as not from its peer
0x2000      CNT_STA_TX_MPDUS(s)    RC      0x00000000    MPDUs delivered to station s, at 0x2000 + 32 x s
0x2004      CNT_STA_TX_OCTETS(s)   RC      0x00000000    octets of the MPDUs delivered to station s
0x2008      CNT_STA_TX_RETRIES(s)  RC      0x00000000    retries of the MPDUs completed for station s
0x200C      CNT_STA_TX_DROPS(s)    RC      0x00000000    MPDUs to station s completed as dropped
0x2010      CNT_STA_BA_MISSED(s)   RC      0x00000000    responses station s did not send in time
0x2014      CNT_STA_RX_MPDUS(s)    RC      0x00000000    MPDUs from station s delivered to the host
0x2018      CNT_STA_RX_OCTETS(s)   RC      0x00000000    octets of the MPDUs from station s delivered
0x1000      RING_HOST_INDEX(r)     RW      0x00000000    host index of ring r, at 0x1000 + 8 x r
0x1004      RING_HW_INDEX(r)       RO      0x00000000    hardware index of ring r, at 0x1004 + 8 x r
==========  =====================  ======  ============  ==============================================

Identification
^^^^^^^^^^^^^^

BUILD describes the build you are talking to. The large build reads
0x01008024 and the small build 0x00100812.

======  ==========  =====================================================
bits    field       meaning
======  ==========  =====================================================
3:0     STREAMS     spatial streams, 4 or 2
4       SMALL       1 in the small build
5       BW160       1 when 160 and 80+80 MHz are supported
15:8    STATIONS    stations in the station table, 128 or 8
31:16   SESSIONS    block-ack sessions in each direction, 256 or 16
======  ==========  =====================================================

Global configuration
^^^^^^^^^^^^^^^^^^^^

These registers drive the configuration bus ``reg_all_cfg`` (``cfg_t``).
A change takes effect in the cycle after the write and is used by each unit
from its next decision on, so you should change addresses and enables only
while transmit and receive are disabled.

RX_ENABLE is sampled at each receive start (``phy_mac_rxstart``). A PPDU that
starts while it is clear is passed over whole, with no staging, completion,
response, NAV update or count, and a PPDU already being received when it
changes is received to its end. The ACKs and block acks that answer the
block's own frames are PPDUs too, so keep RX_ENABLE set while you transmit
frames that solicit a response.

A MAC address is split over two registers. Bits 7:0 of the LO register hold
octet 0, the first octet on air, and bits 15:8 of the HI register hold octet
5. Bits 31:16 of a HI register read zero.

========  ======  ==============  ====================================================================================
register  bits    field           meaning
========  ======  ==============  ====================================================================================
CTRL      0       TX_ENABLE       1 lets channel access start transmissions
CTRL      1       RX_ENABLE       1 lets the receiver take PPDUs
CTRL      2       ACCEPT_GROUP    1 accepts group-addressed frames: data of the own BSS and management frames of any BSS
BASIC     7:0     RATES           bit n set for nonht_rate_e n (bit 0 is 6 Mb/s)
RETRY     7:0     SHORT           short retry limit
RETRY     15:8    LONG            long retry limit
MAX       6:0     MPDUS           A-MPDU cap, 1 to 64
EDCA      3:0     AIFSN           AIFS number, 2 to 15
EDCA      7:4     CWMIN_EXP       CWmin is 2^CWMIN_EXP - 1
EDCA      11:8    CWMAX_EXP       CWmax is 2^CWMAX_EXP - 1
EDCA      31:16   TXOP_LIMIT      TXOP limit in microseconds, 0 for one PPDU
========  ======  ==============  ====================================================================================

RTS_THRESHOLD, ACK_TIMEOUT, BA_TIMEOUT, BAR_TIMEOUT, EIFS, RX_BUF_SIZE and
DRR_QUANTUM hold a 16-bit value in bits 15:0. An RTS goes ahead of a PPDU whose
PSDU is longer than RTS_THRESHOLD. The value 0xFFFF, the reset value, turns RTS
off, so an A-MPDU of more than 65,535 octets is sent without RTS. ACK_TIMEOUT
and BA_TIMEOUT run from ``phy_mac_txend``, and an answer whose reception starts
before they run out is waited for to its end. Unused bits of every
configuration register read zero and are ignored on write. The EDCA reset
values are the standard's defaults for a station.

Category ring lifetimes
^^^^^^^^^^^^^^^^^^^^^^^

RING_LIFETIME_BK to RING_LIFETIME_VO hold the frame lifetime of each category
ring in microseconds, in bits 15:0. The value 0, the reset value, means no
lifetime. You can write them at any time, and a write restarts nothing. A frame
takes the value held when the block plans it for the first time, and keeps the
lifetime it was given then. Its lifetime is still timed from the first read of
its descriptors, as the interface specification gives under Retries and
lifetime.

TSF
^^^

The TSF is a 64-bit microsecond counter kept by channel access. Read TSF_LO
first. That read returns bits 31:0 and captures bits 63:32 in a holding
register, and the next read of TSF_HI returns the captured word, so the pair
is one sample. A read of TSF_HI without a preceding TSF_LO read returns the
last captured word.

To load the TSF, write TSF_LO first and then TSF_HI. The TSF_LO write is held,
and the TSF_HI write loads both words into the counter at once, which counts
on from the loaded value.

Table access window
^^^^^^^^^^^^^^^^^^^

Station, session and ring tables live in the units that use them. You reach
an entry through the window: select the table and index, then either fill
TBL_DATA0 to TBL_DATA3 and write TBL_CMD with WRITE set, or write TBL_CMD with
READ set and read the data words once DONE is set. An entry is 128 bits and
the packed structure of ``clm_pkg`` sits in its low bits. Bits above the
structure are zero on read and ignored on write, except for the read-only ring
fields below.

==========  ======  =======  ================================================
register    bits    field    meaning
==========  ======  =======  ================================================
TBL_TABLE   2:0     TABLE    0 station, 1 transmit session, 2 receive session, 3 ring,
                             4 key half, 5 key slot control
TBL_INDEX   9:0     INDEX    station, session, ring or key slot number
TBL_CMD     0       WRITE    1 writes the data words to the entry
TBL_CMD     1       READ     1 reads the entry into the data words
TBL_STATUS  0       BUSY     a command is in progress
TBL_STATUS  1       DONE     the last command has completed
TBL_STATUS  2       ERROR    the last command was refused
==========  ======  =======  ================================================

A command clears DONE and ERROR and sets BUSY. BUSY falls and DONE rises in
the same cycle, when every owning unit has taken the write, or when the read
data has been placed in TBL_DATA0 to TBL_DATA3. The owning unit applies a
write between two uses of the entry, never half-way through one. A command is
refused when it is written while BUSY is set, when both WRITE and READ are
set, when it reads a key half, or when the table or index does not exist in
this build. A refused
command sets ERROR and starts nothing. A command already in progress goes on,
and BUSY stays set until it ends. A TBL_CMD write with neither bit set does
nothing. Do not
write TBL_TABLE, TBL_INDEX or the data words while BUSY is set. Such a write
is taken but makes the outcome of the command in progress undefined.

The station table has 128 entries in the large build and 8 in the small one,
and each session table 256 or 16. The ring table has the rings listed under
Ring index registers. A station entry written to the window goes to the
transmit aggregator and the receive deaggregator, a transmit session entry to
the transmit scoreboard, the aggregator and the host DMA (for the station and
category of the session ring), a receive session entry to the reorder engine
and the deaggregator, and a ring entry to the host DMA. Reads come from the
transmit aggregator, the transmit scoreboard, the reorder engine and the DMA
respectively.

Key halves and key slot control words go to the crypto unit. Their layout is
given under Tables in the interface specification. A key half write is taken
for any index, because only bit 9 (the half) is used. A key slot control write
exists for slots 0 to 259 in the large build and 0 to 19 in the small one. A
key half is write-only, so a READ of it is refused. A READ of a key slot control
word returns the slot state (interface specification, Tables).

Station entry (``sta_entry_t``, 83 bits):

=======  ==================  =====================================================
bits     field               meaning
=======  ==================  =====================================================
0        qos                 the peer uses QoS data
1        rate.ldpc           LDPC coding toward the peer
2        rate.sgi            short guard interval
5:3      rate.bw             ``phy_bw_e``
8:6      rate.nss_m1         spatial streams less one
12:9     rate.mcs            VHT-MCS, or ``nonht_rate_e`` for non-HT
14:13    rate.format         ``phy_format_e``
15       amsdu_ok            the peer accepts A-MSDUs in A-MPDUs
18:16    max_ampdu_exp       A-MPDU limit of 2^(13 + exp) - 1 octets
20:19    max_mpdu            ``max_mpdu_e``
32:21    aid                 association ID
80:33    addr                peer address, octet 0 in bits 40:33
81       valid               the entry is in use
82       tx_key_id           key ID (0 or 1) of the frames sent to the peer
=======  ==================  =====================================================

Transmit session entry (``tx_sess_entry_t``) and receive session entry
(``rx_sess_entry_t``), 47 bits each:

=======  =====================================  ======================================
bits     field                                  meaning
=======  =====================================  ======================================
15:0     lifetime_us or hole_timeout_us         MPDU lifetime (0 for none) or hole timeout
27:16    ssn                                    starting sequence number
34:28    win_size                               window size, 1 to 64
38:35    tid                                    traffic identifier
45:39    station                                station table index
46       valid                                  the session is in use
=======  =====================================  ======================================

Ring entry (``ring_entry_t``, 45 bits, with read-only fields):

=======  ===========  ===========================================================
bits     field        meaning
=======  ===========  ===========================================================
3:0      size_exp     the ring has 2^size_exp entries, 4 to 15
43:4     base         ring base address in host memory, aligned to the ring's size in octets
44       valid        the ring is in use
79:64    host index   read-only, the last RING_HOST_INDEX value the DMA holds
95:80    hw index     read-only, the DMA's own index
96       halted       read-only, a completion write error has halted the ring
=======  ===========  ===========================================================

A ring entry write sets both indices to zero and clears halted, so it is also
how you restart a halted completion ring.

Ring index registers
^^^^^^^^^^^^^^^^^^^^

Each ring has two index registers. The host index is the producer index of a
transmit ring and of the receive buffer ring, and the consumer index of a
completion ring. Writing RING_HOST_INDEX rings the doorbell of that ring, and
each write is passed to the DMA in order. The hardware index is the other end
of the ring: the consumer index of a transmit or receive buffer ring, and the
producer index of a completion ring. Both registers hold the index in bits
15:0 and read the DMA's current values.

=============  =====================  ===========================================
ring r         offset of host index   ring
=============  =====================  ===========================================
0 to 3         0x1000 to 0x1018       category rings, in ``ac_e`` order
4 to 259       0x1020 to 0x1818       transmit session rings, r = 4 + session
260            0x1820                 transmit completion ring
261            0x1828                 receive buffer ring
262            0x1830                 receive completion ring
=============  =====================  ===========================================

The small build has session rings 4 to 19 only.

Interrupts
^^^^^^^^^^

Each event sets its bit in IRQ_RAW. IRQ_STATUS reads IRQ_RAW AND IRQ_MASK,
and writing a 1 to an IRQ_STATUS bit clears that bit of IRQ_RAW whatever the
mask. ``mac_host_irq`` is high while any bit of IRQ_STATUS is set, and
follows a change one cycle later. If the hardware sets a bit in the same
cycle as your write clears it, the set wins and the bit stays set.

=====  ============  ==========================================================
bit    event         cause
=====  ============  ==========================================================
0      TX_CPL        transmit completions written, after coalescing
1      RX_CPL        receive completions written, after coalescing
2      DESC_ERR      a descriptor or receive buffer ring read answered SLVERR or DECERR
3      CPL_WR_ERR    a completion write answered SLVERR or DECERR
4      MIC_FAIL      a received MPDU failed its MIC check
5      ECC_UNCORR    an uncorrectable staging word was read
=====  ============  ==========================================================

IRQ_ERR_RING holds the ring number of the last descriptor or receive buffer
ring read error in bits 8:0, and bit 31 is set once any such error has
happened since reset.

IRQ_COAL_TX and IRQ_COAL_RX hold a completion count in bits 7:0 and a timer in
microseconds in bits 31:16. The completion bit is set when COUNT completions
have been written since the bit was last set, or TIMER microseconds (to within
one microsecond) after the first of them, whichever comes first. A COUNT of 0
or 1 sets the bit at every completion, and a TIMER of 0 turns the timer off.

Counters
^^^^^^^^

Every counter is 32 bits wide and wraps to zero. Any write to a counter
clears it, whatever the data. The counters come in four groups.

==============================  ================  ==========================================
group                           registers         kept in
==============================  ================  ==========================================
receive, transmit and response  0x0500 to 0x052C  flops, one counter each
errors                          0x0548 to 0x0554  flops, one counter each
per category                    0x0600 to 0x064C  flops, one counter each
per station                     0x2000 onward     one RAM word of seven counters per station
==============================  ================  ==========================================

CNT_ACK_SENT, CNT_CTS_SENT and CNT_BA_SENT count the responses that the
response generator starts, one per response. CNT_CTS_NAV counts RTS frames
addressed to this block that got no CTS because the NAV was set.
CNT_LATE_START counts the transmit start requests that the block withdrew
after they rose and before the PHY took them, one per request, by the rules of
the interface specification (PHY transmit, Start handshake). A withdrawn response is also
counted in CNT_ACK_SENT, CNT_CTS_SENT or CNT_BA_SENT, because those count the
responses that the response generator starts.

Error counters
""""""""""""""

CNT_BAD_FCS, CNT_BAD_DELIM and CNT_PHY_ERR count as the error table of this
specification describes: one per MPDU with a bad FCS, one per bad delimiter
that starts a resynchronization, and one per MPDU cut after its delimiter by a
PHY error or an early receive end. An error inside a delimiter or in EOF
padding counts nothing. CNT_NO_BUFFER counts a data or management MPDU that
found no staging space or no free host buffer at its delimiter, once its
frame type is known at its end. Control frames use no host buffer, so an ACK,
block ack or BlockAckReq that arrives while no buffer is free is processed as
usual and not counted. The type is known once the first four octets of the
MPDU have arrived. An MPDU cut by a PHY error or receive end before that has
no type, so it counts in CNT_PHY_ERR alone, whether or not it found space. CNT_ECC_UNCORR counts the uncorrectable staging words
that port reads and the scrub find, in both buffers, so one planted double-bit
error counts once per read of that word. CNT_REPLAY and CNT_MIC_FAIL count
received MPDUs that fail the replay and MIC checks of the crypto unit.
CNT_MIC_FAIL also counts a protected MPDU that the drain completes with
``RXS_MIC`` because it is too short for its security header, one octet and
the MIC.
CNT_DMA_ERR counts host memory requests answered SLVERR or DECERR, one per
failed request: a descriptor burst, a buffer, a buffer ring read, a completion
write, or the data writes of one MPDU. Several of these can end in one cycle, and each
is counted.

Per-category counters
"""""""""""""""""""""

Each of these counters exists once per access category, four words apart in
``ac_e`` order (AC_BK, AC_BE, AC_VI, AC_VO). CNT_TXOP_WON counts the TXOPs that a category
starts after its backoff, not the PPDUs sent inside a TXOP. Every TXOP counts
when the start request of its first frame (a data PPDU, an RTS or a
BlockAckReq) rises, so a start or control frame that is given back before its
request rises counts nothing. CNT_COLLISION
counts internal collisions that the category lost to a higher one.
CNT_RTS_FAIL counts RTS frames answered by no CTS within ACK_TIMEOUT, and
CNT_RESP_TIMEOUT counts ACK and block-ack timeouts, BlockAckReq included.
CNT_FOREIGN counts ACK and block-ack frames that arrived while the category
waited for its response but did not come from the peer of the exchange, and
were ignored.

Per-station counters
""""""""""""""""""""

Station s has seven counters at 0x2000 + 32 x s, one word apart, for s from 0
to the build's stations less one. The eighth word of each station, and every
word past the last station, answers SLVERR.

==========  ==================  ===========================================================
offset      counter             counts
==========  ==================  ===========================================================
0x00        TX_MPDUS            transmit completions with ``TXS_OK``
0x04        TX_OCTETS           MPDU lengths of those completions, MAC header to FCS
0x08        TX_RETRIES          the ``retries`` field of every completion, summed
0x0C        TX_DROPS            transmit completions with any status other than ``TXS_OK``
0x10        BA_MISSED           exchanges that ended without their block ack, ACK or CTS
0x14        RX_MPDUS            receive completions with ``RXS_OK``
0x18        RX_OCTETS           the ``length`` field of those completions, summed
==========  ==================  ===========================================================

The transmit counters count the completions of transmit sessions and of the
category rings. A session completion counts for the station that its session
entry named before the event that completed it. The MPDUs that a write of the
entry drops, and completions of an earlier use of the entry that are still on
their way when you write it again, therefore count for the station the entry
named before the write, which is the station they were sent to. BA_MISSED counts for
the station last written to the transmit session entry. A category ring completion counts for the station
named in the first descriptor of its MPDU, for data and management frames
alike, and TX_OCTETS takes the MPDU as sent, MAC header to FCS. A frame that
solicits no response (``group`` or ``no_ack`` set in its first descriptor)
counts for no station, and neither does a ``TXS_FETCH_ERROR`` completion
whose first descriptor was never read, since its station is not known.
BA_MISSED counts exchanges of transmit sessions only. The receive counters
count every receive completion whose station is known, that is every
completion of a receive session and every other completion with
``station_known`` set, under the station the completion carries.

The counters of all stations are kept in a RAM and updated by a
read-modify-write pipeline that takes one update a cycle. Each source has a
queue of four updates in front of the pipeline, so a transmit completion, a
receive completion and a session timeout can arrive in the same cycle and
each is counted. Host reads and clears go first, then transmit completions,
then session timeouts, then receive completions. Each event waits one
cycle in a holding register before its queue. While the queue of transmit or
receive completions is full, a new event of the same session and station is
added to the held update, up to 255 events in one update. A block ack that
completes a whole window, or a release of a whole window, therefore costs one
or two updates.

The worst load is a receive completion every cycle, each of another station,
while the scoreboard completes one MPDU every four cycles (its highest rate),
sessions time out and the host reads and clears station counters. The
pipeline cannot take all of it, so a receive completion that can neither be
queued nor added to the held update waits before it is written to the
receive completion ring. No event is lost under any load. Under the worst
load the receive completion ring is written at about three completions in
four cycles, and only completions with ``RXS_OK`` of a station in the build
ever wait. The transmit and timeout queues never fill, because each host
request occupies the pipeline for one cycle and the host port has at most
one read and one clear waiting.

After reset the block clears every per-station counter before the register
port opens. This takes one cycle per station, or per transmit session when
there are more sessions than stations.

When a read meets an update
"""""""""""""""""""""""""""

A counter in flops that is read in the cycle of an event returns the value
before the event, and a clear in the cycle of an event leaves the counter at
one. A per-station counter counts an event within 20 cycles of its arrival at
the counters. A read returns every event counted before the pipeline serves
it, and an event still queued at that time is counted after the read, or
after the clear. A read of a counter at 0x0500 to 0x052C answers one cycle
after its address is taken, a read of an error or per-category counter two
cycles after, and a read of a station counter five or six cycles after. A write to a
station counter waits, without taking the next write, while an earlier
station clear has not been served.

Staging ECC
^^^^^^^^^^^

Every word of the transmit and receive staging buffers carries a SECDED code,
and a scrub reads each buffer in the background and corrects single-bit errors
in place. Each error found by a port read or by the scrub makes one record in
an error log and steps a count. These registers set the scrub rate, read the
log and the counts, and let you plant errors to test your error handling.

ECC_SCRUB holds in bits 15:0 the number of clock cycles from one scrub read of
a buffer to the next. Each buffer has its own scrub, which visits its words in
turn and waits for a cycle that the ports leave free, so the interval is a
minimum. A value of 0 stops both scrubs. At the reset value of 256 the scrub
visits all 16,384 words of the large build's receive buffer in about 13 ms.

Reading the error log
"""""""""""""""""""""

Each read of ECC_LOG returns the oldest record that is waiting and removes it
from the log. When the log is empty the read returns 0, with VALID clear. The
same read copies the syndrome of the record it returns into ECC_LOG_SYNDROME,
or 0 when the log was empty, so read ECC_LOG first and then
ECC_LOG_SYNDROME. A write to either register is ignored. Syndrome values are
not specified, apart from being nonzero in the half that had the error.

================  =======  ===============  ==============================================
register          bits     field            meaning
================  =======  ===============  ==============================================
ECC_LOG           13:0     WORD             64-bit word address within its buffer
ECC_LOG           16       RX               1 for the receive buffer, 0 for transmit
ECC_LOG           17       SCRUB            1 when the scrub found the error, 0 for a port read
ECC_LOG           18       UNCORRECTABLE    1 for a double-bit error
ECC_LOG           19       WRITTEN          1 when the scrub wrote the corrected word back
ECC_LOG           31       VALID            1 when the read returned a record
ECC_LOG_SYNDROME  6:0      SYNDROME_LOW     syndrome of the code over data bits 31:0
ECC_LOG_SYNDROME  13:7     SYNDROME_HIGH    syndrome of the code over data bits 63:32
================  =======  ===============  ==============================================

Records of one buffer come out in the order they were logged. When both
buffers have records waiting, transmit records come out first. Up to nine
records can wait, four from each buffer and one more that is held ready for
the next ECC_LOG read. A record made while the four places of its buffer are
full is lost and counted in ECC_LOST, and the records already waiting are
kept. The error behind a lost record is still counted in ECC_COUNTS, and a
scrub still writes the corrected word back. A record that reaches the log in the
same cycle as an ECC_LOG read is returned by the next read. The register port
takes no read in the cycle after an ECC_LOG read that returned a record, while
the next record moves up.

Counts
""""""

The counts are kept by the staging unit. They saturate at 65,535 and only a
reset clears them, so take the difference between two reads.

==========  ======  =============  ==============================================
register    bits    field          meaning
==========  ======  =============  ==============================================
ECC_COUNTS  15:0    CORRECTED      single-bit errors found in both buffers
ECC_COUNTS  31:16   UNCORRECTABLE  double-bit errors found in both buffers
ECC_LOST    15:0    LOST           records lost because the log was full
==========  ======  =============  ==============================================

Each uncorrectable error also sets ECC_UNCORR in IRQ_RAW.

Planting errors
"""""""""""""""

A write to ECC_INJECT arms one error for the next word that the transmit
builder or the receive deaggregator writes to the chosen buffer. That word is
stored with data bit 0, or data bits 0 and 1, inverted.
A port read or scrub of the word then reports a corrected or an uncorrectable
error. Each buffer keeps its own armed error, and a new write for the same
buffer before the armed error is used replaces it.

==========  ======  ======  ======================================================
register    bits    field   meaning
==========  ======  ======  ======================================================
ECC_INJECT  0       RX      1 arms the receive buffer, 0 the transmit buffer
ECC_INJECT  1       DOUBLE  1 flips two bits (uncorrectable), 0 flips one (corrected)
==========  ======  ======  ======================================================
