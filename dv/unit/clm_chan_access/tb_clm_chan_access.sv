// Channel access unit test

module tb_clm_chan_access;
  import clm_pkg::*;

  localparam int unsigned SESSIONS = 16;
  localparam int unsigned QUEUES = AC_NUM + SESSIONS;
  localparam longint unsigned WATCHDOG = 200_000_000;
  localparam int unsigned PLAN_DELAY = 40;
  localparam int unsigned AT_DELAY = 12;
  localparam int unsigned QUIET_CYC = 10 * CYC_PER_US;
  localparam int unsigned CTS_US = 44;
  localparam int unsigned ACK_US = 44;
  localparam int unsigned BA_US = 68;
  localparam int unsigned RTS_US = 52;
  localparam int unsigned BAR_US = 56;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL tb_clm_chan_access: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // Stop at the first error when run as a mutant check
  bit stop_on_error = $test$plusargs("stop_on_error");
  always @(posedge clk) begin
    if (stop_on_error && errors != 0) $fatal(1, "stopped at the first error");
  end

  // Device ports
  cfg_t                       cfg;
  logic                       tsf_wr_valid;
  logic          [      63:0] tsf_wr;
  logic          [      63:0] tsf;
  logic                       cca_busy;
  logic                       phy_txstart_valid;
  logic                       phy_txstart_ready;
  logic                       phy_txend;
  logic                       phy_rxend;
  logic                       sifs_late;
  logic                       slot_late;
  logic                       nav_busy;
  logic                       resp_busy;
  logic                       rx_busy;
  logic                       rxend_valid;
  logic                       rxend_error;
  logic                       ctrl_valid;
  rx_ctrl_t                   ctrl;
  logic                       dma_qevent_valid;
  queue_event_t               dma_qevent;
  logic                       tba_qevent_valid;
  queue_event_t               tba_qevent;
  logic                       bar_valid;
  bar_req_t                   bar;
  logic                       bar_ready;
  logic                       plan_req_valid;
  plan_req_t                  plan_req;
  logic                       plan_req_ready;
  logic          [AC_NUM-1:0] plan_valid;
  plan_info_t    [AC_NUM-1:0] plan_info;
  logic                       plan_empty_valid;
  ac_e                        plan_empty;
  logic          [AC_NUM-1:0] plan_hold;
  logic                       start_valid;
  plan_start_t                start;
  logic                       ca_ctrl_valid;
  ctrl_frame_t                ca_ctrl;
  logic                       ca_ctrl_ready;
  logic                       txend_valid;
  tx_end_t                    txend;
  logic                       sent_valid;
  tba_event_t                 sent;
  logic                       at_req_valid;
  at_req_t                    at_req;
  logic                       at_req_ready;
  logic                       at_rsp_valid;
  at_rsp_t                    at_rsp;
  logic                       event_valid;
  tba_event_t                 tba_event;
  logic                       event_stale;
  logic                       event_bar_clear;
  logic                       stale_valid;
  queue_t                     stale_txq;
  logic                       fence_valid = 1'b0;
  queue_t                     fence = '0;
  sess_hold_t                 sess_hold = '0;
  cnt_ac_event_t              cnt_ac;

  clm_chan_access #(
      .SMALL_BUILD(1'b1)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .reg_all_cfg            (cfg),
      .reg_ca_tsf_wr_valid    (tsf_wr_valid),
      .reg_ca_tsf_wr          (tsf_wr),
      .ca_all_tsf             (tsf),
      .phy_mac_cca_busy       (cca_busy),
      .mac_phy_txstart_valid  (phy_txstart_valid),
      .phy_mac_txstart_ready  (phy_txstart_ready),
      .phy_mac_txend          (phy_txend),
      .phy_mac_rxend          (phy_rxend),
      .rsp_ca_nav_busy        (nav_busy),
      .rsp_ca_resp_busy       (resp_busy),
      .dag_ca_rx_busy         (rx_busy),
      .dag_ca_rxend_valid     (rxend_valid),
      .dag_ca_rxend_error     (rxend_error),
      .dag_ca_ctrl_valid      (ctrl_valid),
      .dag_ca_ctrl            (ctrl),
      .dma_ca_qevent_valid    (dma_qevent_valid),
      .dma_ca_qevent          (dma_qevent),
      .tba_ca_qevent_valid    (tba_qevent_valid),
      .tba_ca_qevent          (tba_qevent),
      .tba_ca_bar_valid       (bar_valid),
      .tba_ca_bar             (bar),
      .ca_tba_bar_ready       (bar_ready),
      .tba_ca_fence_valid     (fence_valid),
      .tba_ca_fence           (fence),
      .reg_ca_sess_hold       (sess_hold),
      .ca_agg_plan_req_valid  (plan_req_valid),
      .ca_agg_plan_req        (plan_req),
      .agg_ca_plan_req_ready  (plan_req_ready),
      .agg_ca_plan_valid      (plan_valid),
      .agg_ca_plan_info       (plan_info),
      .agg_ca_plan_empty_valid(plan_empty_valid),
      .agg_ca_plan_empty      (plan_empty),
      .agg_ca_plan_hold       (plan_hold),
      .ca_agg_start_valid     (start_valid),
      .ca_agg_start           (start),
      .ca_agg_ctrl_valid      (ca_ctrl_valid),
      .ca_agg_ctrl            (ca_ctrl),
      .agg_ca_ctrl_ready      (ca_ctrl_ready),
      .ca_agg_sifs_late       (sifs_late),
      .ca_agg_slot_late       (slot_late),
      .agg_ca_txend_valid     (txend_valid),
      .agg_ca_txend           (txend),
      .agg_tba_event_valid    (sent_valid),
      .agg_tba_event          (sent),
      .ca_at_req_valid        (at_req_valid),
      .ca_at_req              (at_req),
      .at_ca_req_ready        (at_req_ready),
      .at_ca_rsp_valid        (at_rsp_valid),
      .at_ca_rsp              (at_rsp),
      .ca_tba_event_valid     (event_valid),
      .ca_tba_event           (tba_event),
      .ca_tba_event_stale     (event_stale),
      .ca_tba_event_bar_clear (event_bar_clear),
      .ca_tba_stale_valid     (stale_valid),
      .ca_tba_stale_txq       (stale_txq),
      .ca_reg_cnt_ac          (cnt_ac)
  );

  // ------------------------------------------------------------------
  // Reference rules
  // ------------------------------------------------------------------

  // Air time of a PSDU in the testbench's own PHY
  int unsigned preamble_cyc = 20 * CYC_PER_US;

  function automatic int unsigned ppdu_of(input int unsigned length);
    return preamble_cyc + 4 * length;
  endfunction

  function automatic int unsigned aifs_of(input int unsigned aifsn);
    return SIFS_CYC + aifsn * SLOT_CYC;
  endfunction

  function automatic int unsigned ceil_us(input longint unsigned cycles);
    return int'((cycles + CYC_PER_US - 1) / CYC_PER_US);
  endfunction

  // Queue numbering
  function automatic int unsigned qindex(input queue_t txq);
    return txq.is_session ? AC_NUM + int'(txq.session) : int'(txq.session[1:0]);
  endfunction

  function automatic queue_t qof(input int unsigned index);
    queue_t txq;
    txq.is_session = (index >= AC_NUM);
    txq.session = txq.is_session ? SESS_W'(index - AC_NUM) : SESS_W'(index);
    return txq;
  endfunction

  // ------------------------------------------------------------------
  // Planner model
  // ------------------------------------------------------------------

  int unsigned plans_left    [QUEUES];
  int unsigned plan_length   [QUEUES];
  bit          plan_ba       [QUEUES];
  bit          plan_ack      [QUEUES];
  bit          plan_single   [QUEUES];
  bit          plan_nonht    [QUEUES];
  int unsigned plan_station  [QUEUES];
  int unsigned plan_tid      [QUEUES];
  bit          plan_late     [QUEUES];
  int unsigned plan_countdown[AC_NUM];
  int unsigned plan_queue    [AC_NUM];
  bit          plan_busy     [AC_NUM];
  plan_req_t   last_req      [AC_NUM];
  int unsigned sn_next = 100;
  bit          rebuild_valid = 1'b0;
  bit          requeue_valid = 1'b0;
  ac_e         requeue_ac;
  ac_e         rebuild_ac;
  int unsigned rebuild_length;

  function automatic int unsigned duration_of(input int unsigned q);
    return plan_ba[q] ? 16 + BA_US : plan_ack[q] ? 16 + ACK_US : 0;
  endfunction

  always @(posedge clk) begin
    plan_empty_valid <= 1'b0;
    if (!rst_n) begin
      plan_valid <= '0;
      plan_busy = '{default: 0};
    end else begin
      // Rebuild a ready plan in place with a new length
      if (rebuild_valid) begin
        rebuild_valid = 1'b0;
        plan_length[qindex(plan_info[rebuild_ac].txq)] = rebuild_length;
        plan_info[rebuild_ac].txvector.psdu_length <= PSDU_LEN_W'(rebuild_length);
        plan_info[rebuild_ac].ppdu_cycles <= CYC_W'(ppdu_of(rebuild_length));
      end
      // Offer again a plan whose start the framer gave back
      if (requeue_valid) begin
        requeue_valid = 1'b0;
        plan_valid[requeue_ac] <= 1'b1;
      end
      if (plan_req_valid && plan_req_ready) begin
        reqs.push_back(plan_req);
        req_cycles.push_back(cycle);
        plan_busy[plan_req.ac] = 1'b1;
        plan_countdown[plan_req.ac] = PLAN_DELAY;
        plan_queue[plan_req.ac] = qindex(plan_req.txq);
        last_req[plan_req.ac] = plan_req;
      end
      for (int c = 0; c < AC_NUM; c++) begin
        if (start_valid && start.ac == ac_e'(c)) begin
          plan_valid[c] <= 1'b0;
        end
        if (plan_busy[c]) begin
          if (plan_countdown[c] != 0) begin
            plan_countdown[c]--;
          end else begin
            int unsigned q;
            q = plan_queue[c];
            plan_busy[c] = 1'b0;
            if (plans_left[q] == 0) begin
              plan_empty_valid <= 1'b1;
              plan_empty <= ac_e'(c);
            end else begin
              plan_info_t info;
              info = '0;
              info.txq = qof(q);
              info.txvector.rate.format = plan_nonht[q] ? FMT_NON_HT : FMT_VHT;
              info.txvector.psdu_length = PSDU_LEN_W'(plan_length[q]);
              info.duration_us = 16'(duration_of(q));
              info.ppdu_cycles = CYC_W'(ppdu_of(plan_length[q]));
              info.needs_ba = plan_ba[q];
              info.needs_ack = plan_ack[q];
              info.mpdus = (plan_ba[q] && !plan_single[q]) ? 7'd8 : 7'd1;
              info.station = STA_W'(plan_station[q]);
              info.tid = TID_W'(plan_tid[q]);
              plan_info[c]  <= info;
              plan_valid[c] <= 1'b1;
            end
          end
        end
      end
    end
  end

  assign plan_req_ready = 1'b1;

  // ------------------------------------------------------------------
  // Air-time model
  // ------------------------------------------------------------------

  at_req_t         at_queue[$];
  longint unsigned at_due  [$];

  always @(posedge clk) begin
    at_rsp_valid <= 1'b0;
    if (!rst_n) begin
      at_queue.delete();
      at_due.delete();
    end else begin
      if (at_req_valid && at_req_ready) begin
        charges += int'(at_req.op == AT_OP_TIME);
        at_queue.push_back(at_req);
        at_due.push_back(cycle + AT_DELAY);
      end
      if (at_due.size() != 0 && at_due[0] <= cycle) begin
        at_req_t r;
        at_rsp_t rsp;
        r = at_queue.pop_front();
        void'(at_due.pop_front());
        rsp = '0;
        rsp.tag = r.tag;
        rsp.ppdu_cycles = CYC_W'(ppdu_of(int'(r.length)));
        if (r.op == AT_OP_DUR_ADD) begin
          rsp.duration_us = 16'(ceil_us(longint'(r.cycles) + CTS_US * CYC_PER_US));
        end
        at_rsp <= rsp;
        at_rsp_valid <= 1'b1;
      end
    end
  end

  assign at_req_ready = 1'b1;

  // ------------------------------------------------------------------
  // Medium, PHY and peer model
  // ------------------------------------------------------------------

  typedef struct {
    longint unsigned cycle;
    int unsigned     ac;
    int unsigned     queue;
    bit              sifs;
    bit              rts;
    int unsigned     length;
    longint unsigned done;
    bit              unstarted;
    bit              requeued;
  } start_rec_t;

  start_rec_t      starts             [     $];
  longint unsigned idle_since;
  bit              respond = 1'b1;
  int unsigned     respond_period = 0;
  bit              phy_busy = 1'b0;
  longint unsigned last_reply = 0;
  longint unsigned txop_start = 0;
  plan_req_t       reqs               [     $];
  longint unsigned req_cycles         [     $];
  bit              cts_respond = 1'b1;
  bit              withdraw_next_ctrl = 1'b0;
  bit              hold_next_ctrl = 1'b0;
  int unsigned     ctrl_handovers = 0;
  bit              fence_next_ctrl = 1'b0;
  int unsigned     fence_ctrl_queue = 0;
  int unsigned     unstart_ppdus = 0;
  int unsigned     requeue_ppdus = 0;
  int unsigned     requeue_busy_cyc = 50 * CYC_PER_US;
  int unsigned     charges = 0;
  int unsigned     ctrl_withdrawn = 0;
  int unsigned     ctrl_sent = 0;
  ctrl_frame_t     last_ctrl;
  longint unsigned last_ctrl_cycle = 0;
  tba_event_t      events             [     $];
  bit              event_stales       [     $];
  bit              event_bar_clears   [     $];
  bit              quiet_after = 1'b1;
  int unsigned     follow_cycles = 3;
  int unsigned     miss_quiet_cyc = 150 * CYC_PER_US;
  longint unsigned airtime            [QUEUES];

  task automatic tick();
    @(posedge clk);
  endtask

  // Sleep through a long wait in one step, because waking every cycle costs run time. Only a
  // caller just after a rising edge sleeps, so that the wait still ends n edges later.
  task automatic wait_cycles(input longint unsigned n);
    if (n > 2 && clk === 1'b1) begin
      #(2 * n - 1);
      @(posedge clk);
    end else begin
      repeat (n) @(posedge clk);
    end
  endtask

  // Receive a control response from the peer after SIFS
  task automatic peer_reply(input rx_frame_e frame, input int unsigned us,
                            input logic [SN_W-1:0] ssn, input logic [63:0] bitmap,
                            input int unsigned station = 0, input int unsigned tid = 0,
                            input bit known = 1'b1);
    wait_cycles(SIFS_CYC);
    rx_busy <= 1'b1;
    wait_cycles(us * CYC_PER_US);
    rx_busy <= 1'b0;
    ctrl_valid <= 1'b1;
    ctrl.frame <= frame;
    ctrl.ssn <= ssn;
    ctrl.bitmap <= bitmap;
    ctrl.sta_hit <= known;
    ctrl.station <= STA_W'(station);
    ctrl.tid <= TID_W'(tid);
    rxend_valid <= 1'b1;
    rxend_error <= 1'b0;
    phy_rxend <= 1'b1;
    last_reply = cycle + 1;
    tick();
    ctrl_valid  <= 1'b0;
    rxend_valid <= 1'b0;
    phy_rxend <= 1'b0;
  endtask

  // Hold CCA busy, then release it and note when the medium went idle
  task automatic medium_quiet(input longint unsigned n);
    cca_busy <= 1'b1;
    wait_cycles(n);
    cca_busy <= 1'b0;
    idle_since = cycle + 1;
    tick();
  endtask

  // Foreign block acks: none, one before the peer's own, or one in its place
  typedef enum int {
    FOREIGN_NONE,
    FOREIGN_FIRST,
    FOREIGN_ONLY
  } foreign_mode_e;

  typedef enum int {
    OTHER_STATION,
    OTHER_TID,
    UNKNOWN_TA
  } foreign_kind_e;

  foreign_mode_e foreign_mode = FOREIGN_NONE;
  foreign_kind_e foreign_kind = OTHER_STATION;

  // Answer with a block ack that another station, or another TID, sent
  task automatic play_foreign(input int unsigned station, input int unsigned tid);
    if (foreign_mode == FOREIGN_NONE) return;
    case (foreign_kind)
      OTHER_STATION: peer_reply(RXF_BA, BA_US, SN_W'(sn_next), '1, station + 1, tid);
      OTHER_TID: peer_reply(RXF_BA, BA_US, SN_W'(sn_next), '1, station, (tid + 1) % 8);
      default: peer_reply(RXF_BA, BA_US, SN_W'(sn_next), '1, station, tid, 1'b0);
    endcase
  endtask

  // Send one PPDU of a plan and play the peer's answer
  task automatic play_ppdu(output bit answered);
    int unsigned q;
    int unsigned len;
    start_rec_t  rec;
    ac_e         ac;
    ac = start.ac;
    q = qindex(plan_info[ac].txq);
    len = int'(plan_info[ac].txvector.psdu_length);
    rec.cycle = cycle;
    rec.ac = ac;
    rec.queue = q;
    rec.sifs = start.sifs_start;
    rec.rts = start.with_rts;
    rec.length = len;
    rec.done = 0;
    rec.unstarted = (unstart_ppdus != 0);
    rec.requeued = !rec.unstarted && (requeue_ppdus != 0);
    if (!rec.sifs) begin
      txop_start = rec.cycle;
    end
    starts.push_back(rec);

    // End a non-HT PPDU at once, as the framer does when its MPDU fails the checks. Nothing goes
    // on air and the plan stays for a retry.
    if (rec.unstarted) begin
      unstart_ppdus--;
      wait_cycles(4);
      txend_valid <= 1'b1;
      txend.ac <= ac;
      txend.ctrl <= 1'b0;
      txend.aborted <= 1'b0;
      txend.withdrawn <= 1'b1;
      starts[starts.size()-1].done = cycle + 1;
      tick();
      txend_valid <= 1'b0;
      answered = 1'b0;
      return;
    end
    // Turn the medium busy before the framer's MPDU check ends, as another station starting in
    // the slot would. The framer gives the start back and the plan buffers offer the plan again.
    if (rec.requeued) begin
      requeue_ppdus--;
      tick();
      cca_busy <= 1'b1;
      wait_cycles(3);
      txend_valid <= 1'b1;
      txend.ac <= ac;
      txend.ctrl <= 1'b0;
      txend.aborted <= 1'b0;
      txend.withdrawn <= 1'b1;
      tick();
      txend_valid <= 1'b0;
      requeue_valid = 1'b1;
      requeue_ac = ac;
      wait_cycles(requeue_busy_cyc);
      cca_busy <= 1'b0;
      idle_since = cycle + 1;
      starts[starts.size()-1].done = idle_since;
      tick();
      answered = 1'b0;
      return;
    end
    airtime[q] += ppdu_of(len);
    if (plans_left[q] != 0) begin
      plans_left[q]--;
    end
    // Hand the start to the PHY, which takes it at once, as the framer does. A non-HT start
    // follows the framer's MPDU check.
    if (plan_nonht[q]) begin
      wait_cycles(3);
    end
    phy_txstart_valid <= 1'b1;
    tick();
    phy_txstart_valid <= 1'b0;
    if (plan_late[q]) begin
      plan_late[q] = 1'b0;
      sent_valid <= 1'b1;
      sent.kind  <= TBA_EV_LATE;
      sent.txq   <= qof(q);
      sent.ssn   <= SN_W'(sn_next);
    end else if (plan_ack[q] || plan_single[q]) begin
      sent_valid <= 1'b1;
      sent.kind  <= TBA_EV_SENT;
      sent.txq   <= qof(q);
      sent.ssn   <= SN_W'(sn_next);
    end
    tick();
    sent_valid <= 1'b0;
    wait_cycles(ppdu_of(len) - 2);
    phy_txend <= 1'b1;
    txend_valid <= 1'b1;
    txend.ac <= ac;
    txend.ctrl <= 1'b0;
    txend.aborted <= 1'b0;
    txend.withdrawn <= 1'b0;
    starts[starts.size()-1].done = cycle + 1;
    tick();
    phy_txend <= 1'b0;
    txend_valid <= 1'b0;
    if (plans_left[q] == 0) begin
      dma_qevent_valid <= 1'b1;
      dma_qevent.txq <= qof(q);
      dma_qevent.ac <= ac;
      dma_qevent.has_work <= 1'b0;
      tick();
      dma_qevent_valid <= 1'b0;
    end
    answered = 1'b0;
    if (respond && (plan_ba[q] || plan_ack[q]) && ((respond_period == 0) ||
        ((starts.size() - 1) % respond_period == respond_period - 1))) begin
      if (plan_single[q]) begin
        peer_reply(RXF_ACK, ACK_US, '0, '0);
      end else if (plan_ba[q]) begin
        play_foreign(plan_station[q], plan_tid[q]);
        if (foreign_mode != FOREIGN_ONLY) begin
          peer_reply(RXF_BA, BA_US, SN_W'(sn_next), 64'hFF, plan_station[q], plan_tid[q]);
        end
      end else begin
        peer_reply(RXF_ACK, ACK_US, '0, '0);
      end
      answered = 1'b1;
      starts[starts.size()-1].done = last_reply;
    end
    sn_next++;
  endtask

  // Send an RTS or BlockAckReq and play the answer
  task automatic play_ctrl(output bit answered);
    ctrl_frame_t frame;
    frame = ca_ctrl;
    last_ctrl = frame;
    last_ctrl_cycle = cycle;
    answered = 1'b0;

    // Write the session entry in the first cycle the framer holds the frame
    if (fence_next_ctrl) begin
      fence_next_ctrl = 1'b0;
      fence_valid <= 1'b1;
      fence <= qof(fence_ctrl_queue);
      tick();
      fence_valid <= 1'b0;
    end

    // Give the frame back before its request rises, as the framer does under a session write
    if (hold_next_ctrl) begin
      hold_next_ctrl = 1'b0;
      ctrl_withdrawn++;
      wait_cycles(2);
      txend_valid <= 1'b1;
      txend.ctrl <= 1'b1;
      txend.ctrl_kind <= frame.kind;
      txend.aborted <= 1'b0;
      txend.withdrawn <= 1'b1;
      tick();
      txend_valid <= 1'b0;
      tick();
      return;
    end

    // Withdraw the frame as the framer does when the medium turns busy before the PHY takes its
    // request
    if (withdraw_next_ctrl) begin
      withdraw_next_ctrl = 1'b0;
      ctrl_withdrawn++;
      phy_txstart_ready <= 1'b0;
      phy_txstart_valid <= 1'b1;
      tick();
      cca_busy <= 1'b1;
      tick();
      phy_txstart_valid <= 1'b0;
      phy_txstart_ready <= 1'b1;
      tick();
      txend_valid <= 1'b1;
      txend.ctrl <= 1'b1;
      txend.ctrl_kind <= frame.kind;
      txend.aborted <= 1'b0;
      txend.withdrawn <= 1'b1;
      tick();
      txend_valid <= 1'b0;
      wait_cycles(100 * CYC_PER_US);
      cca_busy <= 1'b0;
      idle_since = cycle + 1;
      tick();
      return;
    end

    // Raise the request in the cycle after the hand-over, and the PHY takes it at once
    ctrl_sent++;
    phy_txstart_valid <= 1'b1;
    tick();
    phy_txstart_valid <= 1'b0;
    wait_cycles(((frame.kind == CTRL_RTS) ? RTS_US : BAR_US) * CYC_PER_US - 1);
    phy_txend <= 1'b1;
    txend_valid <= 1'b1;
    txend.ctrl <= 1'b1;
    txend.ctrl_kind <= frame.kind;
    txend.aborted <= 1'b0;
    txend.withdrawn <= 1'b0;
    tick();
    phy_txend <= 1'b0;
    txend_valid <= 1'b0;
    if (frame.kind == CTRL_RTS && cts_respond) begin
      peer_reply(RXF_CTS, CTS_US, '0, '0);
      answered = 1'b1;
    end else if (frame.kind == CTRL_BAR && respond) begin
      play_foreign(int'(frame.station), int'(frame.tid));
      if (foreign_mode != FOREIGN_ONLY) begin
        peer_reply(RXF_BA, BA_US, frame.ssn, 64'h1, int'(frame.station), int'(frame.tid));
      end
      answered = 1'b1;
    end
  endtask

  // Serve every frame the device starts
  task automatic phy_loop();
    forever begin
      bit answered;
      bit follow;
      @(posedge clk iff (start_valid || (ca_ctrl_valid && ca_ctrl_ready)));
      if (start_valid || (ca_ctrl_valid && ca_ctrl_ready)) begin
        phy_busy = 1'b1;
        follow   = 1'b1;
        while (follow) begin
          if (start_valid) begin
            play_ppdu(answered);
          end else begin
            play_ctrl(answered);
          end
          // A SIFS continuation or the plan after a CTS starts at once
          follow = 1'b0;
          for (int i = 0; i < follow_cycles && !follow; i++) begin
            if (start_valid || (ca_ctrl_valid && ca_ctrl_ready)) begin
              follow = 1'b1;
            end else begin
              tick();
            end
          end
          if (!follow && !answered) begin
            wait_cycles(2 * CYC_PER_US);
          end
        end
        if (quiet_after) begin
          medium_quiet(answered ? QUIET_CYC : QUIET_CYC + miss_quiet_cyc);
        end
        phy_busy = 1'b0;
      end
    end
  endtask

  // Count the control frames the framer takes
  always @(posedge clk) begin
    if (rst_n && ca_ctrl_valid && ca_ctrl_ready) begin
      ctrl_handovers++;
    end
  end

  // Collect scoreboard events
  always @(posedge clk) begin
    if (rst_n && event_valid) begin
      events.push_back(tba_event);
      event_stales.push_back(event_stale === 1'b1);
      event_bar_clears.push_back(event_bar_clear === 1'b1);
    end
  end

  // Count the per-category counter pulses
  int unsigned count_txop        [AC_NUM];
  int unsigned count_collide     [AC_NUM];
  int unsigned count_rts         [AC_NUM];
  int unsigned count_timeout     [AC_NUM];
  int unsigned count_foreign     [AC_NUM];
  int unsigned count_session = 0;
  int unsigned count_late = 0;

  function automatic void counts_clear();
    count_txop = '{default: 0};
    count_collide = '{default: 0};
    count_rts = '{default: 0};
    count_timeout = '{default: 0};
    count_foreign = '{default: 0};
    count_session = 0;
    count_late = 0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < AC_NUM; c++) begin
        count_txop[c] += int'(cnt_ac.txop_won[c]);
        count_collide[c] += int'(cnt_ac.internal_collision[c]);
        count_rts[c] += int'(cnt_ac.rts_fail[c]);
        count_timeout[c] += int'(cnt_ac.response_timeout[c]);
        count_foreign[c] += int'(cnt_ac.foreign_ignored[c]);
      end
      count_session += int'(cnt_ac.session_timeout);
      count_late += int'(cnt_ac.late_start);
    end
  end

  // Count the exchanges that begin a TXOP: contention starts and RTS or BlockAckReq frames
  function automatic int unsigned txop_starts(input ac_e ac);
    int unsigned n;
    n = 0;
    foreach (starts[i]) if (starts[i].ac == ac && !starts[i].sifs) n++;
    return n;
  endfunction

  // ------------------------------------------------------------------
  // Stimulus helpers
  // ------------------------------------------------------------------

  function automatic cfg_t base_cfg();
    cfg_t c;
    c = '0;
    c.own_addr = 48'h02_00_00_00_00_01;
    c.basic_rates = 8'b0001_0101;
    c.tx_enable = 1'b1;
    c.rts_threshold = 16'hFFFF;
    c.short_retry_limit = 8'd7;
    c.long_retry_limit = 8'd4;
    c.ack_timeout_us = 16'd50;
    c.ba_timeout_us = 16'd100;
    c.eifs_us = 16'd100;
    c.drr_quantum_us = 16'd300;
    for (int a = 0; a < AC_NUM; a++) begin
      c.edca[a].aifsn = 4'd2;
      c.edca[a].cwmin_exp = 4'd0;
      c.edca[a].cwmax_exp = 4'd0;
      c.edca[a].txop_limit_us = 16'd0;
    end
    return c;
  endfunction

  task automatic reset_all();
    rst_n <= 1'b0;
    tsf_wr_valid <= 1'b0;
    tsf_wr <= '0;
    cca_busy <= 1'b1;
    phy_txstart_valid <= 1'b0;
    phy_txstart_ready <= 1'b1;
    phy_txend <= 1'b0;
    phy_rxend <= 1'b0;
    nav_busy <= 1'b0;
    resp_busy <= 1'b0;
    rx_busy <= 1'b0;
    rxend_valid <= 1'b0;
    rxend_error <= 1'b0;
    ctrl_valid <= 1'b0;
    ctrl <= '0;
    dma_qevent_valid <= 1'b0;
    dma_qevent <= '0;
    tba_qevent_valid <= 1'b0;
    tba_qevent <= '0;
    bar_valid <= 1'b0;
    bar <= '0;
    ca_ctrl_ready <= 1'b1;
    plan_hold <= '0;
    txend_valid <= 1'b0;
    txend <= '0;
    sent_valid <= 1'b0;
    sent <= '0;
    for (int q = 0; q < QUEUES; q++) begin
      plans_left[q] = 0;
      plan_length[q] = 1000;
      plan_ba[q] = 1'b1;
      plan_ack[q] = 1'b0;
      plan_single[q] = 1'b0;
      plan_nonht[q] = 1'b0;
      plan_station[q] = q + 8;
      plan_tid[q] = q % 8;
      plan_late[q] = 1'b0;
      airtime[q] = 0;
    end
    starts.delete();
    events.delete();
    event_stales.delete();
    event_bar_clears.delete();
    fence_valid <= 1'b0;
    fence <= '0;
    unstart_ppdus = 0;
    requeue_ppdus = 0;
    requeue_valid = 1'b0;
    charges = 0;
    reqs.delete();
    req_cycles.delete();
    respond_period = 0;
    ctrl_sent = 0;
    ctrl_withdrawn = 0;
    withdraw_next_ctrl = 1'b0;
    hold_next_ctrl = 1'b0;
    ctrl_handovers = 0;
    sess_hold <= '0;
    fence_next_ctrl = 1'b0;
    respond = 1'b1;
    cts_respond = 1'b1;
    quiet_after = 1'b1;
    miss_quiet_cyc = 150 * CYC_PER_US;
    preamble_cyc = 20 * CYC_PER_US;
    foreign_mode = FOREIGN_NONE;
    counts_clear();
    wait_cycles(4);
    rst_n <= 1'b1;
    tick();
  endtask

  // Give a queue plans and tell channel access
  task automatic add_work(input int unsigned q, input ac_e ac, input int unsigned count);
    plans_left[q] += count;
    dma_qevent_valid <= 1'b1;
    dma_qevent.txq <= qof(q);
    dma_qevent.ac <= ac;
    dma_qevent.has_work <= 1'b1;
    dma_qevent.station <= STA_W'(q);
    tick();
    dma_qevent_valid <= 1'b0;
  endtask

  task automatic wait_starts(input int unsigned n, input longint unsigned limit);
    longint unsigned deadline;
    deadline = cycle + limit;
    while (starts.size() < n && cycle < deadline) begin
      tick();
    end
    if (starts.size() < n) begin
      $display("ERROR: %0d of %0d starts by cycle %0d", starts.size(), n, cycle);
      errors++;
    end
  endtask

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      $display("ERROR at cycle %0d: %s", cycle, what);
      errors++;
    end
  endtask

  // Slots of backoff behind a contention start, or -1 if off the slot grid
  function automatic int backoff_slots(input longint unsigned at, input int unsigned aifs);
    longint signed delta;
    delta = longint'(at) - longint'(idle_since) - longint'(aifs) - 1;
    if (delta < 0 || (delta % SLOT_CYC) != 0) begin
      return -1;
    end
    return int'(delta / SLOT_CYC);
  endfunction


  // Whole slots of backoff after AIFS from the cycle the medium went idle, or -1 if the start is
  // early or off the slot grid. The device takes a few cycles to leave the exchange.
  function automatic int grid_slots(input longint unsigned at, input longint unsigned idle,
                                    input int unsigned aifs);
    longint signed delta;
    delta = longint'(at) - longint'(idle) - longint'(aifs);
    if (delta < 0 || (delta % SLOT_CYC) > 8) begin
      return -1;
    end
    return int'(delta / SLOT_CYC);
  endfunction

  // Wait deadline the PHY model has finished every exchange
  task automatic wait_phy_idle();
    while (phy_busy) begin
      tick();
    end
  endtask

  // ------------------------------------------------------------------
  // Tests
  // ------------------------------------------------------------------

  task automatic test_tsf();
    logic [63:0] base;
    $display("test tsf: write and count across the 32-bit carry");
    base = 64'h0000_0001_FFFF_FFFE;
    tsf_wr_valid <= 1'b1;
    tsf_wr <= base;
    tick();
    tsf_wr_valid <= 1'b0;
    tick();
    @(negedge clk);
    check(tsf == base, $sformatf("tsf after write %h", tsf));
    repeat (638) @(posedge clk);
    @(negedge clk);
    check(tsf == base + 1, $sformatf("tsf after 1 us %h", tsf));
    repeat (320) @(posedge clk);
    @(negedge clk);
    check(tsf == base + 2, $sformatf("tsf after 2 us %h", tsf));
    repeat (320 * 5) @(posedge clk);
    @(negedge clk);
    check(tsf == base + 7, $sformatf("tsf after 7 us %h", tsf));
  endtask

  task automatic test_aifs();
    int unsigned aifs;
    $display("test aifs: start after AIFS of idle medium, then EIFS after an error");
    cfg = base_cfg();
    cfg.edca[AC_BE].aifsn = 4'd3;
    reset_all();
    aifs = aifs_of(3);
    add_work(1, AC_BE, 2);
    wait_cycles(200);
    medium_quiet(1);
    wait_starts(1, 2 * aifs);
    check(starts[0].cycle == idle_since + aifs + 1, $sformatf(
          "start at %0d, idle at %0d, AIFS %0d", starts[0].cycle, idle_since, aifs));
    check(!starts[0].sifs && !starts[0].rts && starts[0].ac == AC_BE, "first start flags");
    wait_phy_idle();

    // An erroneous reception makes the next wait EIFS
    cca_busy <= 1'b1;
    wait_cycles(100);
    rxend_valid <= 1'b1;
    rxend_error <= 1'b1;
    tick();
    rxend_valid <= 1'b0;
    rxend_error <= 1'b0;
    medium_quiet(100);
    wait_starts(2, 200_000);
    check(starts[1].cycle == idle_since + 100 * CYC_PER_US + 1, $sformatf(
          "EIFS start at %0d, idle at %0d", starts[1].cycle, idle_since));
    $display("  AIFS %0d cycles, EIFS start %0d cycles after idle", aifs,
             starts[1].cycle - idle_since);
    wait_phy_idle();
  endtask

  task automatic test_cw();
    int unsigned aifs;
    int          slots;
    int          max_slots[5];
    int unsigned timeouts;
    int unsigned bitmaps;
    $display("test cw: doubling after timeouts, reset after success");
    cfg = base_cfg();
    cfg.edca[AC_BE].cwmax_exp = 4'd3;
    cfg.short_retry_limit = 8'd15;
    cfg.long_retry_limit = 8'd15;

    // Shorten the block-ack time-out and the busy medium after a miss, because only the
    // backoff after the idle edge is measured. The peer's block ack still begins inside it.
    cfg.ba_timeout_us = 16'd30;
    reset_all();
    miss_quiet_cyc = 40 * CYC_PER_US;
    plan_length[1] = 200;
    aifs = aifs_of(2);
    respond_period = 5;
    max_slots = '{default: -1};
    add_work(1, AC_BE, 1000);
    wait_cycles(200);
    medium_quiet(1);
    for (int n = 0; n < 120; n++) begin
      int unsigned stage;
      int unsigned cw;
      wait_starts(n + 1, 2_000_000);
      if (starts.size() < n + 1) break;
      stage = n % 5;
      cw = (stage >= 3) ? 7 : (1 << stage) - 1;
      if (n != 0) begin
        slots = backoff_slots(starts[n].cycle, aifs);
        check(slots >= 0 && slots <= int'(cw), $sformatf(
              "attempt %0d: %0d slots with CW %0d", n, slots, cw));
        if (slots > max_slots[stage]) max_slots[stage] = slots;
      end
      while (phy_busy || starts.size() < n + 1) tick();
      if (n % 24 == 23) $display("  %0d attempts", n + 1);
    end
    wait_phy_idle();
    check(max_slots[0] == 0, "backoff after success drawn from CWmin");
    check(max_slots[1] == 1, $sformatf("largest backoff at CW 1 was %0d", max_slots[1]));
    check(max_slots[2] == 3, $sformatf("largest backoff at CW 3 was %0d", max_slots[2]));
    check(max_slots[3] == 7, $sformatf("largest backoff at CW 7 was %0d", max_slots[3]));
    check(max_slots[4] == 7, $sformatf("largest backoff at CWmax was %0d", max_slots[4]));
    timeouts = 0;
    bitmaps  = 0;
    foreach (events[i]) begin
      if (events[i].kind == TBA_EV_TIMEOUT) timeouts++;
      if (events[i].kind inside {TBA_EV_BITMAP, TBA_EV_BLOCK_ACK}) bitmaps++;
      check(events[i].txq == qof(1), "event queue");
    end
    check(timeouts == 96 && bitmaps == 24, $sformatf(
          "%0d timeouts and %0d bitmaps", timeouts, bitmaps));
    check(count_timeout[AC_BE] == 96 && count_session == 96, $sformatf(
          "%0d response timeouts and %0d session timeouts counted",
          count_timeout[AC_BE],
          count_session
          ));
    check(count_txop[AC_BE] == starts.size(), $sformatf(
          "%0d TXOPs counted for %0d starts", count_txop[AC_BE], starts.size()));
    $display("  largest backoff per stage %0d %0d %0d %0d %0d", max_slots[0], max_slots[1],
             max_slots[2], max_slots[3], max_slots[4]);
  endtask

  task automatic test_collision();
    int unsigned aifs;
    int          slots;
    bit          seen  [2];
    $display("test collision: VI wins, BE doubles its window");
    cfg = base_cfg();
    cfg.edca[AC_BE].cwmax_exp = 4'd4;
    reset_all();
    aifs = aifs_of(2);
    quiet_after = 1'b1;
    seen = '{default: 0};
    for (int round = 0; round < 16; round++) begin
      int unsigned first;
      wait_phy_idle();
      cca_busy <= 1'b1;
      first = starts.size();
      add_work(1, AC_BE, 1);
      add_work(2, AC_VI, 1);
      wait_cycles(300);
      medium_quiet(1);
      wait_starts(first + 1, 100_000);
      check(starts[first].ac == AC_VI, "VI wins the internal collision");
      check(starts[first].cycle == idle_since + aifs + 1, "VI starts after AIFS");
      while (phy_busy) tick();
      wait_starts(first + 2, 500_000);
      check(starts[first+1].ac == AC_BE, "BE goes next");
      slots = backoff_slots(starts[first+1].cycle, aifs);
      check(slots == 0 || slots == 1, $sformatf("BE backoff %0d slots after collision", slots));
      if (slots == 0 || slots == 1) seen[slots] = 1'b1;
    end
    wait_phy_idle();
    check(seen[0] && seen[1], "BE backoff covers 0 and 1 after the collision");
    check(count_collide[AC_BE] == 16 && count_collide[AC_VI] == 0, $sformatf(
          "internal collisions counted BE %0d VI %0d", count_collide[AC_BE], count_collide[AC_VI]));
    check(count_txop[AC_VI] == 16 && count_txop[AC_BE] == 16, $sformatf(
          "TXOPs counted VI %0d BE %0d", count_txop[AC_VI], count_txop[AC_BE]));
  endtask

  task automatic test_txop();
    int unsigned limit;
    int unsigned need;
    int unsigned sifs_starts;
    $display("test txop: continuation within the TXOP limit");
    cfg = base_cfg();
    cfg.edca[AC_VI].txop_limit_us = 16'd500;
    reset_all();
    limit = 500 * CYC_PER_US;
    plan_length[2] = 8000;
    need = ppdu_of(8000) + SIFS_CYC + (16 + BA_US) * CYC_PER_US;
    add_work(2, AC_VI, 6);
    wait_cycles(200);
    medium_quiet(1);
    wait_starts(6, 3_000_000);
    wait_phy_idle();
    sifs_starts = 0;
    for (int n = 0; n < starts.size(); n++) begin
      longint unsigned used;
      if (starts[n].sifs) begin
        sifs_starts++;
        used = starts[n].cycle - txop_start_of(n);
        check(need <= limit - int'(used), $sformatf(
              "continuation %0d does not fit: used %0d", n, used));
      end else if (n != 0) begin
        used = reply_before(n) + 1 - txop_start_of(n - 1);
        check(need > limit - int'(used), $sformatf("start %0d should have continued", n));
      end
    end
    check(sifs_starts == 3, $sformatf("%0d continuations, expected 3", sifs_starts));

    // A request inside a TXOP carries the time left after the exchange in flight
    foreach (reqs[i]) begin
      if (reqs[i].continuation) begin
        int k;
        longint signed left;
        k = -1;
        foreach (starts[n]) if (starts[n].cycle < req_cycles[i]) k = n;
        left = longint'(limit) - longint'(starts[k].cycle - txop_start_of(k)) - longint'(need);
        if (left < 0) left = 0;
        check(reqs[i].budget_cycles == CYC_W'(left), $sformatf(
              "continuation budget %0d, expected %0d", reqs[i].budget_cycles, left));
      end
    end
    $display("  %0d starts, %0d by continuation", starts.size(), sifs_starts);
  endtask

  function automatic longint unsigned txop_start_of(input int n);
    for (int k = n; k >= 0; k--) begin
      if (!starts[k].sifs) return starts[k].cycle;
    end
    return 0;
  endfunction

  function automatic longint unsigned reply_before(input int n);
    return starts[n-1].cycle + ppdu_of(starts[n-1].length) + SIFS_CYC + BA_US * CYC_PER_US;
  endfunction

  task automatic test_rts();
    int unsigned timeouts;
    $display("test rts: RTS above the threshold, CTS timeout");
    cfg = base_cfg();
    cfg.rts_threshold = 16'd4000;
    reset_all();
    plan_length[1] = 6000;
    add_work(1, AC_BE, 1);
    wait_cycles(200);
    medium_quiet(1);
    wait_starts(1, 200_000);
    check(starts[0].rts && starts[0].sifs, "plan after CTS starts at SIFS with RTS");
    check(starts[0].cycle <= last_reply + 1, "plan starts right after the CTS");
    check(ctrl_sent == 1 && last_ctrl.kind == CTRL_RTS, "one RTS sent");
    check(last_ctrl.txvector.rate.format == FMT_NON_HT && last_ctrl.txvector.rate.mcs == 4'(RATE_6),
          "RTS at the lowest basic rate");
    check(last_ctrl.txvector.psdu_length == PSDU_LEN_W'(RTS_LEN), "RTS length");
    check(last_ctrl.duration_us == 16'(ceil_us(2 * SIFS_CYC + ppdu_of(6000) + CTS_US * CYC_PER_US
          ) + 16 + BA_US), $sformatf("RTS duration %0d", last_ctrl.duration_us));
    check(last_ctrl.ta == cfg.own_addr, "RTS TA");
    wait_phy_idle();

    // Below the threshold there is no RTS
    plan_length[1] = 3000;
    add_work(1, AC_BE, 1);
    wait_starts(2, 200_000);
    check(!starts[1].rts && !starts[1].sifs, "short PSDU starts without RTS");
    check(ctrl_sent == 1, "no RTS for a short PSDU");
    wait_phy_idle();

    // A missing CTS counts a failure and the RTS is sent again
    plan_length[1] = 6000;
    cts_respond = 1'b0;
    add_work(1, AC_BE, 1);
    while (ctrl_sent < 3) tick();
    wait_phy_idle();
    cts_respond = 1'b1;
    wait_starts(3, 2_000_000);
    wait_phy_idle();
    timeouts = 0;
    foreach (events[i]) begin
      if (events[i].kind == TBA_EV_RTS_FAIL && events[i].txq == qof(1)) timeouts++;
      check(events[i].kind != TBA_EV_TIMEOUT, "a CTS timeout reported as a response timeout");
    end
    check(timeouts == 2, $sformatf("%0d CTS timeouts reported", timeouts));
    check(starts[2].rts, "plan sent after a later CTS");
    check(count_rts[AC_BE] == 2, $sformatf("%0d RTS failures counted", count_rts[AC_BE]));
    check(count_txop[AC_BE] == ctrl_sent + 1, $sformatf(
          "%0d TXOPs counted for %0d RTS and one plain start", count_txop[AC_BE], ctrl_sent));
  endtask

  task automatic test_late_start();
    $display("test late start: SIFS deadline, medium flags, a withdrawn RTS contends again");
    cfg = base_cfg();
    cfg.rts_threshold = 16'd4000;
    reset_all();

    // Follow the receive end and the medium
    check(sifs_late, "SIFS start late before any receive end");
    check(slot_late, "slot start late while CCA is busy");
    phy_rxend <= 1'b1;
    tick();
    phy_rxend <= 1'b0;
    wait_cycles(600);
    check(!sifs_late, "SIFS start late 600 cycles after the receive end");
    wait_cycles(40);
    check(sifs_late, "SIFS start in time 640 cycles after the receive end");
    cca_busy <= 1'b0;
    tick();
    tick();
    check(!slot_late, "slot start late on an idle medium");
    nav_busy <= 1'b1;
    tick();
    tick();
    check(slot_late, "slot start in time while the NAV is set");
    nav_busy <= 1'b0;
    rx_busy <= 1'b1;
    tick();
    tick();
    check(slot_late, "slot start in time during a reception");
    rx_busy <= 1'b0;

    // Withdraw the first RTS. The TXOP opens later with a second RTS, and nothing fails.
    plan_length[1] = 6000;
    withdraw_next_ctrl = 1'b1;
    add_work(1, AC_BE, 1);
    wait_cycles(200);
    medium_quiet(1);
    wait_starts(1, 2_000_000);
    wait_phy_idle();
    check(ctrl_withdrawn == 1 && ctrl_sent == 1, $sformatf(
          "%0d RTS withdrawn and %0d sent", ctrl_withdrawn, ctrl_sent));
    check(starts[0].rts && starts[0].sifs, "plan starts after the second RTS");
    check(count_late == 1, $sformatf("%0d late starts counted", count_late));
    check(count_rts[AC_BE] == 0, $sformatf("%0d RTS failures counted", count_rts[AC_BE]));
    foreach (events[i]) begin
      check(events[i].kind != TBA_EV_RTS_FAIL, "a withdrawn RTS reported as failed");
    end
  endtask

  // RTS Duration of a plan of length bytes, with the block ack after it
  function automatic int unsigned rts_duration_of(input int unsigned length);
    return ceil_us(2 * SIFS_CYC + ppdu_of(length) + CTS_US * CYC_PER_US) + 16 + BA_US;
  endfunction

  // Rebuild the head plan of a category in place
  task automatic rebuild_plan(input ac_e ac, input int unsigned length);
    rebuild_ac = ac;
    rebuild_length = length;
    rebuild_valid = 1'b1;
    tick();
    tick();
  endtask

  task automatic test_rts_grid();
    int unsigned aifs;
    int          slots;
    $display("test rts grid: the RTS leaves on the slot boundary, also after a plan change");
    cfg = base_cfg();
    cfg.rts_threshold = 16'd4000;
    cfg.edca[AC_BE].cwmin_exp = 4'd3;
    cfg.edca[AC_BE].cwmax_exp = 4'd3;
    reset_all();
    aifs = aifs_of(2);

    // Plan ready behind a busy medium
    plan_length[1] = 6000;
    add_work(1, AC_BE, 1);
    wait_cycles(200);
    medium_quiet(1);
    while (ctrl_sent < 1) tick();
    slots = grid_slots(last_ctrl_cycle, idle_since, aifs);
    check(slots >= 0, $sformatf("RTS %0d cycles after idle, off the slot grid",
                                last_ctrl_cycle - idle_since));
    check(last_ctrl.duration_us == 16'(rts_duration_of(6000)), $sformatf(
          "RTS duration %0d", last_ctrl.duration_us));
    wait_phy_idle();

    // A plan rebuilt before the win is asked again
    plan_length[1] = 6000;
    add_work(1, AC_BE, 1);
    wait_cycles(200);
    rebuild_plan(AC_BE, 7000);
    wait_cycles(100);
    medium_quiet(1);
    while (ctrl_sent < 2) tick();
    slots = grid_slots(last_ctrl_cycle, idle_since, aifs);
    check(slots >= 0, $sformatf("RTS after a rebuild %0d cycles after idle, off the slot grid",
                                last_ctrl_cycle - idle_since));
    check(last_ctrl.duration_us == 16'(rts_duration_of(7000)), $sformatf(
          "RTS duration after a rebuild %0d, expected %0d", last_ctrl.duration_us,
          rts_duration_of(7000)));
    wait_phy_idle();

    // A plan rebuilt at the win waits for its own Duration
    cfg.edca[AC_BE].cwmin_exp = 4'd0;
    cfg.edca[AC_BE].cwmax_exp = 4'd0;
    plan_length[1] = 6000;
    add_work(1, AC_BE, 1);
    wait_cycles(200);
    medium_quiet(1);
    wait_cycles(aifs - 3);
    rebuild_plan(AC_BE, 8000);
    while (ctrl_sent < 3) tick();
    check(last_ctrl.duration_us == 16'(rts_duration_of(8000)), $sformatf(
          "RTS duration after a rebuild at the win %0d, expected %0d", last_ctrl.duration_us,
          rts_duration_of(8000)));
    wait_starts(3, 200_000);
    check(starts.size() == 3 && starts[2].length == 8000, "rebuilt plan sent after the CTS");
    wait_phy_idle();
  endtask

  // A queue whose ring is read out while the planner still holds its work stays listed until
  // the planner reports it empty
  task automatic test_carried();
    $display("test carried: ring work gone, plans left in the planner");
    cfg = base_cfg();
    reset_all();
    plan_length[AC_NUM+2] = 2000;
    add_work(AC_NUM + 2, AC_BE, 3);
    dma_qevent_valid <= 1'b1;
    dma_qevent.has_work <= 1'b0;
    tick();
    dma_qevent_valid <= 1'b0;
    wait_cycles(200);
    medium_quiet(1);
    wait_starts(3, 1_000_000);
    wait_phy_idle();
    check(starts.size() == 3, $sformatf("%0d of 3 plans sent", starts.size()));
  endtask

  // Work that reaches a session between its plan request and its drop relists it
  task automatic test_relist();
    int unsigned q;
    $display("test relist: a merge wakes a session the planner just reported empty");
    for (int variant = 0; variant < 2; variant++) begin
      cfg = base_cfg();
      reset_all();
      q = AC_NUM + 3;
      plan_length[q] = 2000;

      // Ring work the planner cannot take, as for a full window
      add_work(q, AC_BE, 0);
      while (!(plan_req_valid && plan_req_ready)) tick();
      if (variant == 0) begin
        // Merge while the plan is built, after the planner looked at the window
        wait_cycles(PLAN_DELAY / 2);
      end else begin
        // Merge in the cycle of the empty report
        while (!plan_empty_valid) tick();
      end
      tba_qevent_valid <= 1'b1;
      tba_qevent.txq <= qof(q);
      tba_qevent.ac <= AC_BE;
      tba_qevent.has_work <= 1'b1;
      tick();
      tba_qevent_valid <= 1'b0;
      while (variant == 0 && !plan_empty_valid) tick();
      plans_left[q] = 1;
      wait_cycles(200);
      medium_quiet(1);
      wait_starts(1, 200_000);
      check(starts.size() == 1 && starts[0].queue == q, $sformatf(
            "variant %0d: woken session sent %0d plans", variant, starts.size()));
      wait_phy_idle();
    end
  endtask

  task automatic test_ack_bar();
    bar_req_t   b;
    tba_event_t ev;
    $display("test ack and bar: ACK as a one-bit bitmap, BlockAckReq");
    cfg = base_cfg();
    reset_all();
    plan_ba[0] = 1'b0;
    plan_ack[0] = 1'b1;
    plan_length[0] = 300;
    add_work(0, AC_BK, 1);
    wait_cycles(200);
    medium_quiet(1);
    wait_starts(1, 200_000);
    wait_phy_idle();
    check(events.size() == 1, "one event after the ACK");
    if (events.size() == 1) begin
      ev = events[0];
      check(
          ev.kind == TBA_EV_BITMAP && ev.bitmap == 64'h1 && ev.ssn == SN_W'(sn_next - 1) &&
            ev.txq == qof(
          0), "ACK merges as one bit at the MPDU's SN");
    end

    // A BlockAckReq due on a session
    b = '0;
    b.ac = AC_VO;
    b.txq = qof(AC_NUM + 3);
    b.station = 7'd9;
    b.tid = 4'd6;
    b.ssn = 12'd4090;
    bar_valid <= 1'b1;
    bar <= b;
    tick();
    while (!bar_ready) tick();
    bar_valid <= 1'b0;
    while (ctrl_sent < 1) tick();
    wait_phy_idle();
    check(
        last_ctrl.kind == CTRL_BAR && last_ctrl.ssn == 12'd4090 && last_ctrl.tid == 4'd6 &&
          last_ctrl.station == 7'd9,
        "BlockAckReq fields");
    check(last_ctrl.duration_us == 16'(16 + BA_US), "BlockAckReq duration");
    check(events.size() == 2, "event after the block ack");
    if (events.size() == 2) begin
      check(
          events[1].kind == TBA_EV_BLOCK_ACK && events[1].txq == b.txq && events[1].ssn == 12'd4090,
          "block ack after BlockAckReq forwarded");
    end
  endtask

  // Count the BlockAckReqs channel access takes, and drop the offer with the handshake
  int unsigned bars_taken = 0;
  bit          bar_offering = 1'b0;

  always @(posedge clk) begin
    if (rst_n && bar_offering && bar_valid && bar_ready) begin
      bars_taken++;
      bar_valid <= 1'b0;
    end
  end

  // Offer a BlockAckReq and wait until channel access holds it
  task automatic offer_bar(input int unsigned q, input ac_e ac, input int unsigned ssn);
    int unsigned taken;
    bar_req_t b;
    b = '0;
    b.ac = ac;
    b.txq = qof(q);
    b.station = STA_W'(plan_station[q]);
    b.tid = TID_W'(plan_tid[q]);
    b.ssn = SN_W'(ssn);
    taken = bars_taken;
    bar_offering = 1'b1;
    bar_valid <= 1'b1;
    bar <= b;
    do tick(); while (bars_taken == taken);
    bar_offering = 1'b0;
  endtask

  // Pulse a session entry write as the scoreboard takes it
  task automatic pulse_fence(input int unsigned q);
    fence_valid <= 1'b1;
    fence <= qof(q);
    tick();
    fence_valid <= 1'b0;
  endtask

  task automatic test_bar_fence();
    int unsigned q;
    $display("test bar fence: a session write withdraws its held BlockAckReq and flags its exchange");
    cfg = base_cfg();
    reset_all();
    q = AC_NUM + 2;

    // A BlockAckReq held while the medium is busy is withdrawn by the write
    cca_busy <= 1'b1;
    offer_bar(q, AC_VO, 1004);
    wait_cycles(100);
    pulse_fence(q);
    wait_cycles(100);
    medium_quiet(1);
    wait_cycles(200 * CYC_PER_US);
    check(ctrl_sent == 0, $sformatf("%0d BlockAckReqs of an earlier setup sent", ctrl_sent));

    // A write while the BlockAckReq waits for its block ack flags the timeout
    respond = 1'b0;
    offer_bar(q, AC_VO, 1004);
    while (ctrl_sent < 1) tick();
    wait_cycles(5 * CYC_PER_US);
    pulse_fence(q);
    wait_phy_idle();
    check(events.size() == 1 && events[0].kind == TBA_EV_TIMEOUT, "timeout of the BlockAckReq");
    check(events.size() == 1 && event_stales[0], "timeout of the earlier setup flagged stale");

    // A data exchange on air at the write is flagged, and so are the framer's reports
    respond = 1'b1;
    plan_single[q] = 1'b1;
    add_work(q, AC_VO, 1);
    wait_starts(1, 400_000);
    wait_cycles(10);
    pulse_fence(q);
    tick();
    check(stale_valid === 1'b1 && stale_txq == qof(q), "framer reports of the exchange flagged");
    wait_phy_idle();
    check(events.size() == 2 && event_stales[1], "answer of the exchange on air flagged");

    // A later exchange of the session is not flagged
    add_work(q, AC_VO, 1);
    wait_starts(2, 200_000);
    wait_phy_idle();
    check(events.size() == 3 && !event_stales[2], "answer of a later plan not flagged");
  endtask

  task automatic test_bar_fence_held();
    int unsigned q;
    $display("test bar fence held: a write while the framer holds the BlockAckReq drops it");
    cfg = base_cfg();
    reset_all();
    q = AC_NUM + 2;

    // Give the request back the cycle after the write, and wait out the busy medium
    fence_ctrl_queue = q;
    fence_next_ctrl = 1'b1;
    withdraw_next_ctrl = 1'b1;
    offer_bar(q, AC_VO, 1004);
    wait_cycles(200);
    medium_quiet(1);
    while (ctrl_withdrawn < 1) tick();
    wait_phy_idle();
    wait_cycles(300 * CYC_PER_US);
    check(ctrl_sent == 0, $sformatf("%0d BlockAckReqs given back at the write sent again, SSN %0d",
                                    ctrl_sent, last_ctrl.ssn));
    check(events.size() == 0, $sformatf("%0d events for a BlockAckReq not sent", events.size()));

    // One handed over in the cycle of the write is not sent
    begin
      int unsigned taken;
      bar_req_t    b;
      b = '0;
      b.ac = AC_VO;
      b.txq = qof(q);
      b.station = STA_W'(plan_station[q]);
      b.tid = TID_W'(plan_tid[q]);
      b.ssn = SN_W'(1008);
      taken = bars_taken;
      bar_offering = 1'b1;
      bar_valid <= 1'b1;
      bar <= b;
      fence_valid <= 1'b1;
      fence <= qof(q);
      tick();
      fence_valid <= 1'b0;
      #1;
      check(bars_taken == taken + 1, "BlockAckReq taken in the cycle of the write");
      bar_offering = 1'b0;
      tick();
    end
    wait_cycles(300 * CYC_PER_US);
    check(ctrl_sent == 0, $sformatf("BlockAckReq taken at the write sent, SSN %0d",
                                    last_ctrl.ssn));

    // The new setup's request is taken and sent
    offer_bar(q, AC_VO, 0);
    while (ctrl_sent < 1) tick();
    wait_phy_idle();
    check(ctrl_sent == 1 && last_ctrl.kind == CTRL_BAR && last_ctrl.ssn == 12'd0,
          "BlockAckReq of the new setup sent");
    check(events.size() == 1 && !event_stales[0], "answer of the new setup not flagged");

    // One the PHY takes after the write goes on air, and its answer is flagged
    fence_ctrl_queue = q;
    fence_next_ctrl = 1'b1;
    offer_bar(q, AC_VO, 2004);
    while (ctrl_sent < 2) tick();
    wait_phy_idle();
    check(events.size() == 2 && event_stales[1],
          "answer of the BlockAckReq held at the write flagged");
    wait_cycles(300 * CYC_PER_US);
    check(ctrl_sent == 2, $sformatf("%0d BlockAckReqs sent, 2 expected", ctrl_sent));
  endtask

  // Raise the hold of a session entry write, as the register port does after its take
  task automatic hold_session(input int unsigned q);
    sess_hold <= '{valid: 1'b1, all: 1'b0, session: SESS_W'(q - AC_NUM)};
    tick();
  endtask

  // Wait for the idle medium and check that no control frame is handed over
  task automatic check_no_handover(input int unsigned handovers_before, input string what);
    wait_cycles(300 * CYC_PER_US);
    check(ctrl_handovers == handovers_before, $sformatf("%0d control frames handed over %s",
                                              ctrl_handovers - handovers_before, what));
  endtask

  // A session write that meets a BlockAckReq while it is offered leaves the offer up until the
  // framer takes it or the medium turns busy, and the request is then dropped. One given back
  // under the write's hold before the write reaches channel access does not contend again.
  task automatic test_bar_fence_offer();
    int unsigned q;
    int unsigned handovers_before;
    bit lowered;
    $display("test bar fence offer: a write meets an offered BlockAckReq, or a held one");
    cfg = base_cfg();
    reset_all();
    q = AC_NUM + 2;

    // Keep the offer up after the write, then give it back without a request
    ca_ctrl_ready <= 1'b0;
    offer_bar(q, AC_VO, 1004);
    medium_quiet(1);
    while (!ca_ctrl_valid) tick();
    wait_cycles(5);
    hold_session(q);
    pulse_fence(q);
    lowered = 1'b0;
    repeat (40) begin
      lowered |= !ca_ctrl_valid;
      tick();
    end
    check(!lowered, "BlockAckReq offer lowered by the write on an idle medium");
    hold_next_ctrl = 1'b1;
    handovers_before = ctrl_handovers;
    ca_ctrl_ready <= 1'b1;
    while (ctrl_handovers == handovers_before) tick();
    sess_hold <= '0;
    handovers_before = ctrl_handovers;
    check_no_handover(handovers_before, "after the written session's BlockAckReq was given back");
    check(ctrl_sent == 0 && ctrl_withdrawn == 1, $sformatf(
          "%0d BlockAckReqs sent and %0d withdrawn", ctrl_sent, ctrl_withdrawn));
    check(count_txop[AC_VO] == 0 && count_late == 0, $sformatf(
          "%0d TXOPs and %0d late starts for a BlockAckReq given back before its request",
          count_txop[AC_VO], count_late));
    check(events.size() == 0, $sformatf("%0d events for a BlockAckReq not sent", events.size()));

    // Let the medium turn busy while the written request is offered
    ca_ctrl_ready <= 1'b0;
    offer_bar(q, AC_VO, 1008);
    while (!ca_ctrl_valid) tick();
    hold_session(q);
    pulse_fence(q);
    wait_cycles(10);
    sess_hold <= '0;
    medium_quiet(50 * CYC_PER_US);
    ca_ctrl_ready <= 1'b1;
    handovers_before = ctrl_handovers;
    check_no_handover(handovers_before, "after the medium turned busy under the written offer");

    // Give a request back under the hold, before the write reaches channel access
    hold_next_ctrl = 1'b1;
    handovers_before = ctrl_handovers;
    offer_bar(q, AC_VO, 1012);
    while (ctrl_handovers == handovers_before) tick();
    hold_session(q);
    while (ctrl_withdrawn < 2) tick();
    handovers_before = ctrl_handovers;
    check_no_handover(handovers_before, "while the session write is held");
    pulse_fence(q);
    sess_hold <= '0;
    check_no_handover(handovers_before, "after the write of the session given back under hold");
    check(ctrl_sent == 0, $sformatf("%0d BlockAckReqs of an earlier setup sent", ctrl_sent));

    // A hold that ends with no write, as for a refused command, lets the request contend again
    hold_next_ctrl = 1'b1;
    handovers_before = ctrl_handovers;
    offer_bar(q, AC_VO, 16);
    while (ctrl_handovers == handovers_before) tick();
    hold_session(q);
    while (ctrl_withdrawn < 3) tick();
    wait_cycles(100);
    sess_hold <= '0;
    while (ctrl_sent < 1) tick();
    wait_phy_idle();
    check(ctrl_sent == 1 && last_ctrl.kind == CTRL_BAR && last_ctrl.ssn == 12'd16,
          "BlockAckReq sent after a hold with no write");
    check(count_txop[AC_VO] == 1, $sformatf("%0d TXOPs counted for one BlockAckReq sent",
                                            count_txop[AC_VO]));
    check(events.size() == 1 && !event_stales[0], "answer after a hold with no write kept");
  endtask

  // A control frame withdrawn before its request rises counts no TXOP and no late start. One
  // withdrawn after its request rose counts both. A response counts a late start only when its
  // request rose.
  task automatic test_ctrl_counts();
    $display("test ctrl counts: TXOP and late start of withdrawn control frames");
    cfg = base_cfg();
    cfg.rts_threshold = 16'd4000;
    reset_all();

    // Withdraw an ACK after its request rose, and one before
    phy_txstart_ready <= 1'b0;
    phy_txstart_valid <= 1'b1;
    tick();
    tick();
    phy_txstart_valid <= 1'b0;
    phy_txstart_ready <= 1'b1;
    tick();
    for (int unsigned k = 0; k < 2; k++) begin
      txend_valid <= 1'b1;
      txend <= '0;
      txend.ctrl <= 1'b1;
      txend.ctrl_kind <= CTRL_ACK;
      txend.withdrawn <= 1'b1;
      tick();
      txend_valid <= 1'b0;
      wait_cycles(5);
    end
    check(count_late == 1, $sformatf("%0d late starts for two withdrawn ACKs, one requested",
                                     count_late));

    // Give the first RTS back before its request rises
    counts_clear();
    plan_length[1] = 6000;
    hold_next_ctrl = 1'b1;
    add_work(1, AC_BE, 1);
    wait_cycles(200);
    medium_quiet(1);
    wait_starts(1, 2_000_000);
    wait_phy_idle();
    check(ctrl_withdrawn == 1 && ctrl_sent == 1, $sformatf(
          "%0d RTS given back and %0d sent", ctrl_withdrawn, ctrl_sent));
    check(count_txop[AC_BE] == 1, $sformatf(
          "%0d TXOPs counted for an RTS given back and one sent", count_txop[AC_BE]));
    check(count_late == 0, $sformatf("%0d late starts for an RTS given back before its request",
                                     count_late));

    // Withdraw the next RTS after its request rose
    counts_clear();
    withdraw_next_ctrl = 1'b1;
    add_work(1, AC_BE, 1);
    wait_starts(2, 2_000_000);
    wait_phy_idle();
    check(ctrl_withdrawn == 2 && ctrl_sent == 2, $sformatf(
          "%0d RTS withdrawn and %0d sent", ctrl_withdrawn, ctrl_sent));
    check(count_txop[AC_BE] == 2, $sformatf(
          "%0d TXOPs counted for an RTS withdrawn after its request and one sent",
          count_txop[AC_BE]));
    check(count_late == 1, $sformatf("%0d late starts for an RTS withdrawn after its request",
                                     count_late));
  endtask

  task automatic test_bar_ssn();
    int unsigned q;
    $display("test bar ssn: a block ack withdraws a held BlockAckReq only at or past its SSN");
    cfg = base_cfg();
    reset_all();
    q = AC_NUM + 1;
    plans_left[q] = 0;

    // The peer's block ack still starts at the dropped SN, so the request is sent
    sn_next = 40;
    add_work(q, AC_BK, 1);
    wait_cycles(200);
    medium_quiet(1);
    wait_starts(1, 200_000);
    offer_bar(q, AC_BK, 41);
    wait_phy_idle();
    check(events.size() >= 1 && events[0].kind == TBA_EV_BLOCK_ACK && events[0].ssn == 12'd40,
          "block ack at the dropped SN");
    check(events.size() >= 1 && !event_bar_clears[0], "BlockAckReq kept by an earlier SSN");
    wait_cycles(300 * CYC_PER_US);
    check(ctrl_sent == 1 && last_ctrl.kind == CTRL_BAR && last_ctrl.ssn == 12'd41,
          "BlockAckReq with SSN 41 sent");
    wait_phy_idle();
    check(events.size() == 2 && event_bar_clears[1], "block ack to the BlockAckReq clears it");

    // A block ack at the request's SSN withdraws it
    sn_next = 60;
    add_work(q, AC_BK, 1);
    wait_starts(2, 200_000);
    offer_bar(q, AC_BK, 60);
    wait_phy_idle();
    check(events.size() == 3 && event_bar_clears[2], "BlockAckReq withdrawn at its SSN");
    wait_cycles(300 * CYC_PER_US);
    check(ctrl_sent == 1, "withdrawn BlockAckReq not sent");
  endtask

  task automatic test_drr();
    longint signed diff;
    int unsigned   quantum;
    $display("test drr: two stations sharing AC_BE");
    cfg = base_cfg();
    reset_all();
    quantum = 300 * CYC_PER_US;
    plan_length[AC_NUM+0] = 10000;
    plan_length[AC_NUM+1] = 2000;
    add_work(AC_NUM + 0, AC_BE, 1000);
    add_work(AC_NUM + 1, AC_BE, 1000);
    wait_cycles(200);
    medium_quiet(1);
    for (int n = 1; n <= 8; n++) begin
      wait_starts(n * 10, 10_000_000);
      diff = longint'(airtime[AC_NUM]) - longint'(airtime[AC_NUM+1]);
      $display("  %0d starts: air time %0d and %0d cycles", n * 10, airtime[AC_NUM],
               airtime[AC_NUM+1]);
      check((diff < 0 ? -diff : diff) <= quantum + ppdu_of(10000), $sformatf(
            "air time apart by %0d cycles", diff));
    end
    wait_phy_idle();
  endtask

  // Service order of one category under deficit round robin
  function automatic void drr_order(input int unsigned order[$], input int unsigned work[QUEUES],
                                    input int unsigned quantum, output int unsigned served[$]);
    int unsigned   list   [     $];
    int unsigned   left   [QUEUES];
    longint signed deficit[QUEUES];
    list = order;
    left = work;
    deficit = '{default: 0};
    served.delete();
    while (list.size() != 0) begin
      int unsigned q;
      q = list.pop_front();
      deficit[q] += longint'(quantum);
      while (deficit[q] > 0 && left[q] != 0) begin
        served.push_back(q);
        left[q]--;
        deficit[q] -= longint'(ppdu_of(plan_length[q]));
      end
      if (left[q] != 0) begin
        list.push_back(q);
      end
    end
  endfunction

  // Service order when one PPDU of a queue carries a zero-length MPDU. The queue sends the plan
  // already asked for, then moves to the tail with its deficit cut to zero.
  function automatic void drr_order_late(
      input int unsigned order[$], input int unsigned work[QUEUES], input int unsigned quantum,
      input int late_ppdu[QUEUES], output int unsigned served[$]);
    int unsigned   list   [     $];
    int unsigned   left   [QUEUES];
    int unsigned   sent   [QUEUES];
    longint signed deficit[QUEUES];
    list = order;
    left = work;
    sent = '{default: 0};
    deficit = '{default: 0};
    served.delete();
    while (list.size() != 0) begin
      int unsigned q;
      bit yield_next;
      q = list.pop_front();
      deficit[q] += longint'(quantum);
      yield_next = 1'b0;
      while (deficit[q] > 0 && left[q] != 0) begin
        served.push_back(q);
        left[q]--;
        deficit[q] -= longint'(ppdu_of(plan_length[q]));
        if (yield_next) begin
          if (deficit[q] > 0) deficit[q] = 0;
          break;
        end
        yield_next = (int'(sent[q]) == late_ppdu[q]);
        sent[q]++;
      end
      if (left[q] != 0) begin
        list.push_back(q);
      end
    end
  endfunction

  task automatic test_drr_yield();
    int unsigned first;
    int unsigned second;
    int unsigned work     [QUEUES];
    int          late_ppdu[QUEUES];
    int unsigned served   [     $];
    int unsigned order    [     $];
    $display("test drr yield: a queue sends an MPDU as zero-length delimiters");
    cfg = base_cfg();
    reset_all();
    first     = AC_NUM + 2;
    second    = AC_NUM + 3;

    // Give each queue five PSDUs per quantum and mark the first PSDU of the first queue late
    work      = '{default: 0};
    late_ppdu = '{default: -1};
    order     = '{first, second};
    foreach (order[i]) plan_length[order[i]] = 3200;
    work[first] = 8;
    work[second] = 8;
    late_ppdu[first] = 0;
    drr_order_late(order, work, 300 * CYC_PER_US, late_ppdu, served);
    plan_late[first] = 1'b1;
    add_work(first, AC_BE, 8);
    add_work(second, AC_BE, 8);
    wait_cycles(200);
    medium_quiet(1);

    // Expect the second queue after two PSDUs of the first
    wait_starts(served.size(), 3_000_000);
    wait_phy_idle();
    wait_cycles(200 * CYC_PER_US);
    check(starts.size() == served.size(), $sformatf(
          "%0d starts, expected %0d", starts.size(), served.size()));
    check(served.size() > 2 && served[2] == second, "second queue served at start 3");
    for (int n = 0; n < starts.size() && n < served.size(); n++) begin
      check(starts[n].ac == AC_BE && starts[n].queue == served[n], $sformatf(
            "start %0d from queue %0d, expected %0d", n, starts[n].queue, served[n]));
    end
    $write("  order");
    foreach (starts[n]) $write(" %0d", starts[n].queue - AC_NUM);
    $display("");
  endtask

  task automatic test_drr_leave();
    int unsigned first;
    int unsigned second;
    int unsigned third;
    int unsigned work   [QUEUES];
    int unsigned served [     $];
    int unsigned order  [     $];
    $display("test drr leave: a queue empties, a listed queue gets more work");
    cfg = base_cfg();
    cfg.drr_quantum_us = 16'd60;
    reset_all();
    first  = AC_NUM + 4;
    second = AC_NUM + 5;
    third  = AC_NUM + 6;

    // Size each PSDU to one quantum of air time
    work   = '{default: 0};
    order  = '{first, second, third};
    foreach (order[i]) plan_length[order[i]] = 3200;
    check(ppdu_of(3200) == 60 * CYC_PER_US, "one PSDU per quantum");

    // Expect the refill to keep the first queue in its one place
    work[first]  = 5;
    work[second] = 2;
    work[third]  = 4;
    drr_order(order, work, 60 * CYC_PER_US, served);
    add_work(first, AC_BE, 4);
    add_work(second, AC_BE, 2);
    add_work(third, AC_BE, 4);
    wait_cycles(200);
    medium_quiet(1);

    // Refill the first queue while it is served
    wait_starts(4, 1_000_000);
    check(starts.size() == 4 && starts[3].queue == first, "first queue served at start 4");
    add_work(first, AC_BE, 1);
    wait_starts(served.size(), 1_500_000);
    wait_phy_idle();
    wait_cycles(200 * CYC_PER_US);
    check(starts.size() == served.size(), $sformatf(
          "%0d starts, expected %0d", starts.size(), served.size()));
    for (int n = 0; n < starts.size() && n < served.size(); n++) begin
      check(starts[n].ac == AC_BE && starts[n].queue == served[n], $sformatf(
            "start %0d from queue %0d, expected %0d", n, starts[n].queue, served[n]));
    end
    $write("  order");
    foreach (starts[n]) $write(" %0d", starts[n].queue - AC_NUM);
    $display("");
  endtask

  // A plan the aggregator holds after the block ack is waited for while a SIFS start can be made
  task automatic test_next_hold();
    int unsigned hold_cyc[2] = '{300, 700};
    $display("test next hold: the continuation waits for a held plan, up to the SIFS deadline");
    follow_cycles = 1000;
    foreach (hold_cyc[k]) begin
      longint unsigned reply_at;
      cfg = base_cfg();
      cfg.edca[AC_VI].txop_limit_us = 16'd2000;
      reset_all();
      quiet_after = 1'b0;
      plan_length[2] = 4000;
      add_work(2, AC_VI, 2);
      wait_cycles(200);
      medium_quiet(1);
      wait_starts(1, 200_000);
      while (last_reply <= starts[0].cycle) tick();
      reply_at = last_reply;
      plan_hold[AC_VI] <= 1'b1;
      wait_cycles(hold_cyc[k]);
      plan_hold[AC_VI] <= 1'b0;
      wait_starts(2, 200_000);
      wait_phy_idle();
      if (starts.size() == 2) begin
        if (hold_cyc[k] < 576) begin
          check(starts[1].sifs && starts[1].cycle >= reply_at + hold_cyc[k], $sformatf(
                "hold %0d: continuation at %0d cycles after the block ack, SIFS %0d", hold_cyc[k],
                starts[1].cycle - reply_at, starts[1].sifs));
        end else begin
          check(!starts[1].sifs, $sformatf("hold %0d: TXOP continued past the SIFS deadline",
                                           hold_cyc[k]));
          check(grid_slots(starts[1].cycle, reply_at, aifs_of(2)) >= 0, $sformatf(
                "hold %0d: next TXOP %0d cycles after the block ack, off the slot grid",
                hold_cyc[k], starts[1].cycle - reply_at));
        end
      end
    end
    follow_cycles = 3;
  endtask

  // Toggle CCA and NAV at random while traffic runs
  bit chaos = 1'b0;
  int unsigned chaos_seed = 7;
  int unsigned chaos_cuts = 0;

  task automatic chaos_loop();
    forever begin
      if (!chaos) wait (chaos);
      tick();
      if (chaos) begin
        int unsigned r;
        r = $urandom(chaos_seed) % 100;
        chaos_seed = chaos_seed + 1;
        if (!phy_busy) begin
          if (!cca_busy && !nav_busy && (r < 40 || r >= 90)) chaos_cuts++;
          cca_busy <= (r < 40);
          nav_busy <= (r >= 90);
        end
        wait_cycles(1 + $urandom % 3000);
      end
    end
  endtask

  task automatic test_busy();
    int unsigned n_ctrl;
    $display("test busy: no start while CCA or NAV is busy");
    cfg = base_cfg();
    cfg.rts_threshold = 16'd4000;
    cfg.edca[AC_VI].txop_limit_us = 16'd1000;
    for (int a = 0; a < AC_NUM; a++) cfg.edca[a].cwmax_exp = 4'd4;
    reset_all();
    quiet_after = 1'b0;
    plan_length[1] = 5000;
    plan_length[2] = 1500;
    plan_length[3] = 800;
    plan_ack[3] = 1'b1;
    plan_ba[3] = 1'b0;
    add_work(1, AC_BE, 12);
    add_work(2, AC_VI, 12);
    add_work(3, AC_VO, 12);
    cca_busy <= 1'b0;
    chaos = 1'b1;
    wait_starts(36, 40_000_000);
    chaos = 1'b0;
    wait_phy_idle();
    n_ctrl = ctrl_sent;
    $display("  %0d starts and %0d RTS under random CCA and NAV, %0d idle stretches cut",
             starts.size(), n_ctrl, chaos_cuts);
  endtask

  // Reset in the middle of an exchange, then traffic in the first cycle after it
  task automatic test_reset();
    int unsigned aifs;
    int unsigned first;
    $display("test reset: reset during a PPDU, queue event in the first cycle after it");
    cfg = base_cfg();
    reset_all();
    aifs = aifs_of(2);
    plan_length[1] = 20000;
    add_work(1, AC_BE, 3);
    wait_cycles(200);
    medium_quiet(1);
    wait_starts(1, 100_000);
    wait_cycles(1000);

    // The PHY goes on with the PPDU begun before the reset, so the medium stays busy, and the
    // peer's answer is not played because the device no longer waits for it
    respond = 1'b0;
    rst_n <= 1'b0;
    wait_cycles(3);
    rst_n <= 1'b1;
    cca_busy <= 1'b1;
    plans_left[1] = 0;
    add_work(2, AC_VI, 1);
    first = starts.size();
    wait_phy_idle();
    wait_starts(first + 1, 200_000);
    check(starts[first].ac == AC_VI, "only the queue added after reset contends");
    check(starts[first].cycle == idle_since + aifs + 1, $sformatf(
          "start %0d cycles after idle, AIFS %0d", starts[first].cycle - idle_since, aifs));
    wait_phy_idle();
  endtask

  // Saturated AC_BE with block acks and no TXOP limit: every PPDU starts its own TXOP
  task automatic test_ba_gap();
    int unsigned aifs;
    int          slots;
    $display("test ba gap: each PPDU after a block ack waits AIFS and whole slots");
    cfg = base_cfg();
    cfg.edca[AC_BE].cwmin_exp = 4'd4;
    cfg.edca[AC_BE].cwmax_exp = 4'd4;
    reset_all();
    aifs = aifs_of(2);
    quiet_after = 1'b0;
    add_work(AC_NUM, AC_BE, 12);
    wait_cycles(200);
    medium_quiet(1);
    wait_starts(12, 4_000_000);
    wait_phy_idle();
    for (int n = 1; n < starts.size(); n++) begin
      slots = grid_slots(starts[n].cycle, starts[n-1].done, aifs);
      check(!starts[n].sifs && slots >= 0 && slots <= 15, $sformatf(
            "start %0d %0d cycles after the block ack, AIFS %0d",
            n,
            starts[n].cycle - starts[n-1].done,
            aifs
            ));
    end
    check(count_txop[AC_BE] == starts.size(), $sformatf(
          "%0d TXOPs counted for %0d starts", count_txop[AC_BE], starts.size()));
  endtask

  // Backoff draws over a fixed window: mean and a chi-square test over the buckets
  task automatic test_backoff_uniform();
    localparam int unsigned DRAWS = 1000;
    localparam int unsigned CW = 7;
    // Chi-square with 7 degrees of freedom at p = 0.001
    localparam real CHI_LIMIT = 24.32;
    int unsigned aifs;
    int unsigned bucket   [CW+1];
    int unsigned total;
    int          slots;
    real         mean;
    real         chi;
    real         expected;
    $display("test backoff uniform: %0d draws over CW %0d", DRAWS, CW);
    cfg = base_cfg();
    cfg.edca[AC_BE].cwmin_exp = 4'd3;
    cfg.edca[AC_BE].cwmax_exp = 4'd3;
    reset_all();
    aifs = aifs_of(2);
    quiet_after = 1'b0;

    // Shorten the preamble, because only the gap after each PPDU is measured
    preamble_cyc = 2 * CYC_PER_US;
    plan_ba[1] = 1'b0;
    plan_ack[1] = 1'b0;
    plan_length[1] = 16;
    bucket = '{default: 0};
    total = 0;
    add_work(1, AC_BE, DRAWS + 1);
    wait_cycles(200);
    medium_quiet(1);
    for (int n = 1; n <= DRAWS; n++) begin
      wait_starts(n + 1, 200_000);
      if (starts.size() < n + 1) break;
      slots = grid_slots(starts[n].cycle, starts[n-1].done, aifs);
      check(slots >= 0 && slots <= int'(CW), $sformatf(
            "draw %0d: start %0d cycles after idle", n, starts[n].cycle - starts[n-1].done));
      if (slots >= 0 && slots <= int'(CW)) begin
        bucket[slots]++;
        total += slots;
      end
      if (n % 250 == 0) $display("  %0d draws", n);
    end
    wait_phy_idle();
    mean = real'(total) / real'(DRAWS);
    expected = real'(DRAWS) / real'(CW + 1);
    chi = 0.0;
    foreach (bucket[k]) chi += (real'(bucket[k]) - expected) ** 2 / expected;
    $write("  buckets");
    foreach (bucket[k]) $write(" %0d", bucket[k]);
    $display("");
    $display("  mean %0.3f slots (CW/2 = %0.1f), chi-square %0.2f (limit %0.2f)", mean,
             real'(CW) / 2.0, chi, CHI_LIMIT);
    check(mean >= real'(CW) / 2.0 - 0.5 && mean <= real'(CW) / 2.0 + 0.5, "mean backoff");
    check(chi <= CHI_LIMIT, "backoff buckets uniform");
  endtask

  // Block acks from another station, for another TID or from an unknown TA
  task automatic test_foreign();
    int unsigned   q;
    int unsigned   first;
    int unsigned   n_starts;
    int unsigned   expect_foreign;
    foreign_kind_e kinds          [3];
    bar_req_t      b;
    $display("test foreign: a block ack that is not the peer's is ignored and counted");
    cfg = base_cfg();
    reset_all();
    q = AC_NUM + 2;
    kinds = '{OTHER_STATION, OTHER_TID, UNKNOWN_TA};
    n_starts = 0;
    expect_foreign = 0;
    wait_cycles(200);
    medium_quiet(1);
    foreach (kinds[k]) begin
      foreign_kind = kinds[k];

      // In place of the peer's block ack the exchange times out
      foreign_mode = FOREIGN_ONLY;
      first = events.size();
      add_work(q, AC_BE, 1);
      n_starts++;
      wait_starts(n_starts, 400_000);
      wait_phy_idle();
      wait_cycles(150 * CYC_PER_US);
      expect_foreign++;
      check(
          events.size() == first + 1 && events[first].kind == TBA_EV_TIMEOUT &&
            events[first].txq == qof(
          q), $sformatf(
          "kind %0d alone: %0d events, first kind %0d", k, events.size() - first, events[first].kind
          ));

      // Before the peer's own, the peer's block ack is taken
      foreign_mode = FOREIGN_FIRST;
      first = events.size();
      add_work(q, AC_BE, 1);
      n_starts++;
      wait_starts(n_starts, 400_000);
      wait_phy_idle();
      wait_cycles(150 * CYC_PER_US);
      expect_foreign++;
      check(
          events.size() == first + 1 && events[first].kind == TBA_EV_BLOCK_ACK &&
            events[first].txq == qof(
          q) && events[first].ssn == SN_W'(sn_next - 1) && events[first].bitmap == 64'hFF,
          $sformatf(
          "kind %0d first: %0d events, first kind %0d", k, events.size() - first, events[first].kind
          ));
    end

    // The answer to a BlockAckReq is matched the same way
    b = '0;
    b.ac = AC_BE;
    b.txq = qof(AC_NUM + 5);
    b.station = 7'd21;
    b.tid = 4'd3;
    b.ssn = 12'd77;
    foreign_kind = OTHER_TID;
    foreach (kinds[k]) begin
      if (k == 2) break;
      foreign_mode = (k == 0) ? FOREIGN_ONLY : FOREIGN_FIRST;
      first = events.size();
      bar_valid <= 1'b1;
      bar <= b;
      tick();
      while (!bar_ready) tick();
      bar_valid <= 1'b0;
      while (ctrl_sent < k + 1) tick();
      wait_phy_idle();
      wait_cycles(150 * CYC_PER_US);
      expect_foreign++;
      check(
          events.size() == first + 1 && events[first].txq == b.txq &&
            events[first].kind == ((k == 0) ? TBA_EV_TIMEOUT : TBA_EV_BLOCK_ACK),
          $sformatf(
          "BlockAckReq %0d: %0d events, first kind %0d",
          k,
          events.size() - first,
          events[first].kind
          ));
    end
    foreign_mode = FOREIGN_NONE;
    check(count_foreign[AC_BE] == expect_foreign, $sformatf(
          "%0d foreign block acks counted, expected %0d", count_foreign[AC_BE], expect_foreign));
    check(count_timeout[AC_BE] == 4, $sformatf(
          "%0d response timeouts counted, expected 4", count_timeout[AC_BE]));
    $display("  %0d foreign block acks ignored", count_foreign[AC_BE]);
  endtask

  // Work that arrives after the backoff has ended starts on the next slot boundary
  task automatic test_late_work();
    int unsigned aifs;
    int          slots;
    $display("test late work: a plan ready long after AIFS starts on a slot boundary");
    cfg = base_cfg();
    reset_all();
    aifs = aifs_of(2);
    quiet_after = 1'b0;
    medium_quiet(1);
    wait_cycles(aifs + 5 * SLOT_CYC + 1234);
    add_work(1, AC_BE, 1);
    wait_starts(1, 200_000);
    wait_phy_idle();
    slots = backoff_slots(starts[0].cycle, aifs);
    check(slots >= 5, $sformatf(
          "start %0d cycles after idle is off the slot grid", starts[0].cycle - idle_since));
  endtask

  // A VHT single MPDU of a session is answered by an ACK, which merges as one bit
  task automatic test_single();
    int unsigned q;
    $display("test single: a session's single MPDU answered by an ACK");
    cfg = base_cfg();
    reset_all();
    q = AC_NUM + 3;
    plan_single[q] = 1'b1;
    add_work(q, AC_BE, 2);
    wait_cycles(200);
    medium_quiet(1);
    wait_starts(2, 400_000);
    wait_phy_idle();
    wait_cycles(150 * CYC_PER_US);
    check(events.size() == 2, $sformatf("%0d events for two single MPDUs", events.size()));
    foreach (events[i]) begin
      check(
          events[i].kind == TBA_EV_BITMAP && events[i].bitmap == 64'h1 &&
            events[i].ssn == SN_W'(sn_next - 2 + i) && events[i].txq == qof(
          q), $sformatf("event %0d: kind %0d SN %0d", i, events[i].kind, events[i].ssn));
    end
    check(count_timeout[AC_BE] == 0 && count_foreign[AC_BE] == 0, "the ACK counted as foreign");
  endtask

  task automatic test_unstarted();
    int unsigned q;
    int unsigned aifs;
    $display("test unstarted: a non-HT data PPDU the framer does not start");
    cfg = base_cfg();
    cfg.edca[AC_BE].cwmin_exp = 4'd4;
    cfg.edca[AC_BE].cwmax_exp = 4'd4;
    reset_all();
    quiet_after = 1'b0;
    aifs = aifs_of(2);
    q = 1;
    plan_ba[q] = 1'b0;
    plan_ack[q] = 1'b1;
    plan_nonht[q] = 1'b1;
    plan_length[q] = 300;
    unstart_ppdus = 4;
    add_work(q, AC_BE, 1);
    wait_cycles(200);
    medium_quiet(1);
    wait_starts(5, 2_000_000);
    wait_phy_idle();
    wait_cycles(150 * CYC_PER_US);

    // The medium stays idle, so each retry keeps the slot grid of the first start, and with no
    // backoff drawn it starts at the next boundary
    for (int i = 1; i < starts.size(); i++) begin
      longint unsigned gap;
      gap = starts[i].cycle - starts[i-1].done;
      check(!starts[i].sifs && grid_slots(starts[i].cycle, idle_since, aifs) >= 0, $sformatf(
            "start %0d at %0d is off the slot grid of the medium idle since %0d", i,
            starts[i].cycle, idle_since));
      check(gap <= SLOT_CYC + 16, $sformatf(
            "start %0d: %0d cycles after the end of the one before, a slot is %0d", i, gap,
            SLOT_CYC));
    end
    check(starts.size() == 5 && !starts[4].unstarted, "the fifth start is sent");
    check(events.size() == 1 && events[0].kind == TBA_EV_BITMAP, $sformatf(
          "%0d scoreboard events, only the ACK of the sent PPDU expected", events.size()));
    check(count_late == 0 && count_timeout[AC_BE] == 0, $sformatf(
          "%0d late starts and %0d response timeouts counted", count_late,
          count_timeout[AC_BE]));
    check(count_txop[AC_BE] == 1, $sformatf("%0d TXOPs won for 1 start raised of 5",
                                            count_txop[AC_BE]));
    check(charges == 1, $sformatf("%0d air-time charges for 1 PPDU sent", charges));
    quiet_after = 1'b1;
  endtask

  // A VHT start that the framer gives back before its request rises, as it does for a session
  // whose entry write the register port has taken, costs no charge, TXOP or backoff
  task automatic test_vht_given_back();
    int unsigned q;
    int unsigned aifs;
    $display("test VHT given back: a VHT data start withdrawn before its request contends again");
    cfg = base_cfg();
    cfg.edca[AC_BE].cwmin_exp = 4'd4;
    cfg.edca[AC_BE].cwmax_exp = 4'd4;
    reset_all();
    quiet_after = 1'b0;
    aifs = aifs_of(2);
    q = 1;
    plan_ba[q] = 1'b0;
    plan_ack[q] = 1'b1;
    plan_nonht[q] = 1'b0;
    plan_length[q] = 1500;
    unstart_ppdus = 3;
    add_work(q, AC_BE, 1);
    wait_cycles(200);
    medium_quiet(1);
    wait_starts(4, 2_000_000);
    wait_phy_idle();
    wait_cycles(150 * CYC_PER_US);

    // The medium stays idle, so each start after a give-back keeps the slot grid with no
    // backoff drawn
    for (int i = 1; i < starts.size(); i++) begin
      longint unsigned gap;
      gap = starts[i].cycle - starts[i-1].done;
      check(!starts[i].sifs && grid_slots(starts[i].cycle, idle_since, aifs) >= 0, $sformatf(
            "start %0d at %0d is off the slot grid of the medium idle since %0d", i,
            starts[i].cycle, idle_since));
      check(gap <= SLOT_CYC + 16, $sformatf(
            "start %0d: %0d cycles after the give-back before it, a slot is %0d", i, gap,
            SLOT_CYC));
    end
    check(starts.size() == 4 && !starts[3].unstarted, "the fourth start is sent");
    check(events.size() == 1 && events[0].kind == TBA_EV_BITMAP, $sformatf(
          "%0d scoreboard events, only the ACK of the sent PPDU expected", events.size()));
    check(count_txop[AC_BE] == 1, $sformatf("%0d TXOPs won for 1 start raised of 4",
                                            count_txop[AC_BE]));
    check(charges == 1, $sformatf("%0d air-time charges for 1 PPDU sent", charges));
    quiet_after = 1'b1;
  endtask

  task automatic test_requeue();
    int unsigned q;
    int unsigned aifs;
    int unsigned reqs_before;
    $display("test requeue: a non-HT start given back for a busy medium contends again");
    cfg = base_cfg();
    cfg.edca[AC_BE].cwmin_exp = 4'd4;
    cfg.edca[AC_BE].cwmax_exp = 4'd4;
    reset_all();
    quiet_after = 1'b0;
    aifs = aifs_of(2);
    q = 1;
    plan_ba[q] = 1'b0;
    plan_ack[q] = 1'b1;
    plan_nonht[q] = 1'b1;
    plan_length[q] = 300;
    requeue_ppdus = 3;
    add_work(q, AC_BE, 1);
    wait_cycles(200);
    medium_quiet(1);
    wait_starts(4, 2_000_000);
    wait_phy_idle();
    wait_cycles(150 * CYC_PER_US);

    // Each start given back waits for AIFS after the medium turns idle again, with no new
    // backoff, and the plan is offered again without a new request
    check(starts.size() == 4 && !starts[3].requeued, "the fourth start is sent");
    for (int i = 1; i < starts.size(); i++) begin
      check(!starts[i].sifs && grid_slots(starts[i].cycle, starts[i-1].done, aifs) == 0,
            $sformatf("start %0d at %0d is not AIFS after the medium went idle at %0d", i,
                      starts[i].cycle, starts[i-1].done));
    end
    reqs_before = 0;
    foreach (req_cycles[i]) if (starts.size() == 4 && req_cycles[i] < starts[3].cycle) reqs_before++;
    check(reqs_before == 1, $sformatf("%0d plan requests before the PPDU sent, one expected",
                                      reqs_before));
    check(events.size() == 1 && events[0].kind == TBA_EV_BITMAP, $sformatf(
          "%0d scoreboard events, only the ACK of the sent PPDU expected", events.size()));
    check(count_late == 0 && count_timeout[AC_BE] == 0, $sformatf(
          "%0d late starts and %0d response timeouts counted", count_late,
          count_timeout[AC_BE]));
    check(count_txop[AC_BE] == 1, $sformatf("%0d TXOPs won for 1 start raised of 4",
                                            count_txop[AC_BE]));
    check(charges == 1, $sformatf("%0d air-time charges for 1 PPDU sent", charges));
    quiet_after = 1'b1;
  endtask

  // Check the medium at every start the device makes
  always @(posedge clk) begin
    if (rst_n && start_valid && !start.sifs_start) begin
      check(!cca_busy && !nav_busy, "contention start while CCA or NAV busy");
    end
    if (rst_n && ca_ctrl_valid && ca_ctrl_ready) begin
      check(!cca_busy && !nav_busy, "RTS or BlockAckReq while CCA or NAV busy");
    end
  end

  // A peer frame that needs a response, then the response sent SIFS after it
  task automatic own_response(input int unsigned rx_us, input int unsigned tx_us);
    rx_busy <= 1'b1;
    wait_cycles(rx_us * CYC_PER_US);
    rxend_valid <= 1'b1;
    tick();
    rxend_valid <= 1'b0;
    rx_busy <= 1'b0;
    resp_busy <= 1'b1;
    wait_cycles(30);
    resp_busy <= 1'b0;
    phy_txstart_valid <= 1'b1;
    tick();
    phy_txstart_valid <= 1'b0;
    wait_cycles(SIFS_CYC + tx_us * CYC_PER_US);
    phy_txend <= 1'b1;
    tick();
    phy_txend <= 1'b0;
  endtask

  // The own response restarts AIFS and holds the backoff
  task automatic test_own_response();
    int unsigned     aifs;
    int              slots;
    longint unsigned tx_done;
    $display("test own response: AIFS and whole slots after the block's own block ack");
    cfg = base_cfg();
    cfg.edca[AC_BE].cwmin_exp = 4'd3;
    cfg.edca[AC_BE].cwmax_exp = 4'd3;
    reset_all();
    aifs = aifs_of(2);
    for (int n = 0; n < 6; n++) begin
      medium_quiet(1);
      wait_cycles(n * 1000);
      add_work(1, AC_BE, 1);
      own_response(40, BA_US);
      tx_done = cycle;
      wait_starts(n + 1, 200_000);
      slots = grid_slots(starts[n].cycle, tx_done, aifs);
      check(!starts[n].sifs && slots >= 0 && slots <= 7, $sformatf(
            "start %0d cycles after the own block ack ended, AIFS %0d",
            longint'(starts[n].cycle) - longint'(tx_done),
            aifs
            ));
      wait_phy_idle();
    end
  endtask

  // A response owed after the peer's block ack goes first and ends the TXOP
  task automatic test_owed_response();
    int unsigned first;
    $display("test owed response: a response due during a TXOP is sent before any continuation");
    cfg = base_cfg();
    cfg.edca[AC_VI].txop_limit_us = 16'd3000;
    reset_all();
    plan_length[2] = 2000;
    respond = 1'b0;
    quiet_after = 1'b0;
    add_work(2, AC_VI, 3);
    wait_cycles(200);
    medium_quiet(1);
    wait_starts(1, 100_000);
    while (!txend_valid) tick();
    tick();
    first = starts.size();

    // The block ack arrives while the reception that carries it still needs a response
    wait_cycles(SIFS_CYC);
    rx_busy <= 1'b1;
    wait_cycles(BA_US * CYC_PER_US);
    ctrl_valid <= 1'b1;
    ctrl.frame <= RXF_BA;
    ctrl.ssn <= SN_W'(sn_next);
    ctrl.bitmap <= 64'hFF;
    ctrl.sta_hit <= 1'b1;
    ctrl.station <= STA_W'(plan_station[2]);
    ctrl.tid <= TID_W'(plan_tid[2]);
    tick();
    ctrl_valid <= 1'b0;
    wait_cycles(20);
    rxend_valid <= 1'b1;
    tick();
    rxend_valid <= 1'b0;
    rx_busy <= 1'b0;
    resp_busy <= 1'b1;
    repeat (40) begin
      tick();
      check(starts.size() == first, "TXOP continuation taken ahead of the owed response");
    end
    resp_busy <= 1'b0;
    respond = 1'b1;
    medium_quiet(1);
    wait_starts(first + 1, 200_000);
    check(!starts[first].sifs, "TXOP continued after a response this block owed");
    wait_phy_idle();
  endtask

  // Different own addresses seed different first backoffs
  task automatic test_seed();
    int unsigned aifs;
    int          slots[8];
    int          seen [int];
    $display("test seed: own addresses that differ in their last octet seed different draws");
    aifs = aifs_of(2);
    for (int n = 0; n < 8; n++) begin
      cfg = base_cfg();
      cfg.own_addr = 48'h00_00_00_00_11_02 | (48'(n + 1) << 40);
      cfg.edca[AC_BE].cwmin_exp = 4'd4;
      cfg.edca[AC_BE].cwmax_exp = 4'd4;
      reset_all();
      add_work(1, AC_BE, 1);
      wait_cycles(200);
      medium_quiet(1);
      wait_starts(1, 100_000);
      slots[n] = backoff_slots(starts[0].cycle, aifs);
      check(slots[n] >= 0 && slots[n] <= 15, $sformatf("first backoff %0d slots", slots[n]));
      seen[slots[n]] = 1;
      wait_phy_idle();
    end
    $display("  first backoffs %p", slots);
    check(seen.num() >= 4, $sformatf("%0d distinct first backoffs over 8 addresses", seen.num()));
  endtask

  initial begin
    cfg = base_cfg();
    reset_all();
    fork
      phy_loop();
      chaos_loop();
    join_none
    test_tsf();
    test_aifs();
    test_cw();
    test_collision();
    test_txop();
    test_next_hold();
    test_rts();
    test_late_start();
    test_rts_grid();
    test_ack_bar();
    test_bar_fence();
    test_bar_fence_held();
    test_bar_fence_offer();
    test_ctrl_counts();
    test_bar_ssn();
    test_drr();
    test_drr_leave();
    test_drr_yield();
    test_carried();
    test_relist();
    test_busy();
    test_reset();
    test_ba_gap();
    test_backoff_uniform();
    test_foreign();
    test_single();
    test_unstarted();
    test_vht_given_back();
    test_requeue();
    test_late_work();
    test_own_response();
    test_owed_response();
    test_seed();
    if (errors != 0) begin
      $display("FAIL tb_clm_chan_access: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS tb_clm_chan_access");
    $finish;
  end

endmodule
