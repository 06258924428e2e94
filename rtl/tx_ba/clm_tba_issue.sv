// Transmit scoreboard event queues and issue

module clm_tba_issue
  import clm_pkg::*;
  import clm_tba_pkg::*;
#(
    parameter int unsigned SESSIONS = 16,
    parameter int unsigned SESSION_W = 4,
    parameter int unsigned QUEUES = 20,
    parameter int unsigned QUEUE_ID_W = 5,
    parameter type stage_t = logic
) (
    input logic clk,
    input logic rst_n,
    input logic rec_cleared,

    // Session set-up and read-back
    input  logic                    reg_tba_tbl_wr_valid,
    input  tbl_wr_t                 reg_tba_tbl_wr,
    output logic                    tba_reg_tbl_wr_ready,
    input  logic                    reg_tba_tbl_rd_valid,
    output logic                    tba_reg_tbl_rd_ready,
    input  logic                    read_in_range,
    input  logic    [SESSION_W-1:0] read_session,

    // New MPDUs and plan requests
    input  logic                        agg_tba_new_valid,
    input  queue_t                      agg_tba_new_txq,
    input  logic       [QUEUE_ID_W-1:0] agg_tba_new_session,
    input  logic       [      SN_W-1:0] agg_tba_new_sn,
    input  logic       [     STA_W-1:0] agg_tba_new_station,
    input  mpdu_size_t                  agg_tba_new_size,
    input  logic       [SESS_GEN_W-1:0] agg_tba_new_gen,
    input  logic                        agg_tba_plan_req_valid,
    input  queue_t                      agg_tba_plan_req,
    output logic                        tba_agg_plan_req_ready,

    // Framer, planner and channel access events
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

    // Category ring restarts
    input logic                    dma_tba_ring_restart_valid,
    input logic [             1:0] dma_tba_ring_restart_ring,
    input logic [RING_EPOCH_W-1:0] dma_tba_ring_restart_epoch,

    // Retry drops and lifetime drops
    input  logic                  drop_valid,
    input  logic [QUEUE_ID_W-1:0] drop_session,
    input  logic [      SN_W-1:0] drop_sn,
    output logic                  drop_ready,
    input  logic [QUEUE_ID_W-1:0] life_rd_session,
    output logic [SESS_GEN_W-1:0] life_rd_gen,
    input  logic                  life_expire_valid,
    input  logic [QUEUE_ID_W-1:0] life_expire_session,
    input  logic [     WIN_W-1:0] life_expire_index,
    input  logic [SESS_GEN_W-1:0] life_expire_gen,
    output logic                  life_expire_ready,

    // Setup counts of the retry offer and the BlockAckReq queue head
    input  logic                    retry_load,
    input  logic   [SESS_GEN_W-1:0] retry_load_gen,
    output logic   [SESS_GEN_W-1:0] tba_agg_retry_gen,
    input  queue_t                  bar_head_txq,
    input  logic   [SESS_GEN_W-1:0] bar_head_gen,
    output logic                    bar_head_current,

    // Channel access
    output logic   tba_ca_fence_valid,
    output queue_t tba_ca_fence,

    // Pipeline
    input  logic                    credit,
    input  logic                    pipe_empty,
    input  logic                    cpl_idle,
    input  logic                    retry_idle,
    output stage_t                  issue,
    output logic   [SESS_GEN_W-1:0] issue_gen
);

  localparam int unsigned EVENT_DEPTH = 8;
  localparam int unsigned FRAMER_RESERVE = 2;
  localparam logic [1:0] SWEEP_GAP = 2'd3;
  localparam int unsigned GEN_W = SESS_GEN_W;

  typedef struct packed {
    logic [QUEUE_ID_W-1:0] session;
    logic [SN_W-1:0]       sn;
    logic [STA_W-1:0]      station;
    mpdu_size_t            size;
    logic [GEN_W-1:0]      gen;
  } new_event_t;

  // Input queues
  logic                                                 ca_out_valid;
  tba_event_t                                           ca_out;
  ca_entry_t                                            ca_in_entry;
  ca_entry_t                                            ca_out_entry;
  logic                                                 ca_out_current;
  logic                                                 ca_pop;
  logic                                                 ca_in_ready;
  logic       [$clog2(EVENT_DEPTH):0]                   ca_count;
  agg_entry_t                                           agg_in_entry;
  agg_entry_t                                           agg_out_entry;
  logic                                                 agg_out_current;
  logic                                                 agg_out_valid;
  tba_event_t                                           agg_out;
  logic                                                 agg_pop;
  logic                                                 agg_no_cpl;
  logic                                                 agg_in_ready;
  logic       [$clog2(EVENT_DEPTH):0]                   agg_count;
  logic                                                 new_out_current;
  logic       [            GEN_W-1:0]                   new_push_gen;
  logic                                                 new_out_valid;
  new_event_t                                           new_out;
  logic                                                 new_pop;
  logic                                                 new_in_ready;
  logic       [$clog2(EVENT_DEPTH):0]                   new_count;
  logic                                                 life_expire_current;
  logic                                                 drop_current;

  // Category ring marks, ring restarts and the sweep
  logic       [           AC_NUM-1:0][    RING_WIN-1:0] ring_ecc_q;
  logic       [           AC_NUM-1:0][    RING_WIN-1:0] ring_aired_q;
  logic                                                 ring_ecc_hit;
  logic                                                 ring_void_hit;
  logic       [           AC_NUM-1:0]                   flush_pending_q;
  logic       [           AC_NUM-1:0][RING_EPOCH_W-1:0] flush_epoch_q;
  logic                                                 flush_valid;
  logic       [                  1:0]                   flush_ring;
  logic       [       QUEUE_ID_W-1:0]                   sweep_q;
  logic       [                  1:0]                   sweep_wait_q;
  logic                                                 running_q;
  logic                                                 unused_fields;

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
  assign tba_agg_event_idle = running_q && (agg_count == '0) && pipe_empty && cpl_idle;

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
      .setup_txq        (queue_of(TBA_QUEUE_ID_W'(issue.session))),
      .ca_push_txq      (ca_tba_event.txq),
      .ca_push_gen      (ca_in_entry.gen),
      .agg_push_session (agg_tba_event.txq.is_session),
      .agg_push_plan_gen(agg_tba_event.gen),
      .agg_push_gen     (agg_in_entry.gen),
      .new_push_session (agg_tba_new_txq.is_session),
      .new_push_plan_gen(agg_tba_new_gen),
      .new_push_gen     (new_push_gen),
      .life_push_txq    (queue_of(TBA_QUEUE_ID_W'(life_rd_session))),
      .life_push_gen    (life_rd_gen),
      .bar_head_txq     (bar_head_txq),
      .bar_head_gen     (bar_head_gen),
      .bar_head_current (bar_head_current),
      .issue_txq        (queue_of(TBA_QUEUE_ID_W'(issue.session))),
      .issue_gen        (issue_gen),
      .ca_head_txq      (ca_out.txq),
      .ca_head_gen      (ca_out_entry.gen),
      .ca_head_current  (ca_out_current),
      .agg_head_txq     (agg_out.txq),
      .agg_head_gen     (agg_out_entry.gen),
      .agg_head_current (agg_out_current),
      .new_head_txq     (queue_of(TBA_QUEUE_ID_W'(new_out.session))),
      .new_head_gen     (new_out.gen),
      .new_head_current (new_out_current),
      .life_head_txq    (queue_of(TBA_QUEUE_ID_W'(life_expire_session))),
      .life_head_gen    (life_expire_gen),
      .life_head_current(life_expire_current),
      .retry_load       (retry_load),
      .retry_load_gen   (retry_load_gen),
      .retry_gen        (tba_agg_retry_gen),
      .drop_txq         (queue_of(TBA_QUEUE_ID_W'(drop_session))),
      .drop_current     (drop_current)
  );

  // Tell channel access of each session write as it is taken
  assign tba_ca_fence_valid = issue.valid && (issue.op == OP_SETUP);
  assign tba_ca_fence = queue_of(TBA_QUEUE_ID_W'(issue.session));

  clm_fifo #(
      .WIDTH($bits(new_event_t)),
      .DEPTH(EVENT_DEPTH)
  ) u_new_events (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(agg_tba_new_valid),
      .in_ready(new_in_ready),
      .in_data({
        agg_tba_new_session, agg_tba_new_sn, agg_tba_new_station, agg_tba_new_size, new_push_gen
      }),
      .out_valid(new_out_valid),
      .out_ready(new_pop),
      .out_data(new_out),
      .count(new_count)
  );

  // Issue only what the completion queue can take
  assign agg_no_cpl = (agg_out.kind == TBA_EV_SENT) || (agg_out.kind == TBA_EV_UNSENT);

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
      issue.session = QUEUE_ID_W'(queue_index(agg_out.txq));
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
        issue.session = QUEUE_ID_W'(queue_index(ca_out.txq));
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
        issue.session = QUEUE_ID_W'(queue_index(agg_tba_plan_req));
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
    flush_ring  = '0;
    for (int r = AC_NUM - 1; r >= 0; r--) begin
      if (flush_pending_q[r]) begin
        flush_valid = 1'b1;
        flush_ring  = 2'(r);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_pending_q <= '0;
      flush_epoch_q   <= '0;
    end else begin
      if (issue.valid && (issue.op == OP_FLUSH)) begin
        flush_pending_q[flush_ring] <= 1'b0;
      end
      if (dma_tba_ring_restart_valid) begin
        flush_pending_q[dma_tba_ring_restart_ring] <= 1'b1;
        flush_epoch_q[dma_tba_ring_restart_ring]   <= dma_tba_ring_restart_epoch;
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

  // Leave fields used elsewhere and the checker's taps
  assign unused_fields = ^{reg_tba_tbl_wr, agg_tba_new_txq, ca_in_ready, agg_in_ready, new_in_ready,
      ca_count, new_count, agg_out, ca_out.size, ca_out.gen};

endmodule
