// Transmit scoreboard write stage

module clm_tba_write
  import clm_pkg::*;
  import clm_tba_pkg::*;
#(
    parameter int unsigned QUEUE_ID_W = 5,
    parameter int unsigned REC_ADDR_W = 11,
    parameter int unsigned CPL_DEPTH = 4,
    parameter type stage_t = logic
) (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] tsf_low,

    // Event and merge results of the write stage
    input stage_t                             s3_q,
    input logic                               ack_only_s2_q,
    input tba_sess_word_t                     word_s3_q,
    input logic           [         4:0]      bar_flags_s3_q,
    input logic           [    SN_W-1:0]      move_base_s3_q,
    input logic           [    SN_W-1:0]      base_s3_q,
    input logic           [   STA_W-1:0]      station_s3_q,
    input logic           [WIN_SIZE-1:0]      ok_mask_s3_q,
    input logic           [WIN_SIZE-1:0]      drop_mask_s3_q,
    input tx_status_e                         ok_status_s3_q,
    input tx_status_e                         drop_status_s3_q,
    input logic           [WIN_SIZE-1:0][3:0] retries_s3_q,
    input logic           [WIN_SIZE-1:0]      retry_mask_s3_q,
    input logic           [WIN_SIZE-1:0]      charge_mask_s3_q,

    // Finished word and the retry offer it loads
    output tba_sess_word_t                word_s3,
    output logic           [WIN_SIZE-1:0] failed_mask_s3,
    output logic           [WIN_SIZE-1:0] fresh_mask_s3,
    output logic           [     WIN_W:0] room_s3,
    output logic                          size_valid_s3,

    // Category ring frames
    input logic [AC_NUM-1:0][RING_WIN-1:0]            ring_station_known_q,
    input logic [AC_NUM-1:0][RING_WIN-1:0][STA_W-1:0] ring_station_q,
    input logic [AC_NUM-1:0][RING_WIN-1:0][ SN_W-1:0] ring_air_sn_q,

    // Completions and their record reads
    output logic        [$clog2(CPL_DEPTH):0] cpl_count,
    output logic                              cpl_idle,
    output logic                              cpl_rd_req,
    output logic        [     REC_ADDR_W-1:0] cpl_rd_addr,
    input  mpdu_rec_t                         rec_rd_data,
    output logic                              tba_dma_cpl_valid,
    output tx_cpl_req_t                       tba_dma_cpl,
    input  logic                              dma_tba_cpl_ready,

    // BlockAckReq queue
    output logic                      tba_ca_bar_valid,
    output bar_req_t                  tba_ca_bar,
    input  logic                      ca_tba_bar_ready,
    output queue_t                    bar_head_txq,
    output logic     [SESS_GEN_W-1:0] bar_head_gen,
    input  logic                      bar_head_current,

    // Channel access and planner updates
    output logic         tba_ca_qevent_valid,
    output queue_event_t tba_ca_qevent,
    output logic         tba_agg_merge_valid,
    output logic         tba_agg_merge_failed,
    output logic         tba_agg_merge_answer,
    output queue_t       tba_agg_merge,

    // Counter events
    output logic [TBA_REG_EV_W-1:0] tba_reg_event
);

  localparam int unsigned BAR_DEPTH = 4;

  logic                                                   is_ring_s3;
  logic                                                   ack_only_s3_q;
  logic                                                   block_ack_s3;
  tba_sess_word_t                                         word_kept_s3;
  tba_sess_word_t                                         word_advanced;
  logic           [       WIN_SIZE-1:0]                   passed_s3;
  logic           [       WIN_SIZE-1:0]                   cpl_ok_mask_s3;
  logic           [       WIN_SIZE-1:0]                   cpl_drop_mask_s3;
  logic           [       WIN_SIZE-1:0]                   retire_mask_s3;
  logic           [       WIN_SIZE-1:0]                   session_drop_mask_s3;
  tx_status_e                                             session_drop_status_s3;
  tx_status_e     [         AC_NUM-1:0][    RING_WIN-1:0] ring_status_q;
  logic           [         AC_NUM-1:0][RING_EPOCH_W-1:0] ring_epoch_q;
  logic                                                   bar_room;
  logic                                                   bar_push_s3;
  logic                                                   has_work_s3;
  logic                                                   bar_gone_s3;
  logic                                                   changed_s3;
  logic           [           SN_W-1:0]                   sent_offset_s3;
  logic                                                   sent_taken_s3;
  logic                                                   count_drop_valid;
  logic                                                   count_full;

  // BlockAckReq queue
  bar_req_t                                               bar_push_data;
  logic                                                   bar_push_s4_q;
  bar_entry_t                                             bar_data_s4_q;
  bar_entry_t                                             bar_out_entry;
  logic                                                   bar_out_valid;
  logic                                                   bar_in_ready;
  logic           [$clog2(BAR_DEPTH):0]                   bar_count;
  logic                                                   unused_fields;

  // Take the window move, the BlockAckReq push and the offers off the merge loop here, because
  // it is the longest path of the unit
  assign is_ring_s3 = (s3_q.session < QUEUE_ID_W'(AC_NUM));
  assign bar_room   = (32'(bar_count) + 32'(bar_push_s4_q)) < BAR_DEPTH;

  // Keep a BlockAckReq that a block ack has not answered. A lone ACK is left out, because the
  // merge has not touched the BlockAckReq flags for it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_only_s3_q <= 1'b0;
    end else begin
      ack_only_s3_q <= ack_only_s2_q;
    end
  end

  assign block_ack_s3 = s3_q.valid && (s3_q.op == OP_BITMAP) && !ack_only_s3_q && !is_ring_s3 &&
      word_s3_q.valid;

  clm_tba_bar u_bar (
      .word_in      (word_s3_q),
      .bitmap       (block_ack_s3),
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
      .word_in   (word_kept_s3),
      .base_ssn  (move_base_s3_q),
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

  // Take a restarted ring's epoch as its flush passes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_epoch_q <= '0;
    end else if (s3_q.valid && (s3_q.op == OP_FLUSH)) begin
      ring_epoch_q[s3_q.session[1:0]] <= s3_q.epoch;
    end
  end

  // Add a retired record of an earlier setup to the session drops
  assign retire_mask_s3 = (s3_q.valid && s3_q.retire) ? (WIN_SIZE'(1) << s3_q.sn[WIN_W-1:0]) : '0;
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

  clm_tba_cpl #(
      .QUEUE_ID_W(QUEUE_ID_W),
      .DEPTH     (CPL_DEPTH)
  ) u_cpl (
      .clk               (clk),
      .rst_n             (rst_n),
      .tsf_low           (tsf_low),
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

  // Queue BlockAckReqs toward channel access a cycle after the write stage
  always_comb begin
    bar_push_data.ac = tid_ac(word_s3_q.tid);
    bar_push_data.txq = queue_of(TBA_QUEUE_ID_W'(s3_q.session));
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
      .out_ready(ca_tba_bar_ready || !bar_head_current),
      .out_data (bar_out_entry),
      .count    (bar_count)
  );

  assign tba_ca_bar_valid = bar_out_valid && bar_head_current;
  assign tba_ca_bar = bar_out_entry.bar;
  assign bar_head_txq = bar_out_entry.bar.txq;
  assign bar_head_gen = bar_out_entry.gen;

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
    tba_ca_qevent.txq <= queue_of(TBA_QUEUE_ID_W'(s3_q.session));
    tba_ca_qevent.station <= word_s3_q.station;
    tba_ca_qevent.ac <= (s3_q.session < QUEUE_ID_W'(AC_NUM)) ? ac_e'(s3_q.session[1:0]) : tid_ac(
        word_s3_q.tid
    );
    tba_ca_qevent.has_work <= has_work_s3 || bar_gone_s3;
    tba_agg_merge <= queue_of(TBA_QUEUE_ID_W'(s3_q.session));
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
  assign unused_fields = ^{bar_in_ready, s3_q, count_full};

endmodule
