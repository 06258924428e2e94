// Receive reorder internal types

package clm_rx_reorder_pkg;

  import clm_pkg::*;

  localparam int unsigned HALF_SPACE = SN_MOD / 2;
  localparam int unsigned DIST_W = SN_W + 1;

  // Pipeline events, in arbiter priority after the deaggregator's requests
  typedef enum logic [3:0] {
    EV_OFFER    = 4'd0,
    EV_COMMIT   = 4'd1,
    EV_BAR      = 4'd2,
    EV_BA_READ  = 4'd3,
    EV_SETUP    = 4'd4,
    EV_TBL_READ = 4'd5,
    EV_DRAIN    = 4'd6,
    EV_RELEASE  = 4'd7,
    EV_SWEEP    = 4'd8
  } event_e;

  // Session word. A slot is indexed by SN modulo 64. It is held from its
  // store until its release, and done once its drain result has come.
  typedef struct packed {
    logic [SN_W-1:0]     start;
    logic [SN_W-1:0]     head;
    logic [WIN_SIZE-1:0] bitmap;
    logic [WIN_SIZE-1:0] held;
    logic [WIN_SIZE-1:0] done;
    logic [15:0]         mark_us;
    logic [15:0]         timeout_us;
    logic [STA_W-1:0]    station;
    logic [TID_W-1:0]    tid;
    logic [WIN_W:0]      win_size;
    logic [WIN_SIZE-1:0] orphan;
    logic [WIN_W-1:0]    orphan_from;
  } session_word_t;

  // Session state in the pipeline, valid bit, setup count and orphan flag
  // from flops. Orphans are slots of an earlier setup whose drain result had
  // come, released ahead of the present setup's MPDUs.
  typedef struct packed {
    logic                  valid;
    logic [SESS_GEN_W-1:0] gen;
    logic                  orphans;
    session_word_t         word;
  } session_t;

  // Slot record, written whole by the drain result
  typedef struct packed {
    logic [SN_W-1:0]       sn;
    logic [15:0]           buf_index;
    logic [MPDU_LEN_W-1:0] length;
    rx_status_e            status;
    ror_key_t              key;
  } slot_record_t;

  // One event and its payload
  typedef struct packed {
    event_e                kind;
    logic [SN_W-1:0]       sn;
    logic [SESS_GEN_W-1:0] gen;
    logic                  in_range;
    logic                  hold;
    rx_sess_entry_t        setup;
    slot_record_t          record;
  } event_t;

  // Result of one event
  typedef struct packed {
    session_t         state;
    logic             write;
    ror_answer_e      answer;
    logic             release_valid;
    logic             slot_write;
    logic [WIN_W-1:0] slot;
    logic             stale;
    logic             flushed;
  } step_t;

  // An orphan left, head slot done, or empty below WinStartR
  function automatic logic releasable(input session_t state);
    logic [WIN_W-1:0] slot;
    logic [ SN_W-1:0] ahead;
    slot  = state.word.head[WIN_W-1:0];
    ahead = state.word.head - state.word.start;
    return (state.orphans && (state.word.orphan != '0)) ||
           (state.valid && ((state.word.held[slot] && state.word.done[slot]) ||
                            (!state.word.held[slot] && (ahead > SN_W'(WIN_SIZE)))));
  endfunction

endpackage
