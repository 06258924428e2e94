// Channel access exchange

module clm_ca_exchange
  import clm_pkg::*;
#(
    parameter int unsigned TIME_W = 26
) (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] rts_threshold,
    input logic [15:0] ack_timeout_us,
    input logic [15:0] ba_timeout_us,

    // Medium state
    input logic     medium_free,
    input logic     own_tx_busy,
    input logic     mac_phy_txstart_valid,
    input logic     phy_mac_rxend,
    input logic     rsp_ca_resp_busy,
    input logic     dag_ca_rx_busy,
    input logic     dag_ca_ctrl_valid,
    input rx_ctrl_t dag_ca_ctrl,

    // Contention and TXOP
    input  logic              win_valid,
    input  ac_e               win_ac,
    input  logic [AC_NUM-1:0] collision,
    input  logic              txop_on,
    input  logic              next_fits,
    output ac_e               exchange_ac,
    output logic              contending,
    output logic              exchange_open,
    output logic              idle_counts,
    output logic [AC_NUM-1:0] cw_fail,
    output logic [AC_NUM-1:0] cw_fail_long,
    output logic [AC_NUM-1:0] cw_success,
    output logic [AC_NUM-1:0] draw,

    // Plan of the exchange
    input  plan_info_t              exchange_plan,
    input  logic                    exchange_plan_valid,
    input  logic       [AC_NUM-1:0] agg_ca_plan_hold,
    input  logic                    use_rts,
    input  logic       [AC_NUM-1:0] rts_match,
    output logic                    win,
    output logic                    rts_wait,

    // Starts, control frames and transmit ends
    output logic        ca_agg_start_valid,
    output plan_start_t ca_agg_start,
    output logic        ca_agg_ctrl_valid,
    input  logic        agg_ca_ctrl_ready,
    output logic        ca_agg_sifs_late,
    input  logic        agg_ca_txend_valid,
    input  tx_end_t     agg_ca_txend,
    input  logic        agg_tba_event_valid,
    input  tba_event_t  agg_tba_event,
    output logic        data_start,
    output logic        data_request,
    output logic        data_cancel,

    // BlockAckReqs
    input  logic     [AC_NUM-1:0] bar_pending,
    input  logic                  bar_first,
    input  bar_req_t              exchange_bar,
    input  logic                  merge_cleared,
    output logic                  bar_offered,
    output logic                  bar_sent,
    output logic                  bar_returned,
    output logic                  bar_done,
    output logic                  merge_valid,
    output queue_t                merge_txq,
    output logic     [  SN_W-1:0] merge_ssn,

    // Session writes
    input logic   tba_ca_fence_valid,
    input queue_t tba_ca_fence,

    // Transmit scoreboard
    output logic       ca_tba_event_valid,
    output tba_event_t ca_tba_event,
    output logic       ca_tba_event_stale,
    output logic       ca_tba_event_bar_clear,
    output logic       ca_tba_stale_valid,
    output queue_t     ca_tba_stale_txq,
    output logic       ba_from_peer,

    // Counter events
    output cnt_ac_event_t ca_reg_cnt_ac
);

  localparam int unsigned GRACE_CYC = 64;
  localparam int unsigned RXEND_W = 10;
  localparam logic [RXEND_W-1:0] SIFS_LATE_CYC = RXEND_W'(632);

  // A continuation start passes to the PHY in two cycles. Taking it by 616 cycles after the
  // receive end keeps the request well inside the framer's late mark.
  localparam logic [RXEND_W-1:0] NEXT_LAST_CYC = RXEND_W'(616);

  // An exchange of a session started within eight cycles of a write of its entry is taken as
  // one of the earlier setup, and its answer and reports are ignored. Writes come at least two
  // cycles apart, so four are remembered.
  localparam int unsigned FENCE_HOLD_W = 3;
  localparam int unsigned FENCE_DEPTH = 4;

  typedef enum logic [3:0] {
    ST_CONTEND,
    ST_WIN,
    ST_RTS_DURATION,
    ST_RTS_SEND,
    ST_RTS_TX,
    ST_WAIT_CTS,
    ST_DATA_TX,
    ST_WAIT_RESP,
    ST_BAR_SEND,
    ST_BAR_TX,
    ST_WAIT_BAR,
    ST_NEXT,
    ST_END
  } state_e;

  state_e                                            state_q;
  ac_e                                               xac_q;
  queue_t                                            x_txq_q;
  logic                                              x_needs_ack_q;
  logic                                              x_needs_ba_q;
  logic                                              x_single_q;
  logic                                              x_long_q;
  logic          [       SN_W-1:0]                   ack_sn_q;
  logic          [       SN_W-1:0]                   x_ssn_q;
  logic          [      STA_W-1:0]                   x_station_q;
  logic          [      TID_W-1:0]                   x_tid_q;

  // Exchange decode
  logic                                              start_now;
  logic                                              start_sifs;
  logic                                              start_rts;
  logic                                              timer_load;
  logic          [           15:0]                   timer_load_us;
  logic                                              timer_expired;
  logic                                              resp_match;
  logic                                              cts_match;
  logic                                              ba_match;
  logic          [      STA_W-1:0]                   peer_station;
  logic          [      TID_W-1:0]                   peer_tid;
  logic                                              foreign_now;
  logic                                              txop_won;
  logic                                              fail_now;
  logic                                              fail_long;
  logic                                              success_now;
  logic                                              event_valid;
  tba_event_t                                        event_next;
  logic                                              bar_withdrawn;
  logic                                              withdrawn;
  state_e                                            state_next;
  logic                                              unused_fields;

  // Response timer and receive end
  logic          [     TIME_W-1:0]                   timer_q;
  logic                                              rx_busy_q;
  logic          [    RXEND_W-1:0]                   since_phy_rxend_q;

  // Session writes met by an exchange
  queue_t                                            exchange_txq;
  logic                                              fence_hit;
  queue_t        [FENCE_DEPTH-1:0]                   fence_txq_q;
  logic          [FENCE_DEPTH-1:0][FENCE_HOLD_W-1:0] fence_age_q;
  logic                                              x_stale_q;

  // Reports
  logic                                              event_valid_q;
  tba_event_t                                        event_q;
  logic                                              event_stale_q;
  logic                                              event_bar_clear_q;
  cnt_ac_event_t                                     count_next;
  cnt_ac_event_t                                     count_q;

  // Data start waiting for its request
  logic                                              data_wait_q;
  logic                                              data_opens_q;
  logic                                              data_cancel_q;

  // Control frame waiting for its request
  logic                                              ctrl_handover;
  logic                                              ctrl_request;
  logic                                              ctrl_wait_q;
  logic                                              request_risen_q;

  // Name the exchange for the units around it
  assign exchange_ac = xac_q;
  assign contending = (state_q == ST_CONTEND);
  assign exchange_open = (state_q != ST_CONTEND) && (state_q != ST_END);
  assign win = (state_q == ST_WIN);
  assign rts_wait = (state_q == ST_RTS_DURATION);
  assign bar_offered = (state_q == ST_BAR_SEND);
  assign bar_sent = state_q inside {ST_BAR_TX, ST_WAIT_BAR};

  // Count the medium idle from the win until the framer raises its start, so that an exchange
  // that sends nothing keeps the slot grid of the idle medium. This covers an RTS or BlockAckReq
  // given back before its request rises. Only the waits for a response stop the count, because
  // AIFS after an unanswered frame runs from the end of its timeout.
  assign idle_counts = !(state_q inside {ST_WAIT_CTS, ST_WAIT_RESP, ST_WAIT_BAR});

  // Match received control frames. A block ack must come from the exchange's peer and name its
  // TID, because another station's block ack would otherwise merge into this session. The peer
  // answers a VHT single MPDU of a session with an ACK.
  assign peer_station = (state_q == ST_WAIT_BAR) ? exchange_bar.station : x_station_q;
  assign peer_tid = (state_q == ST_WAIT_BAR) ? exchange_bar.tid : x_tid_q;
  assign ba_from_peer = dag_ca_ctrl.sta_hit && (dag_ca_ctrl.station == peer_station) &&
      (dag_ca_ctrl.tid == peer_tid);
  assign cts_match = dag_ca_ctrl_valid && (dag_ca_ctrl.frame == RXF_CTS);
  assign ba_match = dag_ca_ctrl_valid && (dag_ca_ctrl.frame == RXF_BA) && ba_from_peer;
  assign resp_match = dag_ca_ctrl_valid &&
      ((x_needs_ba_q && (dag_ca_ctrl.frame == RXF_BA) && ba_from_peer) ||
      ((x_needs_ack_q || x_single_q) && (dag_ca_ctrl.frame == RXF_ACK)));

  // Ignore and count any other ACK or block ack while a response is due
  assign foreign_now = dag_ca_ctrl_valid &&
      ((dag_ca_ctrl.frame == RXF_ACK) || (dag_ca_ctrl.frame == RXF_BA)) &&
      (((state_q == ST_WAIT_RESP) && !resp_match) || ((state_q == ST_WAIT_BAR) && !ba_match));

  // Run the exchange
  always_comb begin
    state_next = state_q;
    start_now = 1'b0;
    start_sifs = 1'b0;
    start_rts = 1'b0;
    timer_load = 1'b0;
    timer_load_us = ack_timeout_us;
    fail_now = 1'b0;
    fail_long = 1'b0;
    success_now = 1'b0;
    event_valid = 1'b0;
    event_next = '0;
    event_next.txq = x_txq_q;
    ca_agg_ctrl_valid = 1'b0;

    case (state_q)
      ST_CONTEND: begin
        if (win_valid) begin
          state_next = ST_WIN;
        end
      end

      ST_WIN: begin
        if (bar_first) begin
          state_next = ST_BAR_SEND;
        end else if (!exchange_plan_valid) begin
          state_next = ST_CONTEND;
        end else if (use_rts) begin
          state_next = rts_match[xac_q] ? ST_RTS_SEND : ST_RTS_DURATION;
        end else if (medium_free) begin
          start_now  = 1'b1;
          state_next = ST_DATA_TX;
        end else begin
          state_next = ST_CONTEND;
        end
      end

      // Wait for a Duration asked after a late plan change
      ST_RTS_DURATION: begin
        if (!exchange_plan_valid || !use_rts) begin
          state_next = ST_CONTEND;
        end else if (rts_match[xac_q]) begin
          state_next = ST_RTS_SEND;
        end
      end

      ST_RTS_SEND, ST_BAR_SEND: begin
        ca_agg_ctrl_valid = medium_free && !bar_withdrawn;
        if (!medium_free || bar_withdrawn) begin
          state_next = ST_CONTEND;
        end else if (agg_ca_ctrl_ready) begin
          state_next = (state_q == ST_RTS_SEND) ? ST_RTS_TX : ST_BAR_TX;
        end
      end

      // Contend again for a frame withdrawn before the PHY took it
      ST_RTS_TX, ST_BAR_TX: begin
        if (agg_ca_txend_valid && agg_ca_txend.ctrl &&
            (agg_ca_txend.ctrl_kind == ((state_q == ST_RTS_TX) ? CTRL_RTS : CTRL_BAR))) begin
          if (agg_ca_txend.withdrawn) begin
            state_next = ST_CONTEND;
          end else begin
            timer_load = 1'b1;
            timer_load_us = (state_q == ST_RTS_TX) ? ack_timeout_us : ba_timeout_us;
            state_next = (state_q == ST_RTS_TX) ? ST_WAIT_CTS : ST_WAIT_BAR;
          end
        end
      end

      ST_WAIT_CTS: begin
        if (cts_match) begin
          if (exchange_plan_valid) begin
            start_now  = 1'b1;
            start_sifs = 1'b1;
            start_rts  = 1'b1;
            state_next = ST_DATA_TX;
          end else begin
            state_next = ST_END;
          end
        end else if (timer_expired) begin
          fail_now = 1'b1;
          event_valid = 1'b1;
          event_next.kind = TBA_EV_RTS_FAIL;
          event_next.txq = exchange_plan.txq;
          event_next.ssn = exchange_plan.ssn;
          state_next = ST_END;
        end
      end

      ST_DATA_TX: begin
        if (agg_ca_txend_valid && !agg_ca_txend.ctrl) begin
          // Contend again for a TXOP start the framer did not raise, with the backoff and
          // contention window as they were, because nothing went on air. One inside a TXOP
          // ends it.
          if (agg_ca_txend.withdrawn) begin
            state_next = (data_wait_q && data_opens_q) ? ST_CONTEND : ST_END;
          end else if (agg_ca_txend.aborted) begin
            fail_now = 1'b1;
            fail_long = x_long_q;
            event_valid = 1'b1;
            event_next.kind = TBA_EV_TIMEOUT;
            state_next = ST_END;
          end else if (x_needs_ba_q || x_needs_ack_q) begin
            timer_load = 1'b1;
            timer_load_us = x_needs_ba_q ? ba_timeout_us : ack_timeout_us;
            state_next = ST_WAIT_RESP;
          end else begin
            // Complete a frame that solicits no response at its transmit end. The TXOP ends
            // here, because a continuation is timed SIFS from a response.
            success_now       = 1'b1;
            event_valid       = 1'b1;
            event_next.kind   = TBA_EV_BITMAP;
            event_next.ssn    = x_ssn_q;
            event_next.bitmap = 64'h1;
            event_next.status = TXS_GROUP_SENT;
            state_next        = ST_END;
          end
        end
      end

      ST_WAIT_RESP: begin
        if (resp_match) begin
          success_now = 1'b1;
          event_valid = 1'b1;
          event_next.kind = TBA_EV_BITMAP;
          if (dag_ca_ctrl.frame == RXF_BA) begin
            event_next.kind = TBA_EV_BLOCK_ACK;
            event_next.ssn = dag_ca_ctrl.ssn;
            event_next.bitmap = dag_ca_ctrl.bitmap;
          end else begin
            event_next.ssn = ack_sn_q;
            event_next.bitmap = 64'h1;
          end
          state_next = ST_NEXT;
        end else if (timer_expired) begin
          fail_now = 1'b1;
          fail_long = x_long_q;
          event_valid = 1'b1;
          event_next.kind = TBA_EV_TIMEOUT;
          state_next = ST_END;
        end
      end

      ST_WAIT_BAR: begin
        event_next.txq = exchange_bar.txq;
        if (ba_match) begin
          success_now = 1'b1;
          event_valid = 1'b1;
          event_next.kind = TBA_EV_BLOCK_ACK;
          event_next.ssn = dag_ca_ctrl.ssn;
          event_next.bitmap = dag_ca_ctrl.bitmap;
          state_next = ST_NEXT;
        end else if (timer_expired) begin
          fail_now = 1'b1;
          event_valid = 1'b1;
          event_next.kind = TBA_EV_TIMEOUT;
          state_next = ST_END;
        end
      end

      // Continue SIFS after the peer's response once its reception has closed. A response
      // this block owes in the meantime goes first and ends the TXOP. A plan the aggregator
      // still holds for the merge is waited for only while a SIFS start can still be made. The
      // idle medium counts toward AIFS during that wait, so that a TXOP that ends after it keeps
      // the slot grid.
      ST_NEXT: begin
        if (rsp_ca_resp_busy || own_tx_busy) begin
          state_next = ST_END;
        end else if (dag_ca_rx_busy) begin
          state_next = ST_NEXT;
        end else if (txop_on && agg_ca_plan_hold[xac_q]) begin
          state_next = (since_phy_rxend_q < NEXT_LAST_CYC) ? ST_NEXT : ST_END;
        end else if (txop_on && exchange_plan_valid && next_fits) begin
          start_now  = 1'b1;
          start_sifs = 1'b1;
          state_next = ST_DATA_TX;
        end else begin
          state_next = ST_END;
        end
      end

      default: begin
        state_next = ST_CONTEND;
      end
    endcase
  end

  // Start the head plan
  assign ca_agg_start_valid = start_now;
  assign ca_agg_start.ac = xac_q;
  assign ca_agg_start.with_rts = start_rts;
  assign ca_agg_start.sifs_start = start_sifs;

  // Follow a data start to its request. The framer raises a non-HT one only after the MPDU
  // check, and may give any start back before its request rises, so the TXOP won and the air
  // time are counted from the request. The hold on the ring's deficit ends a cycle after a start
  // given back, once the plan is offered again.
  assign data_start = start_now;
  assign data_request = data_wait_q && mac_phy_txstart_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_wait_q   <= 1'b0;
      data_opens_q  <= 1'b0;
      data_cancel_q <= 1'b0;
    end else begin
      if (data_start) begin
        data_wait_q  <= 1'b1;
        data_opens_q <= !start_sifs;
      end else if (data_request || (agg_ca_txend_valid && !agg_ca_txend.ctrl)) begin
        data_wait_q <= 1'b0;
      end
      data_cancel_q <= data_wait_q && withdrawn && !agg_ca_txend.ctrl;
    end
  end

  // Update the contention windows
  always_comb begin
    cw_fail = '0;
    cw_fail_long = '0;
    cw_success = '0;
    draw = '0;
    cw_fail[xac_q] = fail_now;
    cw_fail_long[xac_q] = fail_long;
    cw_success[xac_q] = success_now;
    draw[xac_q] = (state_q == ST_END);
  end

  // Track the exchange
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= ST_CONTEND;
      xac_q         <= AC_BK;
      x_txq_q       <= '0;
      x_needs_ack_q <= 1'b0;
      x_needs_ba_q  <= 1'b0;
      x_single_q    <= 1'b0;
      x_long_q      <= 1'b0;
      ack_sn_q      <= '0;
      x_ssn_q       <= '0;
      x_station_q   <= '0;
      x_tid_q       <= '0;
    end else begin
      state_q <= state_next;

      if ((state_q == ST_CONTEND) && win_valid) begin
        xac_q <= win_ac;
      end

      if (start_now) begin
        x_txq_q <= exchange_plan.txq;
        x_needs_ack_q <= exchange_plan.needs_ack;
        x_needs_ba_q <= exchange_plan.needs_ba;
        x_single_q    <= exchange_plan.needs_ba && (exchange_plan.mpdus == 7'd1) &&
            (exchange_plan.txvector.rate.format == FMT_VHT);
        x_long_q <= rts_length_above(exchange_plan.txvector.psdu_length, rts_threshold);
        x_station_q <= exchange_plan.station;
        x_tid_q <= exchange_plan.tid;
        x_ssn_q <= exchange_plan.ssn;
      end

      if (agg_tba_event_valid && (agg_tba_event.kind == TBA_EV_SENT) &&
          (state_q == ST_DATA_TX) && (agg_tba_event.txq == x_txq_q)) begin
        ack_sn_q <= agg_tba_event.ssn;
      end
    end
  end

  // Tell the framer when a waiting start has missed its moment. A SIFS start must be taken
  // 4,480 cycles before its preamble, and the margin covers the framer's register stage.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_phy_rxend_q <= '1;
    end else if (phy_mac_rxend) begin
      since_phy_rxend_q <= '0;
    end else if (since_phy_rxend_q != '1) begin
      since_phy_rxend_q <= since_phy_rxend_q + 1'b1;
    end
  end

  assign ca_agg_sifs_late = (since_phy_rxend_q >= SIFS_LATE_CYC);
  assign withdrawn = agg_ca_txend_valid && agg_ca_txend.withdrawn;

  // Time the response. The timer pauses during a reception and restarts with a short grace
  // afterwards, because the control-frame report can trail the end of reception.
  assign timer_expired = (timer_q == '0) && !dag_ca_rx_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_q   <= '0;
      rx_busy_q <= 1'b0;
    end else begin
      rx_busy_q <= dag_ca_rx_busy;
      if (timer_load) begin
        timer_q <= TIME_W'({timer_load_us, 8'd0}) + TIME_W'({timer_load_us, 6'd0});
      end else if (rx_busy_q && !dag_ca_rx_busy && (timer_q < TIME_W'(GRACE_CYC))) begin
        timer_q <= TIME_W'(GRACE_CYC);
      end else if (!dag_ca_rx_busy && (timer_q != '0)) begin
        timer_q <= timer_q - 1'b1;
      end
    end
  end

  // Name the session of the exchange
  always_comb begin
    case (state_q)
      ST_WIN: exchange_txq = bar_first ? exchange_bar.txq : exchange_plan.txq;
      ST_BAR_SEND, ST_BAR_TX, ST_WAIT_BAR: exchange_txq = exchange_bar.txq;
      ST_RTS_DURATION, ST_RTS_SEND, ST_RTS_TX, ST_WAIT_CTS: exchange_txq = exchange_plan.txq;
      default: exchange_txq = x_txq_q;
    endcase
  end

  // Mark an exchange of a session whose entry is written while it runs, or shortly before a
  // plan of it starts. The scoreboard ignores its answer, its timeout and the framer's reports.
  assign fence_hit = tba_ca_fence_valid && (tba_ca_fence == exchange_txq) &&
      !(state_q inside {ST_CONTEND, ST_END});

  function automatic logic fenced_recently(input queue_t txq);
    logic hit;
    hit = tba_ca_fence_valid && (tba_ca_fence == txq);
    for (int k = 0; k < FENCE_DEPTH; k++) begin
      hit = hit || ((fence_age_q[k] != '0) && (fence_txq_q[k] == txq));
    end
    return hit;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_txq_q <= '0;
      fence_age_q <= '0;
      x_stale_q   <= 1'b0;
    end else begin
      // Remember the latest writes and age them
      for (int k = 0; k < FENCE_DEPTH; k++) begin
        if (fence_age_q[k] != '0) begin
          fence_age_q[k] <= fence_age_q[k] - 1'b1;
        end
      end
      if (tba_ca_fence_valid) begin
        fence_txq_q <= {fence_txq_q[FENCE_DEPTH-2:0], tba_ca_fence};
        fence_age_q[0] <= '1;
        for (int k = 1; k < FENCE_DEPTH; k++) begin
          fence_age_q[k] <= (fence_age_q[k-1] != '0) ? fence_age_q[k-1] - 1'b1 : '0;
        end
      end

      if (state_q == ST_WIN) begin
        x_stale_q <= bar_first ? fence_hit : fenced_recently(exchange_plan.txq);
      end else if (start_now) begin
        x_stale_q <= fenced_recently(exchange_plan.txq) || ((state_q == ST_WAIT_CTS) && x_stale_q);
      end else if (fence_hit) begin
        x_stale_q <= 1'b1;
      end
    end
  end

  assign ca_tba_stale_valid = x_stale_q && (state_q inside {ST_DATA_TX, ST_WAIT_RESP});
  assign ca_tba_stale_txq = x_txq_q;

  // Offer no BlockAckReq that a session write cleared in the cycle of the win. A write that
  // meets the offer later leaves it up, because the framer withdraws it under the write's hold.
  assign bar_withdrawn = (state_q == ST_BAR_SEND) && !bar_pending[xac_q];

  // Return a BlockAckReq to contention when the medium turns busy or the framer gives it back
  assign bar_returned = ((state_q == ST_BAR_SEND) && !medium_free) ||
      ((state_q == ST_BAR_TX) && withdrawn && agg_ca_txend.ctrl &&
      (agg_ca_txend.ctrl_kind == CTRL_BAR));

  // Close BlockAckReqs and merges
  assign bar_done = (state_q == ST_WAIT_BAR) && (ba_match || timer_expired);
  assign merge_valid = event_valid && (event_next.kind == TBA_EV_BLOCK_ACK) &&
      (state_q != ST_WAIT_BAR);
  assign merge_txq = event_next.txq;
  assign merge_ssn = event_next.ssn;

  // Report merges and timeouts to the scoreboard
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_q     <= 1'b0;
      event_q           <= '0;
      event_stale_q     <= 1'b0;
      event_bar_clear_q <= 1'b0;
    end else begin
      event_valid_q <= event_valid;
      if (event_valid) begin
        event_q <= event_next;
        event_stale_q <= x_stale_q || fence_hit;
        event_bar_clear_q <= ((state_q == ST_WAIT_BAR) && ba_match) || merge_cleared;
      end
    end
  end

  // Follow an RTS or BlockAckReq to its request. The framer gives back one whose session entry
  // write is held before its request rises, so the TXOP is counted from the request.
  assign ctrl_handover = (state_q inside {ST_RTS_SEND, ST_BAR_SEND}) && ca_agg_ctrl_valid &&
      agg_ca_ctrl_ready;
  assign ctrl_request = ctrl_wait_q && mac_phy_txstart_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_wait_q <= 1'b0;
    end else if (ctrl_handover) begin
      ctrl_wait_q <= 1'b1;
    end else if (ctrl_request || (agg_ca_txend_valid && agg_ca_txend.ctrl)) begin
      ctrl_wait_q <= 1'b0;
    end
  end

  // Note a request of the open PPDU, responses included, until its transmit end. Only a
  // control frame whose request has risen counts as a late start when it is withdrawn.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_risen_q <= 1'b0;
    end else begin
      request_risen_q <= mac_phy_txstart_valid || (request_risen_q && !agg_ca_txend_valid);
    end
  end

  // Pulse the per-category counter events. A TXOP is won by the request of the first frame
  // after contention, which is the data PPDU, an RTS or a BlockAckReq.
  assign txop_won = (data_request && data_opens_q) || ctrl_request;

  always_comb begin
    count_next = '0;
    count_next.txop_won[xac_q] = txop_won;
    count_next.internal_collision = collision;
    count_next.rts_fail[xac_q] = (state_q == ST_WAIT_CTS) && !cts_match && timer_expired;
    count_next.response_timeout[xac_q] = ((state_q == ST_WAIT_RESP) && !resp_match &&
        timer_expired) || ((state_q == ST_WAIT_BAR) && !ba_match && timer_expired);
    count_next.foreign_ignored[xac_q] = foreign_now;
    count_next.session_timeout = event_valid && ((event_next.kind == TBA_EV_TIMEOUT) ||
        (event_next.kind == TBA_EV_RTS_FAIL));
    count_next.session_timeout_txq = event_next.txq;
    count_next.late_start = withdrawn && agg_ca_txend.ctrl && request_risen_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= count_next;
    end
  end

  assign ca_reg_cnt_ac = count_q;

  // Leave the fields used elsewhere
  assign unused_fields = ^{dag_ca_ctrl.ta, agg_ca_txend.ac, agg_tba_event.bitmap,
      agg_tba_event.status, agg_tba_event.size, agg_tba_event.gen, exchange_plan, exchange_bar};

  assign data_cancel = data_cancel_q;

  assign ca_tba_event_valid = event_valid_q;
  assign ca_tba_event = event_q;
  assign ca_tba_event_stale = event_stale_q;
  assign ca_tba_event_bar_clear = event_bar_clear_q;

endmodule
