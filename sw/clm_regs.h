/* Crestone-LMAC register map */

#ifndef CLM_REGS_H
#define CLM_REGS_H

/* Identification */
#define CLM_REG_ID                    0x0000u
#define CLM_REG_VERSION               0x0004u
#define CLM_REG_BUILD                 0x0008u

#define CLM_ID_VALUE                  0x434C4D41u
#define CLM_VERSION_VALUE             0x00010000u
#define CLM_BUILD_LARGE_VALUE         0x01008024u
#define CLM_BUILD_SMALL_VALUE         0x00100812u

#define CLM_BUILD_STREAMS_SHIFT       0
#define CLM_BUILD_STREAMS_MASK        0x0000000Fu
#define CLM_BUILD_SMALL_SHIFT         4
#define CLM_BUILD_SMALL_MASK          0x00000010u
#define CLM_BUILD_BW160_SHIFT         5
#define CLM_BUILD_BW160_MASK          0x00000020u
#define CLM_BUILD_STATIONS_SHIFT      8
#define CLM_BUILD_STATIONS_MASK       0x0000FF00u
#define CLM_BUILD_SESSIONS_SHIFT      16
#define CLM_BUILD_SESSIONS_MASK       0xFFFF0000u

/* Global configuration */
#define CLM_REG_OWN_ADDR_LO           0x0100u
#define CLM_REG_OWN_ADDR_HI           0x0104u
#define CLM_REG_BSSID_LO              0x0108u
#define CLM_REG_BSSID_HI              0x010Cu
#define CLM_REG_CTRL                  0x0110u
#define CLM_REG_BASIC_RATES           0x0114u
#define CLM_REG_RTS_THRESHOLD         0x0118u
#define CLM_REG_RETRY_LIMIT           0x011Cu
#define CLM_REG_MAX_MPDUS             0x0120u
#define CLM_REG_ACK_TIMEOUT           0x0124u
#define CLM_REG_BA_TIMEOUT            0x0128u
#define CLM_REG_BAR_TIMEOUT           0x012Cu
#define CLM_REG_EIFS                  0x0130u
#define CLM_REG_RX_BUF_SIZE           0x0134u
#define CLM_REG_DRR_QUANTUM           0x0138u
#define CLM_REG_EDCA_BK               0x0140u
#define CLM_REG_EDCA_BE               0x0144u
#define CLM_REG_EDCA_VI               0x0148u
#define CLM_REG_EDCA_VO               0x014Cu
#define CLM_REG_EDCA(ac)              (0x0140u + 4u * (unsigned)(ac))

#define CLM_CTRL_TX_ENABLE            0x00000001u
#define CLM_CTRL_RX_ENABLE            0x00000002u
#define CLM_CTRL_ACCEPT_GROUP         0x00000004u

#define CLM_RETRY_SHORT_SHIFT         0
#define CLM_RETRY_SHORT_MASK          0x000000FFu
#define CLM_RETRY_LONG_SHIFT          8
#define CLM_RETRY_LONG_MASK           0x0000FF00u

#define CLM_EDCA_AIFSN_SHIFT          0
#define CLM_EDCA_AIFSN_MASK           0x0000000Fu
#define CLM_EDCA_CWMIN_EXP_SHIFT      4
#define CLM_EDCA_CWMIN_EXP_MASK       0x000000F0u
#define CLM_EDCA_CWMAX_EXP_SHIFT      8
#define CLM_EDCA_CWMAX_EXP_MASK       0x00000F00u
#define CLM_EDCA_TXOP_LIMIT_SHIFT     16
#define CLM_EDCA_TXOP_LIMIT_MASK      0xFFFF0000u

/* Category ring frame lifetime in microseconds, 0 for none */
#define CLM_REG_RING_LIFETIME_BK      0x0160u
#define CLM_REG_RING_LIFETIME_BE      0x0164u
#define CLM_REG_RING_LIFETIME_VI      0x0168u
#define CLM_REG_RING_LIFETIME_VO      0x016Cu
#define CLM_REG_RING_LIFETIME(ac)     (0x0160u + 4u * (unsigned)(ac))

#define CLM_RING_LIFETIME_US_SHIFT    0
#define CLM_RING_LIFETIME_US_MASK     0x0000FFFFu

/* Staging ECC: read ECC_LOG first, it pops a record and captures its syndrome */
#define CLM_REG_ECC_SCRUB             0x0150u
#define CLM_REG_ECC_INJECT            0x0154u
#define CLM_REG_ECC_LOG               0x0418u
#define CLM_REG_ECC_LOG_SYNDROME      0x041Cu
#define CLM_REG_ECC_COUNTS            0x0540u
#define CLM_REG_ECC_LOST              0x0544u

#define CLM_ECC_SCRUB_INTERVAL_SHIFT  0
#define CLM_ECC_SCRUB_INTERVAL_MASK   0x0000FFFFu

#define CLM_ECC_INJECT_RX             0x00000001u
#define CLM_ECC_INJECT_DOUBLE         0x00000002u

#define CLM_ECC_LOG_WORD_SHIFT        0
#define CLM_ECC_LOG_WORD_MASK         0x00003FFFu
#define CLM_ECC_LOG_RX                0x00010000u
#define CLM_ECC_LOG_SCRUB             0x00020000u
#define CLM_ECC_LOG_UNCORRECTABLE     0x00040000u
#define CLM_ECC_LOG_WRITTEN           0x00080000u
#define CLM_ECC_LOG_VALID             0x80000000u

#define CLM_ECC_SYNDROME_LOW_SHIFT    0
#define CLM_ECC_SYNDROME_LOW_MASK     0x0000007Fu
#define CLM_ECC_SYNDROME_HIGH_SHIFT   7
#define CLM_ECC_SYNDROME_HIGH_MASK    0x00003F80u

#define CLM_ECC_CORRECTED_SHIFT       0
#define CLM_ECC_CORRECTED_MASK        0x0000FFFFu
#define CLM_ECC_UNCORRECTABLE_SHIFT   16
#define CLM_ECC_UNCORRECTABLE_MASK    0xFFFF0000u
#define CLM_ECC_LOST_SHIFT            0
#define CLM_ECC_LOST_MASK             0x0000FFFFu

/* TSF: read LO first, it captures HI; write LO first, the HI write loads both */
#define CLM_REG_TSF_LO                0x0200u
#define CLM_REG_TSF_HI                0x0204u

/* Table access window */
#define CLM_REG_TBL_TABLE             0x0300u
#define CLM_REG_TBL_INDEX             0x0304u
#define CLM_REG_TBL_CMD               0x0308u
#define CLM_REG_TBL_STATUS            0x030Cu
#define CLM_REG_TBL_DATA0             0x0310u
#define CLM_REG_TBL_DATA1             0x0314u
#define CLM_REG_TBL_DATA2             0x0318u
#define CLM_REG_TBL_DATA3             0x031Cu
#define CLM_REG_TBL_DATA(n)           (0x0310u + 4u * (unsigned)(n))

#define CLM_TBL_STATION               0u
#define CLM_TBL_TX_SESS               1u
#define CLM_TBL_RX_SESS               2u
#define CLM_TBL_RING                  3u
#define CLM_TBL_KEY                   4u
#define CLM_TBL_KEY_CTRL              5u

/* Key half index: bit 9 selects key octets 16 to 31 */
#define CLM_TBL_KEY_HIGH_HALF         0x00000200u

#define CLM_TBL_CMD_WRITE             0x00000001u
#define CLM_TBL_CMD_READ              0x00000002u
#define CLM_TBL_STATUS_BUSY           0x00000001u
#define CLM_TBL_STATUS_DONE           0x00000002u
#define CLM_TBL_STATUS_ERROR          0x00000004u

/* Entry fields as bit positions in the 128-bit entry (LSB and width) */
#define CLM_STA_QOS_LSB               0
#define CLM_STA_QOS_WIDTH             1
#define CLM_STA_RATE_LDPC_LSB         1
#define CLM_STA_RATE_LDPC_WIDTH       1
#define CLM_STA_RATE_SGI_LSB          2
#define CLM_STA_RATE_SGI_WIDTH        1
#define CLM_STA_RATE_BW_LSB           3
#define CLM_STA_RATE_BW_WIDTH         3
#define CLM_STA_RATE_NSS_M1_LSB       6
#define CLM_STA_RATE_NSS_M1_WIDTH     3
#define CLM_STA_RATE_MCS_LSB          9
#define CLM_STA_RATE_MCS_WIDTH        4
#define CLM_STA_RATE_FORMAT_LSB       13
#define CLM_STA_RATE_FORMAT_WIDTH     2
#define CLM_STA_AMSDU_OK_LSB          15
#define CLM_STA_AMSDU_OK_WIDTH        1
#define CLM_STA_MAX_AMPDU_EXP_LSB     16
#define CLM_STA_MAX_AMPDU_EXP_WIDTH   3
#define CLM_STA_MAX_MPDU_LSB          19
#define CLM_STA_MAX_MPDU_WIDTH        2
#define CLM_STA_AID_LSB               21
#define CLM_STA_AID_WIDTH             12
#define CLM_STA_ADDR_LSB              33
#define CLM_STA_ADDR_WIDTH            48
#define CLM_STA_VALID_LSB             81
#define CLM_STA_VALID_WIDTH           1
#define CLM_STA_TX_KEY_ID_LSB         82
#define CLM_STA_TX_KEY_ID_WIDTH       1

#define CLM_SESS_TIMER_LSB            0
#define CLM_SESS_TIMER_WIDTH          16
#define CLM_SESS_SSN_LSB              16
#define CLM_SESS_SSN_WIDTH            12
#define CLM_SESS_WIN_SIZE_LSB         28
#define CLM_SESS_WIN_SIZE_WIDTH       7
#define CLM_SESS_TID_LSB              35
#define CLM_SESS_TID_WIDTH            4
#define CLM_SESS_STATION_LSB          39
#define CLM_SESS_STATION_WIDTH        7
#define CLM_SESS_VALID_LSB            46
#define CLM_SESS_VALID_WIDTH          1

#define CLM_RING_SIZE_EXP_LSB         0
#define CLM_RING_SIZE_EXP_WIDTH       4
#define CLM_RING_BASE_LSB             4
#define CLM_RING_BASE_WIDTH           40
#define CLM_RING_VALID_LSB            44
#define CLM_RING_VALID_WIDTH          1
#define CLM_RING_HOST_INDEX_LSB       64
#define CLM_RING_HOST_INDEX_WIDTH     16
#define CLM_RING_HW_INDEX_LSB         80
#define CLM_RING_HW_INDEX_WIDTH       16
#define CLM_RING_HALTED_LSB           96
#define CLM_RING_HALTED_WIDTH         1

#define CLM_KEY_TX_PN_LSB             0
#define CLM_KEY_TX_PN_WIDTH           48
#define CLM_KEY_CIPHER_LSB            48
#define CLM_KEY_CIPHER_WIDTH          1
#define CLM_KEY_SPP_AMSDU_LSB         49
#define CLM_KEY_SPP_AMSDU_WIDTH       1
#define CLM_KEY_VALID_LSB             50
#define CLM_KEY_VALID_WIDTH           1
/* Key slot reads only: bits 3:0 of the slot's generation */
#define CLM_KEY_GEN_LSB               51
#define CLM_KEY_GEN_WIDTH             4

/* Interrupts */
#define CLM_REG_IRQ_STATUS            0x0400u
#define CLM_REG_IRQ_MASK              0x0404u
#define CLM_REG_IRQ_RAW               0x0408u
#define CLM_REG_IRQ_ERR_RING          0x040Cu
#define CLM_REG_IRQ_COAL_TX           0x0410u
#define CLM_REG_IRQ_COAL_RX           0x0414u

#define CLM_IRQ_TX_CPL                0x00000001u
#define CLM_IRQ_RX_CPL                0x00000002u
#define CLM_IRQ_DESC_ERR              0x00000004u
#define CLM_IRQ_CPL_WR_ERR            0x00000008u
#define CLM_IRQ_MIC_FAIL              0x00000010u
#define CLM_IRQ_ECC_UNCORR            0x00000020u

#define CLM_IRQ_ERR_RING_SHIFT        0
#define CLM_IRQ_ERR_RING_MASK         0x000001FFu
#define CLM_IRQ_ERR_RING_SEEN         0x80000000u

#define CLM_COAL_COUNT_SHIFT          0
#define CLM_COAL_COUNT_MASK           0x000000FFu
#define CLM_COAL_TIMER_SHIFT          16
#define CLM_COAL_TIMER_MASK           0xFFFF0000u

/* Counters, any write clears */
#define CLM_REG_CNT_BAD_FCS           0x0500u
#define CLM_REG_CNT_BAD_DELIM         0x0504u
#define CLM_REG_CNT_PHY_ERR           0x0508u
#define CLM_REG_CNT_NO_BUFFER         0x050Cu
#define CLM_REG_CNT_DUPLICATE         0x0510u
#define CLM_REG_CNT_RETRY             0x0514u
#define CLM_REG_CNT_DROP              0x0518u
#define CLM_REG_CNT_ACK_SENT          0x051Cu
#define CLM_REG_CNT_CTS_SENT          0x0520u
#define CLM_REG_CNT_BA_SENT           0x0524u
#define CLM_REG_CNT_CTS_NAV           0x0528u
#define CLM_REG_CNT_LATE_START        0x052Cu
#define CLM_REG_CNT_ECC_UNCORR        0x0548u
#define CLM_REG_CNT_REPLAY            0x054Cu
#define CLM_REG_CNT_MIC_FAIL          0x0550u
#define CLM_REG_CNT_DMA_ERR           0x0554u

/* Per-category counters, a is the access category (0 AC_BK to 3 AC_VO) */
#define CLM_REG_CNT_TXOP_WON(a)       (0x0600u + 4u * (unsigned)(a))
#define CLM_REG_CNT_COLLISION(a)      (0x0610u + 4u * (unsigned)(a))
#define CLM_REG_CNT_RTS_FAIL(a)       (0x0620u + 4u * (unsigned)(a))
#define CLM_REG_CNT_RESP_TIMEOUT(a)   (0x0630u + 4u * (unsigned)(a))
#define CLM_REG_CNT_FOREIGN(a)        (0x0640u + 4u * (unsigned)(a))

/* Per-station counters, s is the station table index */
#define CLM_REG_CNT_STA_TX_MPDUS(s)   (0x2000u + 32u * (unsigned)(s))
#define CLM_REG_CNT_STA_TX_OCTETS(s)  (0x2004u + 32u * (unsigned)(s))
#define CLM_REG_CNT_STA_TX_RETRIES(s) (0x2008u + 32u * (unsigned)(s))
#define CLM_REG_CNT_STA_TX_DROPS(s)   (0x200Cu + 32u * (unsigned)(s))
#define CLM_REG_CNT_STA_BA_MISSED(s)  (0x2010u + 32u * (unsigned)(s))
#define CLM_REG_CNT_STA_RX_MPDUS(s)   (0x2014u + 32u * (unsigned)(s))
#define CLM_REG_CNT_STA_RX_OCTETS(s)  (0x2018u + 32u * (unsigned)(s))

/* Ring index registers */
#define CLM_REG_RING_HOST_INDEX(r)    (0x1000u + 8u * (unsigned)(r))
#define CLM_REG_RING_HW_INDEX(r)      (0x1004u + 8u * (unsigned)(r))
#define CLM_RING_INDEX_MASK           0x0000FFFFu

#define CLM_RING_AC(ac)               ((unsigned)(ac))
#define CLM_RING_TX_SESS(s)           (4u + (unsigned)(s))
#define CLM_RING_TX_CPL               260u
#define CLM_RING_RX_BUF               261u
#define CLM_RING_RX_CPL               262u
#define CLM_RING_COUNT                263u

/* Reset values */
#define CLM_RESET_OWN_ADDR_LO         0x00000000u
#define CLM_RESET_OWN_ADDR_HI         0x00000000u
#define CLM_RESET_BSSID_LO            0x00000000u
#define CLM_RESET_BSSID_HI            0x00000000u
#define CLM_RESET_CTRL                0x00000000u
#define CLM_RESET_BASIC_RATES         0x00000015u
#define CLM_RESET_RTS_THRESHOLD       0x0000FFFFu
#define CLM_RESET_RETRY_LIMIT         0x00000407u
#define CLM_RESET_MAX_MPDUS           0x00000040u
#define CLM_RESET_ACK_TIMEOUT         0x0000002Du
#define CLM_RESET_BA_TIMEOUT          0x0000002Du
#define CLM_RESET_BAR_TIMEOUT         0x000003E8u
#define CLM_RESET_EIFS                0x0000005Eu
#define CLM_RESET_RX_BUF_SIZE         0x00003000u
#define CLM_RESET_DRR_QUANTUM         0x00000800u
#define CLM_RESET_EDCA_BK             0x00000A47u
#define CLM_RESET_EDCA_BE             0x00000A43u
#define CLM_RESET_EDCA_VI             0x0BC00432u
#define CLM_RESET_EDCA_VO             0x05E00322u
#define CLM_RESET_RING_LIFETIME_BK    0x00000000u
#define CLM_RESET_RING_LIFETIME_BE    0x00000000u
#define CLM_RESET_RING_LIFETIME_VI    0x00000000u
#define CLM_RESET_RING_LIFETIME_VO    0x00000000u
#define CLM_RESET_ECC_SCRUB           0x00000100u
#define CLM_RESET_IRQ_COAL_TX         0x00000001u
#define CLM_RESET_IRQ_COAL_RX         0x00000001u

#endif
