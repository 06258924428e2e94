// Crestone-LMAC shared types

package clm_pkg;

  // Build sizes
  localparam int unsigned SESS_MAX = 256;
  localparam int unsigned STA_W = 7;
  localparam int unsigned SESS_W = 8;
  localparam int unsigned AC_NUM = 4;
  localparam int unsigned TID_W = 4;
  localparam int unsigned SN_W = 12;
  localparam int unsigned SN_MOD = 4096;
  localparam int unsigned WIN_SIZE = 64;
  localparam int unsigned WIN_W = 6;

  // Frames of one category ring held by the transmit scoreboard at a time
  localparam int unsigned RING_WIN = 4;
  localparam int unsigned RING_WIN_W = 2;

  // Restart count of a category ring, wide enough that no count comes back while a completion
  // can wait for room in the completion ring
  localparam int unsigned RING_EPOCH_W = 8;

  // Key slots: 2 x station + key ID, then four group slots
  localparam int unsigned KEY_SLOT_W = 9;
  localparam int unsigned KEY_GEN_W = 8;
  localparam int unsigned PN_W = 48;

  // State of a key slot as the planner sees it
  typedef struct packed {
    logic                 valid;
    logic                 gcmp;     // GCMP-256, else CCMP-128
    logic [KEY_GEN_W-1:0] key_gen;
  } key_state_t;

  function automatic int unsigned build_stations(input bit small_build);
    return small_build ? 8 : 128;
  endfunction

  function automatic int unsigned build_sessions(input bit small_build);
    return small_build ? 16 : 256;
  endfunction

  function automatic int unsigned build_streams(input bit small_build);
    return small_build ? 2 : 4;
  endfunction

  function automatic int unsigned build_tx_stage_bytes(input bit small_build);
    return small_build ? 16 * 1024 : 64 * 1024;
  endfunction

  function automatic int unsigned build_rx_stage_bytes(input bit small_build);
    return small_build ? 32 * 1024 : 128 * 1024;
  endfunction

  // Widest channel of the build (BW_160 covers 80+80 in the large build)
  function automatic logic build_has_160(input bit small_build);
    return !small_build;
  endfunction

  // Air-time constants in 320 MHz cycles
  localparam int unsigned CYC_PER_US = 320;
  localparam int unsigned SIFS_CYC = 16 * CYC_PER_US;
  localparam int unsigned SLOT_CYC = 9 * CYC_PER_US;
  localparam int unsigned SYM_LGI_CYC = 1280;
  localparam int unsigned SYM_SGI_CYC = 1152;
  localparam int unsigned NONHT_PREAMBLE_CYC = 20 * CYC_PER_US;

  // Frame limits in octets
  localparam int unsigned MPDU_MAX_3895 = 3895;
  localparam int unsigned MPDU_MAX_7991 = 7991;
  localparam int unsigned MPDU_MAX_11454 = 11454;
  localparam int unsigned AMPDU_MAX = 1048575;
  localparam int unsigned PSDU_MAX = 4692480;
  localparam int unsigned PPDU_MAX_US = 5484;

  localparam int unsigned PSDU_LEN_W = 23;

  // Decide RTS from a PSDU length. The register's largest value turns RTS off, because a
  // 16-bit threshold could otherwise not keep RTS away from A-MPDUs of more than 65,535 octets.
  localparam logic [15:0] RTS_THRESHOLD_OFF = 16'hFFFF;

  function automatic logic rts_length_above(input logic [PSDU_LEN_W-1:0] length,
                                            input logic [15:0] threshold);
    return (threshold != RTS_THRESHOLD_OFF) && (length > PSDU_LEN_W'(threshold));
  endfunction
  localparam int unsigned MPDU_LEN_W = 14;
  localparam int unsigned CYC_W = 24;
  localparam int unsigned US_W = 16;
  localparam logic [7:0] DELIM_SIGNATURE = 8'h4E;

  // Control frame PSDU lengths
  localparam int unsigned ACK_LEN = 14;
  localparam int unsigned CTS_LEN = 14;
  localparam int unsigned RTS_LEN = 20;
  localparam int unsigned BA_LEN = 32;
  localparam int unsigned BAR_LEN = 24;
  localparam int unsigned FCS_LEN = 4;

  // ---------------------------------------------------------------------
  // PHY interface
  // ---------------------------------------------------------------------

  typedef enum logic [1:0] {
    FMT_NON_HT = 2'd0,
    FMT_VHT    = 2'd2
  } phy_format_e;

  typedef enum logic [2:0] {
    BW_20    = 3'd0,
    BW_40    = 3'd1,
    BW_80    = 3'd2,
    BW_160   = 3'd3,
    BW_80P80 = 3'd4
  } phy_bw_e;

  // Non-HT rates, in the order of the rate table
  typedef enum logic [3:0] {
    RATE_6  = 4'd0,
    RATE_9  = 4'd1,
    RATE_12 = 4'd2,
    RATE_18 = 4'd3,
    RATE_24 = 4'd4,
    RATE_36 = 4'd5,
    RATE_48 = 4'd6,
    RATE_54 = 4'd7
  } nonht_rate_e;

  // Rate selection shared by TXVECTOR, RXVECTOR and air-time requests.
  // For FMT_NON_HT, mcs holds an nonht_rate_e and the other fields are ignored.
  typedef struct packed {
    phy_format_e format;
    logic [3:0]  mcs;
    logic [2:0]  nss_m1;
    phy_bw_e     bw;
    logic        sgi;
    logic        ldpc;
  } phy_rate_t;

  typedef struct packed {
    phy_rate_t             rate;
    logic [19:0]           apep_length;
    logic [PSDU_LEN_W-1:0] psdu_length;
    logic                  sifs_start;
    logic [7:0]            tx_power;
  } txvector_t;

  typedef struct packed {
    phy_rate_t             rate;
    logic [PSDU_LEN_W-1:0] psdu_length;
    logic signed [7:0]     rssi;
  } rxvector_t;

  typedef enum logic [2:0] {
    RXEND_OK           = 3'd0,
    RXEND_FORMAT_ERR   = 3'd1,
    RXEND_CARRIER_LOST = 3'd2,
    RXEND_UNSUPPORTED  = 3'd3,
    RXEND_DECODE_ERR   = 3'd4
  } rxend_error_e;

  // ---------------------------------------------------------------------
  // Host bus
  // ---------------------------------------------------------------------

  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;

  // Read and write IDs, one per client
  localparam logic [AXI_ID_W-1:0] AXI_ID_DESC = 4'd0;
  localparam logic [AXI_ID_W-1:0] AXI_ID_TX_DATA = 4'd1;
  localparam logic [AXI_ID_W-1:0] AXI_ID_RX_RING = 4'd2;
  localparam logic [AXI_ID_W-1:0] AXI_ID_RX_DATA = 4'd0;
  localparam logic [AXI_ID_W-1:0] AXI_ID_TX_CPL = 4'd1;
  localparam logic [AXI_ID_W-1:0] AXI_ID_RX_CPL = 4'd2;

  typedef enum logic [1:0] {
    AXI_RESP_OKAY   = 2'd0,
    AXI_RESP_EXOKAY = 2'd1,
    AXI_RESP_SLVERR = 2'd2,
    AXI_RESP_DECERR = 2'd3
  } axi_resp_e;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic [3:0]            cache;
    logic [2:0]            prot;
  } axi_ax_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } axi_w_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    axi_resp_e           resp;
  } axi_b_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_DATA_W-1:0] data;
    axi_resp_e             resp;
    logic                  last;
  } axi_r_t;

  localparam int unsigned REG_ADDR_W = 16;

  typedef struct packed {
    logic [REG_ADDR_W-1:0] addr;
    logic [2:0]            prot;
  } axil_ax_t;

  typedef struct packed {
    logic [31:0] data;
    logic [3:0]  strb;
  } axil_w_t;

  typedef struct packed {
    logic [31:0] data;
    axi_resp_e   resp;
  } axil_r_t;

  // ---------------------------------------------------------------------
  // Air-time unit
  // ---------------------------------------------------------------------

  localparam int unsigned AT_CLIENTS = 3;
  localparam int unsigned AT_CLIENT_RESP = 0;
  localparam int unsigned AT_CLIENT_CHAN = 1;
  localparam int unsigned AT_CLIENT_AGG = 2;
  localparam int unsigned AT_TAG_W = 4;

  typedef enum logic [1:0] {
    AT_OP_TIME    = 2'd0,  // PPDU time of a PSDU length
    AT_OP_FIT     = 2'd1,  // largest PSDU within a time budget
    AT_OP_DUR_ADD = 2'd2,  // Duration = ceil_us(extra + PPDU time)
    AT_OP_DUR_SUB = 2'd3   // Duration = ceil_us(max(0, extra - PPDU time))
  } at_op_e;

  typedef struct packed {
    at_op_e                op;
    logic [AT_TAG_W-1:0]   tag;
    phy_rate_t             rate;
    logic [PSDU_LEN_W-1:0] length;  // PSDU octets (TIME, DUR_*)
    logic [CYC_W-1:0]      cycles;  // budget (FIT) or extra time (DUR_*)
  } at_req_t;

  typedef struct packed {
    logic [AT_TAG_W-1:0]   tag;
    logic [15:0]           nsym;
    logic [CYC_W-1:0]      ppdu_cycles;  // preamble plus data symbols
    logic [PSDU_LEN_W-1:0] psdu_padded;  // VHT PSDU filling N_SYM, else length
    logic [PSDU_LEN_W-1:0] fit_length;   // AT_OP_FIT result, 0 if nothing fits
    logic [US_W-1:0]       duration_us;  // AT_OP_DUR_* result
  } at_rsp_t;

  // ---------------------------------------------------------------------
  // Configuration and tables
  // ---------------------------------------------------------------------

  typedef enum logic [1:0] {
    AC_BK = 2'd0,
    AC_BE = 2'd1,
    AC_VI = 2'd2,
    AC_VO = 2'd3
  } ac_e;

  typedef struct packed {
    logic [3:0]  aifsn;
    logic [3:0]  cwmin_exp;
    logic [3:0]  cwmax_exp;
    logic [15:0] txop_limit_us;  // 0: one PPDU, PPDU limit applies
  } edca_cfg_t;

  typedef struct packed {
    logic [47:0]            own_addr;
    logic [47:0]            bssid;
    logic [7:0]             basic_rates;        // bit per nonht_rate_e
    logic                   tx_enable;
    logic                   rx_enable;
    logic                   accept_group;
    logic [15:0]            rts_threshold;      // PSDU octets
    logic [7:0]             short_retry_limit;
    logic [7:0]             long_retry_limit;
    logic [6:0]             max_mpdus;          // A-MPDU cap, 1 to 64
    logic [15:0]            ack_timeout_us;
    logic [15:0]            ba_timeout_us;
    logic [15:0]            bar_timeout_us;     // in flight without block ack
    logic [15:0]            eifs_us;
    logic [15:0]            rx_buf_size;        // octets per host receive buffer
    edca_cfg_t [AC_NUM-1:0] edca;
    logic [15:0]            drr_quantum_us;
    logic [AC_NUM-1:0][15:0] ring_lifetime_us;  // category ring frame lifetime, 0 for none
  } cfg_t;

  typedef enum logic [1:0] {
    MAX_MPDU_3895  = 2'd0,
    MAX_MPDU_7991  = 2'd1,
    MAX_MPDU_11454 = 2'd2
  } max_mpdu_e;

  // Station table entry
  typedef struct packed {
    logic        tx_key_id;      // pairwise key ID of transmitted frames
    logic        valid;
    logic [47:0] addr;
    logic [11:0] aid;
    max_mpdu_e   max_mpdu;
    logic [2:0]  max_ampdu_exp;  // A-MPDU limit 2^(13+exp)-1 octets
    logic        amsdu_ok;
    phy_rate_t   rate;           // data rate toward the peer
    logic        qos;
  } sta_entry_t;

  // Transmit session entry
  typedef struct packed {
    logic             valid;
    logic [STA_W-1:0] station;
    logic [TID_W-1:0] tid;
    logic [WIN_W:0]   win_size;     // 1 to 64
    logic [SN_W-1:0]  ssn;
    logic [15:0]      lifetime_us;  // 0: no limit
  } tx_sess_entry_t;

  // Receive session entry
  typedef struct packed {
    logic             valid;
    logic [STA_W-1:0] station;
    logic [TID_W-1:0] tid;
    logic [WIN_W:0]   win_size;
    logic [SN_W-1:0]  ssn;
    logic [15:0]      hole_timeout_us;
  } rx_sess_entry_t;

  // Host ring entry (transmit, receive buffer and completion rings)
  typedef struct packed {
    logic                  valid;
    logic [AXI_ADDR_W-1:0] base;
    logic [3:0]            size_exp;     // 2^size_exp entries, 4 to 15
  } ring_entry_t;

  typedef enum logic [2:0] {
    TBL_STATION  = 3'd0,
    TBL_TX_SESS  = 3'd1,
    TBL_RX_SESS  = 3'd2,
    TBL_RING     = 3'd3,
    TBL_KEY      = 3'd4,  // key halves, index {half, slot}
    TBL_KEY_CTRL = 3'd5   // key slot control, writes the slot whole
  } table_e;

  localparam int unsigned TBL_DATA_W = 128;
  localparam int unsigned TBL_INDEX_W = 10;

  typedef struct packed {
    table_e                 table_id;
    logic [TBL_INDEX_W-1:0] index;
    logic [TBL_DATA_W-1:0]  data;
  } tbl_wr_t;

  // ---------------------------------------------------------------------
  // Host descriptors and completions (layouts in the interface spec)
  // ---------------------------------------------------------------------

  typedef enum logic [1:0] {
    KIND_QOS_DATA = 2'd0,
    KIND_DATA     = 2'd1,
    KIND_MGMT     = 2'd2
  } frame_kind_e;

  // Transmit descriptor, 32 octets, octet 0 in bits 7:0
  typedef struct packed {
    logic [31:0]           cookie;
    logic [31:0]           reserved3;
    logic [47:0]           sa;
    logic [13:0]           reserved2;
    logic [1:0]            key_id;        // group key ID of a group-addressed frame
    logic [47:0]           da;
    logic [3:0]            mgmt_subtype;
    logic [3:0]            tid;
    logic [STA_W-1:0]      station;
    logic                  reserved1;
    logic [15:0]           buf_len;
    logic [AXI_ADDR_W-1:0] buf_addr;
    logic                  ht_control;
    logic                  no_ack;
    logic                  group;
    frame_kind_e           kind;
    logic                  last;
    logic                  first;
    logic                  reserved0;
  } tx_desc_t;

  typedef enum logic [3:0] {
    TXS_OK           = 4'd0,
    TXS_RETRY_LIMIT  = 4'd1,
    TXS_LIFETIME     = 4'd2,
    TXS_FETCH_ERROR  = 4'd3,
    TXS_KEY_REPLACED = 4'd4,
    TXS_ECC          = 4'd5,
    TXS_TOO_LONG     = 4'd6,
    TXS_GROUP_SENT   = 4'd7
  } tx_status_e;

  // Transmit completion, 16 octets
  typedef struct packed {
    logic [31:0]     tsf_low;
    logic [15:0]     reserved1;
    logic [15:0]     msdus;
    logic            phase;
    logic [1:0]      reserved0;
    logic [8:0]      ring;
    logic [3:0]      retries;
    tx_status_e      status;
    logic [SN_W-1:0] sn;
    logic [31:0]     cookie;
  } tx_cpl_t;

  typedef enum logic [3:0] {
    RXS_OK          = 4'd0,
    RXS_WRITE_ERR   = 4'd1,
    RXS_MIC         = 4'd2,
    RXS_REPLAY      = 4'd3,
    RXS_ECC         = 4'd4,
    RXS_FLUSHED     = 4'd5,
    RXS_KEY_OLD     = 4'd6,
    RXS_TOO_LONG    = 4'd7,
    RXS_NO_KEY      = 4'd8,  // protected, and its key slot is missing or not valid
    RXS_UNPROTECTED = 4'd9,  // unprotected data from a station with a pairwise key
    RXS_RING_ERR    = 4'd10  // buffer ring entry read failed, no MPDU
  } rx_status_e;

  // Receive completion, 16 octets
  typedef struct packed {
    logic [31:0]           tsf_low;
    logic [7:0]            reserved3;
    logic signed [7:0]     rssi;
    logic [1:0]            reserved2;
    phy_rate_t             rate;
    logic [SN_W-1:0]       sn;
    logic [TID_W-1:0]      tid;
    logic                  station_known;
    logic [STA_W-1:0]      station;
    logic                  phase;
    logic [1:0]            reserved0;
    logic                  in_session;
    rx_status_e            status;
    logic [1:0]            reserved;
    logic [MPDU_LEN_W-1:0] length;
    logic [15:0]           buf_index;
  } rx_cpl_t;

  // Receive buffer ring entry, 16 octets, written by the host
  typedef struct packed {
    logic [63:0] reserved1;
    logic [15:0] reserved0;
    logic [15:0] buf_index;
    logic [31:0] addr_high;  // bits 39:32 used
    logic [31:0] addr_low;
  } rx_buf_entry_t;

  // ---------------------------------------------------------------------
  // Transmit path
  // ---------------------------------------------------------------------

  // A session counts the writes of its entry, so that an event of an earlier setup is told
  // apart. Category rings keep count 0.
  localparam int unsigned SESS_GEN_W = 4;

  // Transmit queue: a category ring or a session
  typedef struct packed {
    logic              is_session;
    logic [SESS_W-1:0] session;     // session, or ac_e in bits 1:0
  } queue_t;

  // Transmit session entry write held from the register port's take until every unit has it
  typedef struct packed {
    logic              valid;
    logic              all;      // two writes overlap, so every session is held
    logic [SESS_W-1:0] session;
  } sess_hold_t;

  function automatic logic sess_held(input sess_hold_t hold, input queue_t txq);
    return hold.valid && txq.is_session && (hold.all || (hold.session == txq.session));
  endfunction

  // Doorbell and queue state toward channel access
  typedef struct packed {
    queue_t           txq;
    logic [STA_W-1:0] station;
    ac_e              ac;
    logic             has_work;
  } queue_event_t;

  // One MPDU of a plan
  typedef struct packed {
    logic [SN_W-1:0]       sn;
    logic [MPDU_LEN_W-1:0] mpdu_len;    // MAC header to FCS
    logic [1:0]            pad;         // to 4 octets, last subframe included
    logic [15:0]           desc_index;  // first descriptor in its ring
    logic [5:0]            msdus;
    logic                  retry;
    logic [PN_W-1:0]       pn;
    logic [KEY_SLOT_W-1:0] key_slot;
    logic [KEY_GEN_W-1:0]  key_gen;
  } plan_mpdu_t;

  // Head plan summary toward channel access
  typedef struct packed {
    queue_t           txq;
    txvector_t        txvector;
    logic [15:0]      duration_us;
    logic [CYC_W-1:0] ppdu_cycles;
    logic             needs_rts;
    logic             needs_ba;     // A-MPDU soliciting a block ack
    logic             needs_ack;
    logic [6:0]       mpdus;
    logic [STA_W-1:0] station;      // peer of a session plan
    logic [TID_W-1:0] tid;          // TID of a session plan
    logic [SN_W-1:0]  ssn;          // first MPDU, the window SN of a ring frame
  } plan_info_t;

  // Control frame into the framer (ACK, CTS, block ack, RTS, BlockAckReq)
  typedef enum logic [2:0] {
    CTRL_ACK = 3'd0,
    CTRL_CTS = 3'd1,
    CTRL_BA  = 3'd2,
    CTRL_RTS = 3'd3,
    CTRL_BAR = 3'd4
  } ctrl_kind_e;

  typedef struct packed {
    ctrl_kind_e       kind;
    txvector_t        txvector;
    logic [15:0]      duration_us;
    logic [47:0]      ra;
    logic [47:0]      ta;
    logic [TID_W-1:0] tid;
    logic [SN_W-1:0]  ssn;
    logic [63:0]      bitmap;
    logic [STA_W-1:0] station;  // receiver of an RTS or BlockAckReq, looked up for its RA
    queue_t           txq;      // session of an RTS's plan or of a BlockAckReq, zero in a response
    logic             held;     // txq was held by a session write while the frame waited
  } ctrl_frame_t;

  // Transmit scoreboard events from the framer and receiver
  typedef enum logic [2:0] {
    TBA_EV_BITMAP   = 3'd0,  // block ack or ACK merged
    TBA_EV_SENT     = 3'd1,  // MPDU on air
    TBA_EV_LATE     = 3'd2,  // sent as zero-length delimiters
    TBA_EV_TIMEOUT  = 3'd3,  // response timeout for the session
    TBA_EV_ERROR    = 3'd4,  // fetch error or key replaced
    TBA_EV_RTS_FAIL = 3'd6,  // no CTS, charged to the plan's MPDUs
    TBA_EV_UNSENT   = 3'd7   // planned, plan discarded before it went on air
  } tba_event_e;

  // Length of an MPDU, MAC header to FCS, with the security octets it includes
  typedef struct packed {
    logic [MPDU_LEN_W-1:0] mpdu_len;
    logic [1:0]            sec_words;  // security octets in mpdu_len, 8-octet units
  } mpdu_size_t;

  typedef struct packed {
    tba_event_e            kind;
    queue_t                txq;
    logic [SN_W-1:0]       ssn;     // bitmap start, or the MPDU's SN
    logic [63:0]           bitmap;
    tx_status_e            status;
    mpdu_size_t            size;    // as framed, with a sent report
    logic [SESS_GEN_W-1:0] gen;     // setup count of the plan, with a planner or framer report
  } tba_event_t;

  // ---------------------------------------------------------------------
  // Receive path
  // ---------------------------------------------------------------------

  typedef enum logic [3:0] {
    RXF_DATA     = 4'd0,
    RXF_QOS_DATA = 4'd1,
    RXF_MGMT     = 4'd2,
    RXF_RTS      = 4'd3,
    RXF_CTS      = 4'd4,
    RXF_ACK      = 4'd5,
    RXF_BA       = 4'd6,
    RXF_BAR      = 4'd7,
    RXF_CF_END   = 4'd8,
    RXF_OTHER    = 4'd9
  } rx_frame_e;

  // Header summary of one received MPDU
  typedef struct packed {
    rx_frame_e         frame;
    logic [15:0]       duration;
    logic [47:0]       ra;
    logic [47:0]       ta;
    logic              to_us;
    logic              group;
    logic              sta_hit;
    logic [STA_W-1:0]  station;
    logic [TID_W-1:0]  tid;
    logic [SN_W-1:0]   sn;
    logic              retry;
    logic              protected_frame;
    logic [1:0]        ack_policy;
    logic              sess_hit;
    logic [SESS_W-1:0] session;
  } rx_hdr_t;

  // Reorder offer and answer
  typedef enum logic [1:0] {
    ROR_STORE     = 2'd0,
    ROR_DUPLICATE = 2'd1,
    ROR_OLD       = 2'd2,
    ROR_REFUSE    = 2'd3
  } ror_answer_e;

  // Summary at receive end toward the response generator
  typedef struct packed {
    rxvector_t         rxvector;
    logic              vht;
    logic              any_good;    // at least one good MPDU
    logic              ack_needed;  // single MPDU, normal ack policy
    logic              ba_needed;   // A-MPDU soliciting a block ack
    logic              rts_to_us;
    logic              bar_to_us;
    logic [15:0]       duration;    // Duration of the soliciting frame
    logic [47:0]       ta;
    logic              sess_hit;
    logic [SESS_W-1:0] session;
    logic [TID_W-1:0]  tid;
    logic [SN_W-1:0]   bar_ssn;
    logic              error;       // erroneous reception, EIFS
  } rx_end_info_t;

  // Received control frame toward the transmit side
  typedef struct packed {
    rx_frame_e        frame;    // RXF_CTS, RXF_ACK or RXF_BA
    logic [47:0]      ta;
    logic             sta_hit;
    logic [STA_W-1:0] station;
    logic [TID_W-1:0] tid;
    logic [SN_W-1:0]  ssn;
    logic [63:0]      bitmap;
  } rx_ctrl_t;

  // PN of an MPDU, taken when it is first built
  typedef struct packed {
    logic                  pn_valid;
    logic [KEY_SLOT_W-1:0] key_slot;
    logic [KEY_GEN_W-1:0]  key_gen;
    logic [PN_W-1:0]       pn;
  } mpdu_key_t;

  // Per-MPDU record of the transmit scoreboard, its key fields last
  typedef struct packed {
    logic [31:0]           cookie;      // cookie of the first descriptor
    logic [15:0]           desc_index;  // first descriptor in its ring
    logic [5:0]            msdus;       // descriptors of the MPDU
    logic [MPDU_LEN_W-1:0] mpdu_len;
    logic [1:0]            sec_words;   // security octets in mpdu_len, 8-octet units
    logic                  on_air;      // sent at least once
    logic [15:0]           expiry_us;   // TSF bits 15:0 at which it expires
    logic                  no_expiry;
    mpdu_key_t             key;
  } mpdu_rec_t;

  // Plan request from channel access to the planner
  typedef struct packed {
    ac_e              ac;
    queue_t           txq;
    logic [CYC_W-1:0] budget_cycles;  // air time left for the PPDU
    logic             continuation;   // inside a TXOP, SIFS after a response
  } plan_req_t;

  // Start of a ready plan
  typedef struct packed {
    ac_e  ac;
    logic with_rts;
    logic sifs_start;
  } plan_start_t;

  // Transmit end report from the framer
  typedef struct packed {
    ac_e        ac;
    logic       ctrl;       // control frame, not a plan
    ctrl_kind_e ctrl_kind;
    logic       aborted;    // the PHY ended the PPDU early
    logic       withdrawn;  // start request withdrawn before the PHY took it
  } tx_end_t;

  // Descriptor fetch
  typedef struct packed {
    queue_t      txq;
    logic [15:0] index;    // ring index of the first descriptor
    logic [3:0]  count;    // 1 to 8
    logic        refetch;  // index given, else next new descriptors
    logic        planned;  // slots of an MPDU already planned, with refetch
  } desc_req_t;

  typedef struct packed {
    queue_t      txq;
    logic [15:0] index;
    tx_desc_t    desc;
    logic        error;  // SLVERR or DECERR on the read, or no descriptor
    logic        empty;  // no descriptor read: ring empty, disabled or fetch held
    logic        last;   // last of the request
  } desc_rsp_t;

  // Buffer data fetch
  localparam int unsigned DATA_TAG_W = 4;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [15:0]           len;
    logic [DATA_TAG_W-1:0] tag;
  } data_req_t;

  typedef struct packed {
    logic [127:0]          data;
    logic [4:0]            bytes;  // valid octets from bit 0, 1 to 16
    logic [DATA_TAG_W-1:0] tag;
    logic                  error;
    logic                  last;
  } data_rsp_t;

  // Transmit staging block pool
  localparam int unsigned STG_BLOCK_BYTES = 256;
  localparam int unsigned STG_BLOCK_W = 9;  // up to 512 blocks
  localparam int unsigned STG_WORD_W = 5;  // 32 words of 8 octets

  typedef struct packed {
    logic [STG_BLOCK_W-1:0] block;
    logic [STG_WORD_W-1:0]  word;
  } stg_tx_addr_t;

  typedef struct packed {
    logic [63:0] data;
    logic        uncorrectable;
  } stg_rd_t;

  // Transmit completion request toward the DMA
  typedef struct packed {
    queue_t      txq;
    logic [15:0]           desc_index;
    logic [5:0]            msdus;
    logic [MPDU_LEN_W-1:0] mpdu_len;  // MAC header to FCS, for the station counters
    logic                  station_known;  // category ring frame counted for station
    logic [STA_W-1:0]      station;
    logic [RING_EPOCH_W-1:0] ring_epoch;   // category ring restarts seen when it resolved
    logic [SESS_GEN_W-1:0] session_gen;  // setup count of a session MPDU
    logic [SN_W-1:0]       window_sn;    // session window start before the event that resolved it
    tx_cpl_t               cpl;
  } tx_cpl_req_t;

  // Receive staging entry header, written last at the entry start
  typedef struct packed {
    logic [MPDU_LEN_W-1:0] length;
    logic                  skip;             // drain returns no buffer
    logic                  in_session;
    logic [SESS_W-1:0]     session;
    logic [STA_W-1:0]      station;
    logic [TID_W-1:0]      tid;
    logic [SN_W-1:0]       sn;
    logic                  protected_frame;
    logic signed [7:0]     rssi;
    logic [SESS_GEN_W-1:0] session_gen;      // setup count of the session
    logic                  station_known;    // station names a station table entry
    logic [2:0]            reserved;
  } rx_stage_hdr_t;

  // Reorder engine requests
  typedef enum logic [1:0] {
    ROR_REQ_OFFER  = 2'd0,  // read-only prediction at sequence control
    ROR_REQ_COMMIT = 2'd1,  // good FCS: classify again and act
    ROR_REQ_BAR    = 2'd2
  } ror_req_e;

  typedef struct packed {
    ror_req_e          kind;
    logic [SESS_W-1:0] session;
    logic [SN_W-1:0]   sn;
  } ror_req_t;

  // Drain result for a session MPDU
  typedef struct packed {
    logic [SESS_W-1:0]     session;
    logic [SN_W-1:0]       sn;
    logic [15:0]           buf_index;
    logic [MPDU_LEN_W-1:0] length;
    rx_status_e            status;
    logic [SESS_GEN_W-1:0] session_gen;
    logic [STA_W-1:0]      station;
    logic [TID_W-1:0]      tid;
    phy_rate_t             rate;
    logic signed [7:0]     rssi;
    logic [31:0]           tsf_low;
  } ror_result_t;

  // NAV update from a frame addressed elsewhere
  typedef struct packed {
    logic [15:0] duration_us;
    logic        rts;
    logic        cf_end;
  } nav_update_t;

  // ---------------------------------------------------------------------
  // Host DMA
  // ---------------------------------------------------------------------

  // Ring numbers: transmit queues first, then the three host rings
  localparam int unsigned RING_W = 9;
  localparam int unsigned RING_INDEX_W = 16;
  localparam logic [RING_W-1:0] RING_TX_CPL = 9'd260;
  localparam logic [RING_W-1:0] RING_RX_BUF = 9'd261;
  localparam logic [RING_W-1:0] RING_RX_CPL = 9'd262;

  // Ring table read data
  typedef struct packed {
    logic [30:0]             reserved1;
    logic                    halted;
    logic [RING_INDEX_W-1:0] hw_index;
    logic [RING_INDEX_W-1:0] host_index;
    logic [18:0]             reserved0;
    ring_entry_t             ring;
  } dma_ring_rd_t;

  // Event bits of dma_reg_event
  localparam int unsigned DMA_EV_W = 7;
  localparam int unsigned DMA_EV_TX_CPL = 0;  // transmit completion written
  localparam int unsigned DMA_EV_RX_CPL = 1;  // receive completion written
  localparam int unsigned DMA_EV_DESC_ERR = 2;  // descriptor read error, ring halted
  localparam int unsigned DMA_EV_CPL_WR_ERR = 3;  // completion write error
  localparam int unsigned DMA_EV_TX_DATA_ERR = 4;  // buffer read error
  localparam int unsigned DMA_EV_RX_DATA_ERR = 5;  // receive data write error
  localparam int unsigned DMA_EV_RX_RING_ERR = 6;  // buffer ring read error, ring halted

  // BlockAckReq due, from the transmit scoreboard to channel access
  typedef struct packed {
    ac_e              ac;
    queue_t           txq;
    logic [STA_W-1:0] station;
    logic [TID_W-1:0] tid;
    logic [SN_W-1:0]  ssn;
  } bar_req_t;

  // Event bits of dag_reg_event
  localparam int unsigned DAG_EV_W = 9;
  localparam int unsigned DAG_EV_BAD_DELIM = 0;  // delimiter failed, resync started
  localparam int unsigned DAG_EV_BAD_FCS = 1;  // MPDU with a bad FCS
  localparam int unsigned DAG_EV_CUT = 2;  // MPDU cut by receive end or PHY error
  localparam int unsigned DAG_EV_NO_SPACE = 3;  // no staging space or host buffer
  localparam int unsigned DAG_EV_DUPLICATE = 4;  // duplicate or old MPDU, not stored
  localparam int unsigned DAG_EV_REFUSED = 5;  // reorder slot still held
  localparam int unsigned DAG_EV_STORED = 6;  // MPDU committed to staging
  localparam int unsigned DAG_EV_PHY_ERROR = 7;  // receive end with an error code
  localparam int unsigned DAG_EV_OTHER_BSS = 8;  // group data of another BSS, dropped

  // Receive deaggregator counter events, one cycle each
  typedef struct packed {
    logic                  bad_delim;   // delimiter failed, resync started
    logic                  bad_fcs;     // MPDU with a bad FCS
    logic                  cut;         // MPDU cut by receive end or PHY error
    logic                  phy_error;   // receive end with an error code
    logic                  no_space;    // no staging space or host buffer
    logic                  duplicate;   // duplicate or old MPDU, not stored
    logic                  refused;     // reorder slot still held
    logic                  other_bss;   // group data of another BSS, dropped
    logic                  stored;      // MPDU committed to staging
    logic                  mpdu_valid;  // good MPDU from a known station
    logic [STA_W-1:0]      station;     // with mpdu_valid
    logic [MPDU_LEN_W-1:0] octets;      // with mpdu_valid, FCS included
  } dag_event_t;

  // Receive reorder counter events, one cycle each
  typedef struct packed {
    logic released;      // MPDU completed in sequence order
    logic hole_flushed;  // a hole timeout moved the head
    logic stale_result;  // drain result of an earlier setup, completed as flushed
  } ror_event_t;

  // Event bits of rsp_reg_event
  localparam int unsigned RSP_EV_W = 4;
  localparam int unsigned RSP_EV_ACK = 0;  // ACK started
  localparam int unsigned RSP_EV_CTS = 1;  // CTS started
  localparam int unsigned RSP_EV_BA = 2;  // block ack started
  localparam int unsigned RSP_EV_CTS_NAV = 3;  // CTS withheld, NAV busy

  // Transmit aggregator and scoreboard exchange at planning
  typedef struct packed {
    logic                  last;    // end of the retries, no MPDU in this beat
    logic [SN_W-1:0]       sn;
    logic [SN_W-1:0]       air_sn;  // SN sent on air, a flow SN for a category ring frame
    mpdu_rec_t             rec;
    logic [SESS_GEN_W-1:0] gen;     // setup count of the plan
  } tba_retry_t;

  typedef struct packed {
    logic [SN_W-1:0] next_sn;  // first new SN
    logic [WIN_W:0]  count;    // new SNs allowed inside the window
  } tba_room_t;

  typedef struct packed {
    queue_t                txq;
    logic [SN_W-1:0]       sn;
    logic [SN_W-1:0]       air_sn;
    mpdu_rec_t             rec;
    logic                  station_known;  // category ring frame counted for station
    logic [STA_W-1:0]      station;
    logic [SESS_GEN_W-1:0] gen;            // setup count of the plan
  } tba_new_t;

  // PN taken by the builder, written into the MPDU's record
  typedef struct packed {
    queue_t          txq;
    logic [SN_W-1:0] sn;
    mpdu_key_t       key;
  } tba_key_t;

  // Event bits of tba_reg_event, cry_reg_event and stg_reg_event
  localparam int unsigned TBA_REG_EV_W = 2;
  localparam int unsigned TBA_REG_EV_RETRY = 0;  // MPDU failed and counted a retry
  localparam int unsigned TBA_REG_EV_DROP = 1;  // MPDU dropped at the retry limit or lifetime
  localparam int unsigned CRY_REG_EV_W = 1;
  localparam int unsigned CRY_REG_EV_MIC_FAIL = 0;  // received MPDU failed its MIC
  localparam int unsigned STG_REG_EV_W = 1;
  localparam int unsigned STG_REG_EV_ECC_UNCORR = 0;  // uncorrectable staging word read

  // Staging error log record
  localparam int unsigned STG_RX_WORD_W = 14;  // 128 KB of 64-bit words

  typedef struct packed {
    logic                     rx;             // receive buffer, else transmit
    logic                     scrub;          // found by the scrub, else by a port read
    logic [STG_RX_WORD_W-1:0] word;           // word address in its buffer
    logic [13:0]              syndrome;       // 13:7 for data 63:32, 6:0 for data 31:0
    logic                     uncorrectable;
    logic                     written;        // corrected in place by the scrub
  } stg_err_log_t;

  // Security facts of a received data MPDU, from its MAC and security headers
  typedef struct packed {
    logic                  data_frame;     // data or QoS data
    logic                  decrypt;        // protected data frame
    logic                  key_found;      // the key ID names a slot of the build
    logic [KEY_SLOT_W-1:0] key_slot;
    logic [PN_W-1:0]       pn;
    logic [5:0]            header_octets;  // MAC header, security header excluded
  } rx_security_t;

  // Receive entry fields kept in flops beside the staging header word
  typedef struct packed {
    phy_rate_t    rate;
    logic [31:0]  tsf_low;   // TSF at the receive start
    rx_security_t security;
  } rx_stage_info_t;

  // Staging ECC pulses, one cycle each
  typedef struct packed {
    logic tx_corrected;
    logic tx_uncorrectable;
    logic rx_corrected;
    logic rx_uncorrectable;
    logic log_lost;  // a record found the log full
  } stg_ecc_event_t;

  // Host DMA error pulses, one cycle each
  typedef struct packed {
    logic desc_read_err;      // descriptor read answered SLVERR or DECERR
    logic tx_data_read_err;   // transmit buffer read error
    logic rx_ring_read_err;   // receive buffer ring read error
    logic rx_data_write_err;  // receive data write error
    logic tx_cpl_write_err;   // transmit completion write error
    logic rx_cpl_write_err;   // receive completion write error
  } dma_err_event_t;

  // DMA and staging events toward the error counters
  typedef struct packed {
    dma_err_event_t dma;
    stg_ecc_event_t ecc;
  } host_event_t;

  // Transmit scoreboard window entry and session word
  typedef enum logic [2:0] {
    ENTRY_IDLE     = 3'd0,
    ENTRY_QUEUED   = 3'd1,
    ENTRY_INFLIGHT = 3'd2,
    ENTRY_FAILED   = 3'd3,
    ENTRY_ACKED    = 3'd4,
    ENTRY_DROPPED  = 3'd5,
    ENTRY_UNSENT   = 3'd6,  // back for retry, never on air
    ENTRY_LATE     = 3'd7   // sent as zero-length delimiters, its PPDU not yet answered
  } tba_entry_state_e;

  typedef struct packed {
    tba_entry_state_e state;
    logic [3:0]       retries;  // attempts charged against the retry limit
    logic [3:0]       sent;     // transmissions on air
  } tba_entry_t;

  typedef struct packed {
    logic                      valid;
    logic [STA_W-1:0]          station;
    logic [TID_W-1:0]          tid;
    logic [WIN_W:0]            win_size;
    logic [SN_W-1:0]           ssn;
    logic [SN_W-1:0]           next_sn;
    logic                      bar_due;
    logic                      bar_queued;
    logic                      bar_wait;      // BlockAckReq unanswered, held for BAR_TIMEOUT
    logic                      bar_lost;      // BlockAckReq unanswered, no block ack since
    logic                      bar_stale;     // window moved past a drop after the push
    logic [15:0]               flight_since;  // last MPDU sent, or the unanswered BlockAckReq
    tba_entry_t [WIN_SIZE-1:0] entries;
  } tba_sess_word_t;

  // Key state of a received MPDU, carried through reordering for the replay check
  typedef struct packed {
    logic                 checked;  // decrypted with a good MIC, replay check due
    logic                 key_id;   // pairwise slot 2 x station + key_id
    logic [PN_W-1:0]      pn;
    logic [KEY_GEN_W-1:0] key_gen;
  } ror_key_t;

  // Block ack merged, so that TBA_EV_BITMAP carries only an ACK or a group frame sent
  localparam tba_event_e TBA_EV_BLOCK_ACK = tba_event_e'(3'd5);

  // Counter events toward the register block, one input per source
  typedef struct packed {
    queue_t                txq;
    tx_status_e            status;
    logic [3:0]            retries;
    logic [MPDU_LEN_W-1:0] octets;   // MPDU length, FCS included
    logic                  station_known;  // category ring frame of a known station
    logic [STA_W-1:0]      station;
  } cnt_tx_event_t;

  typedef struct packed {
    logic [STA_W-1:0]      station;
    rx_status_e            status;
    logic [MPDU_LEN_W-1:0] octets;   // MPDU length without the FCS
  } cnt_rx_event_t;

  typedef struct packed {
    logic [AC_NUM-1:0] txop_won;
    logic [AC_NUM-1:0] internal_collision;
    logic [AC_NUM-1:0] rts_fail;
    logic [AC_NUM-1:0] response_timeout;
    logic [AC_NUM-1:0] foreign_ignored;      // ACK or block ack not from the exchange's peer
    logic              session_timeout;      // no block ack, ACK or CTS for a session
    queue_t            session_timeout_txq;
    logic              late_start;           // transmit start withdrawn, its moment passed
  } cnt_ac_event_t;

  localparam int unsigned CNT_DMA_ERR_W = 6;
  localparam int unsigned CNT_INDEX_W = 5;

  typedef struct packed {
    logic                     bad_fcs;
    logic                     bad_delim;
    logic                     phy_error;   // MPDU cut by a PHY error or early receive end
    logic [1:0]               ecc_uncorr;  // transmit and receive staging
    logic                     replay;
    logic                     mic_fail;
    logic                     mic_short;   // too short for its MIC, failed by the drain
    logic [CNT_DMA_ERR_W-1:0] dma_error;   // one bit per failed host request kind
  } cnt_err_event_t;

endpackage
