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

  // Types sized by the window. A class carries them because a package
  // cannot take a parameter, and the formal runs build a window of 8.
  class ror_types #(
      int unsigned WINDOW = WIN_SIZE
  );
    localparam int unsigned SLOT_W = $clog2(WINDOW);

    // Session word. A slot is indexed by SN modulo the window. It is held
    // from its store until its release, and done once its drain result has come.
    typedef struct packed {
      logic [SN_W-1:0]   start;
      logic [SN_W-1:0]   head;
      logic [WINDOW-1:0] bitmap;
      logic [WINDOW-1:0] held;
      logic [WINDOW-1:0] done;
      logic [15:0]       mark_us;
      logic [15:0]       timeout_us;
      logic [STA_W-1:0]  station;
      logic [TID_W-1:0]  tid;
      logic [SLOT_W:0]   win_size;
      logic [WINDOW-1:0] orphan;
      logic [SLOT_W-1:0] orphan_from;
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

    // Result of one event
    typedef struct packed {
      session_t          state;
      logic              write;
      ror_answer_e       answer;
      logic              release_valid;
      logic              slot_write;
      logic [SLOT_W-1:0] slot;
      logic              stale;
      logic              flushed;
    } step_t;
  endclass

  // Slot record, written whole by the drain result. Station and TID are
  // those of the MPDU, because slots of an earlier setup outlive its entry.
  typedef struct packed {
    logic [SN_W-1:0]       sn;
    logic [STA_W-1:0]      station;
    logic [TID_W-1:0]      tid;
    logic [15:0]           buf_index;
    logic [MPDU_LEN_W-1:0] length;
    rx_status_e            status;
    ror_key_t              key;
    phy_rate_t             rate;
    logic signed [7:0]     rssi;
    logic [31:0]           tsf_low;
  } slot_record_t;

  // Completion with the key state of its replay check
  typedef struct packed {
    rx_cpl_t  cpl;
    ror_key_t key;
  } release_entry_t;

  // One event and its payload
  typedef struct packed {
    event_e                kind;
    logic [SN_W-1:0]       sn;
    logic [SESS_GEN_W-1:0] gen;
    logic                  in_range;
    logic                  hold;
    rx_sess_entry_t        setup;
    slot_record_t          record;
    logic [STA_W-1:0]      station;
    logic [TID_W-1:0]      tid;
  } event_t;

endpackage
