// Transmit block-ack scoreboard

module clm_tx_ba
  import clm_pkg::*;
#(
    parameter bit SMALL_BUILD = 1'b0
) (
    input logic        clk,
    input logic        rst_n,
    input cfg_t        reg_all_cfg,
    input logic [63:0] ca_all_tsf,

    // Session set-up
    input  logic    reg_tba_tbl_wr_valid,
    input  tbl_wr_t reg_tba_tbl_wr,
    output logic    tba_reg_tbl_wr_ready,

    // Session read-back
    input  logic                   reg_tba_tbl_rd_valid,
    input  logic [TBL_INDEX_W-1:0] reg_tba_tbl_rd_index,
    output logic                   tba_reg_tbl_rd_ready,
    output logic                   tba_reg_tbl_rd_valid,
    output logic [ TBL_DATA_W-1:0] tba_reg_tbl_rd_data,

    // Planner
    input  logic                  agg_tba_new_valid,
    input  queue_t                agg_tba_new_txq,
    input  logic      [ SN_W-1:0] agg_tba_new_sn,
    input  logic      [ SN_W-1:0] agg_tba_new_air_sn,
    input  mpdu_rec_t             agg_tba_new_rec,
    input  logic                  agg_tba_new_station_known,
    input  logic      [STA_W-1:0] agg_tba_new_station,
    input  logic [SESS_GEN_W-1:0] agg_tba_new_gen,
    input  logic                  agg_tba_key_valid,
    output logic                  tba_agg_key_ready,
    input  tba_key_t              agg_tba_key,
    input  logic                  agg_tba_plan_req_valid,
    input  queue_t                agg_tba_plan_req,
    output logic                  tba_agg_plan_req_ready,
    output logic                  tba_agg_retry_valid,
    output logic      [ SN_W-1:0] tba_agg_retry_sn,
    output logic      [ SN_W-1:0] tba_agg_retry_air_sn,
    output mpdu_rec_t             tba_agg_retry_rec,
    output logic                  tba_agg_retry_last,
    output logic [SESS_GEN_W-1:0] tba_agg_retry_gen,
    input  logic                  agg_tba_retry_ready,
    output logic      [ SN_W-1:0] tba_agg_room_sn,
    output logic      [  WIN_W:0] tba_agg_room_count,
    output logic                  tba_agg_merge_valid,
    output logic                  tba_agg_merge_failed,
    output logic                  tba_agg_merge_answer,
    output queue_t                tba_agg_merge,

    // Events
    input  logic       agg_tba_event_valid,
    input  tba_event_t agg_tba_event,
    output logic       tba_agg_event_ready,
    output logic       tba_agg_event_idle,
    input  logic       ca_tba_event_valid,
    input  tba_event_t ca_tba_event,
    input  logic       ca_tba_event_stale,
    input  logic       ca_tba_event_bar_clear,
    input  logic       ca_tba_stale_valid,
    input  queue_t     ca_tba_stale_txq,

    // MPDUs of the PPDU on air, by window index
    input logic                agg_tba_air_valid,
    input queue_t              agg_tba_air_txq,
    input logic [WIN_SIZE-1:0] agg_tba_air_mask,

    // Category ring restarts
    input logic       dma_tba_ring_restart_valid,
    input logic [1:0] dma_tba_ring_restart_ring,
    input logic [RING_EPOCH_W-1:0] dma_tba_ring_restart_epoch,

    // Channel access
    output logic         tba_ca_fence_valid,
    output queue_t       tba_ca_fence,
    output logic         tba_ca_qevent_valid,
    output queue_event_t tba_ca_qevent,
    output logic         tba_ca_bar_valid,
    output bar_req_t     tba_ca_bar,
    input  logic         ca_tba_bar_ready,

    // Completions
    output logic        tba_dma_cpl_valid,
    output tx_cpl_req_t tba_dma_cpl,
    input  logic        dma_tba_cpl_ready,

    // Counter events
    output logic [TBA_REG_EV_W-1:0] tba_reg_event
);

  localparam int unsigned SESSIONS = build_sessions(SMALL_BUILD);
  localparam int unsigned SESSION_W = $clog2(SESSIONS);
  localparam int unsigned QUEUES = AC_NUM + SESSIONS;
  localparam int unsigned QUEUE_ID_W = $clog2(QUEUES);
  localparam int unsigned REC_ADDR_W = QUEUE_ID_W + WIN_W;
  localparam int unsigned EVENT_DEPTH = 8;
  localparam int unsigned FRAMER_RESERVE = 2;
  localparam int unsigned CPL_DEPTH = 4;
  localparam int unsigned BAR_DEPTH = 4;
  localparam logic [1:0] SWEEP_GAP = 2'd3;
  localparam int unsigned GEN_W = SESS_GEN_W;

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

  typedef struct packed {
    logic                  valid;
    op_e                   op;
    logic [QUEUE_ID_W-1:0] session;
    logic [SN_W-1:0]       sn;
    logic [WIN_SIZE-1:0]   bits;
    tx_status_e            status;
    logic                  block_ack;
    logic                  in_range;
    logic [RING_EPOCH_W-1:0] epoch;
    logic [GEN_W-1:0]      gen;
    logic                  bar_clear;
    logic                  retire;
    logic [GEN_W-1:0]      retire_gen;
    logic [STA_W-1:0]      station;
    mpdu_size_t            size;
    tx_sess_entry_t        setup;
  } stage_t;

  typedef struct packed {
    logic [QUEUE_ID_W-1:0] session;
    logic [SN_W-1:0]       sn;
    logic [STA_W-1:0]      station;
    mpdu_size_t            size;
    logic [GEN_W-1:0]      gen;
  } new_event_t;

  typedef struct packed {
    tba_event_t       report;
    logic             stale;
    logic             bar_clear;
    logic [GEN_W-1:0] gen;
  } ca_entry_t;

  typedef struct packed {
    tba_event_t       report;
    logic             stale;
    logic [GEN_W-1:0] gen;
  } agg_entry_t;

  typedef struct packed {
    bar_req_t         bar;
    logic [GEN_W-1:0] gen;
  } bar_entry_t;

  // Input queues
  logic                                              ca_out_valid;
  tba_event_t                                        ca_out;
  ca_entry_t                                         ca_in_entry;
  ca_entry_t                                         ca_out_entry;
  logic                                              ca_out_current;
  agg_entry_t                                        agg_in_entry;
  agg_entry_t                                        agg_out_entry;
  logic                                              agg_out_current;
  logic                                              new_out_current;
  logic           [            GEN_W-1:0]            new_push_gen;
  logic           [            GEN_W-1:0]            life_rd_gen;
  logic           [            GEN_W-1:0]            life_expire_gen;
  logic                                              life_expire_current;
  logic                                              drop_current;
  logic           [            GEN_W-1:0]            issue_gen;
  logic                                              ca_pop;
  logic                                              ca_in_ready;
  logic                                              agg_out_valid;
  tba_event_t                                        agg_out;
  logic                                              agg_pop;
  logic                                              agg_no_cpl;
  logic                                              ring_ecc_hit;
  logic           [AC_NUM-1:0][RING_WIN-1:0]             ring_aired_q;
  logic                                              ring_void_hit;
  logic                                              agg_in_ready;
  logic                                              new_out_valid;
  new_event_t                                        new_out;
  logic                                              new_pop;
  logic                                              new_in_ready;
  logic           [       QUEUE_ID_W-1:0]            new_session;
  logic           [$clog2(EVENT_DEPTH):0]            ca_count;
  logic           [$clog2(EVENT_DEPTH):0]            agg_count;
  logic           [$clog2(EVENT_DEPTH):0]            new_count;

  // Pipeline
  stage_t                                            issue;
  stage_t                                            s1_q;
  stage_t                                            s2_q;
  stage_t                                            s3_q;
  tba_sess_word_t                                    word_s2_q;
  tba_sess_word_t                                    word_s3_q;
  logic           [            STA_W-1:0]            station_s3_q;
  tba_sess_word_t                                    word_s3;
  logic           [                  4:0]            bar_flags_s3_q;
  tba_sess_word_t                                    word_kept_s3;
  logic                                              ack_only_s2_q;
  logic                                              forward_s2_q;
  tba_sess_word_t                                    word_s4_q;
  logic           [       QUEUE_ID_W-1:0]            session_s4_q;
  logic                                              valid_s4_q;
  tba_sess_word_t                                    word_ram;
  tba_sess_word_t                                    word_s1;
  tba_sess_word_t                                    word_s2;
  tba_sess_word_t                                    word_forward;
  tba_sess_word_t                                    word_advanced;
  logic           [             SN_W-1:0]            move_base_s2;
  logic                                              ssn_set_s2;
  logic           [             SN_W-1:0]            move_base_s3_q;
  logic                                              forward_s1;
  logic           [                 15:0]            tsf_us_q;
  logic           [                  7:0]            short_limit_q;
  logic           [                  7:0]            long_limit_q;
  logic           [                 15:0]            bar_timeout_q;
  logic           [           QUEUES-1:0]            ram_ok_q;
  logic           [       QUEUE_ID_W-1:0]            sweep_q;
  logic           [                  1:0]            sweep_wait_q;
  logic                                              credit;
  logic                                              rec_cleared;
  logic                                              running_q;
  logic                                              pipe_empty;

  // Compute results
  tba_sess_word_t                                    word_out;
  logic           [         WIN_SIZE-1:0]            ok_mask;
  logic           [         WIN_SIZE-1:0]            drop_mask;
  tx_status_e                                        ok_status;
  tx_status_e                                        drop_status;
  logic           [         WIN_SIZE-1:0][      3:0] retries;
  logic                                              is_ring_s2;

  // Category ring frames, one entry per window place
  logic           [AC_NUM-1:0][RING_WIN-1:0]             ring_ecc_q;
  logic           [AC_NUM-1:0][RING_WIN-1:0]             ring_station_known_q;
  logic           [AC_NUM-1:0][RING_WIN-1:0][ STA_W-1:0] ring_station_q;
  logic           [AC_NUM-1:0][RING_WIN-1:0][  SN_W-1:0] ring_air_sn_q;
  tx_status_e     [AC_NUM-1:0][RING_WIN-1:0]             ring_status_q;
  logic           [         WIN_SIZE-1:0]            passed_s3;
  logic           [         WIN_SIZE-1:0]            cpl_ok_mask_s3;
  logic           [         WIN_SIZE-1:0]            cpl_drop_mask_s3;
  logic           [       QUEUE_ID_W-1:0]            retry_session;
  logic           [           AC_NUM-1:0]            flush_pending_q;
  logic           [AC_NUM-1:0][RING_EPOCH_W-1:0]      flush_epoch_q;
  logic           [AC_NUM-1:0][RING_EPOCH_W-1:0]      ring_epoch_q;
  logic                                              flush_valid;
  logic           [                  1:0]            flush_ring;

  // Write-stage results
  logic           [         WIN_SIZE-1:0]            ok_mask_s3_q;
  logic           [         WIN_SIZE-1:0]            drop_mask_s3_q;
  tx_status_e                                        ok_status_s3_q;
  tx_status_e                                        drop_status_s3_q;
  logic           [         WIN_SIZE-1:0]            retire_mask_s3;
  logic           [         WIN_SIZE-1:0]            session_drop_mask_s3;
  tx_status_e                                        session_drop_status_s3;
  logic           [         WIN_SIZE-1:0][      3:0] retries_s3_q;
  logic           [             SN_W-1:0]            base_s3_q;
  logic                                              is_ring_s3;
  logic                                              bar_room;
  logic                                              bar_push_s3;
  logic                                              changed_s3;
  logic           [         WIN_SIZE-1:0]            failed_mask_s3;
  logic           [         WIN_SIZE-1:0]            fresh_mask_s3;
  logic           [              WIN_W:0]            room_s3;
  logic                                              has_work_s3;
  logic                                              bar_gone_s3;
  logic                                              bar_push_s4_q;
  bar_entry_t                                        bar_data_s4_q;
  bar_entry_t                                        bar_out_entry;
  logic                                              bar_out_valid;
  logic                                              bar_out_current;

  // Side units
  logic           [  $clog2(CPL_DEPTH):0]            cpl_count;
  logic                                              cpl_idle;
  logic                                              cpl_rd_req;
  logic           [       REC_ADDR_W-1:0]            cpl_rd_addr;
  logic                                              retry_idle;
  logic                                              retry_rd_req;
  logic           [       REC_ADDR_W-1:0]            retry_rd_addr;
  logic                                              drop_valid;
  logic           [       QUEUE_ID_W-1:0]            drop_session;
  logic           [             SN_W-1:0]            drop_sn;
  logic                                              drop_ready;
  logic                                              life_rd_req;
  logic           [       REC_ADDR_W-1:0]            life_rd_addr;
  logic                                              life_expire_valid;
  logic           [       QUEUE_ID_W-1:0]            life_expire_session;
  logic           [            WIN_W-1:0]            life_expire_index;
  logic                                              life_expire_ready;
  mpdu_rec_t                                         rec_rd_data;
  logic                                              rec_rd_req;
  logic           [       REC_ADDR_W-1:0]            rec_rd_addr;
  logic           [             SN_W-1:0]            key_rd_sn;
  logic           [  $clog2(BAR_DEPTH):0]            bar_count;
  logic                                              bar_in_ready;
  bar_req_t                                          bar_push_data;
  logic                                              unused_fields;

  // Session read-back and counter events
  logic                                              read_in_range;
  logic           [        SESSION_W-1:0]            read_session;
  logic           [         WIN_SIZE-1:0]            retry_mask;
  logic           [         WIN_SIZE-1:0]            retry_mask_s3_q;
  logic           [         WIN_SIZE-1:0]            charge_mask;
  logic           [         WIN_SIZE-1:0]            charge_mask_s3_q;
  logic                                              count_drop_valid;
  logic                                              count_full;

  // MPDU lengths as sent
  logic           [             SN_W-1:0]            sent_offset_s3;
  logic                                              sent_taken_s3;
  logic                                              size_valid_s3;

  function automatic logic [QUEUE_ID_W-1:0] queue_index(input queue_t txq);
    return txq.is_session ? QUEUE_ID_W'(txq.session) + QUEUE_ID_W'(AC_NUM) :
        QUEUE_ID_W'(txq.session[1:0]);
  endfunction

  function automatic queue_t queue_of(input logic [QUEUE_ID_W-1:0] index);
    queue_t txq;
    txq.is_session = (index >= QUEUE_ID_W'(AC_NUM));
    txq.session = txq.is_session ? SESS_W'(index - QUEUE_ID_W'(AC_NUM)) : SESS_W'(index);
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

  // Queue channel access events, which arrive without a ready
  assign ca_in_entry.report = ca_tba_event;
  assign ca_in_entry.stale = ca_tba_event_stale;
  assign ca_in_entry.bar_clear = ca_tba_event_bar_clear;

  clm_fifo #(
      .WIDTH($bits(ca_entry_t)),
      .DEPTH(EVENT_DEPTH)
  ) u_ca_events (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ca_tba_event_valid),
      .in_ready (ca_in_ready),
      .in_data  (ca_in_entry),
      .out_valid(ca_out_valid),
      .out_ready(ca_pop),
      .out_data (ca_out_entry),
      .count    (ca_count)
  );

  assign ca_out = ca_out_entry.report;

  // Keep room for the framer's events, which cannot wait, and hold the aggregator's others
  assign tba_agg_event_ready = running_q && ((32'(agg_count) + FRAMER_RESERVE) < EVENT_DEPTH);

  // Tell the planner when every report has merged and left as a completion. A ring frame
  // planned behind a drop is recorded only then, because the drop holds the ring's entry and
  // record until its completion has been taken.
  assign tba_agg_event_idle  = running_q && (agg_count == '0) && pipe_empty && cpl_idle;

  // Mark the framer's reports of a PPDU that went on air for an earlier setup
  assign agg_in_entry.report = agg_tba_event;
  assign agg_in_entry.stale = ca_tba_stale_valid && (agg_tba_event.txq == ca_tba_stale_txq) &&
      (agg_tba_event.kind inside {TBA_EV_SENT, TBA_EV_LATE});

  clm_fifo #(
      .WIDTH($bits(agg_entry_t)),
      .DEPTH(EVENT_DEPTH)
  ) u_agg_events (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (agg_tba_event_valid),
      .in_ready (agg_in_ready),
      .in_data  (agg_in_entry),
      .out_valid(agg_out_valid),
      .out_ready(agg_pop),
      .out_data (agg_out_entry),
      .count    (agg_count)
  );

  assign agg_out = agg_out_entry.report;

  // Fence off the events of an earlier setup of each session. An event is tagged with the
  // session's setup count when it is queued, and one whose tag is no longer current at issue
  // passes the pipeline without effect.
  clm_tba_fence #(
      .SESSIONS(SESSIONS),
      .GEN_W   (GEN_W)
  ) u_fence (
      .clk              (clk),
      .rst_n            (rst_n),
      .setup_valid      (issue.valid && (issue.op == OP_SETUP)),
      .setup_txq        (queue_of(issue.session)),
      .ca_push_txq      (ca_tba_event.txq),
      .ca_push_gen      (ca_in_entry.gen),
      .agg_push_session (agg_tba_event.txq.is_session),
      .agg_push_plan_gen(agg_tba_event.gen),
      .agg_push_gen     (agg_in_entry.gen),
      .new_push_session (agg_tba_new_txq.is_session),
      .new_push_plan_gen(agg_tba_new_gen),
      .new_push_gen     (new_push_gen),
      .life_push_txq    (queue_of(life_rd_addr[REC_ADDR_W-1:WIN_W])),
      .life_push_gen    (life_rd_gen),
      .bar_head_txq     (bar_out_entry.bar.txq),
      .bar_head_gen     (bar_out_entry.gen),
      .bar_head_current (bar_out_current),
      .issue_txq        (queue_of(issue.session)),
      .issue_gen        (issue_gen),
      .ca_head_txq      (ca_out.txq),
      .ca_head_gen      (ca_out_entry.gen),
      .ca_head_current  (ca_out_current),
      .agg_head_txq     (agg_out.txq),
      .agg_head_gen     (agg_out_entry.gen),
      .agg_head_current (agg_out_current),
      .new_head_txq     (queue_of(new_out.session)),
      .new_head_gen     (new_out.gen),
      .new_head_current (new_out_current),
      .life_head_txq    (queue_of(life_expire_session)),
      .life_head_gen    (life_expire_gen),
      .life_head_current(life_expire_current),
      .retry_load       (s3_q.valid && (s3_q.op == OP_PLAN)),
      .retry_load_gen   (s3_q.gen),
      .retry_gen        (tba_agg_retry_gen),
      .drop_txq         (queue_of(drop_session)),
      .drop_current     (drop_current)
  );

  // Tell channel access of each session write as it is taken
  assign tba_ca_fence_valid = issue.valid && (issue.op == OP_SETUP);
  assign tba_ca_fence = queue_of(issue.session);

  assign new_session = queue_index(agg_tba_new_txq);

  clm_fifo #(
      .WIDTH($bits(new_event_t)),
      .DEPTH(EVENT_DEPTH)
  ) u_new_events (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (agg_tba_new_valid),
      .in_ready (new_in_ready),
      .in_data  ({new_session, agg_tba_new_sn, agg_tba_new_station, agg_tba_new_rec.mpdu_len,
          agg_tba_new_rec.sec_words, new_push_gen}),
      .out_valid(new_out_valid),
      .out_ready(new_pop),
      .out_data (new_out),
      .count    (new_count)
  );

  function automatic logic may_complete(input logic valid, input op_e op, input logic retire);
    return valid && (retire || !(op inside {OP_NEW, OP_SENT, OP_PLAN, OP_READ, OP_UNSENT, OP_FLUSH,
        OP_STALE}));
  endfunction

  // Issue only what the completion queue can take
  assign agg_no_cpl = (agg_out.kind == TBA_EV_SENT) || (agg_out.kind == TBA_EV_UNSENT);
  assign pipe_empty = !s1_q.valid && !s2_q.valid && !s3_q.valid;
  assign credit = (32'(cpl_count) + 32'(may_complete(
      s1_q.valid, s1_q.op, s1_q.retire
  )) + 32'(may_complete(
      s2_q.valid, s2_q.op, s2_q.retire
  )) + 32'(may_complete(
      s3_q.valid, s3_q.op, s3_q.retire
  ))) < CPL_DEPTH;

  // Open the ports once the records are cleared
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= rec_cleared;
    end
  end

  // Arbitrate one event per cycle
  always_comb begin
    issue = '0;
    ca_pop = 1'b0;
    agg_pop = 1'b0;
    new_pop = 1'b0;
    drop_ready = 1'b0;
    life_expire_ready = 1'b0;
    tba_reg_tbl_wr_ready = 1'b0;
    tba_reg_tbl_rd_ready = 1'b0;
    tba_agg_plan_req_ready = 1'b0;
    if (!running_q) begin
      issue.valid = 1'b0;
    end else if (reg_tba_tbl_wr_valid && credit) begin
      // A write completes the MPDUs the session holds, so it waits for completion room
      issue.valid = 1'b1;
      tba_reg_tbl_wr_ready = 1'b1;
      issue.op = OP_SETUP;
      issue.session = QUEUE_ID_W'(reg_tba_tbl_wr.index) + QUEUE_ID_W'(AC_NUM);
      issue.setup = tx_sess_entry_t'(reg_tba_tbl_wr.data[$bits(tx_sess_entry_t)-1:0]);
    end else if (reg_tba_tbl_rd_valid) begin
      issue.valid = 1'b1;
      tba_reg_tbl_rd_ready = 1'b1;
      issue.op = OP_READ;
      issue.session = QUEUE_ID_W'(read_session) + QUEUE_ID_W'(AC_NUM);
      issue.in_range = read_in_range;
    end else if (flush_valid) begin
      issue.valid = 1'b1;
      issue.op = OP_FLUSH;
      issue.session = QUEUE_ID_W'(flush_ring);
      issue.epoch = flush_epoch_q[flush_ring];
    end else if (new_out_valid) begin
      // Retire a record of an earlier setup at once as dropped at the retry limit, under the
      // station of its plan, because the write that ended its setup did not hold it. It waits
      // for completion room, and the events behind it wait too, to keep their order.
      if (new_out_current || credit) begin
        issue.valid = 1'b1;
        new_pop = 1'b1;
        issue.op = new_out_current ? OP_NEW : OP_STALE;
        issue.retire = !new_out_current;
        issue.retire_gen = new_out.gen;
        issue.station = new_out.station;
        issue.session = new_out.session;
        issue.sn = new_out.sn;
        issue.size = new_out.size;
      end
    end else if (agg_out_valid && (credit || agg_no_cpl)) begin
      // Take the framer's events first, because they always precede the answer to their PPDU.
      // Sent and unsent reports complete nothing, so they go even while completions wait.
      issue.valid = 1'b1;
      agg_pop = 1'b1;
      case (agg_out.kind)
        TBA_EV_SENT: issue.op = OP_SENT;
        TBA_EV_LATE: issue.op = OP_LATE;
        TBA_EV_UNSENT: issue.op = OP_UNSENT;
        default: issue.op = OP_ERROR;
      endcase
      issue.session = queue_index(agg_out.txq);
      issue.sn = agg_out.ssn;
      issue.status = agg_out.status;
      if (agg_out_entry.stale || !agg_out_current) begin
        issue.op = OP_STALE;
      end
      issue.size = agg_out.size;
    end else if (credit && !agg_out_valid) begin
      issue.valid = 1'b1;
      if (ca_out_valid) begin
        ca_pop = 1'b1;
        case (ca_out.kind)
          TBA_EV_BITMAP, TBA_EV_BLOCK_ACK: issue.op = ring_void_hit ? OP_TIMEOUT : OP_BITMAP;
          TBA_EV_RTS_FAIL: issue.op = OP_RTS_FAIL;
          default: issue.op = OP_TIMEOUT;
        endcase
        issue.block_ack = (ca_out.kind == TBA_EV_BLOCK_ACK);
        issue.session = queue_index(ca_out.txq);
        issue.sn = ca_out.ssn;
        issue.bits = ca_out.bitmap;
        issue.status = ring_ecc_hit ? TXS_ECC : ca_out.status;
        issue.bar_clear = ca_out_entry.bar_clear;
        if (ca_out_entry.stale || !ca_out_current) begin
          issue.op = OP_STALE;
        end
      end else if (drop_valid) begin
        drop_ready = 1'b1;
        issue.op = drop_current ? OP_DROP : OP_STALE;
        issue.session = drop_session;
        issue.sn = drop_sn;
      end else if (agg_tba_plan_req_valid && pipe_empty && retry_idle && cpl_idle) begin
        tba_agg_plan_req_ready = 1'b1;
        issue.op = OP_PLAN;
        issue.session = queue_index(agg_tba_plan_req);
      end else if (sweep_wait_q == '0) begin
        issue.op = OP_SWEEP;
        issue.session = sweep_q;
      end else if (life_expire_valid && !agg_tba_plan_req_valid) begin
        // Take lifetime drops in idle cycles, behind plan requests
        life_expire_ready = 1'b1;
        issue.op = life_expire_current ? OP_EXPIRE : OP_STALE;
        issue.session = life_expire_session;
        issue.sn = SN_W'(life_expire_index);
      end else begin
        issue.valid = 1'b0;
      end
    end
  end

  // Clear a category ring's window after a write of its ring table entry. Its frames are left
  // without completions, and the window SNs move on by a whole window, so that the records and
  // events of a plan made before the write fall outside it.
  always_comb begin
    flush_valid = 1'b0;
    flush_ring = '0;
    for (int r = AC_NUM - 1; r >= 0; r--) begin
      if (flush_pending_q[r]) begin
        flush_valid = 1'b1;
        flush_ring = 2'(r);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_pending_q <= '0;
      flush_epoch_q <= '0;
      ring_epoch_q <= '0;
    end else begin
      if (issue.valid && (issue.op == OP_FLUSH)) begin
        flush_pending_q[flush_ring] <= 1'b0;
      end
      if (dma_tba_ring_restart_valid) begin
        flush_pending_q[dma_tba_ring_restart_ring] <= 1'b1;
        flush_epoch_q[dma_tba_ring_restart_ring] <= dma_tba_ring_restart_epoch;
      end
      if (s3_q.valid && (s3_q.op == OP_FLUSH)) begin
        ring_epoch_q[s3_q.session[1:0]] <= s3_q.epoch;
      end
    end
  end

  // Complete a ring frame with no response as TXS_ECC when the framer read an uncorrectable word
  assign ring_ecc_hit = !ca_out.txq.is_session && (ca_out.status == TXS_GROUP_SENT) &&
      ring_ecc_q[ca_out.txq.session[1:0]][ca_out.ssn[RING_WIN_W-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_ecc_q <= '0;
    end else if (agg_pop && !agg_out.txq.is_session && (agg_out.kind == TBA_EV_SENT)) begin
      ring_ecc_q[agg_out.txq.session[1:0]][agg_out.ssn[RING_WIN_W-1:0]] <=
          (agg_out.status == TXS_ECC);
    end
  end

  // Merge the end of a ring PPDU with no response as an unanswered exchange when the ring's
  // frame did not go on air in it. A frame sent as zero-length delimiters, or not started, is
  // then left for retry and never completes with TXS_GROUP_SENT. The record is kept per window
  // place, because the planner can report another frame of the ring before the PPDU ends.
  assign ring_void_hit = !ca_out.txq.is_session && (ca_out.status == TXS_GROUP_SENT) &&
      !ring_aired_q[ca_out.txq.session[1:0]][ca_out.ssn[RING_WIN_W-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_aired_q <= '0;
    end else if (agg_pop && !agg_out.txq.is_session) begin
      ring_aired_q[agg_out.txq.session[1:0]][agg_out.ssn[RING_WIN_W-1:0]] <=
          (agg_out.kind == TBA_EV_SENT);
    end
  end

  // Keep the station and flow SN of each ring frame for its completion and retries. A ring
  // frame's place is taken again only by a plan, which the scoreboard serves once every
  // completion before it has been read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_station_known_q <= '0;
      ring_station_q <= '0;
      ring_air_sn_q <= '0;
    end else if (agg_tba_new_valid && !agg_tba_new_txq.is_session) begin
      ring_station_known_q[agg_tba_new_txq.session[1:0]][agg_tba_new_sn[RING_WIN_W-1:0]] <=
          agg_tba_new_station_known;
      ring_station_q[agg_tba_new_txq.session[1:0]][agg_tba_new_sn[RING_WIN_W-1:0]] <=
          agg_tba_new_station;
      ring_air_sn_q[agg_tba_new_txq.session[1:0]][agg_tba_new_sn[RING_WIN_W-1:0]] <=
          agg_tba_new_air_sn;
    end
  end

  // Keep the status of each resolved ring frame until the window passes it, because ring
  // frames complete in ring order and a frame can resolve behind one still on air
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_status_q <= '0;
    end else if (s3_q.valid && is_ring_s3) begin
      for (int i = 0; i < WIN_SIZE; i++) begin
        if (ok_mask_s3_q[i] || drop_mask_s3_q[i]) begin
          ring_status_q[s3_q.session[1:0]][i%RING_WIN] <= ok_mask_s3_q[i] ? ok_status_s3_q :
              drop_status_s3_q;
        end
      end
    end
  end

  // Add a retired record of an earlier setup to the session drops
  assign retire_mask_s3 = (s3_q.valid && s3_q.retire) ? (WIN_SIZE'(1) << s3_q.sn[WIN_W-1:0]) :
      '0;
  assign session_drop_mask_s3 = drop_mask_s3_q | retire_mask_s3;
  assign session_drop_status_s3 = s3_q.retire ? TXS_RETRY_LIMIT : drop_status_s3_q;

  // Complete ring frames as the window passes them, and session MPDUs as they resolve
  always_comb begin
    for (int i = 0; i < WIN_SIZE; i++) begin
      cpl_ok_mask_s3[i] = is_ring_s3 ? (s3_q.valid && passed_s3[i] &&
          (word_s3_q.entries[i].state == ENTRY_ACKED)) : ok_mask_s3_q[i];
      cpl_drop_mask_s3[i] = is_ring_s3 ? (s3_q.valid && passed_s3[i] &&
          (word_s3_q.entries[i].state == ENTRY_DROPPED)) : session_drop_mask_s3[i];
    end
  end

  // Offer the flow SN with a ring retry
  assign tba_agg_retry_air_sn = (retry_session < QUEUE_ID_W'(AC_NUM)) ?
      ring_air_sn_q[retry_session[1:0]][tba_agg_retry_sn[RING_WIN_W-1:0]] : tba_agg_retry_sn;

  // Answer session reads from the write stage
  clm_tba_read #(
      .SESSIONS (SESSIONS),
      .SESSION_W(SESSION_W)
  ) u_read (
      .clk                 (clk),
      .rst_n               (rst_n),
      .reg_tba_tbl_rd_index(reg_tba_tbl_rd_index),
      .read_in_range       (read_in_range),
      .read_session        (read_session),
      .issue_read          (issue.valid && (issue.op == OP_READ)),
      .issue_setup         (issue.valid && (issue.op == OP_SETUP)),
      .setup_index         (reg_tba_tbl_wr.index),
      .setup_lifetime_us   (issue.setup.lifetime_us),
      .write_read          (s3_q.valid && (s3_q.op == OP_READ)),
      .write_in_range      (s3_q.in_range),
      .write_valid_session (word_s3_q.valid),
      .write_station       (word_s3_q.station),
      .write_tid           (word_s3_q.tid),
      .write_win_size      (word_s3_q.win_size),
      .write_ssn           (word_s3.ssn),
      .tba_reg_tbl_rd_valid(tba_reg_tbl_rd_valid),
      .tba_reg_tbl_rd_data (tba_reg_tbl_rd_data)
  );

  // Visit one session every few idle cycles, so the pipeline drains for a plan request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q <= '0;
      sweep_wait_q <= '0;
    end else if (issue.valid && (issue.op == OP_SWEEP)) begin
      sweep_q <= (sweep_q == QUEUE_ID_W'(QUEUES - 1)) ? '0 : sweep_q + 1'b1;
      sweep_wait_q <= SWEEP_GAP;
    end else if (sweep_wait_q != '0) begin
      sweep_wait_q <= sweep_wait_q - 1'b1;
    end
  end

  // Read the session word
  clm_ram_1r1w #(
      .WIDTH($bits(tba_sess_word_t)),
      .DEPTH(QUEUES)
  ) u_word_ram (
      .clk    (clk),
      .rd_en  (issue.valid),
      .rd_addr(issue.session),
      .rd_data(word_ram),
      .wr_en  (s3_q.valid),
      .wr_addr(s3_q.session),
      .wr_data(word_s3)
  );

  // Take the newest word: the write stage, then the word written last cycle
  always_comb begin
    if (s3_q.valid && (s3_q.session == s1_q.session)) begin
      word_s1 = word_s3;
    end else if (valid_s4_q && (session_s4_q == s1_q.session)) begin
      word_s1 = word_s4_q;
    end else if (ram_ok_q[s1_q.session]) begin
      word_s1 = word_ram;
    end else begin
      word_s1 = '0;
      word_s1.valid = (s1_q.session < QUEUE_ID_W'(AC_NUM));
      word_s1.win_size = word_s1.valid ? (WIN_W + 1)'(RING_WIN) : (WIN_W + 1)'(1);
    end
  end

  // Take the SSN the write stage moves from a cycle ahead: the SSN after the event before,
  // written this cycle, unless this event set the SSN itself
  assign move_base_s2 = (s3_q.valid && (s3_q.session == s2_q.session) && !ssn_set_s2) ?
      word_s3.ssn : word_out.ssn;

  // Forward the merged word before its window move, so the move stays off the merge loop. Its
  // SSN is the one its move starts from, which trails the true SSN only by acked and dropped
  // MPDUs, and the merge gives the same result from it.
  assign forward_s1 = s2_q.valid && (s2_q.session == s1_q.session);

  always_comb begin
    word_forward = word_out;
    word_forward.ssn = move_base_s2;
  end

  // The forwarded word is selected in the read stage, because a select in front of the merge
  // fans out to all of it and lies on the longest path of the unit. Only the BlockAckReq flags,
  // which the window move and the push set in the write stage, are taken a cycle later.
  always_comb begin
    word_s2 = word_s2_q;
    if (forward_s2_q) begin
      word_s2.bar_due = word_s3.bar_due;
      word_s2.bar_queued = word_s3.bar_queued;
      word_s2.bar_stale = word_s3.bar_stale;
    end
  end

  // Move events down the pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_q <= '0;
      s2_q <= '0;
      s3_q <= '0;
      valid_s4_q <= 1'b0;
      session_s4_q <= '0;
      ack_only_s2_q <= 1'b0;
      forward_s2_q <= 1'b0;
    end else begin
      s1_q <= issue;
      s1_q.gen <= issue_gen;
      s2_q <= s1_q;
      s3_q <= s2_q;
      forward_s2_q <= forward_s1;
      valid_s4_q <= s3_q.valid;
      session_s4_q <= s3_q.session;

      // Align a bitmap to window index order in the read stage
      if (s1_q.valid && (s1_q.op == OP_BITMAP)) begin
        s2_q.bits <= (s1_q.bits << s1_q.sn[WIN_W-1:0]) |
            (s1_q.bits >> (WIN_W'(WIN_SIZE) - s1_q.sn[WIN_W-1:0]));
      end

      // Flag a lone ACK before alignment, where it is bit 0 alone
      if (s1_q.op == OP_BITMAP) begin
        ack_only_s2_q <= !s1_q.block_ack && (s1_q.bits == WIN_SIZE'(1));
      end else begin
        ack_only_s2_q <= !s1_q.block_ack && (s1_q.bits == (WIN_SIZE'(1) << s1_q.sn[WIN_W-1:0]));
      end
    end
  end

  always_ff @(posedge clk) begin
    word_s2_q <= forward_s1 ? word_forward : word_s1;
    word_s4_q <= word_s3;
  end

  // Register the TSF and the limits the merge reads, which change slowly
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tsf_us_q <= '0;
      short_limit_q <= '0;
      long_limit_q <= '0;
      bar_timeout_q <= '0;
    end else begin
      tsf_us_q <= ca_all_tsf[15:0];
      short_limit_q <= reg_all_cfg.short_retry_limit;
      long_limit_q <= reg_all_cfg.long_retry_limit;
      bar_timeout_q <= reg_all_cfg.bar_timeout_us;
    end
  end

  // Compute the new word
  assign is_ring_s2 = (s2_q.session < QUEUE_ID_W'(AC_NUM));

  clm_tba_merge u_merge (
      .word_in          (word_s2),
      .is_ring          (is_ring_s2),
      .op_setup         (s2_q.valid && (s2_q.op == OP_SETUP)),
      .op_new           (s2_q.valid && (s2_q.op == OP_NEW)),
      .op_sent          (s2_q.valid && (s2_q.op == OP_SENT)),
      .op_late          (s2_q.valid && (s2_q.op == OP_LATE)),
      .op_unsent        (s2_q.valid && (s2_q.op == OP_UNSENT)),
      .op_error         (s2_q.valid && (s2_q.op == OP_ERROR)),
      .op_bitmap        (s2_q.valid && (s2_q.op == OP_BITMAP) && word_s2.valid),
      .op_timeout       (s2_q.valid && (s2_q.op == OP_TIMEOUT)),
      .op_rts_fail      (s2_q.valid && (s2_q.op == OP_RTS_FAIL)),
      .op_drop          (s2_q.valid && (s2_q.op == OP_DROP)),
      .op_expire        (s2_q.valid && (s2_q.op == OP_EXPIRE)),
      .op_sweep         (s2_q.valid && (s2_q.op == OP_SWEEP) && word_s2.valid),
      .op_flush         (s2_q.valid && (s2_q.op == OP_FLUSH)),
      .setup_entry      (s2_q.setup),
      .event_sn         (s2_q.sn),
      .event_bits       (s2_q.bits),
      .event_ack_only   (ack_only_s2_q),
      .event_status     (s2_q.status),
      .tsf_us           (tsf_us_q),
      .short_retry_limit(short_limit_q),
      .long_retry_limit (long_limit_q),
      .bar_timeout_us   (bar_timeout_q),
      .word_out         (word_out),
      .ok_mask          (ok_mask),
      .drop_mask        (drop_mask),
      .ok_status        (ok_status),
      .drop_status      (drop_status),
      .retries          (retries),
      .retry_mask       (retry_mask),
      .charge_mask      (charge_mask),
      .ssn_set          (ssn_set_s2)
  );

  // Register the results for the write stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ok_mask_s3_q <= '0;
      drop_mask_s3_q <= '0;
      retry_mask_s3_q <= '0;
      charge_mask_s3_q <= '0;
    end else begin
      ok_mask_s3_q <= s2_q.valid ? ok_mask : '0;
      drop_mask_s3_q <= s2_q.valid ? drop_mask : '0;
      retry_mask_s3_q <= s2_q.valid ? retry_mask : '0;
      charge_mask_s3_q <= s2_q.valid ? charge_mask : '0;
    end
  end

  always_ff @(posedge clk) begin
    word_s3_q <= word_out;
    bar_flags_s3_q <= {word_s2.bar_due, word_s2.bar_queued, word_s2.bar_wait, word_s2.bar_lost,
        word_s2.bar_stale};
    ok_status_s3_q <= ok_status;
    drop_status_s3_q <= drop_status;
    retries_s3_q <= retries;
    base_s3_q <= word_s2.ssn;
    move_base_s3_q <= move_base_s2;
    station_s3_q <= word_s2.station;
  end

  // Finish the word in the write stage
  // The window move, the BlockAckReq push and the offers are taken off the merge loop here,
  // because it is the longest path of the unit
  assign is_ring_s3 = (s3_q.session < QUEUE_ID_W'(AC_NUM));
  assign bar_room   = (32'(bar_count) + 32'(bar_push_s4_q)) < BAR_DEPTH;

  // Keep a BlockAckReq that a block ack has not answered
  clm_tba_bar u_bar (
      .word_in      (word_s3_q),
      .bitmap       (s3_q.valid && (s3_q.op == OP_BITMAP) && !is_ring_s3 && word_s3_q.valid),
      .bar_cleared  (s3_q.bar_clear),
      .event_ssn    (s3_q.sn),
      .base_ssn     (move_base_s3_q),
      .due_before   (bar_flags_s3_q[4]),
      .queued_before(bar_flags_s3_q[3]),
      .wait_before  (bar_flags_s3_q[2]),
      .lost_before  (bar_flags_s3_q[1]),
      .stale_before (bar_flags_s3_q[0]),
      .word_out     (word_kept_s3)
  );

  clm_tba_advance u_advance (
      .word_in (word_kept_s3),
      .base_ssn(move_base_s3_q),
      .is_ring   (is_ring_s3),
      .word_out  (word_advanced),
      .passed_out(passed_s3)
  );

  clm_tba_offer u_offer (
      .write_valid(s3_q.valid),
      .is_ring    (is_ring_s3),
      .bar_allowed(s3_q.op != OP_READ),
      .bar_room   (bar_room),
      .word_merged(word_advanced),
      .word_out   (word_s3),
      .bar_push   (bar_push_s3),
      .failed_mask(failed_mask_s3),
      .fresh_mask (fresh_mask_s3),
      .room       (room_s3),
      .has_work   (has_work_s3)
  );

  // Report work when a due BlockAckReq goes away. The planner may have reported the session
  // empty while the BlockAckReq held it back, with descriptors read that no ring event shows.
  assign bar_gone_s3 = bar_flags_s3_q[4] && !word_s3.bar_due;

  // Flag a sweep or lifetime drop that changed the session
  assign changed_s3 = s3_q.valid && ((retry_mask_s3_q != '0) || (charge_mask_s3_q != '0) ||
      (drop_mask_s3_q != '0) ||
      bar_push_s3 ||
      ({word_s3_q.bar_due, word_s3_q.bar_queued, word_s3_q.bar_wait} != bar_flags_s3_q[4:2]));

  // Trust a RAM word once it has been written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_ok_q <= '0;
    end else if (s3_q.valid) begin
      ram_ok_q[s3_q.session] <= 1'b1;
    end
  end

  // Record the length of each new MPDU, and again each time it is sent. A retry can go with
  // other security octets than its first plan, after a key write, and its completion counts
  // the MPDU as sent. A second report of a ring frame with a bad word carries no length.
  assign sent_offset_s3 = s3_q.sn - word_s3_q.ssn;
  assign sent_taken_s3 = (s3_q.op == OP_SENT) && (s3_q.status != TXS_ECC) &&
      (sent_offset_s3 < (word_s3_q.next_sn - word_s3_q.ssn)) &&
      (word_s3_q.entries[s3_q.sn[WIN_W-1:0]].state == ENTRY_INFLIGHT);
  // A retired record's length is written in the cycle its completion is queued. It lands a
  // cycle ahead of the completion's record read, because the completion queue has no bypass.
  assign size_valid_s3 = s3_q.valid && ((s3_q.op == OP_NEW) || s3_q.retire || sent_taken_s3);

  // Keep the MPDU records and their PNs
  assign rec_rd_req  = cpl_rd_req || retry_rd_req || life_rd_req;
  assign rec_rd_addr = cpl_rd_req ? cpl_rd_addr : (retry_rd_req ? retry_rd_addr : life_rd_addr);

  clm_tba_records #(
      .QUEUES    (QUEUES),
      .REC_ADDR_W(REC_ADDR_W)
  ) u_records (
      .clk      (clk),
      .rst_n    (rst_n),
      .cleared  (rec_cleared),
      .new_valid(agg_tba_new_valid),
      .new_addr ({new_session, agg_tba_new_sn[WIN_W-1:0]}),
      .new_sn   (agg_tba_new_sn),
      .new_rec  (agg_tba_new_rec),
      .size_valid(size_valid_s3),
      .size_addr({s3_q.session, s3_q.sn[WIN_W-1:0]}),
      .size     (s3_q.size),
      .key_valid(agg_tba_key_valid),
      .key_addr ({queue_index(agg_tba_key.txq), agg_tba_key.sn[WIN_W-1:0]}),
      .key_sn   (agg_tba_key.sn),
      .key      (agg_tba_key.key),
      .key_ready(tba_agg_key_ready),
      .rd_req   (rec_rd_req),
      .rd_addr  (rec_rd_addr),
      .rd_data  (rec_rd_data),
      .rd_key_sn(key_rd_sn)
  );

  clm_tba_cpl #(
      .QUEUE_ID_W(QUEUE_ID_W),
      .DEPTH     (CPL_DEPTH)
  ) u_cpl (
      .clk               (clk),
      .rst_n             (rst_n),
      .tsf_low           (ca_all_tsf[31:0]),
      .push_valid        ((cpl_ok_mask_s3 | cpl_drop_mask_s3) != '0),
      .push_session      (s3_q.session),
      .push_epoch        (ring_epoch_q[s3_q.session[1:0]]),
      .push_gen          (s3_q.retire ? s3_q.retire_gen : s3_q.gen),
      .push_station      (s3_q.retire ? s3_q.station : station_s3_q),
      .push_base         (is_ring_s3 ? move_base_s3_q : (s3_q.retire ? s3_q.sn : base_s3_q)),
      .push_ok_mask      (cpl_ok_mask_s3),
      .push_drop_mask    (cpl_drop_mask_s3),
      .push_ok_status    (ok_status_s3_q),
      .push_drop_status  (session_drop_status_s3),
      .push_retries      (s3_q.retire ? '0 : retries_s3_q),
      .count             (cpl_count),
      .idle              (cpl_idle),
      .rec_rd_req        (cpl_rd_req),
      .rec_rd_addr       (cpl_rd_addr),
      .rec_rd_grant      (1'b1),
      .rec_rd_data       (rec_rd_data),
      .ring_station_known(ring_station_known_q),
      .ring_station      (ring_station_q),
      .ring_air_sn       (ring_air_sn_q),
      .ring_status       (ring_status_q),
      .tba_dma_cpl_valid (tba_dma_cpl_valid),
      .tba_dma_cpl       (tba_dma_cpl),
      .dma_tba_cpl_ready (dma_tba_cpl_ready)
  );

  clm_tba_retry #(
      .QUEUE_ID_W(QUEUE_ID_W)
  ) u_retry (
      .clk                (clk),
      .rst_n              (rst_n),
      .tsf_us             (tsf_us_q),
      .load_valid         (s3_q.valid && (s3_q.op == OP_PLAN)),
      .load_session       (s3_q.session),
      .load_base          (word_s3.ssn),
      .load_failed        (failed_mask_s3),
      .load_fresh         (fresh_mask_s3),
      .load_room_sn       (word_s3_q.next_sn),
      .load_room_count    (room_s3),
      .idle               (retry_idle),
      .rec_rd_req         (retry_rd_req),
      .rec_rd_addr        (retry_rd_addr),
      .rec_rd_grant       (!cpl_rd_req),
      .rec_rd_data        (rec_rd_data),
      .rec_rd_key_sn      (key_rd_sn),
      .drop_valid         (drop_valid),
      .drop_session       (drop_session),
      .drop_sn            (drop_sn),
      .drop_ready         (drop_ready),
      .tba_agg_retry_valid(tba_agg_retry_valid),
      .tba_agg_retry_sn   (tba_agg_retry_sn),
      .retry_session      (retry_session),
      .tba_agg_retry_rec  (tba_agg_retry_rec),
      .tba_agg_retry_last (tba_agg_retry_last),
      .agg_tba_retry_ready(agg_tba_retry_ready),
      .tba_agg_room_sn    (tba_agg_room_sn),
      .tba_agg_room_count (tba_agg_room_count)
  );

  // Sweep the records for waiting MPDUs past their lifetime
  clm_tba_life #(
      .QUEUES    (QUEUES),
      .QUEUE_ID_W(QUEUE_ID_W),
      .GEN_W     (GEN_W)
  ) u_life (
      .clk                (clk),
      .rst_n              (rst_n),
      .tsf_us             (tsf_us_q),
      .rec_cleared        (rec_cleared),
      .rec_rd_req         (life_rd_req),
      .rec_rd_addr        (life_rd_addr),
      .rec_rd_gen         (life_rd_gen),
      .rec_rd_grant       (!cpl_rd_req && !retry_rd_req),
      .rec_rd_data        (rec_rd_data),
      .rec_wr_valid       (agg_tba_new_valid),
      .rec_wr_addr        ({new_session, agg_tba_new_sn[WIN_W-1:0]}),
      .air_valid          (agg_tba_air_valid),
      .air_session        (queue_index(agg_tba_air_txq)),
      .air_mask           (agg_tba_air_mask),
      .life_expire_valid  (life_expire_valid),
      .life_expire_session(life_expire_session),
      .life_expire_index  (life_expire_index),
      .life_expire_gen    (life_expire_gen),
      .life_expire_ready  (life_expire_ready)
  );

  // Queue BlockAckReqs toward channel access a cycle after the write stage
  always_comb begin
    bar_push_data.ac = tid_ac(word_s3_q.tid);
    bar_push_data.txq = queue_of(s3_q.session);
    bar_push_data.station = word_s3_q.station;
    bar_push_data.tid = word_s3_q.tid;
    bar_push_data.ssn = word_s3.ssn;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bar_push_s4_q <= 1'b0;
    end else begin
      bar_push_s4_q <= bar_push_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (bar_push_s3) begin
      bar_data_s4_q.bar <= bar_push_data;
      bar_data_s4_q.gen <= s3_q.gen;
    end
  end

  // Discard a BlockAckReq of an earlier setup at the head of the queue
  clm_fifo #(
      .WIDTH($bits(bar_entry_t)),
      .DEPTH(BAR_DEPTH)
  ) u_bars (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (bar_push_s4_q),
      .in_ready (bar_in_ready),
      .in_data  (bar_data_s4_q),
      .out_valid(bar_out_valid),
      .out_ready(ca_tba_bar_ready || !bar_out_current),
      .out_data (bar_out_entry),
      .count    (bar_count)
  );

  assign tba_ca_bar_valid = bar_out_valid && bar_out_current;
  assign tba_ca_bar = bar_out_entry.bar;

  // Tell channel access and the planner what changed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tba_ca_qevent_valid  <= 1'b0;
      tba_agg_merge_valid  <= 1'b0;
      tba_agg_merge_failed <= 1'b0;
      tba_agg_merge_answer <= 1'b0;
    end else begin
      tba_ca_qevent_valid <= s3_q.valid && word_s3_q.valid &&
          ((s3_q.op inside {OP_BITMAP, OP_TIMEOUT, OP_RTS_FAIL, OP_LATE, OP_UNSENT, OP_ERROR,
          OP_DROP, OP_SETUP}) || ((s3_q.op inside {OP_SWEEP, OP_EXPIRE}) && changed_s3));
      // A write of the session entry fails every plan of the earlier setup, so the planner
      // discards a plan that has not started
      tba_agg_merge_valid <= s3_q.valid && ((word_s3_q.valid &&
          ((s3_q.op inside {OP_BITMAP, OP_TIMEOUT, OP_RTS_FAIL, OP_FLUSH}) ||
          ((s3_q.op inside {OP_SWEEP, OP_EXPIRE}) && changed_s3))) || (s3_q.op == OP_SETUP));
      tba_agg_merge_failed <= (retry_mask_s3_q != '0) || (charge_mask_s3_q != '0) ||
          (drop_mask_s3_q != '0) || (s3_q.op inside {OP_FLUSH, OP_SETUP});
      tba_agg_merge_answer <= s3_q.op inside {OP_BITMAP, OP_TIMEOUT};
    end
  end

  always_ff @(posedge clk) begin
    tba_ca_qevent.txq <= queue_of(s3_q.session);
    tba_ca_qevent.station <= word_s3_q.station;
    tba_ca_qevent.ac <= (s3_q.session < QUEUE_ID_W'(AC_NUM)) ? ac_e'(s3_q.session[1:0]) : tid_ac(
        word_s3_q.tid
    );
    tba_ca_qevent.has_work <= has_work_s3 || bar_gone_s3;
    tba_agg_merge <= queue_of(s3_q.session);
  end

  // Count retries and drops at the retry limit or lifetime
  assign count_drop_valid = (session_drop_status_s3 inside {TXS_RETRY_LIMIT, TXS_LIFETIME});

  clm_tba_count u_count (
      .clk          (clk),
      .rst_n        (rst_n),
      .retry_valid  (s3_q.valid),
      .retry_mask   (retry_mask_s3_q),
      .drop_valid   (s3_q.valid && count_drop_valid),
      .drop_mask    (session_drop_mask_s3),
      .tba_reg_event(tba_reg_event),
      .pending_full (count_full)
  );

  // Leave fields used elsewhere and the checker's taps
  assign unused_fields = ^{reg_all_cfg, reg_tba_tbl_wr, ca_in_ready, agg_in_ready, new_in_ready,
      bar_in_ready, ca_count, agg_count, new_count, agg_out, ca_out.size, ca_out.gen, s3_q, ca_all_tsf[63:32],
      count_full};

endmodule
