// Transmit scoreboard internal types

package clm_tba_pkg;

  import clm_pkg::*;

  // Queue index width of the large build, which covers the small one
  localparam int unsigned TBA_QUEUE_ID_W = $clog2(AC_NUM + build_sessions(1'b0));

  // Pipeline operations
  typedef enum logic [3:0] {
    OP_SETUP,
    OP_NEW,
    OP_SENT,
    OP_LATE,
    OP_ERROR,
    OP_BITMAP,
    OP_TIMEOUT,
    OP_RTS_FAIL,
    OP_DROP,
    OP_EXPIRE,
    OP_PLAN,
    OP_SWEEP,
    OP_READ,
    OP_UNSENT,
    OP_FLUSH,
    OP_STALE
  } op_e;

  // Queued channel access event
  typedef struct packed {
    tba_event_t            report;
    logic                  stale;
    logic                  bar_clear;
    logic [SESS_GEN_W-1:0] gen;
  } ca_entry_t;

  // Queued framer or planner report
  typedef struct packed {
    tba_event_t            report;
    logic                  stale;
    logic [SESS_GEN_W-1:0] gen;
  } agg_entry_t;

  // Queued BlockAckReq
  typedef struct packed {
    bar_req_t              bar;
    logic [SESS_GEN_W-1:0] gen;
  } bar_entry_t;

  // Number category rings first, then sessions
  function automatic logic [TBA_QUEUE_ID_W-1:0] queue_index(input queue_t txq);
    return txq.is_session ? TBA_QUEUE_ID_W'(txq.session) + TBA_QUEUE_ID_W'(AC_NUM) :
        TBA_QUEUE_ID_W'(txq.session[1:0]);
  endfunction

  function automatic queue_t queue_of(input logic [TBA_QUEUE_ID_W-1:0] index);
    queue_t txq;
    txq.is_session = (index >= TBA_QUEUE_ID_W'(AC_NUM));
    txq.session = txq.is_session ? SESS_W'(index - TBA_QUEUE_ID_W'(AC_NUM)) : SESS_W'(index);
    return txq;
  endfunction

  function automatic ac_e tid_ac(input logic [TID_W-1:0] tid);
    case (tid)
      4'd1, 4'd2: return AC_BK;
      4'd4, 4'd5: return AC_VI;
      4'd6, 4'd7: return AC_VO;
      default: return AC_BE;
    endcase
  endfunction

endpackage
