// Transmit block-ack scoreboard

module clm_tx_ba
  import clm_pkg::*;
  import clm_tba_pkg::*;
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
    input  logic                       agg_tba_new_valid,
    input  queue_t                     agg_tba_new_txq,
    input  logic      [      SN_W-1:0] agg_tba_new_sn,
    input  logic      [      SN_W-1:0] agg_tba_new_air_sn,
    input  mpdu_rec_t                  agg_tba_new_rec,
    input  logic                       agg_tba_new_station_known,
    input  logic      [     STA_W-1:0] agg_tba_new_station,
    input  logic      [SESS_GEN_W-1:0] agg_tba_new_gen,
    input  logic                       agg_tba_key_valid,
    output logic                       tba_agg_key_ready,
    input  tba_key_t                   agg_tba_key,
    input  logic                       agg_tba_plan_req_valid,
    input  queue_t                     agg_tba_plan_req,
    output logic                       tba_agg_plan_req_ready,
    output logic                       tba_agg_retry_valid,
    output logic      [      SN_W-1:0] tba_agg_retry_sn,
    output logic      [      SN_W-1:0] tba_agg_retry_air_sn,
    output mpdu_rec_t                  tba_agg_retry_rec,
    output logic                       tba_agg_retry_last,
    output logic      [SESS_GEN_W-1:0] tba_agg_retry_gen,
    input  logic                       agg_tba_retry_ready,
    output logic      [      SN_W-1:0] tba_agg_room_sn,
    output logic      [       WIN_W:0] tba_agg_room_count,
    output logic                       tba_agg_merge_valid,
    output logic                       tba_agg_merge_failed,
    output logic                       tba_agg_merge_answer,
    output queue_t                     tba_agg_merge,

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
    input logic                  agg_tba_air_valid,
    input queue_t                agg_tba_air_txq,
    input logic   [WIN_SIZE-1:0] agg_tba_air_mask,

    // Category ring restarts
    input logic                    dma_tba_ring_restart_valid,
    input logic [             1:0] dma_tba_ring_restart_ring,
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
  localparam int unsigned CPL_DEPTH = 4;
  localparam int unsigned GEN_W = SESS_GEN_W;

  typedef struct packed {
    logic                    valid;
    op_e                     op;
    logic [QUEUE_ID_W-1:0]   session;
    logic [SN_W-1:0]         sn;
    logic [WIN_SIZE-1:0]     bits;
    tx_status_e              status;
    logic                    block_ack;
    logic                    in_range;
    logic [RING_EPOCH_W-1:0] epoch;
    logic [GEN_W-1:0]        gen;
    logic                    bar_clear;
    logic                    retire;
    logic [GEN_W-1:0]        retire_gen;
    logic [STA_W-1:0]        station;
    mpdu_size_t              size;
    tx_sess_entry_t          setup;
  } stage_t;

  // Issue
  stage_t                                                        issue;
  logic           [          GEN_W-1:0]                          issue_gen;
  logic           [     QUEUE_ID_W-1:0]                          new_session;
  logic                                                          credit;
  logic                                                          pipe_empty;

  // Pipeline
  stage_t                                                        s1_q;
  stage_t                                                        s2_q;
  stage_t                                                        s3_q;
  tba_sess_word_t                                                word_s2_q;
  tba_sess_word_t                                                word_s3_q;
  logic           [          STA_W-1:0]                          station_s3_q;
  tba_sess_word_t                                                word_s3;
  logic           [                4:0]                          bar_flags_s3_q;
  logic                                                          ack_only_s2_q;
  logic                                                          forward_s2_q;
  tba_sess_word_t                                                word_s4_q;
  logic           [     QUEUE_ID_W-1:0]                          session_s4_q;
  logic                                                          valid_s4_q;
  tba_sess_word_t                                                word_ram;
  tba_sess_word_t                                                word_s1;
  tba_sess_word_t                                                word_s2;
  tba_sess_word_t                                                word_forward;
  logic           [           SN_W-1:0]                          move_base_s2;
  logic                                                          ssn_set_s2;
  logic           [           SN_W-1:0]                          move_base_s3_q;
  logic                                                          forward_s1;
  logic           [               15:0]                          tsf_us_q;
  logic           [                7:0]                          short_limit_q;
  logic           [                7:0]                          long_limit_q;
  logic           [               15:0]                          bar_timeout_q;
  logic           [         QUEUES-1:0]                          ram_ok_q;
  logic                                                          rec_cleared;

  // Compute results
  tba_sess_word_t                                                word_out;
  logic           [       WIN_SIZE-1:0]                          ok_mask;
  logic           [       WIN_SIZE-1:0]                          drop_mask;
  tx_status_e                                                    ok_status;
  tx_status_e                                                    drop_status;
  logic           [       WIN_SIZE-1:0][         3:0]            retries;
  logic           [       WIN_SIZE-1:0]                          retry_mask;
  logic           [       WIN_SIZE-1:0]                          charge_mask;
  logic                                                          is_ring_s2;

  // Category ring frames, one entry per window place
  logic           [         AC_NUM-1:0][RING_WIN-1:0]            ring_station_known_q;
  logic           [         AC_NUM-1:0][RING_WIN-1:0][STA_W-1:0] ring_station_q;
  logic           [         AC_NUM-1:0][RING_WIN-1:0][ SN_W-1:0] ring_air_sn_q;
  logic           [     QUEUE_ID_W-1:0]                          retry_session;

  // Write-stage results
  logic           [       WIN_SIZE-1:0]                          ok_mask_s3_q;
  logic           [       WIN_SIZE-1:0]                          drop_mask_s3_q;
  tx_status_e                                                    ok_status_s3_q;
  tx_status_e                                                    drop_status_s3_q;
  logic           [       WIN_SIZE-1:0][         3:0]            retries_s3_q;
  logic           [       WIN_SIZE-1:0]                          retry_mask_s3_q;
  logic           [       WIN_SIZE-1:0]                          charge_mask_s3_q;
  logic           [           SN_W-1:0]                          base_s3_q;
  logic           [       WIN_SIZE-1:0]                          failed_mask_s3;
  logic           [       WIN_SIZE-1:0]                          fresh_mask_s3;
  logic           [            WIN_W:0]                          room_s3;
  logic                                                          size_valid_s3;
  queue_t                                                        bar_head_txq;
  logic           [          GEN_W-1:0]                          bar_head_gen;
  logic                                                          bar_head_current;

  // Side units
  logic           [$clog2(CPL_DEPTH):0]                          cpl_count;
  logic                                                          cpl_idle;
  logic                                                          cpl_rd_req;
  logic           [     REC_ADDR_W-1:0]                          cpl_rd_addr;
  logic                                                          retry_idle;
  logic                                                          retry_rd_req;
  logic           [     REC_ADDR_W-1:0]                          retry_rd_addr;
  logic                                                          drop_valid;
  logic           [     QUEUE_ID_W-1:0]                          drop_session;
  logic           [           SN_W-1:0]                          drop_sn;
  logic                                                          drop_ready;
  logic                                                          life_rd_req;
  logic           [     REC_ADDR_W-1:0]                          life_rd_addr;
  logic           [          GEN_W-1:0]                          life_rd_gen;
  logic                                                          life_expire_valid;
  logic           [     QUEUE_ID_W-1:0]                          life_expire_session;
  logic           [          WIN_W-1:0]                          life_expire_index;
  logic           [          GEN_W-1:0]                          life_expire_gen;
  logic                                                          life_expire_ready;
  mpdu_rec_t                                                     rec_rd_data;
  logic                                                          rec_rd_req;
  logic           [     REC_ADDR_W-1:0]                          rec_rd_addr;
  logic           [           SN_W-1:0]                          key_rd_sn;
  logic                                                          read_in_range;
  logic           [      SESSION_W-1:0]                          read_session;
  logic                                                          unused_fields;

  function automatic logic may_complete(input logic valid, input op_e op, input logic retire);
    return valid && (retire || !(op inside {OP_NEW, OP_SENT, OP_PLAN, OP_READ, OP_UNSENT, OP_FLUSH,
        OP_STALE}));
  endfunction

  // Issue only what the completion queue can take
  assign pipe_empty = !s1_q.valid && !s2_q.valid && !s3_q.valid;
  assign credit = (32'(cpl_count) + 32'(may_complete(
      s1_q.valid, s1_q.op, s1_q.retire
  )) + 32'(may_complete(
      s2_q.valid, s2_q.op, s2_q.retire
  )) + 32'(may_complete(
      s3_q.valid, s3_q.op, s3_q.retire
  ))) < CPL_DEPTH;

  // Queue events and pick one per cycle
  assign new_session = QUEUE_ID_W'(queue_index(agg_tba_new_txq));

  clm_tba_issue #(
      .SESSIONS  (SESSIONS),
      .SESSION_W (SESSION_W),
      .QUEUES    (QUEUES),
      .QUEUE_ID_W(QUEUE_ID_W),
      .stage_t   (stage_t)
  ) u_issue (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .rec_cleared               (rec_cleared),
      .reg_tba_tbl_wr_valid      (reg_tba_tbl_wr_valid),
      .reg_tba_tbl_wr            (reg_tba_tbl_wr),
      .tba_reg_tbl_wr_ready      (tba_reg_tbl_wr_ready),
      .reg_tba_tbl_rd_valid      (reg_tba_tbl_rd_valid),
      .tba_reg_tbl_rd_ready      (tba_reg_tbl_rd_ready),
      .read_in_range             (read_in_range),
      .read_session              (read_session),
      .agg_tba_new_valid         (agg_tba_new_valid),
      .agg_tba_new_txq           (agg_tba_new_txq),
      .agg_tba_new_session       (new_session),
      .agg_tba_new_sn            (agg_tba_new_sn),
      .agg_tba_new_station       (agg_tba_new_station),
      .agg_tba_new_size          ({agg_tba_new_rec.mpdu_len, agg_tba_new_rec.sec_words}),
      .agg_tba_new_gen           (agg_tba_new_gen),
      .agg_tba_plan_req_valid    (agg_tba_plan_req_valid),
      .agg_tba_plan_req          (agg_tba_plan_req),
      .tba_agg_plan_req_ready    (tba_agg_plan_req_ready),
      .agg_tba_event_valid       (agg_tba_event_valid),
      .agg_tba_event             (agg_tba_event),
      .tba_agg_event_ready       (tba_agg_event_ready),
      .tba_agg_event_idle        (tba_agg_event_idle),
      .ca_tba_event_valid        (ca_tba_event_valid),
      .ca_tba_event              (ca_tba_event),
      .ca_tba_event_stale        (ca_tba_event_stale),
      .ca_tba_event_bar_clear    (ca_tba_event_bar_clear),
      .ca_tba_stale_valid        (ca_tba_stale_valid),
      .ca_tba_stale_txq          (ca_tba_stale_txq),
      .dma_tba_ring_restart_valid(dma_tba_ring_restart_valid),
      .dma_tba_ring_restart_ring (dma_tba_ring_restart_ring),
      .dma_tba_ring_restart_epoch(dma_tba_ring_restart_epoch),
      .drop_valid                (drop_valid),
      .drop_session              (drop_session),
      .drop_sn                   (drop_sn),
      .drop_ready                (drop_ready),
      .life_rd_session           (life_rd_addr[REC_ADDR_W-1:WIN_W]),
      .life_rd_gen               (life_rd_gen),
      .life_expire_valid         (life_expire_valid),
      .life_expire_session       (life_expire_session),
      .life_expire_index         (life_expire_index),
      .life_expire_gen           (life_expire_gen),
      .life_expire_ready         (life_expire_ready),
      .retry_load                (s3_q.valid && (s3_q.op == OP_PLAN)),
      .retry_load_gen            (s3_q.gen),
      .tba_agg_retry_gen         (tba_agg_retry_gen),
      .bar_head_txq              (bar_head_txq),
      .bar_head_gen              (bar_head_gen),
      .bar_head_current          (bar_head_current),
      .tba_ca_fence_valid        (tba_ca_fence_valid),
      .tba_ca_fence              (tba_ca_fence),
      .credit                    (credit),
      .pipe_empty                (pipe_empty),
      .cpl_idle                  (cpl_idle),
      .retry_idle                (retry_idle),
      .issue                     (issue),
      .issue_gen                 (issue_gen)
  );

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
  // which the block-ack check, the window move and the push set in the write stage, are taken
  // a cycle later.
  always_comb begin
    word_s2 = word_s2_q;
    if (forward_s2_q) begin
      word_s2.bar_due = word_s3.bar_due;
      word_s2.bar_queued = word_s3.bar_queued;
      word_s2.bar_wait = word_s3.bar_wait;
      word_s2.bar_lost = word_s3.bar_lost;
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
    bar_flags_s3_q <= {
      word_s2.bar_due, word_s2.bar_queued, word_s2.bar_wait, word_s2.bar_lost, word_s2.bar_stale
    };
    ok_status_s3_q <= ok_status;
    drop_status_s3_q <= drop_status;
    retries_s3_q <= retries;
    base_s3_q <= word_s2.ssn;
    move_base_s3_q <= move_base_s2;
    station_s3_q <= word_s2.station;
  end

  // Trust a RAM word once it has been written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_ok_q <= '0;
    end else if (s3_q.valid) begin
      ram_ok_q[s3_q.session] <= 1'b1;
    end
  end

  // Keep the MPDU records and their PNs
  assign rec_rd_req  = cpl_rd_req || retry_rd_req || life_rd_req;
  assign rec_rd_addr = cpl_rd_req ? cpl_rd_addr : (retry_rd_req ? retry_rd_addr : life_rd_addr);

  clm_tba_records #(
      .QUEUES    (QUEUES),
      .REC_ADDR_W(REC_ADDR_W)
  ) u_records (
      .clk       (clk),
      .rst_n     (rst_n),
      .cleared   (rec_cleared),
      .new_valid (agg_tba_new_valid),
      .new_addr  ({new_session, agg_tba_new_sn[WIN_W-1:0]}),
      .new_sn    (agg_tba_new_sn),
      .new_rec   (agg_tba_new_rec),
      .size_valid(size_valid_s3),
      .size_addr ({s3_q.session, s3_q.sn[WIN_W-1:0]}),
      .size      (s3_q.size),
      .key_valid (agg_tba_key_valid),
      .key_addr  ({QUEUE_ID_W'(queue_index(agg_tba_key.txq)), agg_tba_key.sn[WIN_W-1:0]}),
      .key_sn    (agg_tba_key.sn),
      .key       (agg_tba_key.key),
      .key_ready (tba_agg_key_ready),
      .rd_req    (rec_rd_req),
      .rd_addr   (rec_rd_addr),
      .rd_data   (rec_rd_data),
      .rd_key_sn (key_rd_sn)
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
      .air_session        (QUEUE_ID_W'(queue_index(agg_tba_air_txq))),
      .air_mask           (agg_tba_air_mask),
      .life_expire_valid  (life_expire_valid),
      .life_expire_session(life_expire_session),
      .life_expire_index  (life_expire_index),
      .life_expire_gen    (life_expire_gen),
      .life_expire_ready  (life_expire_ready)
  );

  // Finish the word, queue completions and BlockAckReqs, and report the change
  clm_tba_write #(
      .QUEUE_ID_W(QUEUE_ID_W),
      .REC_ADDR_W(REC_ADDR_W),
      .CPL_DEPTH (CPL_DEPTH),
      .stage_t   (stage_t)
  ) u_write (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tsf_low             (ca_all_tsf[31:0]),
      .s3_q                (s3_q),
      .ack_only_s2_q       (ack_only_s2_q),
      .word_s3_q           (word_s3_q),
      .bar_flags_s3_q      (bar_flags_s3_q),
      .move_base_s3_q      (move_base_s3_q),
      .base_s3_q           (base_s3_q),
      .station_s3_q        (station_s3_q),
      .ok_mask_s3_q        (ok_mask_s3_q),
      .drop_mask_s3_q      (drop_mask_s3_q),
      .ok_status_s3_q      (ok_status_s3_q),
      .drop_status_s3_q    (drop_status_s3_q),
      .retries_s3_q        (retries_s3_q),
      .retry_mask_s3_q     (retry_mask_s3_q),
      .charge_mask_s3_q    (charge_mask_s3_q),
      .word_s3             (word_s3),
      .failed_mask_s3      (failed_mask_s3),
      .fresh_mask_s3       (fresh_mask_s3),
      .room_s3             (room_s3),
      .size_valid_s3       (size_valid_s3),
      .ring_station_known_q(ring_station_known_q),
      .ring_station_q      (ring_station_q),
      .ring_air_sn_q       (ring_air_sn_q),
      .cpl_count           (cpl_count),
      .cpl_idle            (cpl_idle),
      .cpl_rd_req          (cpl_rd_req),
      .cpl_rd_addr         (cpl_rd_addr),
      .rec_rd_data         (rec_rd_data),
      .tba_dma_cpl_valid   (tba_dma_cpl_valid),
      .tba_dma_cpl         (tba_dma_cpl),
      .dma_tba_cpl_ready   (dma_tba_cpl_ready),
      .tba_ca_bar_valid    (tba_ca_bar_valid),
      .tba_ca_bar          (tba_ca_bar),
      .ca_tba_bar_ready    (ca_tba_bar_ready),
      .bar_head_txq        (bar_head_txq),
      .bar_head_gen        (bar_head_gen),
      .bar_head_current    (bar_head_current),
      .tba_ca_qevent_valid (tba_ca_qevent_valid),
      .tba_ca_qevent       (tba_ca_qevent),
      .tba_agg_merge_valid (tba_agg_merge_valid),
      .tba_agg_merge_failed(tba_agg_merge_failed),
      .tba_agg_merge_answer(tba_agg_merge_answer),
      .tba_agg_merge       (tba_agg_merge),
      .tba_reg_event       (tba_reg_event)
  );

  // Leave fields used elsewhere
  assign unused_fields = ^{reg_all_cfg, ca_all_tsf[63:32]};

endmodule
