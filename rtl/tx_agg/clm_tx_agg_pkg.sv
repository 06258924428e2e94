// Transmit aggregator internal types

package clm_tx_agg_pkg;

  import clm_pkg::*;

  // Control frame words held by the framer
  localparam int unsigned CTRL_WORDS = 4;
  localparam int unsigned CTRL_INDEX_W = 2;

  // MPDU word counts
  localparam int unsigned MPDU_WORD_W = 11;
  localparam int unsigned PSDU_DWORD_W = PSDU_LEN_W - 1;
  localparam int unsigned STG_BLOCK_WORDS = 32;
  localparam int unsigned MPDU_BLOCK_W = 6;

  // Staging state of an MPDU when its turn comes
  typedef enum logic [1:0] {
    MPDU_STAGED = 2'd0,
    MPDU_LATE   = 2'd1,
    MPDU_FAILED = 2'd2
  } mpdu_state_e;

  // PPDU start from the planner to the framer
  typedef struct packed {
    txvector_t             txvector;
    logic [15:0]           duration_us;
    ac_e                   ac;
    queue_t                txq;
    logic [6:0]            mpdus;
    logic [SESS_GEN_W-1:0] gen;          // setup count of the plan
    logic                  held;         // its session entry write was held since the grant
  } frm_start_t;

  // One MPDU of the running plan, handed to the framer in plan order
  typedef struct packed {
    mpdu_state_e            state;
    logic [SN_W-1:0]        sn;
    logic [MPDU_LEN_W-1:0]  mpdu_len;
    logic [1:0]             sec_words;    // security octets in mpdu_len, 8-octet units
    logic                   retry;
    logic [STG_BLOCK_W-1:0] first_block;
    tx_status_e             status;
  } frm_mpdu_t;

  // Framer token kinds
  typedef enum logic [1:0] {
    TOK_FILL  = 2'd0,
    TOK_DATA  = 2'd1,
    TOK_SPILL = 2'd2
  } frm_token_e;

  // One or two 4-octet lanes of the PSDU, in order
  typedef struct packed {
    frm_token_e              kind;
    logic                    two_dwords;
    logic                    ppdu_last;
    logic [63:0]             fill;
    logic                    from_ctrl;
    logic [CTRL_INDEX_W-1:0] ctrl_index;
    logic                    first;
    logic                    last;
    logic [3:0]              bytes;
    logic [15:0]             duration_us;
    logic                    retry;
    logic                    free_valid;
    logic [STG_BLOCK_W-1:0]  free_block;
  } frm_token_t;

  // Plan buffers
  localparam int unsigned PLAN_MPDUS = 64;
  localparam int unsigned PLAN_INDEX_W = 6;
  localparam int unsigned MPDU_DESC_MAX = 8;
  localparam int unsigned QUEUES = 512;

  // One MPDU of a plan
  typedef struct packed {
    logic [SN_W-1:0]       sn;
    logic [SN_W-1:0]       air_sn;      // SN of the header, a flow SN for a category ring frame
    logic [MPDU_LEN_W-1:0] mpdu_len;
    logic [15:0]           desc_index;
    logic [3:0]            descs;
    logic                  retry;
    logic                  on_air;      // sent before, so the Retry bit is set
    logic                  amsdu;
    logic [1:0]            sec_words;   // security octets in mpdu_len, 8-octet units
    mpdu_key_t             key;         // PN of an earlier build
  } pln_rec_t;

  // Security header and MIC octets of a protected MPDU
  localparam int unsigned SEC_HDR_LEN = 8;
  localparam int unsigned MIC_LEN_CCMP = 8;
  localparam int unsigned MIC_LEN_GCMP = 16;

  // Plan summary kept per category
  typedef struct packed {
    plan_info_t            info;
    logic [STA_W-1:0]      station;
    logic [47:0]           ra;
    logic                  key_protect;   // the plan's key slot is valid
    logic                  key_data;      // data frames, checked against their slot
    logic                  key_gcmp;
    logic [KEY_GEN_W-1:0]  key_gen;       // slot generation when planned
    logic [KEY_SLOT_W-1:0] key_slot;
    logic [1:0]            key_id;
    logic                  expiry_valid;  // an MPDU of the plan has a lifetime
    logic [15:0]           expiry_us;     // TSF bits 15:0 at which the first of them expires
    logic [SESS_GEN_W-1:0] setup_gen;     // setup count of the session when its retries were read
  } pln_hdr_t;

  // MPDU job fetched ahead of the builder
  typedef struct packed {
    ac_e                     ac;
    logic [PLAN_INDEX_W-1:0] index;
    pln_rec_t                rec;
    logic                    skip;  // passed by the framer, only its PN is taken
  } bld_job_t;

  // Descriptor read again for the builder
  typedef struct packed {
    tx_desc_t desc;
    logic     error;
    logic     empty;  // answered without a descriptor, so no buffer was asked for
  } bld_desc_t;

  // Descriptors not yet planned, per queue. Each carries the TSF microsecond of its first
  // read, the first front_count of them front_us and the rest back_us.
  typedef struct packed {
    logic [15:0] index;
    logic [4:0]  count;
    logic [4:0]  front_count;
    logic [15:0] front_us;
    logic [15:0] back_us;
  } pln_carry_t;

  // MSDU totals at its latest descriptor, ahead of the limit checks
  typedef struct packed {
    logic [15:0]           len;
    logic [3:0]            descs;
    logic [15:0]           index;
    logic [31:0]           cookie;
    logic [MPDU_LEN_W-1:0] single_len;  // as an MPDU of its own
    logic [PSDU_LEN_W-1:0] single_sub;  // its subframe
    logic [MPDU_LEN_W-1:0] grow_add;    // added to an open A-MSDU
    logic                  oversize;    // past any MPDU length
    logic                  cut;         // closed at MPDU_DESC_MAX descriptors before its last
    logic                  first_seen;  // its first descriptor was read
    logic [15:0]           read_us;     // TSF microsecond of its first descriptor's first read
  } pln_msdu_t;

  // Staging state of a planned MPDU
  typedef enum logic [1:0] {
    STAGE_WAIT    = 2'd0,
    STAGE_DONE    = 2'd1,
    STAGE_FAILED  = 2'd2,
    STAGE_SKIPPED = 2'd3
  } stage_state_e;

  // Length of an A-MPDU subframe: delimiter, MPDU and padding to 4 octets
  function automatic logic [PSDU_LEN_W-1:0] subframe_len(input logic [MPDU_LEN_W-1:0] mpdu_len);
    logic [1:0] pad;
    pad = 2'd0 - mpdu_len[1:0];
    return PSDU_LEN_W'(mpdu_len) + PSDU_LEN_W'(4) + PSDU_LEN_W'(pad);
  endfunction

  // Air-time query phases of the planner
  typedef enum logic [1:0] {
    TIME_IDLE    = 2'd0,
    TIME_CONTROL = 2'd1,
    TIME_FIT     = 2'd2,
    TIME_PSDU    = 2'd3
  } time_phase_e;

  typedef enum logic [3:0] {
    PL_IDLE      = 4'd0,
    PL_TABLES    = 4'd1,
    PL_STATION   = 4'd2,
    PL_AT_TIMES  = 4'd3,
    PL_AT_FITS   = 4'd4,
    PL_RETRY_REQ = 4'd5,
    PL_RETRY     = 4'd6,
    PL_NEW_REQ   = 4'd7,
    PL_NEW       = 4'd8,
    PL_CLOSE     = 4'd9,
    PL_AT_PSDU   = 4'd10,
    PL_DONE      = 4'd11
  } pl_state_e;

endpackage
