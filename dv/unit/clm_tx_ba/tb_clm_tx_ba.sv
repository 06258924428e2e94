// Transmit scoreboard unit test

module tb_clm_tx_ba;
  import clm_pkg::*;

  localparam int unsigned SESSIONS = 16;
  localparam int unsigned QUEUES = AC_NUM + SESSIONS;
  localparam int unsigned RECORD_CLEAR_CYC = QUEUES * WIN_SIZE;
  // Stop a hung run at about four times the length of a passing one, which ends near cycle
  // 220,000, because a mutant that hangs runs to this limit
  localparam longint unsigned WATCHDOG = 1_000_000;

  typedef enum int {
    M_IDLE,
    M_QUEUED,
    M_INFLIGHT,
    M_FAILED,
    M_ACKED,
    M_DROPPED,
    M_UNSENT,
    M_LATE
  } model_state_e;

  typedef struct {
    int unsigned sn;
    tx_status_e  status;
    int unsigned retries;
    int unsigned air_sn;
    bit          known;
    int unsigned station;
    int unsigned epoch;
    int unsigned len;
  } cpl_exp_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;
  longint unsigned cycle = 0;
  longint unsigned tsf_us = 1000;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL tb_clm_tx_ba: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // Stop at the first error when run as a mutant check
  bit stop_on_error = $test$plusargs("stop_on_error");
  always @(posedge clk) begin
    if (stop_on_error && errors != 0) $fatal(1, "stopped at the first error");
  end

  // Count microseconds of the TSF
  always @(posedge clk) begin
    if (cycle % CYC_PER_US == 0) tsf_us <= tsf_us + 1;
  end

  // Device ports
  cfg_t                            cfg;
  logic                            tbl_valid;
  tbl_wr_t                         tbl;
  logic                            tbl_ready;
  logic                            new_valid;
  queue_t                          new_txq;
  logic         [        SN_W-1:0] new_sn;
  logic         [        SN_W-1:0] new_air_sn;
  logic                            ring_restart_valid = 1'b0;
  logic         [             1:0] ring_restart_ring = '0;
  logic         [RING_EPOCH_W-1:0] ring_restart_epoch = '0;
  mpdu_rec_t                       new_rec;
  logic                            key_valid;
  logic                            key_ready;
  tba_key_t                        key;
  logic                            new_station_known;
  logic            [    STA_W-1:0] new_station;
  logic         [  SESS_GEN_W-1:0] new_gen;
  logic                            plan_valid;
  queue_t                          plan_txq;
  logic                            plan_ready;
  logic                            retry_valid;
  logic         [        SN_W-1:0] retry_sn;
  logic         [        SN_W-1:0] retry_air_sn;
  mpdu_rec_t                       retry_rec;
  logic                            retry_last;
  logic         [  SESS_GEN_W-1:0] retry_gen;
  logic                            retry_ready;
  logic         [        SN_W-1:0] room_sn;
  logic         [         WIN_W:0] room_count;
  logic                            merge_valid;
  logic                            merge_failed;
  logic                            merge_answer;
  logic                            agg_ready;
  logic                            agg_idle;
  queue_t                          merge;
  logic                            agg_valid;
  tba_event_t                      agg_event;
  logic                            ca_valid;
  tba_event_t                      ca_event;
  logic                            ca_stale = 1'b0;
  logic                            ca_bar_clear = 1'b1;
  logic                            stale_valid = 1'b0;
  queue_t                          stale_txq = '0;
  logic                            fence_valid;
  queue_t                          fence;
  logic                            air_valid = 1'b0;
  queue_t                          air_txq = '0;
  logic         [    WIN_SIZE-1:0] air_mask = '0;
  logic                            qevent_valid;
  queue_event_t                    qevent;
  logic                            bar_valid;
  bar_req_t                        bar;
  logic                            bar_ready;
  logic                            cpl_valid;
  tx_cpl_req_t                     cpl;
  logic                            cpl_ready;
  logic                            rd_valid;
  logic         [ TBL_INDEX_W-1:0] rd_index;
  logic                            rd_ready;
  logic                            rd_rsp_valid;
  logic         [  TBL_DATA_W-1:0] rd_rsp_data;
  logic         [TBA_REG_EV_W-1:0] reg_event;

  clm_tx_ba #(
      .SMALL_BUILD(1'b1)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .reg_all_cfg           (cfg),
      .ca_all_tsf            (64'(tsf_us)),
      .reg_tba_tbl_wr_valid  (tbl_valid),
      .reg_tba_tbl_wr        (tbl),
      .tba_reg_tbl_wr_ready  (tbl_ready),
      .reg_tba_tbl_rd_valid  (rd_valid),
      .reg_tba_tbl_rd_index  (rd_index),
      .tba_reg_tbl_rd_ready  (rd_ready),
      .tba_reg_tbl_rd_valid  (rd_rsp_valid),
      .tba_reg_tbl_rd_data   (rd_rsp_data),
      .agg_tba_new_valid     (new_valid),
      .agg_tba_new_txq       (new_txq),
      .agg_tba_new_sn        (new_sn),
      .agg_tba_new_air_sn    (new_air_sn),
      .agg_tba_new_rec       (new_rec),
      .agg_tba_key_valid     (key_valid),
      .tba_agg_key_ready     (key_ready),
      .agg_tba_key           (key),
      .agg_tba_new_station_known(new_station_known),
      .agg_tba_new_station   (new_station),
      .agg_tba_new_gen       (new_gen),
      .agg_tba_plan_req_valid(plan_valid),
      .agg_tba_plan_req      (plan_txq),
      .tba_agg_plan_req_ready(plan_ready),
      .tba_agg_retry_valid   (retry_valid),
      .tba_agg_retry_sn      (retry_sn),
      .tba_agg_retry_air_sn  (retry_air_sn),
      .tba_agg_retry_rec     (retry_rec),
      .tba_agg_retry_last    (retry_last),
      .tba_agg_retry_gen     (retry_gen),
      .agg_tba_retry_ready   (retry_ready),
      .tba_agg_room_sn       (room_sn),
      .tba_agg_room_count    (room_count),
      .tba_agg_merge_valid   (merge_valid),
      .tba_agg_merge_failed  (merge_failed),
      .tba_agg_merge_answer  (merge_answer),
      .tba_agg_merge         (merge),
      .agg_tba_event_valid   (agg_valid),
      .agg_tba_event         (agg_event),
      .tba_agg_event_ready   (agg_ready),
      .tba_agg_event_idle    (agg_idle),
      .ca_tba_event_valid    (ca_valid),
      .ca_tba_event          (ca_event),
      .ca_tba_event_stale    (ca_stale),
      .ca_tba_event_bar_clear(ca_bar_clear),
      .ca_tba_stale_valid    (stale_valid),
      .ca_tba_stale_txq      (stale_txq),
      .agg_tba_air_valid     (air_valid),
      .agg_tba_air_txq       (air_txq),
      .agg_tba_air_mask      (air_mask),
      .dma_tba_ring_restart_valid(ring_restart_valid),
      .dma_tba_ring_restart_ring(ring_restart_ring),
      .dma_tba_ring_restart_epoch(ring_restart_epoch),
      .tba_ca_fence_valid    (fence_valid),
      .tba_ca_fence          (fence),
      .tba_ca_qevent_valid   (qevent_valid),
      .tba_ca_qevent         (qevent),
      .tba_ca_bar_valid      (bar_valid),
      .tba_ca_bar            (bar),
      .ca_tba_bar_ready      (bar_ready),
      .tba_dma_cpl_valid     (cpl_valid),
      .tba_dma_cpl           (cpl),
      .dma_tba_cpl_ready     (cpl_ready),
      .tba_reg_event         (reg_event)
  );

  // ------------------------------------------------------------------
  // Reference model of the originator, kept per absolute SN
  // ------------------------------------------------------------------

  bit           m_valid            [QUEUES];
  int unsigned  m_win              [QUEUES];
  int unsigned  m_ssn              [QUEUES];
  int unsigned  m_next             [QUEUES];
  bit           m_bar_due          [QUEUES];
  bit           m_bar_stale        [QUEUES];
  bit           m_bar_wait         [QUEUES];
  bit           m_bar_lost         [QUEUES];
  longint       m_hold_since       [QUEUES];
  bit           m_ring_ecc         [QUEUES] [SN_MOD];
  bit           m_ring_known       [QUEUES] [SN_MOD];
  int unsigned  m_ring_station     [QUEUES] [SN_MOD];
  tx_status_e   m_ring_status      [QUEUES] [SN_MOD];
  int unsigned  m_ring_epoch       [AC_NUM];
  bit           m_ring_aired       [QUEUES] [SN_MOD];
  model_state_e m_state            [QUEUES] [SN_MOD];
  int unsigned  m_retries          [QUEUES] [SN_MOD];
  int unsigned  m_sent             [QUEUES] [SN_MOD];
  bit           m_pn_valid         [QUEUES] [SN_MOD];
  logic [47:0]  m_pn               [QUEUES] [SN_MOD];
  int unsigned  m_expiry           [QUEUES] [SN_MOD];
  bit           m_expires          [QUEUES] [SN_MOD];
  int unsigned  m_len              [QUEUES] [SN_MOD];
  int unsigned  m_sec              [QUEUES] [SN_MOD];
  cpl_exp_t     m_cpl              [QUEUES] [     $];
  int unsigned  m_bar              [     $];
  int unsigned  m_bar_ssn          [     $];
  // SSN of a BlockAckReq sent again after BAR_TIMEOUT, which is the window start when it goes
  localparam int unsigned BAR_RESEND = 32'hFFFF_FFFF;
  int unsigned  m_station          [QUEUES];
  int unsigned  m_tid              [QUEUES];
  int unsigned  m_lifetime         [QUEUES];
  int unsigned  m_retry_events = 0;
  int unsigned  m_drop_events = 0;
  int unsigned  cpl_seen = 0;
  int unsigned  plan_retries       [     $];
  // Setup count given with each queue's latest plan, which its reports carry
  logic [SESS_GEN_W-1:0] m_plan_gen [QUEUES];

  function automatic int unsigned mod_sn(input int value);
    return unsigned'(value) % SN_MOD;
  endfunction

  function automatic bit is_ring(input int unsigned q);
    return q < AC_NUM;
  endfunction

  // Flow SN of a ring frame, apart from its window SN, and the window SN itself for a session
  function automatic int unsigned air_of(input int unsigned q, input int unsigned sn);
    return is_ring(q) ? ((sn * 37 + q * 5 + 11) % SN_MOD) : sn;
  endfunction

  function automatic int unsigned limit_of(input int unsigned q);
    int unsigned limit;
    limit = is_ring(q) ? cfg.short_retry_limit : cfg.long_retry_limit;
    if (limit == 0) limit = 1;
    if (limit > 15) limit = 15;
    return limit;
  endfunction

  function automatic bit in_window(input int unsigned q, input int unsigned sn);
    return mod_sn(sn - m_ssn[q]) < mod_sn(m_next[q] - m_ssn[q]);
  endfunction

  function automatic void model_reset();
    for (int q = 0; q < QUEUES; q++) begin
      m_valid[q] = is_ring(q);
      m_win[q] = is_ring(q) ? RING_WIN : 1;
      m_ssn[q] = 0;
      m_next[q] = 0;
      m_bar_due[q] = 0;
      m_bar_stale[q] = 0;
      m_bar_wait[q] = 0;
      m_bar_lost[q] = 0;
      m_hold_since[q] = 0;
      for (int s = 0; s < SN_MOD; s++) m_ring_aired[q][s] = 0;
      m_cpl[q].delete();
      for (int s = 0; s < SN_MOD; s++) begin
        m_ring_ecc[q][s] = 0;
        m_state[q][s]   = M_IDLE;
        m_retries[q][s] = 0;
        m_sent[q][s]    = 0;
        m_pn_valid[q][s] = 0;
      end
    end
    m_bar.delete();
    m_bar_ssn.delete();
    foreach (m_ring_epoch[r]) m_ring_epoch[r] = 0;
    m_retry_events = 0;
    m_drop_events  = 0;
    foreach (m_plan_gen[q]) m_plan_gen[q] = '0;
  endfunction

  // Count one failure, dropping at the limit
  function automatic void model_fail(input int unsigned q, input int unsigned sn);
    bit never_sent;
    never_sent = m_state[q][sn] inside {M_QUEUED, M_UNSENT};
    if (m_retries[q][sn] < 15) m_retries[q][sn]++;
    m_retry_events++;
    m_state[q][sn] = (m_retries[q][sn] >= limit_of(q)) ? M_DROPPED :
                     never_sent ? M_UNSENT : M_FAILED;
  endfunction

  // End the wait of an unanswered BlockAckReq once BAR_TIMEOUT has passed
  function automatic void model_hold_check(input int unsigned q);
    if (m_bar_wait[q] && ((cfg.bar_timeout_us == 0) ||
        (longint'(tsf_us) - m_hold_since[q] >= longint'(cfg.bar_timeout_us)))) begin
      m_bar_wait[q] = 0;
    end
  endfunction

  // Charge a zero-length MPDU, which its PPDU's answer then leaves alone
  function automatic void model_late(input int unsigned q, input int unsigned sn);
    if (m_retries[q][sn] < 15) m_retries[q][sn]++;
    m_retry_events++;
    m_state[q][sn] = (m_retries[q][sn] >= limit_of(q)) ? M_DROPPED : M_LATE;
  endfunction

  // Return a zero-length MPDU for retry once its PPDU is answered
  function automatic void model_settle(input int unsigned q, input int unsigned sn);
    if (m_state[q][sn] == M_LATE) m_state[q][sn] = (m_sent[q][sn] == 0) ? M_UNSENT : M_FAILED;
  endfunction

  // Charge an attempt to an MPDU that was not on air, which counts no retry event
  function automatic void model_charge(input int unsigned q, input int unsigned sn);
    if (m_retries[q][sn] < 15) m_retries[q][sn]++;
    m_state[q][sn] = (m_retries[q][sn] >= limit_of(q)) ? M_DROPPED : M_FAILED;
  endfunction

  // Report resolved MPDUs in SN order, then move the window
  function automatic void model_finish(input int unsigned q, input model_state_e prior[SN_MOD],
                                       input tx_status_e ok_status, input tx_status_e drop_status,
                                       input bit was_due);
    int unsigned sn;
    bit passed_drop;
    for (int k = 0; k < mod_sn(m_next[q] - m_ssn[q]); k++) begin
      sn = mod_sn(m_ssn[q] + k);
      if (!(prior[sn] inside {M_ACKED, M_DROPPED}) && m_state[q][sn] inside {M_ACKED, M_DROPPED}) begin
        cpl_exp_t e;
        e.sn = sn;
        e.status = (m_state[q][sn] == M_ACKED) ? ok_status : drop_status;
        e.retries = (m_sent[q][sn] == 0) ? 0 : m_sent[q][sn] - 1;
        e.air_sn = sn;
        e.known = 0;
        e.station = 0;
        e.len = m_len[q][sn];
        // A ring frame completes only as the window passes it, in ring order
        if (is_ring(q)) m_ring_status[q][sn] = e.status;
        else m_cpl[q].push_back(e);
        if (e.status inside {TXS_RETRY_LIMIT, TXS_LIFETIME}) m_drop_events++;
      end
    end
    passed_drop = 0;
    while (m_ssn[q] != m_next[q] && m_state[q][m_ssn[q]] inside {M_ACKED, M_DROPPED}) begin
      if (is_ring(q)) begin
        cpl_exp_t e;
        sn = m_ssn[q];
        e.sn = sn;
        e.status = m_ring_status[q][sn];
        e.retries = (m_sent[q][sn] == 0) ? 0 : m_sent[q][sn] - 1;
        e.air_sn = air_of(q, sn);
        e.known = m_ring_known[q][sn];
        e.station = m_ring_station[q][sn];
        e.epoch = m_ring_epoch[q];
        e.len = m_len[q][sn];
        m_cpl[q].push_back(e);
      end
      if (m_state[q][m_ssn[q]] == M_DROPPED) passed_drop = 1;
      m_state[q][m_ssn[q]] = M_IDLE;
      m_retries[q][m_ssn[q]] = 0;
      m_sent[q][m_ssn[q]] = 0;
      m_ssn[q] = mod_sn(m_ssn[q] + 1);
    end
    // A drop passed behind a BlockAckReq already sent asks again once that one is answered
    if (!is_ring(q) && passed_drop) begin
      if (was_due) m_bar_stale[q] = 1;
      m_bar_due[q] = 1;
    end
    if (!is_ring(q) && m_bar_due[q] && !was_due) begin
      m_bar_stale[q] = 0;
      m_bar.push_back(q);
      m_bar_ssn.push_back(m_ssn[q]);
    end
  endfunction

  // Complete every MPDU an earlier setup still holds as dropped at the retry limit, in SN
  // order, and forget its BlockAckReqs
  function automatic void model_setup(input int unsigned q);
    for (int k = 0; k < mod_sn(m_next[q] - m_ssn[q]); k++) begin
      int unsigned sn;
      sn = mod_sn(m_ssn[q] + k);
      if (!(m_state[q][sn] inside {M_IDLE, M_ACKED, M_DROPPED})) begin
        cpl_exp_t e;
        e.sn = sn;
        e.status = TXS_RETRY_LIMIT;
        e.retries = (m_sent[q][sn] == 0) ? 0 : m_sent[q][sn] - 1;
        e.air_sn = sn;
        e.known = 0;
        e.station = 0;
        e.len = m_len[q][sn];
        m_cpl[q].push_back(e);
        m_drop_events++;
      end
      m_state[q][sn] = M_IDLE;
      m_retries[q][sn] = 0;
      m_sent[q][sn] = 0;
    end
    for (int i = m_bar.size() - 1; i >= 0; i--) begin
      if (m_bar[i] == q) begin
        m_bar.delete(i);
        m_bar_ssn.delete(i);
      end
    end
  endfunction

  function automatic void model_new(input int unsigned q, input int unsigned sn);
    m_next[q] = mod_sn(sn + 1);
    m_state[q][sn]   = M_QUEUED;
    m_retries[q][sn] = 0;
    m_sent[q][sn]    = 0;
    m_pn_valid[q][sn] = 0;
  endfunction

  function automatic void model_single(input int unsigned q, input tba_event_e kind,
                                       input int unsigned sn, input tx_status_e status,
                                       input mpdu_size_t size);
    model_state_e prior[SN_MOD];
    bit was_due;
    model_hold_check(q);
    prior   = m_state[q];
    was_due = m_bar_due[q];
    if (is_ring(q) && kind == TBA_EV_SENT) m_ring_ecc[q][sn] = (status == TXS_ECC);
    if (is_ring(q)) m_ring_aired[q][sn] = (kind == TBA_EV_SENT);
    if (in_window(q, sn) &&
        m_state[q][sn] inside {M_QUEUED, M_INFLIGHT, M_FAILED, M_UNSENT, M_LATE}) begin
      case (kind)
        TBA_EV_SENT: begin
          m_state[q][sn] = M_INFLIGHT;
          m_hold_since[q] = longint'(tsf_us);
          if (status != TXS_ECC && m_sent[q][sn] < 15) m_sent[q][sn]++;
          // The completion and later retries take the MPDU as last sent
          if (status != TXS_ECC) begin
            m_len[q][sn] = int'(size.mpdu_len);
            m_sec[q][sn] = int'(size.sec_words);
          end
        end
        TBA_EV_LATE: model_late(q, sn);
        TBA_EV_UNSENT: if (m_state[q][sn] == M_QUEUED) m_state[q][sn] = M_UNSENT;
        default: m_state[q][sn] = M_DROPPED;
      endcase
    end
    // A late report of a failed read that reaches the limit drops with the read's status
    model_finish(q, prior, TXS_OK,
                 ((kind == TBA_EV_ERROR) || ((kind == TBA_EV_LATE) && (status == TXS_FETCH_ERROR))) ?
                 status : TXS_RETRY_LIMIT, was_due);
  endfunction

  // Merge a block ack or ACK
  function automatic void model_bitmap(input int unsigned q, input int unsigned ba,
                                       input logic [63:0] bitmap, input tx_status_e status,
                                       input bit block_ack);
    model_state_e prior[SN_MOD];
    bit ahead;
    bit was_due;
    bit passed;
    bit kept;
    bit ack_only;
    prior   = m_state[q];
    was_due = m_bar_due[q];
    // A one-bit bitmap that is not flagged as a block ack is an ACK
    ack_only = !block_ack && (bitmap == 64'h1);
    // The peer has moved past every drop when the SSN is at or past the window start
    passed  = mod_sn(ba - m_ssn[q]) < 2048;
    // Only an SSN up to the next SN flushes the MPDUs below it
    ahead   = (mod_sn(ba - m_ssn[q]) >= 1) && (mod_sn(ba - m_ssn[q]) <= mod_sn(m_next[q] - m_ssn[q]));
    for (int k = 0; k < mod_sn(m_next[q] - m_ssn[q]); k++) begin
      int unsigned sn;
      int unsigned d;
      bit below;
      sn = mod_sn(m_ssn[q] + k);
      d = mod_sn(sn - ba);
      // An ACK flushes nothing
      below = ahead && !ack_only && (mod_sn(ba - sn) >= 1) &&
          (mod_sn(ba - sn) < 2048);
      model_settle(q, sn);
      if (d < 64 && bitmap[d] && m_state[q][sn] inside {M_INFLIGHT, M_FAILED}) begin
        m_state[q][sn] = M_ACKED;
      end else if (below && m_state[q][sn] inside {M_QUEUED, M_INFLIGHT, M_FAILED, M_UNSENT}) begin
        m_state[q][sn] = M_DROPPED;
      end else if (m_state[q][sn] == M_INFLIGHT) begin
        model_fail(q, sn);
      end
    end
    // A BlockAckReq that channel access still holds stays, and a due one stays until the peer
    // has passed the window start. An ACK carries no SSN and leaves the BlockAckReq as it was.
    kept = !is_ring(q) && m_valid[q] && (ack_only ? m_bar_due[q] : (!ca_bar_clear &&
        ((m_bar_due[q] && !m_bar_wait[q]) || !passed)));
    if (!is_ring(q) && m_valid[q] && !kept && !ack_only) begin
      if (m_bar_wait[q]) model_forget_resend(q);
      m_bar_due[q]   = m_bar_stale[q] && !passed;
      m_bar_stale[q] = 0;
      m_bar_wait[q]  = 0;
      m_bar_lost[q]  = 0;
    end
    // A ring frame with no response completes as TXS_ECC after an uncorrectable staging word
    if (status == TXS_GROUP_SENT && is_ring(q) && m_ring_ecc[q][ba]) status = TXS_ECC;
    model_finish(q, prior, (status inside {TXS_GROUP_SENT, TXS_ECC}) ? status : TXS_OK,
                 TXS_RETRY_LIMIT, kept);
  endfunction

  // Age out every MPDU in flight, and charge every other MPDU of a session not yet acked
  function automatic void model_timeout(input int unsigned q);
    model_state_e prior[SN_MOD];
    bit any;
    bit was_due;
    bit resend;
    prior = m_state[q];
    was_due = m_bar_due[q];
    any = 0;
    for (int k = 0; k < mod_sn(m_next[q] - m_ssn[q]); k++) begin
      int unsigned sn;
      sn = mod_sn(m_ssn[q] + k);
      if (m_state[q][sn] == M_INFLIGHT) begin
        any = 1;
        model_fail(q, sn);
      end else if (m_state[q][sn] == M_LATE) begin
        model_settle(q, sn);
      end else if (!is_ring(q) && m_state[q][sn] inside {M_QUEUED, M_FAILED, M_UNSENT}) begin
        model_charge(q, sn);
      end
    end
    if (!is_ring(q) && any) m_bar_due[q] = 1;
    // A BlockAckReq that got no block ack is sent again after BAR_TIMEOUT, with the window start
    // of that time, and the session is planned from then until a block ack comes
    resend = !is_ring(q) && !any && m_bar_due[q];
    if (resend) begin
      m_bar_wait[q] = 1;
      m_bar_lost[q] = 1;
      m_hold_since[q] = longint'(tsf_us);
    end
    model_finish(q, prior, TXS_OK, TXS_RETRY_LIMIT, was_due);
    if (resend) begin
      m_bar.push_back(q);
      m_bar_ssn.push_back(BAR_RESEND);
    end
  endfunction

  // Withdraw a BlockAckReq still waiting to be sent again
  function automatic void model_forget_resend(input int unsigned q);
    for (int i = m_bar.size() - 1; i >= 0; i--) begin
      if (m_bar[i] == q && m_bar_ssn[i] == BAR_RESEND) begin
        m_bar.delete(i);
        m_bar_ssn.delete(i);
      end
    end
  endfunction

  // Charge a missing CTS to every MPDU waiting to go, against the short retry limit. A category
  // ring charges only the frame named by the RTS.
  function automatic void model_rts_fail(input int unsigned q, input int unsigned rts_sn);
    model_state_e prior[SN_MOD];
    int unsigned limit;
    prior = m_state[q];
    limit = cfg.short_retry_limit;
    if (limit == 0) limit = 1;
    if (limit > 15) limit = 15;
    for (int k = 0; k < mod_sn(m_next[q] - m_ssn[q]); k++) begin
      int unsigned sn;
      sn = mod_sn(m_ssn[q] + k);
      if (is_ring(q) && sn != rts_sn) continue;
      if (m_state[q][sn] inside {M_QUEUED, M_FAILED, M_UNSENT, M_LATE}) begin
        bit never_sent;
        never_sent = (m_state[q][sn] inside {M_QUEUED, M_UNSENT}) ||
            ((m_state[q][sn] == M_LATE) && (m_sent[q][sn] == 0));
        if (m_retries[q][sn] < 15) m_retries[q][sn]++;
        m_retry_events++;
        m_state[q][sn] = (m_retries[q][sn] >= limit) ? M_DROPPED :
                         never_sent ? M_UNSENT : M_FAILED;
      end
    end
    model_finish(q, prior, TXS_OK, TXS_RETRY_LIMIT, m_bar_due[q]);
  endfunction

  // ------------------------------------------------------------------
  // Drivers
  // ------------------------------------------------------------------

  task automatic tick();
    @(posedge clk);
  endtask

  // Drive at the falling edge so each pulse lasts exactly one cycle
  task automatic drive_begin();
    @(negedge clk);
    new_valid = 1'b0;
    agg_valid = 1'b0;
    ca_valid  = 1'b0;
    key_valid = 1'b0;
  endtask

  // Write the PN the builder took for an MPDU into its record
  task automatic send_key(input int unsigned q, input int unsigned sn, input logic [47:0] pn);
    drive_begin();
    key_valid = 1'b1;
    key = '0;
    key.txq = qof(q);
    key.sn = SN_W'(sn);
    key.key.pn_valid = 1'b1;
    key.key.pn = pn;
    m_pn_valid[q][sn] = 1;
    m_pn[q][sn] = pn;
    @(posedge clk);
    while (!key_ready) @(posedge clk);
  endtask

  task automatic release_inputs();
    drive_begin();
  endtask

  function automatic queue_t qof(input int unsigned index);
    queue_t txq;
    txq.is_session = (index >= AC_NUM);
    txq.session = txq.is_session ? SESS_W'(index - AC_NUM) : SESS_W'(index);
    return txq;
  endfunction

  function automatic int unsigned qindex(input queue_t txq);
    return txq.is_session ? AC_NUM + int'(txq.session) : int'(txq.session[1:0]);
  endfunction

  function automatic logic [15:0] desc_of(input int unsigned q, input int unsigned sn);
    return {q[3:0], sn[11:0]};
  endfunction

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      $display("ERROR at cycle %0d: %s", cycle, what);
      errors++;
    end
  endtask

  task automatic setup(input int unsigned s, input int unsigned ssn, input int unsigned win,
                       input int unsigned lifetime = 0, input bit at_once = 1'b0);
    tx_sess_entry_t e;
    e = '0;
    e.valid = 1'b1;
    e.station = STA_W'(s + 1);
    e.tid = 4'(s % 8);
    e.win_size = 7'(win);
    e.ssn = SN_W'(ssn);
    e.lifetime_us = 16'(lifetime);
    if (!at_once) drive_begin();
    tbl_valid = 1'b1;
    tbl.table_id = TBL_TX_SESS;
    tbl.index = TBL_INDEX_W'(s);
    tbl.data = TBL_DATA_W'(e);
    tick();
    while (!tbl_ready) tick();
    @(negedge clk);
    tbl_valid = 1'b0;
    model_setup(AC_NUM + s);
    m_valid[AC_NUM+s] = 1;
    m_win[AC_NUM+s] = win;
    m_ssn[AC_NUM+s] = ssn;
    m_next[AC_NUM+s] = ssn;
    m_bar_due[AC_NUM+s] = 0;
    m_bar_stale[AC_NUM+s] = 0;
    m_bar_wait[AC_NUM+s] = 0;
    m_bar_lost[AC_NUM+s] = 0;
    m_station[AC_NUM+s] = s + 1;
    m_tid[AC_NUM+s] = s % 8;
    m_lifetime[AC_NUM+s] = lifetime;
  endtask

  // End a session by writing its entry with valid clear
  task automatic end_session(input int unsigned s, input int unsigned ssn);
    tx_sess_entry_t e;
    e = '0;
    e.ssn = SN_W'(ssn);
    drive_begin();
    tbl_valid = 1'b1;
    tbl.table_id = TBL_TX_SESS;
    tbl.index = TBL_INDEX_W'(s);
    tbl.data = TBL_DATA_W'(e);
    tick();
    while (!tbl_ready) tick();
    @(negedge clk);
    tbl_valid = 1'b0;
    model_setup(AC_NUM + s);
    m_valid[AC_NUM+s] = 0;
    m_win[AC_NUM+s] = 1;
    m_ssn[AC_NUM+s] = ssn;
    m_next[AC_NUM+s] = ssn;
    m_bar_due[AC_NUM+s] = 0;
    m_bar_stale[AC_NUM+s] = 0;
    m_bar_wait[AC_NUM+s] = 0;
    m_bar_lost[AC_NUM+s] = 0;
  endtask

  task automatic send_new(input int unsigned q, input int unsigned sn, input int lifetime);
    drive_begin();
    drive_new(q, sn, lifetime);
  endtask

  // Drive a new record in the current cycle
  task automatic drive_new(input int unsigned q, input int unsigned sn, input int lifetime);
    mpdu_rec_t r;
    r = '0;
    r.desc_index = desc_of(q, sn);
    r.msdus = 6'(sn % 7 + 1);
    r.mpdu_len = 14'(100 + sn);
    r.expiry_us = 16'(int'(tsf_us) + lifetime);
    r.no_expiry = (lifetime < 0);
    m_expiry[q][sn] = int'(tsf_us) + lifetime;
    m_expires[q][sn] = (lifetime >= 0);
    m_len[q][sn] = int'(r.mpdu_len);
    m_sec[q][sn] = 0;
    new_valid = 1'b1;
    new_txq = qof(q);
    new_sn = SN_W'(sn);
    new_air_sn = SN_W'(air_of(q, sn));
    new_rec = r;
    new_station_known = is_ring(q) && (sn % 5 != 0);
    new_station = STA_W'(q * 11 + sn);
    new_gen = m_plan_gen[q];
    if (is_ring(q)) begin
      m_ring_known[q][sn] = new_station_known;
      m_ring_station[q][sn] = int'(new_station);
    end
    model_new(q, sn);
  endtask

  // Report an MPDU, sent with its recorded length unless another is given
  task automatic send_agg(input int unsigned q, input tba_event_e kind, input int unsigned sn,
                          input tx_status_e status, input int len = -1, input int sec = -1);
    drive_begin();
    agg_valid = 1'b1;
    agg_event = '0;
    agg_event.kind = kind;
    agg_event.txq = qof(q);
    agg_event.ssn = SN_W'(sn);
    agg_event.status = status;
    agg_event.size.mpdu_len = MPDU_LEN_W'((len < 0) ? m_len[q][sn] : len);
    agg_event.size.sec_words = 2'((sec < 0) ? m_sec[q][sn] : sec);
    agg_event.gen = m_plan_gen[q];
    model_single(q, kind, sn, status, agg_event.size);
  endtask

  task automatic send_bitmap(input int unsigned q, input int unsigned ba, input logic [63:0] bitmap,
                             input tx_status_e status);
    drive_begin();
    ca_valid = 1'b1;
    ca_event = '0;
    ca_event.kind = TBA_EV_BITMAP;
    ca_event.txq = qof(q);
    ca_event.ssn = SN_W'(ba);
    ca_event.bitmap = bitmap;
    ca_event.status = status;
    // A ring frame with no response whose last report was not a transmission did not go on
    // air, so the end of its PPDU is an unanswered exchange
    if (is_ring(q) && status == TXS_GROUP_SENT && !m_ring_aired[q][ba]) begin
      model_timeout(q);
    end else begin
      model_bitmap(q, ba, bitmap, status, 1'b0);
    end
  endtask

  task automatic send_block_ack(input int unsigned q, input int unsigned ba,
                                input logic [63:0] bitmap);
    drive_begin();
    ca_valid = 1'b1;
    ca_event = '0;
    ca_event.kind = TBA_EV_BLOCK_ACK;
    ca_event.txq = qof(q);
    ca_event.ssn = SN_W'(ba);
    ca_event.bitmap = bitmap;
    ca_event.status = TXS_OK;
    model_bitmap(q, ba, bitmap, TXS_OK, 1'b1);
  endtask

  task automatic send_timeout(input int unsigned q);
    drive_begin();
    ca_valid = 1'b1;
    ca_event = '0;
    ca_event.kind = TBA_EV_TIMEOUT;
    ca_event.txq = qof(q);
    model_timeout(q);
  endtask

  // Report a timeout that channel access flags as an exchange of an earlier setup
  task automatic send_stale_timeout(input int unsigned q);
    drive_begin();
    ca_valid = 1'b1;
    ca_event = '0;
    ca_event.kind = TBA_EV_TIMEOUT;
    ca_event.txq = qof(q);
    ca_stale = 1'b1;
    @(negedge clk);
    ca_valid = 1'b0;
    ca_stale = 1'b0;
  endtask

  task automatic send_rts_fail(input int unsigned q, input int unsigned sn = 0);
    drive_begin();
    ca_valid = 1'b1;
    ca_event = '0;
    ca_event.kind = TBA_EV_RTS_FAIL;
    ca_event.txq = qof(q);
    ca_event.ssn = SN_W'(sn);
    model_rts_fail(q, sn);
  endtask

  // Wait until every expected completion has arrived
  // Wait for the BlockAckReqs the model expects, so that a timeout answers one that was sent
  task automatic wait_bars();
    longint unsigned deadline;
    deadline = cycle + 20000;
    while (m_bar.size() != 0 && cycle < deadline) tick();
    check(m_bar.size() == 0, $sformatf("%0d BlockAckReqs not sent", m_bar.size()));
  endtask

  task automatic settle();
    int unsigned pending;
    longint unsigned deadline;
    release_inputs();
    deadline = cycle + 20000;
    do begin
      tick();
      pending = 0;
      for (int q = 0; q < QUEUES; q++) pending += m_cpl[q].size();
    end while (pending != 0 && cycle < deadline);
    check(pending == 0, $sformatf("%0d completions missing", pending));
    repeat (16) tick();
    check(rd_expect.size() == 0, $sformatf("%0d session reads unanswered", rd_expect.size()));
    while ((retry_seen != m_retry_events || drop_seen != m_drop_events) && cycle < deadline) tick();
    check(retry_seen == m_retry_events && drop_seen == m_drop_events, $sformatf(
          "counter events: %0d retries %0d drops, expected %0d %0d",
          retry_seen,
          drop_seen,
          m_retry_events,
          m_drop_events
          ));
  endtask

  // Count the session writes told to channel access
  int unsigned fence_seen[QUEUES];

  always @(posedge clk) begin
    if (rst_n && fence_valid) fence_seen[qindex(fence)]++;
  end

  // Count the retry and drop pulses
  int unsigned retry_seen = 0;
  int unsigned drop_seen = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (reg_event[TBA_REG_EV_RETRY]) retry_seen++;
      if (reg_event[TBA_REG_EV_DROP]) drop_seen++;
    end
  end

  // Compare completions with the model
  bit random_ready = 1'b0;

  always @(posedge clk) begin
    if (rst_n && cpl_valid && cpl_ready) begin
      int unsigned q;
      q = qindex(cpl.txq);
      cpl_seen++;
      if (m_cpl[q].size() == 0) begin
        check(0, $sformatf("unexpected completion q %0d sn %0d", q, cpl.cpl.sn));
      end else begin
        cpl_exp_t e;
        e = m_cpl[q].pop_front();
        check(
            int'(cpl.cpl.sn) == e.air_sn && cpl.cpl.status == e.status &&
              int'(cpl.cpl.retries) == e.retries && cpl.desc_index == desc_of(
            q, e.sn) && int'(cpl.cpl.ring) == q, $sformatf(
            "completion q %0d: sn %0d status %0d retries %0d, expected %0d %0d %0d",
            q,
            cpl.cpl.sn,
            cpl.cpl.status,
            cpl.cpl.retries,
            e.air_sn,
            e.status,
            e.retries
            ));
        check(int'(cpl.mpdu_len) == e.len, $sformatf(
              "completion q %0d sn %0d: length %0d, expected %0d", q, cpl.cpl.sn, cpl.mpdu_len,
              e.len));
        check(!is_ring(q) || (int'(cpl.ring_epoch) == e.epoch), $sformatf(
              "completion q %0d sn %0d: restart count %0d", q, cpl.cpl.sn, cpl.ring_epoch));
        check(cpl.station_known == e.known && (!cpl.station_known ||
                int'(cpl.station) == e.station), $sformatf(
              "completion q %0d sn %0d: station %0d known %0d", q, cpl.cpl.sn, cpl.station,
              cpl.station_known));
      end
    end
    cpl_ready <= random_ready ? ($urandom % 10 < 7) : 1'b1;
  end

  // Expected session reads, taken from the model as each request is accepted
  logic [TBL_DATA_W-1:0] rd_expect[$];
  int unsigned reads_taken = 0;
  int unsigned reads_seen = 0;

  function automatic logic [TBL_DATA_W-1:0] model_entry(input int unsigned index);
    tx_sess_entry_t e;
    e = '0;
    if (index < SESSIONS && m_valid[AC_NUM+index]) begin
      e.valid = 1'b1;
      e.station = STA_W'(m_station[AC_NUM+index]);
      e.tid = TID_W'(m_tid[AC_NUM+index]);
      e.win_size = 7'(m_win[AC_NUM+index]);
      e.ssn = SN_W'(m_ssn[AC_NUM+index]);
      e.lifetime_us = 16'(m_lifetime[AC_NUM+index]);
    end
    return TBL_DATA_W'(e);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (rd_rsp_valid) begin
        reads_seen++;
        if (rd_expect.size() == 0) begin
          check(0, "session read answered without a request");
        end else begin
          logic [TBL_DATA_W-1:0] expected;
          expected = rd_expect.pop_front();
          check(rd_rsp_data == expected, $sformatf(
                "session read %h, expected %h", rd_rsp_data, expected));
        end
      end
      if (rd_valid && rd_ready) begin
        reads_taken++;
        rd_expect.push_back(model_entry(int'(rd_index)));
      end
    end
  end

  task automatic read_session(input int unsigned index);
    int unsigned taken;
    drive_begin();
    taken = reads_taken;
    rd_valid = 1'b1;
    rd_index = TBL_INDEX_W'(index);
    do @(negedge clk); while (reads_taken == taken);
    rd_valid = 1'b0;
  endtask

  // Hold the request valid and step the index as each one is taken
  task automatic read_burst(input int unsigned first, input int unsigned count);
    int unsigned taken;
    drive_begin();
    for (int k = 0; k < int'(count); k++) begin
      taken = reads_taken;
      rd_valid = 1'b1;
      rd_index = TBL_INDEX_W'(first + k);
      do @(negedge clk); while (reads_taken == taken);
    end
    rd_valid = 1'b0;
  endtask

  // Compare BlockAckReqs with the model, in order unless a full queue deferred some
  int unsigned bar_seen = 0;
  bit bar_any_order = 1'b0;

  always @(posedge clk) begin
    if (rst_n && bar_valid && bar_ready) begin
      int at;
      bar_seen++;
      at = 0;
      if (bar_any_order) begin
        at = -1;
        foreach (m_bar[i]) begin
          if (at < 0 && m_bar[i] == qindex(bar.txq)) at = i;
        end
      end else begin
        // A BlockAckReq sent again goes when the sweep ends its wait, so others can pass it
        while (at < m_bar.size() && m_bar_ssn[at] == BAR_RESEND && m_bar[at] != qindex(bar.txq))
          at++;
        if (at == m_bar.size()) at = 0;
      end
      if (m_bar.size() == 0 || at < 0) begin
        check(0, $sformatf("unexpected BlockAckReq q %0d", qindex(bar.txq)));
      end else begin
        int unsigned q;
        int unsigned ssn;
        q   = m_bar[at];
        ssn = m_bar_ssn[at];
        m_bar.delete(at);
        m_bar_ssn.delete(at);
        // Take the window start for a BlockAckReq sent again, which a newer drop no longer needs
        // to follow
        if (ssn == BAR_RESEND) begin
          ssn = m_ssn[q];
          m_bar_wait[q]  = 0;
          m_bar_stale[q] = 0;
        end
        check(qindex(bar.txq) == q && int'(bar.ssn) == ssn, $sformatf(
              "BlockAckReq q %0d ssn %0d, expected %0d %0d", qindex(bar.txq), bar.ssn, q, ssn));
      end
    end
  end

  // Predict the retry list and room of a plan, dropping expired retries
  function automatic void plan_expect(input int unsigned q, output int unsigned exp_sn[$],
                                      output int unsigned exp_room, output int unsigned exp_next);
    int unsigned base;
    int unsigned used;
    bit due;

    // Take the room before any lifetime drop moves the window
    exp_sn.delete();
    model_hold_check(q);
    due = m_bar_due[q] && !m_bar_lost[q];
    if (!m_valid[q] || due) begin
      exp_room = 0;
    end else begin
      exp_room = m_win[q] - mod_sn(m_next[q] - m_ssn[q]);
    end
    exp_next = m_next[q];
    base = m_ssn[q];
    used = mod_sn(m_next[q] - m_ssn[q]);
    for (int k = 0; k < used; k++) begin
      int unsigned sn;
      sn = mod_sn(base + k);
      if (m_state[q][sn] inside {M_FAILED, M_UNSENT, M_LATE} && !due) begin
        if (m_expires[q][sn] && longint'(m_expiry[q][sn]) <= longint'(tsf_us)) begin
          model_state_e prior[SN_MOD];
          prior = m_state[q];
          m_state[q][sn] = M_DROPPED;
          model_finish(q, prior, TXS_OK, TXS_LIFETIME, m_bar_due[q]);
        end else begin
          exp_sn.push_back(sn);
        end
      end
    end
  endfunction

  // Ask for a plan and compare the retry stream and room with the model
  task automatic plan(input int unsigned q, output int unsigned room, output int unsigned next_sn);
    int unsigned exp_sn[$];
    int unsigned got;
    int unsigned exp_room;
    int unsigned exp_next;

    plan_expect(q, exp_sn, exp_room, exp_next);
    drive_begin();
    plan_valid = 1'b1;
    plan_txq   = qof(q);
    tick();
    while (!plan_ready) tick();
    @(negedge clk);
    plan_valid = 1'b0;
    got = 0;
    forever begin
      tick();
      if (retry_valid && retry_ready) begin
        if (retry_last) begin
          m_plan_gen[q] = retry_gen;
          break;
        end
        check(
            got < exp_sn.size() && int'(retry_sn) == exp_sn[got] && retry_rec.desc_index == desc_of(
            q, retry_sn), $sformatf("retry %0d of q %0d: sn %0d", got, q, retry_sn));
        check(int'(retry_air_sn) == air_of(q, retry_sn), $sformatf(
              "retry of q %0d sn %0d: flow SN %0d", q, retry_sn, retry_air_sn));
        check(int'(retry_rec.mpdu_len) == m_len[q][retry_sn] &&
              int'(retry_rec.sec_words) == m_sec[q][retry_sn], $sformatf(
              "retry of q %0d sn %0d: length %0d with %0d security words", q, retry_sn,
              retry_rec.mpdu_len, retry_rec.sec_words));
        check(retry_rec.on_air == (m_sent[q][retry_sn] != 0), $sformatf(
              "retry of q %0d sn %0d: on_air %0b", q, retry_sn, retry_rec.on_air));
        check(retry_rec.key.pn_valid == m_pn_valid[q][retry_sn] && (!retry_rec.key.pn_valid ||
              retry_rec.key.pn == m_pn[q][retry_sn]), $sformatf(
              "retry of q %0d sn %0d: pn_valid %0b pn %0h", q, retry_sn, retry_rec.key.pn_valid,
              retry_rec.key.pn));
        got++;
      end
    end
    check(got == exp_sn.size(), $sformatf("q %0d: %0d retries, expected %0d", q, got, exp_sn.size()
          ));
    check(int'(room_count) == exp_room, $sformatf(
          "q %0d: room %0d, expected %0d", q, room_count, exp_room));
    check(int'(room_sn) == exp_next, $sformatf(
          "q %0d: room SN %0d, expected %0d", q, room_sn, exp_next));
    room = exp_room;
    next_sn = exp_next;
    // The retried MPDUs of this plan, for the exchange that follows
    plan_retries = exp_sn;
  endtask


  assign retry_ready = 1'b1;
  bit bar_hold = 1'b0;

  assign bar_ready   = !bar_hold;

  task automatic reset_all();
    @(negedge clk);
    rst_n = 1'b0;
    tbl_valid = 1'b0;
    tbl = '0;
    new_valid = 1'b0;
    new_txq = '0;
    new_sn = '0;
    new_air_sn = '0;
    new_rec = '0;
    new_station_known = 1'b0;
    new_station = '0;
    new_gen = '0;
    plan_valid = 1'b0;
    plan_txq = '0;
    agg_valid = 1'b0;
    agg_event = '0;
    ca_valid = 1'b0;
    ca_event = '0;
    rd_valid = 1'b0;
    rd_index = '0;
    key_valid = 1'b0;
    key = '0;
    model_reset();
    retry_seen = 0;
    drop_seen  = 0;
    rd_expect.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_us(input int unsigned n);
    release_inputs();
    repeat (n * CYC_PER_US) tick();
  endtask

  function automatic logic [63:0] bits_except(input int unsigned count, input int unsigned a,
                                              input int unsigned b, input int unsigned c);
    logic [63:0] bits;
    bits = (count >= 64) ? '1 : ((64'h1 << count) - 1);
    bits[a] = 1'b0;
    bits[b] = 1'b0;
    bits[c] = 1'b0;
    return bits;
  endfunction

  // ------------------------------------------------------------------
  // Tests
  // ------------------------------------------------------------------

  task automatic test_wrap();
    int unsigned q;
    int unsigned room;
    int unsigned next_sn;
    $display("test wrap: window across SN 4,095, retries in SN order, retry limit");
    q = AC_NUM + 0;
    setup(0, 4060, 64);
    plan(q, room, next_sn);
    check(room == 64 && next_sn == 4060, "fresh session room");
    for (int k = 0; k < 40; k++) send_new(q, mod_sn(4060 + k), -1);
    for (int k = 0; k < 40; k++) send_agg(q, TBA_EV_SENT, mod_sn(4060 + k), TXS_OK);
    send_bitmap(q, 4060, bits_except(40, 10, 35, 38), TXS_OK);
    settle();
    plan(q, room, next_sn);
    check(
        plan_retries.size() == 3 && plan_retries[0] == 4070 && plan_retries[1] == 4095 &&
          plan_retries[2] == 2,
        "retries 4070, 4095 and 2 in SN order");
    check(room == 34, $sformatf("room %0d after the wrap", room));

    // Reach the retry limit: the window moves and a BlockAckReq is due
    foreach (plan_retries[i]) send_agg(q, TBA_EV_SENT, plan_retries[i], TXS_OK);
    send_timeout(q);
    settle();
    check(m_ssn[q] == 4 && m_bar_due[q], "window moved to 4 with a BlockAckReq due");
    check(bar_seen == 1, $sformatf("%0d BlockAckReqs", bar_seen));
    plan(q, room, next_sn);
    check(room == 0 && plan_retries.size() == 0, "nothing planned while a BlockAckReq is due");
    send_bitmap(q, 4, 64'h0, TXS_OK);
    settle();
  endtask

  task automatic test_lost_ba();
    int unsigned q;
    int unsigned room;
    int unsigned next_sn;
    $display("test lost block ack: timeout, BlockAckReq, then its block ack");
    q = AC_NUM + 0;
    plan(q, room, next_sn);
    for (int k = 0; k < 6; k++) send_new(q, mod_sn(next_sn + k), -1);
    for (int k = 0; k < 6; k++) send_agg(q, TBA_EV_SENT, mod_sn(next_sn + k), TXS_OK);
    send_timeout(q);
    settle();
    check(bar_seen == 2, "BlockAckReq after the lost block ack");
    send_bitmap(q, next_sn, 64'h3F, TXS_OK);
    settle();
    plan(q, room, next_sn);
    check(plan_retries.size() == 0 && room == 64, "all acknowledged by the later block ack");
  endtask

  task automatic test_back_to_back();
    int unsigned q;
    int unsigned room;
    int unsigned next_sn;
    $display("test back to back: merges on one session in consecutive cycles");
    q = AC_NUM + 1;
    setup(1, 100, 32);
    plan(q, room, next_sn);
    for (int k = 0; k < 16; k++) send_new(q, 100 + k, -1);
    for (int k = 0; k < 16; k++) send_agg(q, TBA_EV_SENT, 100 + k, TXS_OK);
    send_bitmap(q, 100, 64'h1F, TXS_OK);
    send_bitmap(q, 100, 64'hFFE0, TXS_OK);
    send_timeout(q);
    settle();
    plan(q, room, next_sn);
    for (int k = 0; k < 8; k++) send_new(q, next_sn + k, -1);
    for (int k = 0; k < 8; k++) begin
      send_agg(q, (k == 3) ? TBA_EV_LATE : TBA_EV_SENT, next_sn + k, TXS_OK);
    end
    send_agg(q, TBA_EV_ERROR, next_sn + 5, TXS_FETCH_ERROR);
    send_bitmap(q, next_sn, 64'h3, TXS_OK);
    send_bitmap(q, next_sn + 2, 64'h1, TXS_OK);
    settle();
    plan(q, room, next_sn);
  endtask

  task automatic test_rings();
    int unsigned room;
    int unsigned next_sn;
    int unsigned sn;
    $display("test rings: ACK, retries to the limit, group frame");
    plan(1, room, next_sn);
    check(room == RING_WIN, "ring has room for its window");
    send_new(1, next_sn, -1);
    send_agg(1, TBA_EV_SENT, next_sn, TXS_OK);
    send_bitmap(1, next_sn, 64'h1, TXS_OK);
    settle();
    plan(2, room, next_sn);
    send_new(2, next_sn, -1);
    for (int n = 0; n < int'(cfg.short_retry_limit); n++) begin
      plan(2, room, sn);
      send_agg(2, TBA_EV_SENT, next_sn, TXS_OK);
      send_timeout(2);
      settle();
    end
    plan(2, room, sn);
    check(room == RING_WIN && plan_retries.size() == 0, "ring frame dropped at the retry limit");
    plan(3, room, next_sn);
    send_new(3, next_sn, -1);
    send_agg(3, TBA_EV_SENT, next_sn, TXS_OK);
    send_bitmap(3, next_sn, 64'h1, TXS_GROUP_SENT);
    settle();
  endtask

  // Restart a category ring as a write of its table entry does
  task automatic send_restart(input int unsigned q);
    drive_begin();
    ring_restart_valid = 1'b1;
    ring_restart_ring = 2'(q);
    m_ring_epoch[q] = (m_ring_epoch[q] + 1) % (1 << RING_EPOCH_W);
    ring_restart_epoch = RING_EPOCH_W'(m_ring_epoch[q]);
    for (int k = 0; k < mod_sn(m_next[q] - m_ssn[q]); k++) m_state[q][mod_sn(m_ssn[q] + k)] = M_IDLE;
    m_next[q] = mod_sn(m_next[q] + 64);
    m_ssn[q] = m_next[q];
    @(negedge clk);
    ring_restart_valid = 1'b0;
  endtask

  // A restarted ring gives up its frames without completions, ignores the answers to them, and
  // numbers its next frames past every SN planned before
  task automatic test_ring_restart();
    int unsigned room;
    int unsigned base;
    int unsigned sn;
    $display("test ring restart: a ring table write clears the ring's window");
    plan(1, room, base);
    send_new(1, base, -1);
    send_new(1, mod_sn(base + 1), -1);
    send_agg(1, TBA_EV_SENT, base, TXS_OK);
    send_agg(1, TBA_EV_ERROR, mod_sn(base + 1), TXS_TOO_LONG);
    send_restart(1);
    send_bitmap(1, base, 64'h1, TXS_OK);
    settle();
    plan(1, room, sn);
    check(room == RING_WIN && sn == mod_sn(base + 2 + 64), "restarted ring empty, SNs moved on");
    send_new(1, sn, -1);
    send_agg(1, TBA_EV_SENT, sn, TXS_OK);
    send_bitmap(1, sn, 64'h1, TXS_OK);
    settle();
  endtask

  // Frames of one ring planned behind the one in flight complete in ring order, a lost ACK
  // retries its frame ahead of them, and a drop behind a frame in flight waits for it
  task automatic test_ring_burst();
    int unsigned room;
    int unsigned base;
    int unsigned sn;
    int unsigned seen;
    $display("test ring burst: frames behind the one in flight, in ring order");
    plan(3, room, base);
    check(room == RING_WIN, "ring has room for its window");
    send_new(3, base, -1);
    send_agg(3, TBA_EV_SENT, base, TXS_OK);
    plan(3, room, sn);
    check(room == RING_WIN - 1 && sn == mod_sn(base + 1), "room behind the frame in flight");
    send_new(3, mod_sn(base + 1), -1);
    send_new(3, mod_sn(base + 2), -1);
    seen = cpl_seen;
    send_agg(3, TBA_EV_ERROR, mod_sn(base + 2), TXS_TOO_LONG);
    release_inputs();
    repeat (40) tick();
    check(m_cpl[3].size() == 0 && cpl_seen == seen, "no ring completion ahead of the frame on air");
    send_timeout(3);
    send_agg(3, TBA_EV_UNSENT, mod_sn(base + 1), TXS_OK);
    plan(3, room, sn);
    check(plan_retries.size() == 2 && plan_retries[0] == base &&
          plan_retries[1] == mod_sn(base + 1), "lost frame retried first, in ring order");
    send_agg(3, TBA_EV_SENT, base, TXS_OK);
    send_bitmap(3, base, 64'h1, TXS_OK);
    settle();
    send_agg(3, TBA_EV_SENT, mod_sn(base + 1), TXS_OK);
    send_bitmap(3, mod_sn(base + 1), 64'h1, TXS_OK);
    settle();
    plan(3, room, sn);
    check(room == RING_WIN && sn == mod_sn(base + 3), "ring window empty after the burst");

    // A ring frame sent as zero-length delimiters is charged by its late report alone, and
    // the ACK timeout of that exchange charges it nothing more
    send_new(3, sn, -1);
    send_agg(3, TBA_EV_LATE, sn, TXS_OK);
    send_timeout(3);
    settle();
    check(m_retries[3][sn] == 1, "late ring frame charged once for its exchange");
    plan(3, room, base);
    check(plan_retries.size() == 1 && plan_retries[0] == sn, "late ring frame offered again");
    send_agg(3, TBA_EV_SENT, sn, TXS_OK);
    send_bitmap(3, sn, 64'h1, TXS_OK);
    settle();
    sn = m_next[3];

    // Fill the window, then no room
    for (int k = 0; k < RING_WIN; k++) send_new(3, mod_sn(sn + k), -1);
    plan(3, room, base);
    check(room == 0, "no room in a full ring window");
    for (int k = 0; k < RING_WIN; k++) begin
      send_agg(3, TBA_EV_SENT, mod_sn(sn + k), TXS_OK);
      send_bitmap(3, mod_sn(sn + k), 64'h1, TXS_OK);
    end
    settle();
  endtask

  // Drop every waiting MPDU past its lifetime, as the record sweep does. A zero-length MPDU
  // waits for the answer to its PPDU.
  function automatic void model_expire(input int unsigned q);
    model_state_e prior[SN_MOD];
    prior = m_state[q];
    for (int k = 0; k < mod_sn(m_next[q] - m_ssn[q]); k++) begin
      int unsigned sn;
      sn = mod_sn(m_ssn[q] + k);
      if (m_state[q][sn] inside {M_QUEUED, M_FAILED, M_UNSENT} && m_expires[q][sn] &&
          longint'(m_expiry[q][sn]) <= longint'(tsf_us) + 20) begin
        m_state[q][sn] = M_DROPPED;
      end
    end
    model_finish(q, prior, TXS_OK, TXS_LIFETIME, m_bar_due[q]);
  endfunction

  task automatic test_lifetime();
    int unsigned q;
    int unsigned room;
    int unsigned next_sn;
    $display("test lifetime: waiting MPDUs dropped by the sweep, expired retries at the plan");
    q = AC_NUM + 2;
    setup(2, 0, 16);
    plan(q, room, next_sn);
    for (int k = 0; k < 6; k++) send_new(q, k, (k % 2 == 0) ? 5 : -1);
    for (int k = 0; k < 6; k++) send_agg(q, TBA_EV_SENT, k, TXS_OK);
    send_bitmap(q, 0, 64'h0, TXS_OK);
    settle();

    // No plan comes, and the sweep drops the even SNs once they expire
    model_expire(q);
    wait_us(20);
    settle();
    check(m_ssn[q] == 1 && m_bar_due[q], "window at 1 with a BlockAckReq due after the sweep");
    send_bitmap(q, 1, 64'h0, TXS_OK);
    settle();
    plan(q, room, next_sn);
    settle();
    check(plan_retries.size() == 3, "odd SNs retried, even SNs dropped");
    send_bitmap(q, m_ssn[q], 64'h0, TXS_OK);
    settle();
  endtask

  task automatic test_bar_timeout();
    int unsigned q;
    int unsigned room;
    int unsigned next_sn;
    int unsigned bars;
    int unsigned retries;
    $display("test bar timeout: no charge in flight before the exchange's own answer");
    q = AC_NUM + 3;
    setup(3, 500, 8);
    cfg.bar_timeout_us = 16'd20;

    // Answer twice BAR_TIMEOUT after the last report, at the last attempt
    cfg.long_retry_limit = 8'd1;
    plan(q, room, next_sn);
    for (int k = 0; k < 4; k++) send_new(q, 500 + k, -1);
    for (int k = 0; k < 4; k++) send_agg(q, TBA_EV_SENT, 500 + k, TXS_OK);
    bars = bar_seen;
    retries = retry_seen;
    wait_us(40);
    settle();
    check(bar_seen == bars && retry_seen == retries,
          "no BlockAckReq and no charge while the block ack is still to come");
    send_block_ack(q, 500, 64'hF);
    settle();
    check(m_ssn[q] == 504, "four MPDUs at their last attempt acknowledged");
    cfg.long_retry_limit = 8'd4;

    // Charge a lost block ack at its timeout, then send a BlockAckReq
    plan(q, room, next_sn);
    for (int k = 0; k < 4; k++) send_new(q, 504 + k, -1);
    for (int k = 0; k < 4; k++) send_agg(q, TBA_EV_SENT, 504 + k, TXS_OK);
    wait_us(40);
    settle();
    check(bar_seen == bars, "no BlockAckReq before the timeout");
    send_timeout(q);
    settle();
    wait_bars();
    check(bar_seen == bars + 1, "BlockAckReq after the timeout");
    cfg.bar_timeout_us = 16'd0;
    send_block_ack(q, 504, 64'hF);
    settle();
  endtask

  task automatic test_rts_fail();
    int unsigned q;
    int unsigned room;
    int unsigned next_sn;
    int unsigned bars;
    int unsigned drops;
    int unsigned ring_sn;
    $display("test rts fail: missing CTS charged to waiting MPDUs up to the short limit");
    q = AC_NUM + 6;
    setup(6, 4094, 16);
    plan(q, room, next_sn);

    // Two MPDUs sent and lost, four new ones waiting, so the retries differ by one
    for (int k = 0; k < 6; k++) send_new(q, mod_sn(4094 + k), -1);
    for (int k = 0; k < 2; k++) send_agg(q, TBA_EV_SENT, mod_sn(4094 + k), TXS_OK);
    send_timeout(q);
    settle();
    send_bitmap(q, 4094, 64'h0, TXS_OK);
    settle();
    bars = bar_seen;
    drops = m_drop_events;
    for (int n = 0; n < int'(cfg.short_retry_limit); n++) begin
      plan(q, room, next_sn);
      send_rts_fail(q);
      settle();
    end
    check(m_drop_events == drops + 6 && m_ssn[q] == 4, $sformatf(
          "%0d drops, window at %0d", m_drop_events - drops, m_ssn[q]));
    check(bar_seen == bars + 1, "BlockAckReq after the drops");
    send_bitmap(q, 4, 64'h0, TXS_OK);
    settle();

    // A category ring frame goes the same way
    plan(0, room, next_sn);
    ring_sn = next_sn;
    send_new(0, ring_sn, -1);
    for (int n = 0; n < int'(cfg.short_retry_limit); n++) begin
      plan(0, room, next_sn);
      send_rts_fail(0, ring_sn);
      settle();
    end
    plan(0, room, next_sn);
    check(room == RING_WIN && plan_retries.size() == 0, "ring frame dropped at the short limit");

    // A ring RTS charges only its own frame. The two frames behind it, to other stations, are
    // never charged and go out as new frames after the drop.
    ring_sn = next_sn;
    for (int k = 0; k < 3; k++) send_new(0, mod_sn(ring_sn + k), -1);
    for (int n = 0; n < int'(cfg.short_retry_limit); n++) begin
      send_rts_fail(0, ring_sn);
      settle();
    end
    plan(0, room, next_sn);
    check(plan_retries.size() == 0 && m_retries[0][mod_sn(ring_sn + 1)] == 0 &&
          m_retries[0][mod_sn(ring_sn + 2)] == 0, "frames behind a ring RTS not charged");
    for (int k = 1; k < 3; k++) begin
      send_agg(0, TBA_EV_SENT, mod_sn(ring_sn + k), TXS_OK);
      send_bitmap(0, mod_sn(ring_sn + k), 64'h1, TXS_OK);
      settle();
    end
    plan(0, room, next_sn);
    check(room == RING_WIN, "ring window empty after the frames behind the RTS");

    // An MPDU in flight is not charged by a later RTS failure
    plan(q, room, next_sn);
    send_new(q, 4, -1);
    send_new(q, 5, -1);
    send_agg(q, TBA_EV_SENT, 4, TXS_OK);
    send_rts_fail(q);
    settle();
    send_bitmap(q, 4, 64'h1, TXS_OK);
    settle();
    plan(q, room, next_sn);
    check(plan_retries.size() == 1 && plan_retries[0] == 5, "only the waiting MPDU charged");
    send_agg(q, TBA_EV_SENT, 5, TXS_OK);
    send_bitmap(q, 5, 64'h1, TXS_OK);
    settle();
  endtask

  task automatic test_bar_hold();
    int unsigned q;
    int unsigned room;
    int unsigned next_sn;
    int unsigned bars;
    $display("test bar hold: an unanswered BlockAckReq waits BAR_TIMEOUT before it is sent again");
    q = AC_NUM + 7;
    setup(7, 200, 8);
    plan(q, room, next_sn);
    for (int k = 0; k < 3; k++) send_new(q, 200 + k, -1);
    for (int k = 0; k < 3; k++) send_agg(q, TBA_EV_SENT, 200 + k, TXS_OK);
    bars = bar_seen;
    send_timeout(q);
    settle();
    check(bar_seen == bars + 1, "BlockAckReq after the lost block ack");

    // The BlockAckReq goes unanswered
    cfg.bar_timeout_us = 16'd30;
    send_timeout(q);
    wait_us(20);
    check(bar_seen == bars + 1, "BlockAckReq sent again inside BAR_TIMEOUT");
    wait_us(20);
    check(bar_seen == bars + 2, "BlockAckReq not sent again after BAR_TIMEOUT");
    cfg.bar_timeout_us = 16'd0;
    send_bitmap(q, 200, 64'h7, TXS_OK);
    settle();
  endtask

  task automatic test_read();
    int unsigned q;
    int unsigned room;
    int unsigned next_sn;
    $display("test read: session entries, current SSN, request order, forwarding");
    setup(4, 3000, 24, 500);
    setup(5, 4090, 64, 0);
    setup(6, 7, 1, 65535);
    read_burst(4, 4);
    read_session(SESSIONS);
    read_session(1023);
    settle();
    check(reads_seen == reads_taken, "every read answered");

    // Move the window and read back the new SSN
    q = AC_NUM + 4;
    plan(q, room, next_sn);
    for (int k = 0; k < 20; k++) send_new(q, 3000 + k, -1);
    for (int k = 0; k < 20; k++) send_agg(q, TBA_EV_SENT, 3000 + k, TXS_OK);
    send_block_ack(q, 3000, 64'h3F);
    settle();
    check(m_ssn[q] == 3006, $sformatf("model SSN %0d after the block ack", m_ssn[q]));
    read_session(4);
    settle();

    // Read one to five cycles behind a merge of the same session
    for (int gap = 1; gap <= 5; gap++) begin
      send_block_ack(q, m_ssn[q], 64'h3);
      release_inputs();
      repeat (gap - 1) @(negedge clk);
      read_session(4);
      settle();
    end
    check(m_ssn[q] == 3016, $sformatf("model SSN %0d after the merges", m_ssn[q]));
  endtask

  task automatic test_block_ack_flag();
    int unsigned q;
    int unsigned room;
    int unsigned next_sn;
    int unsigned retries_before;
    int unsigned drops_before;
    $display("test block ack flag: a one-bit block ack flushes below its SSN, an ACK does not");
    q = AC_NUM + 7;
    setup(7, 200, 16);
    plan(q, room, next_sn);
    for (int k = 0; k < 10; k++) send_new(q, 200 + k, -1);
    for (int k = 0; k < 10; k++) send_agg(q, TBA_EV_SENT, 200 + k, TXS_OK);
    retries_before = m_retry_events;
    drops_before   = m_drop_events;
    send_bitmap(q, 205, 64'h1, TXS_OK);
    settle();
    check(m_ssn[q] == 200 && m_retry_events == retries_before + 9 && m_drop_events == drops_before,
          "ACK of 205 fails the other nine");

    plan(q, room, next_sn);
    foreach (plan_retries[i]) send_agg(q, TBA_EV_SENT, plan_retries[i], TXS_OK);
    retries_before = m_retry_events;
    drops_before   = m_drop_events;
    send_block_ack(q, 206, 64'h1);
    settle();
    check(
        m_ssn[q] == 207 && m_retry_events == retries_before + 3 &&
          m_drop_events == drops_before + 5 && m_bar_due[q],
        "block ack at 206 drops 200 to 204 and fails 207 to 209");
    read_session(7);
    send_block_ack(q, 207, 64'h7);
    settle();
    read_session(7);
    settle();
  endtask

  // Count merge pulses toward the planner
  int unsigned merges_seen = 0;
  int unsigned failed_merges_seen = 0;

  always @(posedge clk) begin
    if (rst_n && merge_valid) merges_seen++;
    if (rst_n && merge_valid && merge_failed) failed_merges_seen++;
  end

  // Report an MPDU as the plan store does, waiting for the queue's ready
  int unsigned held_cycles = 0;

  task automatic send_agg_held(input int unsigned q, input tba_event_e kind, input int unsigned sn);
    drive_begin();
    while (!agg_ready) begin
      held_cycles++;
      @(negedge clk);
    end
    agg_valid = 1'b1;
    agg_event = '0;
    agg_event.kind = kind;
    agg_event.txq = qof(q);
    agg_event.ssn = SN_W'(sn);
    agg_event.status = TXS_OK;
    agg_event.size.mpdu_len = MPDU_LEN_W'(m_len[q][sn]);
    agg_event.gen = m_plan_gen[q];
    model_single(q, kind, sn, TXS_OK, agg_event.size);
  endtask

  task automatic test_group_ecc();
    int unsigned sn;
    int unsigned unicast;
    $display("test group ecc: a group frame with an uncorrectable word completes as TXS_ECC");
    sn = m_next[3];
    send_new(3, sn, -1);
    send_agg(3, TBA_EV_SENT, sn, TXS_OK);
    send_agg(3, TBA_EV_SENT, sn, TXS_ECC);
    send_bitmap(3, sn, 64'h1, TXS_GROUP_SENT);
    settle();

    // The next frame of the ring is sent whole, and a lost ACK retries the unicast one
    sn = m_next[3];
    send_new(3, sn, -1);
    send_agg(3, TBA_EV_SENT, sn, TXS_OK);
    send_bitmap(3, sn, 64'h1, TXS_GROUP_SENT);
    unicast = m_next[2];
    send_new(2, unicast, -1);
    send_agg(2, TBA_EV_SENT, unicast, TXS_OK);
    send_agg(2, TBA_EV_SENT, unicast, TXS_ECC);
    send_timeout(2);
    settle();
    send_agg(2, TBA_EV_SENT, unicast, TXS_OK);
    send_bitmap(2, unicast, 64'h1, TXS_OK);
    settle();

    // A group frame with a bad word behind a clean one keeps its own mark
    sn = m_next[3];
    send_new(3, sn, -1);
    send_new(3, mod_sn(sn + 1), -1);
    send_agg(3, TBA_EV_SENT, sn, TXS_OK);
    send_agg(3, TBA_EV_SENT, mod_sn(sn + 1), TXS_OK);
    send_agg(3, TBA_EV_SENT, mod_sn(sn + 1), TXS_ECC);
    send_bitmap(3, sn, 64'h1, TXS_GROUP_SENT);
    send_bitmap(3, mod_sn(sn + 1), 64'h1, TXS_GROUP_SENT);
    settle();
  endtask

  task automatic test_group_void();
    int unsigned room;
    int unsigned next_sn;
    int unsigned sn;
    int unsigned seen;
    $display("test group void: a group frame not on air in its PPDU is retried, not completed");

    // Sent as zero-length delimiters
    sn = m_next[3];
    send_new(3, sn, -1);
    send_agg(3, TBA_EV_LATE, sn, TXS_OK);
    send_bitmap(3, sn, 64'h1, TXS_GROUP_SENT);
    settle();
    plan(3, room, next_sn);
    check(plan_retries.size() == 1, "group frame sent empty is offered again");
    send_agg(3, TBA_EV_SENT, sn, TXS_OK);
    send_bitmap(3, sn, 64'h1, TXS_GROUP_SENT);
    settle();

    // On air once, then sent empty with the end naming its own SN
    sn = m_next[3];
    send_new(3, sn, -1);
    send_agg(3, TBA_EV_SENT, sn, TXS_OK);
    send_timeout(3);
    send_agg(3, TBA_EV_LATE, sn, TXS_OK);
    send_bitmap(3, sn, 64'h1, TXS_GROUP_SENT);
    settle();
    plan(3, room, next_sn);
    check(plan_retries.size() == 1, "group frame on air before and then sent empty is offered");
    send_agg(3, TBA_EV_SENT, sn, TXS_OK);
    send_bitmap(3, sn, 64'h1, TXS_GROUP_SENT);
    settle();

    // Failed reads to the short limit complete once with TXS_FETCH_ERROR
    sn = m_next[3];
    send_new(3, sn, -1);
    for (int n = 0; n < int'(cfg.short_retry_limit); n++) begin
      send_agg(3, TBA_EV_LATE, sn, TXS_FETCH_ERROR);
      send_bitmap(3, sn, 64'h1, TXS_GROUP_SENT);
      settle();
    end
    plan(3, room, next_sn);
    check(plan_retries.size() == 0, "group frame dropped at the retry limit");

    // Sent whole while the planner reports the frame behind it, a retry whose descriptor
    // refetch failed. The report names another window place, so the frame on air completes.
    sn = m_next[3];
    send_new(3, sn, -1);
    send_new(3, mod_sn(sn + 1), -1);
    seen = cpl_seen;
    send_agg(3, TBA_EV_SENT, sn, TXS_OK);
    send_agg(3, TBA_EV_LATE, mod_sn(sn + 1), TXS_FETCH_ERROR);
    send_bitmap(3, sn, 64'h1, TXS_GROUP_SENT);
    settle();
    check(cpl_seen == seen + 1, "group frame sent whole completed behind a report of the next frame");
    plan(3, room, next_sn);
    check(plan_retries.size() == 1 && plan_retries[0] == mod_sn(sn + 1),
          "only the frame behind offered again");
    send_agg(3, TBA_EV_SENT, mod_sn(sn + 1), TXS_OK);
    send_bitmap(3, mod_sn(sn + 1), 64'h1, TXS_GROUP_SENT);
    settle();
  endtask

  // Merge block acks of one session in consecutive cycles, each moving the window, so every
  // merge takes the word forwarded before the previous move
  task automatic test_forward_move();
    int unsigned q;
    int unsigned room;
    int unsigned next_sn;
    $display("test forward move: back-to-back merges that move the window and flush");
    q = AC_NUM + 3;
    setup(3, 4080, 32);
    plan(q, room, next_sn);
    for (int k = 0; k < 24; k++) send_new(q, mod_sn(4080 + k), -1);
    for (int k = 0; k < 24; k++) send_agg(q, TBA_EV_SENT, mod_sn(4080 + k), TXS_OK);
    send_block_ack(q, 4082, 64'h3);
    send_block_ack(q, 4084, 64'hFF);
    send_bitmap(q, 4092, 64'h0F, TXS_OK);
    send_block_ack(q, 0, 64'h3);
    settle();
    plan(q, room, next_sn);
    foreach (plan_retries[i]) send_agg(q, TBA_EV_SENT, plan_retries[i], TXS_OK);
    send_timeout(q);
    send_block_ack(q, m_ssn[q], 64'h1);
    send_block_ack(q, mod_sn(m_ssn[q] + 3), 64'h5);
    send_block_ack(q, m_next[q], 64'h0);
    settle();
    check(m_ssn[q] == m_next[q], "window empty after the last block ack");
  endtask

  // Hold channel access while six sessions time out, so two BlockAckReqs find the queue full
  task automatic test_bar_full();
    int unsigned room;
    int unsigned next_sn;
    int unsigned bars;
    $display("test bar full: BlockAckReqs deferred by a full queue are sent once it drains");
    bars = bar_seen;
    for (int s = 8; s < 14; s++) begin
      setup(s, 100 * s, 16);
      plan(AC_NUM + s, room, next_sn);
      send_new(AC_NUM + s, 100 * s, -1);
      send_new(AC_NUM + s, 100 * s + 1, -1);
      send_agg(AC_NUM + s, TBA_EV_SENT, 100 * s, TXS_OK);
      send_agg(AC_NUM + s, TBA_EV_SENT, 100 * s + 1, TXS_OK);
    end
    settle();
    @(negedge clk);
    bar_hold = 1'b1;
    bar_any_order = 1'b1;
    for (int s = 8; s < 14; s++) send_timeout(AC_NUM + s);
    wait_us(2);
    check(bar_seen == bars, "BlockAckReq taken while channel access held them");
    @(negedge clk);
    bar_hold = 1'b0;
    wait_us(2);
    settle();
    check(bar_seen == bars + 6 && m_bar.size() == 0, $sformatf(
          "%0d of 6 BlockAckReqs sent, %0d still expected", bar_seen - bars, m_bar.size()));
    bar_any_order = 1'b0;
    for (int s = 8; s < 14; s++) send_block_ack(AC_NUM + s, 100 * s, 64'h3);
    settle();
  endtask

  // Write a new MPDU over an expired record in each cycle of the lifetime sweep's read of it,
  // so a drop of the old record would name the new MPDU
  task automatic test_life_replace();
    int unsigned q;
    int unsigned room;
    int unsigned next_sn;
    int unsigned target;
    $display("test life replace: a new MPDU written to the record the sweep is reading");
    q = AC_NUM + 1;
    setup(1, 0, 64);
    plan(q, room, next_sn);
    for (int k = 0; k < 64; k++) send_new(q, k, 1);
    for (int k = 0; k < 64; k++) send_agg(q, TBA_EV_SENT, k, TXS_OK);
    send_block_ack(q, 0, '1);
    settle();
    wait_us(3);

    // Line the write up with the request cycle and with each of the three cycles after it
    for (int d = 0; d < 4; d++) begin
      target = {q[4:0], 6'(d)};
      do @(negedge clk);
      while (!(u_dut.u_life.rec_rd_req && !u_dut.cpl_rd_req && !u_dut.retry_rd_req &&
               {u_dut.u_life.session_q, u_dut.u_life.index_q} == 11'(target)));
      repeat (d) @(negedge clk);
      drive_new(q, 64 + d, -1);
      send_agg(q, TBA_EV_UNSENT, 64 + d, TXS_OK);
      release_inputs();
      repeat (40) tick();
    end
    settle();
    plan(q, room, next_sn);
    check(plan_retries.size() == 4, $sformatf("%0d of 4 new MPDUs kept", plan_retries.size()));
    foreach (plan_retries[i]) send_agg(q, TBA_EV_SENT, plan_retries[i], TXS_OK);
    send_block_ack(q, 64, 64'hF);
    settle();
  endtask

  task automatic test_merge_failed();
    int unsigned q;
    int unsigned room;
    int unsigned next_sn;
    int unsigned merges_before;
    int unsigned failed_before;
    $display("test merge failed: a merge is flagged failed only when an MPDU failed or dropped");
    q = AC_NUM + 15;
    setup(15, 300, 16);
    plan(q, room, next_sn);
    for (int k = 0; k < 6; k++) send_new(q, 300 + k, -1);
    for (int k = 0; k < 3; k++) send_agg(q, TBA_EV_SENT, 300 + k, TXS_OK);
    merges_before = merges_seen;
    failed_before = failed_merges_seen;
    send_block_ack(q, 300, 64'h7);
    settle();
    check(merges_seen == merges_before + 1 && failed_merges_seen == failed_before,
          "block ack with every MPDU acknowledged flagged as failed");
    for (int k = 3; k < 6; k++) send_agg(q, TBA_EV_SENT, 300 + k, TXS_OK);
    send_block_ack(q, 303, 64'h5);
    settle();
    check(merges_seen == merges_before + 2 && failed_merges_seen == failed_before + 1,
          "block ack with a missing MPDU not flagged as failed");
    plan(q, room, next_sn);
    foreach (plan_retries[i]) send_agg(q, TBA_EV_SENT, plan_retries[i], TXS_OK);
    send_bitmap(q, 304, 64'h1, TXS_OK);
    settle();
  endtask

  // Stall completions, then report a long run of late MPDUs through the held port
  // Drop a ring frame while completions wait, then record the frame behind it only once the
  // scoreboard reports idle, as the planner does
  task automatic test_ring_drop_held();
    int unsigned room;
    int unsigned next_sn;
    longint unsigned deadline;
    $display("test ring drop held: the frame behind a drop waits for the drop's completion");
    plan(0, room, next_sn);
    check(room == RING_WIN, "ring has room for its window");
    force cpl_ready = 1'b0;
    send_new(0, next_sn, -1);
    send_agg(0, TBA_EV_ERROR, next_sn, TXS_TOO_LONG);
    release_inputs();
    repeat (200) tick();
    check(!agg_idle, "scoreboard idle while the drop's completion waits");
    release cpl_ready;
    deadline = cycle + 2000;
    while (!agg_idle && cycle < deadline) tick();
    check(agg_idle, "scoreboard never idle after the completion ring opened");
    send_new(0, mod_sn(next_sn + 1), -1);
    send_agg(0, TBA_EV_SENT, mod_sn(next_sn + 1), TXS_OK);
    send_bitmap(0, mod_sn(next_sn + 1), 64'h1, TXS_OK);
    settle();
    plan(0, room, next_sn);
    check(room == RING_WIN, "ring free after the frame behind the drop");
  endtask

  task automatic test_event_ready();
    int unsigned q;
    int unsigned room;
    int unsigned next_sn;
    $display("test event ready: late reports held while completions wait");
    q = AC_NUM + 5;
    setup(5, 2000, 64);
    cfg.long_retry_limit = 8'd1;
    plan(q, room, next_sn);
    for (int k = 0; k < 48; k++) send_new(q, 2000 + k, -1);
    release_inputs();
    force cpl_ready = 1'b0;
    held_cycles = 0;
    fork
      begin
        for (int k = 0; k < 48; k++) send_agg_held(q, TBA_EV_LATE, 2000 + k);
        release_inputs();
      end
      begin
        repeat (300) tick();
        release cpl_ready;
      end
    join
    check(held_cycles != 0, "the event queue never held the aggregator");
    settle();
    cfg.long_retry_limit = 8'd4;
    check(m_ssn[q] == 2048 && m_bar_due[q], "late MPDUs dropped at the limit of one");
    send_bitmap(q, 2048, 64'h0, TXS_OK);
    settle();
  endtask

  task automatic test_unsent();
    int unsigned q;
    int unsigned room;
    int unsigned next_sn;
    int unsigned retries_before;
    int unsigned merges_before;
    $display("test unsent: a discarded plan's MPDUs return in SN order, uncharged, never on air");
    q = AC_NUM + 14;
    setup(14, 4090, 16);

    // Put four MPDUs on air and plan four more behind them
    plan(q, room, next_sn);
    for (int k = 0; k < 8; k++) send_new(q, mod_sn(4090 + k), -1);
    for (int k = 0; k < 4; k++) send_agg(q, TBA_EV_SENT, mod_sn(4090 + k), TXS_OK);
    send_block_ack(q, 4090, 64'hD);
    settle();
    check(m_ssn[q] == 4091, $sformatf("window at %0d after the block ack", m_ssn[q]));

    // Discard the second plan, which signals nothing and charges nothing
    retries_before = m_retry_events;
    merges_before  = merges_seen;
    for (int k = 4; k < 8; k++) send_agg(q, TBA_EV_UNSENT, mod_sn(4090 + k), TXS_OK);
    send_agg(q, TBA_EV_UNSENT, 4092, TXS_OK);
    settle();
    check(merges_seen == merges_before && m_retry_events == retries_before,
          "unsent MPDUs charged a retry or signalled a merge");
    plan(q, room, next_sn);
    check(
        plan_retries.size() == 5 && plan_retries[0] == 4091 && plan_retries[1] == 4094 &&
          plan_retries[4] == 1 && room == 9,
        "failed and unsent MPDUs in SN order across the wrap");

    // A second discard leaves the failed MPDU failed and the others unsent
    foreach (plan_retries[i]) send_agg(q, TBA_EV_UNSENT, plan_retries[i], TXS_OK);
    settle();
    plan(q, room, next_sn);
    check(plan_retries.size() == 5, "second discard kept every MPDU for retry");
    foreach (plan_retries[i]) send_agg(q, TBA_EV_SENT, plan_retries[i], TXS_OK);
    send_block_ack(q, 4091, 64'h7F);
    settle();
    check(m_ssn[q] == 2 && m_retry_events == retries_before, "all acknowledged with no new retry");
  endtask

  // Collect one retry list and compare it with the model
  task automatic collect_list(input int unsigned q, input int unsigned exp_sn[$],
                              input int unsigned exp_room, input int unsigned exp_next,
                              input longint unsigned deadline);
    int unsigned got;
    bit last;
    got  = 0;
    last = 0;
    while (!last && cycle < deadline) begin
      tick();
      if (retry_valid && retry_ready) begin
        if (retry_last) begin
          last = 1;
          check(int'(room_count) == exp_room, $sformatf(
                "q %0d: room %0d, expected %0d", q, room_count, exp_room));
          check(int'(room_sn) == exp_next, $sformatf(
                "q %0d: room SN %0d, expected %0d", q, room_sn, exp_next));
        end else begin
          check(
              got < exp_sn.size() && int'(retry_sn) == exp_sn[got] &&
                retry_rec.desc_index == desc_of(
              q, retry_sn), $sformatf("retry %0d of q %0d: sn %0d", got, q, retry_sn));
          got++;
        end
      end
    end
    check(last, $sformatf("q %0d: no last beat for an accepted plan request", q));
    check(got == exp_sn.size(), $sformatf("q %0d: %0d retries, expected %0d", q, got, exp_sn.size()
          ));
  endtask

  // Hold a second plan request while the first is still in the pipeline
  task automatic test_plan_overlap();
    int unsigned qa;
    int unsigned qb;
    int unsigned room;
    int unsigned next_sn;
    int unsigned exp_a[$];
    int unsigned exp_b[$];
    int unsigned room_a;
    int unsigned room_b;
    int unsigned next_a;
    int unsigned next_b;
    longint unsigned deadline;
    $display("test plan overlap: a plan behind a merge, a second request held behind it");
    qa = AC_NUM + 12;
    qb = AC_NUM + 13;
    setup(12, 1000, 16);
    setup(13, 4092, 8);

    // Put ten MPDUs of one session and six of the other on air
    plan(qa, room, next_sn);
    for (int k = 0; k < 10; k++) send_new(qa, 1000 + k, -1);
    for (int k = 0; k < 10; k++) send_agg(qa, TBA_EV_SENT, 1000 + k, TXS_OK);
    plan(qb, room, next_sn);
    for (int k = 0; k < 6; k++) send_new(qb, mod_sn(4092 + k), -1);
    for (int k = 0; k < 6; k++) send_agg(qb, TBA_EV_SENT, mod_sn(4092 + k), TXS_OK);
    send_block_ack(qb, 4092, 64'h2D);
    settle();

    // Fail every MPDU of the first session, then ask for both plans at once
    send_bitmap(qa, 1000, 64'h0, TXS_OK);
    plan_expect(qa, exp_a, room_a, next_a);
    plan_expect(qb, exp_b, room_b, next_b);
    check(exp_a.size() == 10 && exp_b.size() == 2 && room_a == 6 && room_b == 3, $sformatf(
          "model lists %0d and %0d, rooms %0d and %0d", exp_a.size(), exp_b.size(), room_a, room_b
          ));
    // The second request must wait until the first has loaded the retry stream, or it is
    // taken and never answered
    drive_begin();
    plan_valid = 1'b1;
    plan_txq   = qof(qa);
    deadline   = cycle + 4000;
    fork
      begin
        tick();
        while (!plan_ready) tick();
        @(negedge clk);
        plan_txq = qof(qb);
        tick();
        while (!plan_ready && cycle < deadline) tick();
        @(negedge clk);
        plan_valid = 1'b0;
      end
      begin
        collect_list(qa, exp_a, room_a, next_a, deadline);
        collect_list(qb, exp_b, room_b, next_b, deadline);
      end
    join
    plan_valid = 1'b0;
    settle();
  endtask

  task automatic test_reset_read();
    int unsigned taken;
    int unsigned waited;
    $display("test read after reset: a read in the first cycle, then a set-up and a read");
    reset_all();
    taken = reads_taken;
    rd_valid = 1'b1;
    rd_index = TBL_INDEX_W'(2);
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (reads_taken == taken);
    rd_valid = 1'b0;

    // Expect the read to wait out the record clear
    $display("  read taken %0d cycles after reset", waited);
    check(waited <= RECORD_CLEAR_CYC + 2, $sformatf(
          "read taken %0d cycles after reset, beyond the record clear", waited));
    setup(2, 4095, 64, 3);
    read_session(2);
    settle();
  endtask

  // Random exchanges on fixed seeds
  int unsigned rng;

  function automatic int unsigned rand_below(input int unsigned n);
    rng = rng * 1103515245 + 12345;
    return (rng >> 8) % n;
  endfunction

  int unsigned random_queues[6] = '{1, 2, AC_NUM + 8, AC_NUM + 9, AC_NUM + 10, AC_NUM + 11};

  task automatic random_setup();
    for (int s = 8; s < 12; s++) begin
      setup(s, rand_below(SN_MOD), 8 + rand_below(57));
    end
  endtask

  task automatic test_random(input int unsigned seed, input int unsigned exchanges,
                             input int reset_at);
    $display("test random: seed %0d, %0d exchanges", seed, exchanges);
    rng = seed;
    random_ready = 1'b1;
    random_setup();
    for (int n = 0; n < int'(exchanges); n++) begin
      int unsigned q;
      int unsigned room;
      int unsigned next_sn;
      int unsigned count;
      int unsigned sent[$];
      int unsigned outcome;
      if (n % 250 == 0 && n != 0) begin
        $display("  %0d exchanges, %0d completions, %0d BlockAckReqs, %0d errors", n, cpl_seen,
                 bar_seen, errors);
      end
      q = random_queues[rand_below(6)];
      if (m_bar_due[q]) begin
        logic [63:0] bits;
        bits = '0;
        for (int d = 0; d < 64; d++) begin
          if (m_state[q][mod_sn(m_ssn[q]+d)] == M_FAILED && rand_below(10) < 6) bits[d] = 1'b1;
        end
        send_bitmap(q, m_ssn[q], bits, TXS_OK);
        settle();
        continue;
      end
      plan(q, room, next_sn);
      count = (room < 8) ? room : 8;
      count = rand_below(count + 1);
      if (is_ring(q) && count > 2) begin
        count = 2;
      end
      sent = plan_retries;
      for (int k = 0; k < int'(count); k++) begin
        send_new(q, mod_sn(next_sn + k), -1);
        sent.push_back(mod_sn(next_sn + k));
      end
      foreach (sent[i]) begin
        int unsigned r;
        r = rand_below(100);
        send_agg(q, (r < 8) ? TBA_EV_LATE : (r < 10) ? TBA_EV_ERROR :
                 (r < 14) ? TBA_EV_UNSENT : TBA_EV_SENT, sent[i], TXS_FETCH_ERROR);
      end

      // Reset in the middle of an exchange, then set up again at once
      if (n == reset_at) begin
        $display("  reset in mid-traffic after %0d exchanges", n);
        reset_all();
        random_setup();
        continue;
      end

      outcome = rand_below(100);
      if (outcome < 15 || sent.size() == 0) begin
        // A timeout with nothing on air answers a BlockAckReq, so let a due one go out first
        if (m_bar.size() != 0) begin
          release_inputs();
          wait_bars();
        end
        send_timeout(q);
      end else if (is_ring(q)) begin
        send_bitmap(q, sent[0], 64'h1, TXS_OK);
      end else begin
        int unsigned base;
        logic [63:0] bits;
        base = m_ssn[q];
        if (outcome < 25) base = mod_sn(base + 1 + rand_below(3));
        else if (outcome < 33) base = mod_sn(base - 1 - rand_below(3));
        bits = '0;
        for (int d = 0; d < 64; d++) begin
          int unsigned sn;
          sn = mod_sn(base + d);
          if (m_state[q][sn] == M_INFLIGHT && rand_below(10) < 8) bits[d] = 1'b1;
          if (rand_below(20) == 0) bits[d] = 1'b1;
        end
        if (rand_below(2) == 0) send_block_ack(q, base, bits);
        else send_bitmap(q, base, bits, TXS_OK);
        if (rand_below(4) == 0) send_bitmap(q, base, bits | 64'h3, TXS_OK);
      end
      settle();
      if (rand_below(4) == 0) begin
        read_session(rand_below(SESSIONS + 2));
        settle();
      end
    end
    $display("  %0d exchanges, %0d completions, %0d BlockAckReqs, %0d errors", exchanges, cpl_seen,
             bar_seen, errors);
    random_ready = 1'b0;
  endtask

  // A peer that stops answering: the lost block ack and each unanswered BlockAckReq charge
  // every waiting MPDU, and the window moves at the retry limit
  task automatic test_silent_peer();
    int unsigned q;
    int unsigned room;
    int unsigned next_sn;
    int unsigned retries_before;
    int unsigned drops_before;
    $display("test silent peer: unanswered exchanges charge the whole window up to the limit");
    q = AC_NUM + 9;
    cfg.long_retry_limit = 8'd3;
    setup(9, 1000, 16);
    plan(q, room, next_sn);
    for (int k = 0; k < 6; k++) send_new(q, 1000 + k, -1);
    for (int k = 0; k < 4; k++) send_agg(q, TBA_EV_SENT, 1000 + k, TXS_OK);
    retries_before = m_retry_events;
    drops_before = m_drop_events;
    send_timeout(q);
    settle();
    check(m_retry_events == retries_before + 4, "only the MPDUs on air counted retries");

    // Two BlockAckReqs go unanswered and the third attempt reaches the limit
    for (int n = 0; n < 2; n++) begin
      wait_bars();
      send_timeout(q);
      settle();
    end
    check(m_drop_events == drops_before + 6 && m_ssn[q] == 1006, $sformatf(
          "%0d drops, window at %0d", m_drop_events - drops_before, m_ssn[q]));
    check(m_retry_events == retries_before + 4, "BlockAckReq charges counted as retries");
    wait_us(2);
    settle();
    check(m_bar.size() == 0, "BlockAckReq with the new SSN not sent");
    send_block_ack(q, 1006, 64'h0);
    settle();
    plan(q, room, next_sn);
    check(room == 16 && plan_retries.size() == 0, "window empty after the drops");
    cfg.long_retry_limit = 8'd4;
  endtask

  // A zero-length MPDU is charged once per exchange, answered or not
  task automatic test_late_answer();
    int unsigned q;
    int unsigned room;
    int unsigned next_sn;
    $display("test late answer: the answer to a PPDU leaves its zero-length MPDUs uncharged");
    q = AC_NUM + 14;
    cfg.long_retry_limit = 8'd3;
    setup(14, 700, 8);
    plan(q, room, next_sn);
    send_new(q, 700, -1);
    send_new(q, 701, -1);

    // Lose the answer, then answer the BlockAckReq
    send_agg(q, TBA_EV_LATE, 700, TXS_FETCH_ERROR);
    send_agg(q, TBA_EV_SENT, 701, TXS_OK);
    send_timeout(q);
    settle();
    wait_bars();
    send_block_ack(q, 700, 64'h0);
    settle();
    plan(q, room, next_sn);
    check(plan_retries.size() == 2 && m_retries[q][700] == 1, $sformatf(
          "%0d retries offered, SN 700 charged %0d", plan_retries.size(), m_retries[q][700]));

    // Acknowledge the MPDU on air only
    send_agg(q, TBA_EV_LATE, 700, TXS_FETCH_ERROR);
    send_agg(q, TBA_EV_SENT, 701, TXS_OK);
    send_block_ack(q, 700, 64'h2);
    settle();
    plan(q, room, next_sn);
    check(plan_retries.size() == 1 && plan_retries[0] == 700, "zero-length MPDU not offered");

    // Reach the limit with a third failed read
    send_agg(q, TBA_EV_LATE, 700, TXS_FETCH_ERROR);
    settle();
    check(m_ssn[q] == 702, $sformatf("window at %0d after the fetch error", m_ssn[q]));
    wait_bars();
    send_block_ack(q, 702, 64'h0);
    settle();
    cfg.long_retry_limit = 8'd4;
  endtask

  // A PPDU of zero-length delimiters alone, answered later than BAR_TIMEOUT after the session's
  // last MPDU on air, charges its MPDU once
  task automatic test_late_sweep();
    int unsigned q;
    int unsigned room;
    int unsigned next_sn;
    $display("test late sweep: the in-flight sweep leaves a zero-length MPDU to its answer");
    q = AC_NUM + 14;
    cfg.long_retry_limit = 8'd3;
    cfg.bar_timeout_us = 16'd20;
    setup(14, 760, 8);
    plan(q, room, next_sn);
    send_new(q, 760, -1);

    // Let the sweep pass each PPDU before its timeout, twice below the limit
    for (int n = 0; n < 2; n++) begin
      send_agg(q, TBA_EV_LATE, 760, TXS_FETCH_ERROR);
      wait_us(40);
      send_timeout(q);
      settle();
      check(m_ssn[q] == 760, $sformatf("SN 760 completed after %0d failed reads", n + 1));
      plan(q, room, next_sn);
      check(plan_retries.size() == 1, "zero-length MPDU not offered after its timeout");
    end

    // The third failed read reaches the limit
    send_agg(q, TBA_EV_LATE, 760, TXS_FETCH_ERROR);
    settle();
    check(m_ssn[q] == 761, $sformatf("window at %0d after the third failed read", m_ssn[q]));
    cfg.bar_timeout_us = 16'd0;
    wait_bars();
    send_block_ack(q, 761, 64'h0);
    settle();
    cfg.long_retry_limit = 8'd4;
  endtask

  // A session whose BlockAckReq went unanswered is planned while the BlockAckReq waits
  task automatic test_bar_wait_plan();
    int unsigned q;
    int unsigned room;
    int unsigned next_sn;
    int unsigned bars;
    $display("test bar wait plan: MPDUs go out while an unanswered BlockAckReq waits");
    q = AC_NUM + 15;
    setup(15, 900, 16);
    plan(q, room, next_sn);
    for (int k = 0; k < 4; k++) send_new(q, 900 + k, -1);
    for (int k = 0; k < 4; k++) send_agg(q, TBA_EV_SENT, 900 + k, TXS_OK);
    bars = bar_seen;
    send_timeout(q);
    settle();
    check(bar_seen == bars + 1, "BlockAckReq after the lost block ack");
    plan(q, room, next_sn);
    check(room == 0 && plan_retries.size() == 0, "session planned while the BlockAckReq is due");

    // Plan inside the wait, with new MPDUs behind the failed ones
    cfg.bar_timeout_us = 16'd30;
    wait_bars();
    send_timeout(q);
    settle();
    plan(q, room, next_sn);
    check(room == 12 && plan_retries.size() == 4, $sformatf(
          "room %0d and %0d retries inside the wait", room, plan_retries.size()));
    for (int k = 0; k < 2; k++) send_new(q, 904 + k, -1);
    for (int k = 0; k < 6; k++) send_agg(q, TBA_EV_SENT, 900 + k, TXS_OK);
    send_timeout(q);
    settle();
    check(bar_seen == bars + 1, "BlockAckReq sent again inside the wait");
    wait_us(40);
    settle();
    check(bar_seen == bars + 2, "BlockAckReq not sent again after the wait");

    // Plan again while that BlockAckReq is queued
    plan(q, room, next_sn);
    check(room == 10 && plan_retries.size() == 6, $sformatf(
          "room %0d and %0d retries behind the queued BlockAckReq", room, plan_retries.size()));
    cfg.bar_timeout_us = 16'd0;
    send_block_ack(q, 900, 64'h3F);
    settle();
  endtask

  // Retry bit and retries field: attempts charged before an MPDU went on air do not count
  task automatic test_retry_bit();
    int unsigned q;
    int unsigned room;
    int unsigned next_sn;
    $display("test retry bit: late and RTS charges before air leave on_air clear");
    q = AC_NUM + 10;
    setup(10, 50, 8);
    plan(q, room, next_sn);
    send_new(q, 50, -1);
    send_new(q, 51, -1);
    send_agg(q, TBA_EV_LATE, 50, TXS_OK);
    send_agg(q, TBA_EV_SENT, 51, TXS_OK);
    send_block_ack(q, 50, 64'h2);
    settle();
    plan(q, room, next_sn);
    check(plan_retries.size() == 1 && plan_retries[0] == 50 && m_sent[q][50] == 0,
          "late MPDU offered as never on air");
    send_rts_fail(q);
    settle();
    plan(q, room, next_sn);
    check(plan_retries.size() == 1 && m_sent[q][50] == 0, "RTS failure left the MPDU off air");

    // Two transmissions before the block ack give retries 1
    send_agg(q, TBA_EV_SENT, 50, TXS_OK);
    send_block_ack(q, 50, 64'h0);
    settle();
    plan(q, room, next_sn);
    check(plan_retries.size() == 1 && m_sent[q][50] == 1, "MPDU offered as on air");
    send_agg(q, TBA_EV_SENT, 50, TXS_OK);
    send_block_ack(q, 50, 64'h1);
    settle();
  endtask

  // An MPDU of a plan that has not started expires, and the planner is told to plan again
  task automatic test_queued_expire();
    int unsigned q;
    int unsigned room;
    int unsigned next_sn;
    int unsigned failed_before;
    $display("test queued expire: staged MPDUs past their lifetime are dropped and replanned");
    q = AC_NUM + 11;
    setup(11, 200, 8, 3);
    plan(q, room, next_sn);
    for (int k = 0; k < 4; k++) send_new(q, 200 + k, (k == 0) ? 3 : -1);
    for (int k = 1; k < 4; k++) send_agg(q, TBA_EV_SENT, 200 + k, TXS_OK);
    send_block_ack(q, 200, 64'hE);
    settle();
    failed_before = failed_merges_seen;
    model_expire(q);
    wait_us(20);
    settle();
    check(m_ssn[q] == 204 && m_bar_due[q], "window at 204 with a BlockAckReq due");
    check(failed_merges_seen > failed_before, "no failed merge toward the planner");
    send_block_ack(q, 204, 64'h0);
    settle();
  endtask

  // A drop that moves the window behind a BlockAckReq already sent asks again after its answer
  task automatic test_bar_stale();
    int unsigned q;
    int unsigned room;
    int unsigned next_sn;
    int unsigned bars;
    $display("test bar stale: a second drop behind a sent BlockAckReq sends one more");
    q = AC_NUM + 13;
    setup(13, 300, 8);
    plan(q, room, next_sn);
    for (int k = 0; k < 4; k++) send_new(q, 300 + k, -1);
    send_agg(q, TBA_EV_SENT, 300, TXS_OK);
    send_agg(q, TBA_EV_SENT, 301, TXS_OK);
    bars = bar_seen;
    send_agg(q, TBA_EV_ERROR, 300, TXS_FETCH_ERROR);
    settle();
    check(bar_seen == bars + 1 && m_ssn[q] == 301, "BlockAckReq with SSN 301");
    send_agg(q, TBA_EV_ERROR, 301, TXS_FETCH_ERROR);
    settle();
    check(bar_seen == bars + 1 && m_ssn[q] == 302, "window at 302, no BlockAckReq yet");
    send_block_ack(q, 301, 64'h0);
    settle();
    check(bar_seen == bars + 2, "no BlockAckReq with SSN 302 after the answer");
    send_block_ack(q, 302, 64'h0);
    settle();
    plan(q, room, next_sn);
    send_agg(q, TBA_EV_SENT, 302, TXS_OK);
    send_agg(q, TBA_EV_SENT, 303, TXS_OK);
    send_block_ack(q, 302, 64'h3);
    settle();
  endtask

  // A PN write that lands after the record went to SN + 64 is not offered with that SN
  task automatic test_pn_reuse();
    int unsigned q;
    int unsigned room;
    int unsigned next_sn;
    $display("test pn reuse: a late PN write for SN 5 after SN 69 took its record");
    q = AC_NUM + 12;
    setup(12, 5, 1);
    plan(q, room, next_sn);
    send_new(q, 5, -1);
    send_agg(q, TBA_EV_SENT, 5, TXS_OK);
    send_bitmap(q, 5, 64'h1, TXS_OK);
    settle();
    setup(12, 69, 1);
    plan(q, room, next_sn);
    send_new(q, 69, -1);
    send_key(q, 5, 48'h5555);
    send_agg(q, TBA_EV_LATE, 69, TXS_OK);
    settle();
    plan(q, room, next_sn);
    check(plan_retries.size() == 1 && m_pn_valid[q][69] == 0, "SN 69 offered without a PN");

    // Its own PN is offered
    send_key(q, 69, 48'h6969);
    send_agg(q, TBA_EV_LATE, 69, TXS_OK);
    settle();
    plan(q, room, next_sn);
    check(plan_retries.size() == 1 && m_pn_valid[q][69], "SN 69 offered with its own PN");
    send_agg(q, TBA_EV_SENT, 69, TXS_OK);
    send_bitmap(q, 69, 64'h1, TXS_OK);
    settle();
  endtask

  // Drop one MPDU at its lifetime, as the record sweep does
  function automatic void model_expire_one(input int unsigned q, input int unsigned sn);
    model_state_e prior[SN_MOD];
    prior = m_state[q];
    m_state[q][sn] = M_DROPPED;
    model_finish(q, prior, TXS_OK, TXS_LIFETIME, m_bar_due[q]);
  endfunction

  // The sweep leaves the MPDUs of a started PPDU to the framer's reports and to the answer,
  // and still drops a waiting MPDU of the same session that the PPDU does not carry
  task automatic test_life_on_air();
    int unsigned q;
    int unsigned room;
    int unsigned next_sn;
    int unsigned seen;
    $display("test life on air: MPDUs of a PPDU on air are dropped only after its answer");
    q = AC_NUM + 8;
    setup(8, 400, 16);
    plan(q, room, next_sn);
    send_new(q, 400, -1);
    send_new(q, 401, 8);
    send_new(q, 402, 8);
    for (int k = 0; k < 3; k++) send_agg(q, TBA_EV_SENT, 400 + k, TXS_OK);
    send_block_ack(q, 400, 64'h1);
    settle();

    // Start a PPDU of the retry of 401 and the new 403, without 402
    plan(q, room, next_sn);
    check(plan_retries.size() == 2, "401 and 402 offered for retry");
    send_new(q, 403, 8);
    release_inputs();
    air_txq = qof(q);
    air_mask = '0;
    air_mask[401%WIN_SIZE] = 1'b1;
    air_mask[403%WIN_SIZE] = 1'b1;
    air_valid = 1'b1;
    seen = cpl_seen;
    model_expire_one(q, 402);
    wait_us(14);
    settle();
    check(cpl_seen == seen + 1, "only 402 completed while the framer has not reached the PPDU");

    // The framer sends 401 and 403 as zero-length delimiters, and the answer is late
    send_agg(q, TBA_EV_SENT, 401, TXS_OK);
    send_agg(q, TBA_EV_LATE, 403, TXS_OK);
    release_inputs();
    air_valid = 1'b0;
    wait_us(14);
    settle();

    // The block ack acknowledges 401, and 403 is dropped once the answer settles it
    send_block_ack(q, 401, 64'h5);
    settle();
    check(m_ssn[q] == 403, "window at 403 after the block ack");
    model_expire(q);
    wait_us(14);
    settle();
    check(m_ssn[q] == 404, "403 dropped after the answer");
    wait_bars();
    send_block_ack(q, 403, 64'h0);
    settle();
    wait_bars();
    send_block_ack(q, 404, 64'h0);
    settle();
  endtask

  // A completion counts the MPDU as last sent, and a retry is sized from that length
  task automatic test_sent_length();
    int unsigned q;
    int unsigned room;
    int unsigned next_sn;
    int unsigned sn;
    $display("test sent length: completions and retries take the length last sent");
    q = AC_NUM + 8;
    setup(8, 600, 16);
    plan(q, room, next_sn);
    send_new(q, 600, -1);
    send_new(q, 601, -1);
    send_agg(q, TBA_EV_SENT, 600, TXS_OK);
    send_agg(q, TBA_EV_LATE, 601, TXS_OK);
    send_block_ack(q, 600, 64'h1);
    settle();

    // The retry goes with 8 security octets more after a key write, and its block ack is lost
    plan(q, room, next_sn);
    check(plan_retries.size() == 1, "601 offered for retry");
    send_agg(q, TBA_EV_SENT, 601, TXS_OK, 100 + 601 + 8, 1);
    send_block_ack(q, 601, 64'h0);
    settle();
    plan(q, room, next_sn);
    send_agg(q, TBA_EV_SENT, 601, TXS_OK);
    send_block_ack(q, 601, 64'h1);
    settle();

    // A ring frame likewise
    sn = m_next[1];
    send_new(1, sn, -1);
    send_agg(1, TBA_EV_SENT, sn, TXS_OK, 100 + int'(sn) + 16, 2);
    send_bitmap(1, sn, 64'h1, TXS_OK);
    settle();
  endtask

  localparam int RANDOM_RUNS = 3;
  localparam int RANDOM_RESET_AT[RANDOM_RUNS] = '{500, -1, 250};

  task automatic test_session_end();
    int unsigned q;
    int unsigned room;
    int unsigned next_sn;
    int unsigned fences;
    $display("test session end: MPDUs held at the end complete at the retry limit");
    q = AC_NUM + 5;
    setup(5, 500, 16);
    plan(q, room, next_sn);
    for (int k = 0; k < 8; k++) send_new(q, 500 + k, -1);
    for (int k = 0; k < 4; k++) send_agg(q, TBA_EV_SENT, 500 + k, TXS_OK);
    send_bitmap(q, 500, 64'h1, TXS_OK);
    settle();
    fences = fence_seen[q];
    end_session(5, 500);
    settle();
    check(fence_seen[q] == fences + 1, "session write told to channel access");
    plan(q, room, next_sn);
    check(room == 0 && plan_retries.size() == 0, "nothing planned after the end");
  endtask

  task automatic test_session_reset_bar();
    int unsigned q;
    int unsigned room;
    int unsigned next_sn;
    int unsigned bars;
    $display("test session reset bar: a BlockAckReq of the earlier setup is withdrawn");
    cfg.long_retry_limit = 8'd1;
    q = AC_NUM + 6;
    setup(6, 1000, 16);
    plan(q, room, next_sn);
    for (int k = 0; k < 4; k++) send_new(q, 1000 + k, -1);
    for (int k = 0; k < 4; k++) send_agg(q, TBA_EV_SENT, 1000 + k, TXS_OK);
    settle();
    @(negedge clk);
    bar_hold = 1'b1;
    bars = bar_seen;
    send_timeout(q);
    settle();
    check(m_bar.size() == 1 && m_bar_ssn[0] == 1004, "BlockAckReq due at 1004");
    setup(6, 2000, 16);
    @(negedge clk);
    bar_hold = 1'b0;
    wait_us(5);
    settle();
    check(bar_seen == bars, "no BlockAckReq of the earlier setup after the write");
    plan(q, room, next_sn);
    check(room == 16 && next_sn == 2000, "new setup planned from 2000");
    cfg.long_retry_limit = 8'd4;
  endtask

  task automatic test_session_reset_timeout();
    int unsigned q;
    int unsigned room;
    int unsigned next_sn;
    $display("test session reset timeout: a timeout of the earlier setup charges nothing");
    cfg.long_retry_limit = 8'd1;
    q = AC_NUM + 7;
    setup(7, 1000, 16);
    plan(q, room, next_sn);
    for (int k = 0; k < 4; k++) send_new(q, 1000 + k, -1);
    for (int k = 0; k < 4; k++) send_agg(q, TBA_EV_SENT, 1000 + k, TXS_OK);
    send_timeout(q);
    settle();
    wait_bars();
    setup(7, 3000, 16);
    plan(q, room, next_sn);
    for (int k = 0; k < 4; k++) send_new(q, 3000 + k, -1);
    send_stale_timeout(q);
    settle();
    plan(q, room, next_sn);
    check(room == 12 && plan_retries.size() == 0, "new MPDUs neither charged nor planned again");
    for (int k = 0; k < 4; k++) send_agg(q, TBA_EV_SENT, 3000 + k, TXS_OK);
    send_block_ack(q, 3000, 64'hF);
    settle();
    cfg.long_retry_limit = 8'd4;
  endtask

  task automatic test_bar_after_drop();
    int unsigned q;
    int unsigned room;
    int unsigned next_sn;
    $display("test bar after drop: a block ack before the window start keeps the BlockAckReq");
    cfg.long_retry_limit = 8'd1;
    q = AC_NUM + 9;
    setup(9, 40, 16);
    plan(q, room, next_sn);
    for (int k = 0; k < 6; k++) send_new(q, 40 + k, -1);
    send_agg(q, TBA_EV_LATE, 40, TXS_FETCH_ERROR);
    for (int k = 1; k < 6; k++) send_agg(q, TBA_EV_SENT, 40 + k, TXS_OK);
    settle();
    wait_bars();
    check(m_ssn[q] == 41 && m_bar_due[q], "window at 41 with a BlockAckReq due");

    // The peer never got SN 40, and channel access keeps its BlockAckReq
    @(negedge clk);
    ca_bar_clear = 1'b0;
    send_block_ack(q, 40, 64'h3E);
    @(negedge clk);
    ca_valid = 1'b0;
    ca_bar_clear = 1'b1;
    settle();
    plan(q, room, next_sn);
    check(room == 0 && m_bar_due[q], "BlockAckReq still due after a block ack at SN 40");

    // The block ack to the BlockAckReq releases the session
    send_block_ack(q, 46, 64'h0);
    settle();
    plan(q, room, next_sn);
    check(room == 16 && !m_bar_due[q], "session planned again after the BlockAckReq's block ack");
    cfg.long_retry_limit = 8'd4;
  endtask

  // Drive a new record of a plan made before a session write, which the model leaves out
  task automatic drive_stale_new(input int unsigned q, input int unsigned sn);
    mpdu_rec_t r;
    r = '0;
    r.desc_index = desc_of(q, sn);
    r.msdus = 6'd1;
    r.mpdu_len = 14'(100 + sn);
    r.no_expiry = 1'b1;
    drive_begin();
    new_valid = 1'b1;
    new_txq = qof(q);
    new_sn = SN_W'(sn);
    new_air_sn = SN_W'(air_of(q, sn));
    new_rec = r;
    new_station_known = 1'b0;
    new_station = '0;
    new_gen = m_plan_gen[q];
  endtask

  // Drive a planner report of a plan made before a session write
  task automatic drive_stale_agg(input int unsigned q, input tba_event_e kind,
                                 input int unsigned sn, input tx_status_e status,
                                 input logic [SESS_GEN_W-1:0] gen);
    drive_begin();
    agg_valid = 1'b1;
    agg_event = '0;
    agg_event.kind = kind;
    agg_event.txq = qof(q);
    agg_event.ssn = SN_W'(sn);
    agg_event.status = status;
    agg_event.gen = gen;
  endtask

  task automatic test_session_reset_plan();
    int unsigned q;
    int unsigned room;
    int unsigned next_sn;
    cpl_exp_t e;
    $display("test session reset plan: a plan made before the write retires its record");
    q = AC_NUM + 12;
    setup(12, 100, 16);
    plan(q, room, next_sn);
    setup(12, 100, 16);

    // The earlier plan records SN 100 after the write, then fails its fetch and is discarded.
    // The record is completed at once at the retry limit and its reports act on nothing.
    e = '{sn: 100, status: TXS_RETRY_LIMIT, retries: 0, air_sn: 100, known: 0, station: 0,
          epoch: 0, len: 200};
    m_cpl[q].push_back(e);
    m_drop_events++;
    drive_stale_new(q, 100);
    drive_stale_agg(q, TBA_EV_ERROR, 100, TXS_FETCH_ERROR, m_plan_gen[q]);
    drive_stale_agg(q, TBA_EV_UNSENT, 100, TXS_OK, m_plan_gen[q]);
    release_inputs();
    settle();
    plan(q, room, next_sn);
    check(room == 16 && next_sn == 100, "new setup planned from 100");
    for (int k = 0; k < 4; k++) send_new(q, 100 + k, -1);
    for (int k = 0; k < 4; k++) send_agg(q, TBA_EV_SENT, 100 + k, TXS_OK);
    send_block_ack(q, 100, 64'hF);
    settle();
  endtask

  // Write the entry between new records of one plan. SN 700 and 701 are held by the earlier
  // setup, and SN 702 is queued in the cycle of the write, so it issues after it.
  task automatic test_session_reset_record();
    int unsigned q;
    int unsigned room;
    int unsigned next_sn;
    $display("test session reset record: a record queued before the write completes");
    q = AC_NUM + 14;
    setup(14, 700, 16);
    plan(q, room, next_sn);
    send_new(q, 700, -1);
    send_new(q, 701, -1);
    release_inputs();
    repeat (8) tick();

    // Queue SN 702 and write the entry in the same cycle
    send_new(q, 702, -1);
    setup(14, 900, 16, 0, 1'b1);
    new_valid = 1'b0;
    settle();

    // Run the new setup
    plan(q, room, next_sn);
    check(room == 16 && next_sn == 900, "new setup planned from 900");
    for (int k = 0; k < 2; k++) send_new(q, 900 + k, -1);
    for (int k = 0; k < 2; k++) send_agg(q, TBA_EV_SENT, 900 + k, TXS_OK);
    send_block_ack(q, 900, 64'h3);
    settle();
  endtask

  // Report the MPDUs of a plan of the earlier setup only after a plan of the new setup was
  // granted and recorded the same SNs. The reports carry the earlier plan's count, so neither
  // the unsent SN 400 nor the late SN 401 of the new setup is returned or charged.
  task automatic test_session_reset_report();
    int unsigned q;
    int unsigned room;
    int unsigned next_sn;
    logic [SESS_GEN_W-1:0] old_gen;
    $display("test session reset report: reports of an earlier plan after a newer grant");
    q = AC_NUM + 11;
    setup(11, 400, 16);
    plan(q, room, next_sn);
    old_gen = m_plan_gen[q];
    for (int k = 0; k < 4; k++) send_new(q, 400 + k, -1);
    release_inputs();
    settle();

    // Write the entry again at the same SSN and plan the new setup
    setup(11, 400, 16);
    settle();
    plan(q, room, next_sn);
    check(room == 16 && next_sn == 400, "new setup planned from 400");
    check(m_plan_gen[q] != old_gen, "new plan given a new setup count");
    for (int k = 0; k < 4; k++) send_new(q, 400 + k, -1);
    release_inputs();
    settle();

    // Report the earlier plan's MPDUs
    drive_stale_agg(q, TBA_EV_UNSENT, 400, TXS_OK, old_gen);
    drive_stale_agg(q, TBA_EV_LATE, 401, TXS_OK, old_gen);
    release_inputs();
    settle();
    plan(q, room, next_sn);
    check(room == 12 && plan_retries.size() == 0,
          $sformatf("earlier plan's reports returned %0d MPDUs of the new setup, room %0d",
                    plan_retries.size(), room));

    // Run the new setup to its block ack, each MPDU sent once
    for (int k = 0; k < 4; k++) send_agg(q, TBA_EV_SENT, 400 + k, TXS_OK);
    send_block_ack(q, 400, 64'hF);
    settle();
    check(m_ssn[q] == 404, $sformatf("window at %0d after the block ack", m_ssn[q]));
  endtask

  task automatic test_session_reset_expire();
    int unsigned q;
    int unsigned room;
    int unsigned next_sn;
    int unsigned waited;
    int unsigned expiries;
    $display("test session reset expire: a lifetime drop read before the write acts on nothing");
    q = AC_NUM + 13;
    setup(13, 300, 16, 2);
    plan(q, room, next_sn);
    send_new(q, 300, 2);
    release_inputs();

    // Write the entry again in the cycle the sweep offers the expired MPDU
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!(u_dut.life_expire_valid && int'(u_dut.life_expire_session) == q) &&
               waited < 100000);
    check(waited < 100000, "sweep offered the expired MPDU");
    setup(13, 300, 16, 0, 1'b1);

    // Watch the pipeline for the drop of the earlier setup
    expiries = 0;
    for (int k = 0; k < 200; k++) begin
      @(negedge clk);
      if (u_dut.s1_q.valid && (4'(u_dut.s1_q.op) == 4'd9) && int'(u_dut.s1_q.session) == q) begin
        expiries++;
      end
    end
    check(expiries == 0, $sformatf("%0d lifetime drops of the earlier setup issued", expiries));
    settle();
    plan(q, room, next_sn);
    check(room == 16 && next_sn == 300, "new setup planned from 300");
    send_new(q, 300, -1);
    send_agg(q, TBA_EV_SENT, 300, TXS_OK);
    send_block_ack(q, 300, 64'h1);
    settle();
  endtask

  // Wait for a BlockAckReq sent again, and check that it went no earlier than BAR_TIMEOUT after
  // the last MPDU of its session
  task automatic expect_resend(input int unsigned bars, input longint unsigned sent_us,
                               input string what);
    longint unsigned deadline_us;
    release_inputs();
    while (tsf_us < sent_us + cfg.bar_timeout_us - 2) tick();
    check(bar_seen == bars, $sformatf("%s: BlockAckReq sent again inside BAR_TIMEOUT", what));
    deadline_us = sent_us + cfg.bar_timeout_us + 50;
    while (bar_seen == bars && tsf_us < deadline_us) tick();
    check(bar_seen == bars + 1, $sformatf(
          "%s: no BlockAckReq within 50 us after BAR_TIMEOUT", what));
    check(m_bar.size() == 0, $sformatf("%s: %0d BlockAckReqs still expected", what, m_bar.size()));
  endtask

  task automatic test_ack_in_bar_wait();
    int unsigned q;
    int unsigned room;
    int unsigned next_sn;
    int unsigned bars;
    int unsigned limit;
    longint unsigned sent_us;
    $display("test ack in bar wait: an ACK of a session MPDU leaves an unanswered BlockAckReq due");
    q = AC_NUM + 7;
    limit = cfg.long_retry_limit;
    cfg.long_retry_limit = 8'd8;
    setup(7, 200, 8);
    plan(q, room, next_sn);
    send_new(q, 200, -1);
    send_agg(q, TBA_EV_SENT, 200, TXS_OK);
    bars = bar_seen;
    send_timeout(q);
    settle();
    wait_bars();
    check(bar_seen == bars + 1, "BlockAckReq after the lost ACK");

    // Leave the BlockAckReq unanswered
    cfg.bar_timeout_us = 16'd30;
    send_timeout(q);
    settle();

    // Send the MPDU again and take its ACK inside the wait
    plan(q, room, next_sn);
    check(plan_retries.size() == 1 && plan_retries[0] == 200, "MPDU 200 planned inside the wait");
    send_agg(q, TBA_EV_SENT, 200, TXS_OK);
    sent_us = tsf_us;
    send_bitmap(q, 200, 64'h1, TXS_OK);
    settle();
    check(m_ssn[q] == 201 && m_bar_due[q] && m_bar_lost[q],
          "window at 201 with the BlockAckReq still due");
    expect_resend(bars + 1, sent_us, "ACK inside the wait");

    // Answer the BlockAckReq
    cfg.bar_timeout_us = 16'd0;
    send_block_ack(q, 201, 64'h0);
    settle();
    check(!m_bar_due[q], "BlockAckReq answered");
    cfg.long_retry_limit = 8'(limit);
  endtask

  // A non-HT session at long limit 1: the first MPDU is dropped at its lost ACK, and the ACK of
  // the next one leaves the BlockAckReq that moves the peer past the gap
  task automatic test_ack_in_bar_wait_non_ht();
    int unsigned q;
    int unsigned room;
    int unsigned next_sn;
    int unsigned bars;
    int unsigned limit;
    longint unsigned sent_us;
    $display("test ack in bar wait non-HT: the peer learns of a drop after the next MPDU's ACK");
    q = AC_NUM + 9;
    limit = cfg.long_retry_limit;
    cfg.long_retry_limit = 8'd1;
    setup(9, 100, 8);
    plan(q, room, next_sn);
    send_new(q, 100, -1);
    send_agg(q, TBA_EV_SENT, 100, TXS_OK);
    bars = bar_seen;
    send_timeout(q);
    settle();
    wait_bars();
    check(m_ssn[q] == 101 && bar_seen == bars + 1, "MPDU 100 dropped, BlockAckReq at 101");

    // Leave the BlockAckReq unanswered
    cfg.bar_timeout_us = 16'd30;
    send_timeout(q);
    settle();

    // Send the next MPDU and take its ACK inside the wait
    plan(q, room, next_sn);
    check(room != 0 && next_sn == 101, "MPDU 101 planned inside the wait");
    send_new(q, 101, -1);
    send_agg(q, TBA_EV_SENT, 101, TXS_OK);
    sent_us = tsf_us;
    send_bitmap(q, 101, 64'h1, TXS_OK);
    settle();
    check(m_ssn[q] == 102 && m_bar_due[q], "window at 102 with the BlockAckReq still due");
    expect_resend(bars + 1, sent_us, "non-HT ACK inside the wait");

    // Answer the BlockAckReq
    cfg.bar_timeout_us = 16'd0;
    send_block_ack(q, 102, 64'h0);
    settle();
    check(!m_bar_due[q], "BlockAckReq answered");
    cfg.long_retry_limit = 8'(limit);
  endtask

  // Two block acks of a data PPDU, back to back, with an SSN behind the window start: the first
  // keeps the unanswered BlockAckReq, and the second must see it kept
  task automatic test_bar_wait_back_to_back();
    int unsigned q;
    int unsigned room;
    int unsigned next_sn;
    int unsigned bars;
    int unsigned limit;
    longint unsigned sent_us;
    $display("test bar wait back to back: a kept BlockAckReq wait reaches the next event");
    q = AC_NUM + 11;
    limit = cfg.long_retry_limit;
    cfg.long_retry_limit = 8'd8;
    setup(11, 40, 16);
    plan(q, room, next_sn);
    send_new(q, 40, -1);
    send_agg(q, TBA_EV_SENT, 40, TXS_OK);
    bars = bar_seen;
    send_timeout(q);
    settle();
    wait_bars();
    check(bar_seen == bars + 1, "BlockAckReq after the lost block ack");

    // Leave the BlockAckReq unanswered
    cfg.bar_timeout_us = 16'd30;
    send_timeout(q);
    settle();

    // The peer still stands at 38 and answers a data PPDU twice in a row
    plan(q, room, next_sn);
    send_agg(q, TBA_EV_SENT, 40, TXS_OK);
    sent_us = tsf_us;
    drive_begin();
    ca_bar_clear = 1'b0;
    send_block_ack(q, 38, 64'h0);
    send_block_ack(q, 38, 64'h0);
    @(negedge clk);
    ca_valid = 1'b0;
    ca_bar_clear = 1'b1;
    settle();
    check(m_bar_wait[q] && m_bar_lost[q], "BlockAckReq still waiting");
    plan(q, room, next_sn);
    check(room == 15 && plan_retries.size() == 1, $sformatf(
          "room %0d and %0d retries inside the wait", room, plan_retries.size()));
    expect_resend(bars + 1, sent_us, "block acks behind the window start");

    // Answer the BlockAckReq and acknowledge the MPDU
    cfg.bar_timeout_us = 16'd0;
    send_block_ack(q, 40, 64'h0);
    settle();
    plan(q, room, next_sn);
    send_agg(q, TBA_EV_SENT, 40, TXS_OK);
    send_block_ack(q, 40, 64'h1);
    settle();
    check(m_ssn[q] == 41 && !m_bar_due[q], "window at 41 with no BlockAckReq due");
    cfg.long_retry_limit = 8'(limit);
  endtask

  initial begin
    rd_valid = 1'b0;
    rd_index = '0;
    cfg = '0;
    cfg.short_retry_limit = 8'd4;
    cfg.long_retry_limit = 8'd2;
    reset_all();
    tick();
    test_wrap();
    test_lost_ba();
    cfg.long_retry_limit = 8'd4;
    test_back_to_back();
    test_rings();
    test_ring_burst();
    test_ring_restart();
    test_lifetime();
    test_bar_timeout();
    test_rts_fail();
    test_bar_hold();
    test_read();
    test_block_ack_flag();
    test_plan_overlap();
    test_unsent();
    test_merge_failed();
    test_group_ecc();
    test_group_void();
    test_forward_move();
    test_bar_full();
    test_life_replace();
    test_silent_peer();
    test_retry_bit();
    test_late_answer();
    test_late_sweep();
    test_bar_wait_plan();
    test_queued_expire();
    test_bar_stale();
    test_pn_reuse();
    test_life_on_air();
    test_sent_length();
    test_event_ready();
    test_ring_drop_held();
    test_reset_read();
    test_session_end();
    test_session_reset_bar();
    test_session_reset_timeout();
    test_bar_after_drop();
    test_session_reset_plan();
    test_session_reset_expire();
    test_session_reset_record();
    test_session_reset_report();
    test_ack_in_bar_wait();
    test_ack_in_bar_wait_non_ht();
    test_bar_wait_back_to_back();
    // Call the random test from one place, because each call site gets its own
    // inlined copy of the task, and three copies made a fifth of the C++
    for (int k = 0; k < RANDOM_RUNS; k++) test_random(k + 1, 1000, RANDOM_RESET_AT[k]);
    if (errors != 0) begin
      $display("FAIL tb_clm_tx_ba: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS tb_clm_tx_ba: %0d completions, %0d BlockAckReqs, %0d session reads", cpl_seen,
             bar_seen, reads_seen);
    $finish;
  end

endmodule
