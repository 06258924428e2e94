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
0x0118      RTS_THRESHOLD          RW      0x0000FFFF    PSDU length in octets above which RTS is sent
0x011C      RETRY_LIMIT            RW      0x00000407    short and long retry limits
0x0120      MAX_MPDUS              RW      0x00000040    most MPDUs in one A-MPDU, 1 to 64
0x0124      ACK_TIMEOUT            RW      0x0000002D    ACK and CTS timeout in microseconds
0x0128      BA_TIMEOUT             RW      0x0000002D    block-ack timeout in microseconds
0x012C      BAR_TIMEOUT            RW      0x000003E8    time in flight without a block ack before a BlockAckReq, microseconds
0x0130      EIFS                   RW      0x0000005E    EIFS in microseconds
0x0134      RX_BUF_SIZE            RW      0x00003000    size of every host receive buffer in octets
0x0138      DRR_QUANTUM            RW      0x00000800    deficit round-robin quantum in microseconds
0x0140      EDCA_BK                RW      0x00000A47    EDCA parameters of AC_BK
0x0144      EDCA_BE                RW      0x00000A43    EDCA parameters of AC_BE
0x0148      EDCA_VI                RW      0x0BC00432    EDCA parameters of AC_VI
0x014C      EDCA_VO                RW      0x05E00322    EDCA parameters of AC_VO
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
0x050C      CNT_NO_BUFFER          RC      0x00000000    MPDUs dropped for lack of staging space or a host buffer
0x0510      CNT_DUPLICATE          RC      0x00000000    duplicate MPDUs received
0x0514      CNT_RETRY              RC      0x00000000    transmitted MPDUs that failed and counted a retry
0x0518      CNT_DROP               RC      0x00000000    transmit MPDUs dropped at the retry limit or lifetime
0x051C      CNT_ACK_SENT           RC      0x00000000    ACK responses started
0x0520      CNT_CTS_SENT           RC      0x00000000    CTS responses started
0x0524      CNT_BA_SENT            RC      0x00000000    block-ack responses started
0x0528      CNT_CTS_NAV            RC      0x00000000    CTS responses withheld because the NAV was busy
0x0540      ECC_COUNTS             RO      0x00000000    corrected and uncorrectable staging words
0x0544      ECC_LOST               RO      0x00000000    staging error records lost to a full log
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

A MAC address is split over two registers. Bits 7:0 of the LO register hold
octet 0, the first octet on air, and bits 15:8 of the HI register hold octet
5. Bits 31:16 of a HI register read zero.

========  ======  ==============  ==============================================
register  bits    field           meaning
========  ======  ==============  ==============================================
CTRL      0       TX_ENABLE       1 lets channel access start transmissions
CTRL      1       RX_ENABLE       1 lets the receiver take PPDUs
CTRL      2       ACCEPT_GROUP    1 accepts group-addressed data frames
BASIC     7:0     RATES           bit n set for nonht_rate_e n (bit 0 is 6 Mb/s)
RETRY     7:0     SHORT           short retry limit
RETRY     15:8    LONG            long retry limit
MAX       6:0     MPDUS           A-MPDU cap, 1 to 64
EDCA      3:0     AIFSN           AIFS number, 2 to 15
EDCA      7:4     CWMIN_EXP       CWmin is 2^CWMIN_EXP - 1
EDCA      11:8    CWMAX_EXP       CWmax is 2^CWMAX_EXP - 1
EDCA      31:16   TXOP_LIMIT      TXOP limit in microseconds, 0 for one PPDU
========  ======  ==============  ==============================================

RTS_THRESHOLD, ACK_TIMEOUT, BA_TIMEOUT, BAR_TIMEOUT, EIFS, RX_BUF_SIZE and
DRR_QUANTUM hold a 16-bit value in bits 15:0. Unused bits of every
configuration register read zero and are ignored on write. The EDCA reset
values are the standard's defaults for a station.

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
TBL_TABLE   2:0     TABLE    0 station, 1 transmit session, 2 receive session, 3 ring
TBL_INDEX   9:0     INDEX    station, session or ring number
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
set, or when the table or index does not exist in this build. A refused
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

Station entry (``sta_entry_t``, 82 bits):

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
43:4     base         ring base address in host memory, 16-octet aligned
44       valid        the ring is in use
79:64    host index   read-only, the last RING_HOST_INDEX value the DMA holds
95:80    hw index     read-only, the DMA's own index
96       halted       read-only, a descriptor read error has halted the ring
=======  ===========  ===========================================================

A ring entry write sets both indices to zero and clears halted, so it is also
how you restart a halted ring.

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
2      DESC_ERR      a descriptor read answered SLVERR or DECERR and its ring halted
3      CPL_WR_ERR    a completion write answered SLVERR or DECERR
4      MIC_FAIL      a received MPDU failed its MIC check
5      ECC_UNCORR    an uncorrectable staging word was read
=====  ============  ==========================================================

IRQ_ERR_RING holds the ring number of the last descriptor read error in bits
8:0, and bit 31 is set once any such error has happened since reset.

IRQ_COAL_TX and IRQ_COAL_RX hold a completion count in bits 7:0 and a timer in
microseconds in bits 31:16. The completion bit is set when COUNT completions
have been written since the bit was last set, or TIMER microseconds (to within
one microsecond) after the first of them, whichever comes first. A COUNT of 0
or 1 sets the bit at every completion, and a TIMER of 0 turns the timer off.

Counters
^^^^^^^^

Each counter is 32 bits and wraps. Any write to a counter clears it. An event
in the same cycle as the clear is counted after it, so the counter then reads
1 and no event is lost.

CNT_ACK_SENT, CNT_CTS_SENT and CNT_BA_SENT count the responses that the
response generator starts, one per response. CNT_CTS_NAV counts RTS frames
addressed to this block that got no CTS because the NAV was set.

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
ECC_LOG_SYNDROME. A write to either register is ignored.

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
full is lost and counted in ECC_LOST. A record that reaches the log in the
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
stored with bit 0, or bits 0 and 1, of the code over data bits 31:0 inverted.
A port read or scrub of the word then reports a corrected or an uncorrectable
error. Each buffer keeps its own armed error, and a new write for the same
buffer before the armed error is used replaces it.

==========  ======  ======  ======================================================
register    bits    field   meaning
==========  ======  ======  ======================================================
ECC_INJECT  0       RX      1 arms the receive buffer, 0 the transmit buffer
ECC_INJECT  1       DOUBLE  1 flips two bits (uncorrectable), 0 flips one (corrected)
==========  ======  ======  ======================================================
