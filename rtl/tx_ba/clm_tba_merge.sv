// Transmit scoreboard session word update

module clm_tba_merge
  import clm_pkg::*;
(
    input  tba_sess_word_t                     word_in,
    input  logic                               is_ring,
    input  logic                               op_setup,
    input  logic                               op_new,
    input  logic                               op_sent,
    input  logic                               op_late,
    input  logic                               op_unsent,
    input  logic                               op_error,
    input  logic                               op_bitmap,
    input  logic                               op_timeout,
    input  logic                               op_rts_fail,
    input  logic                               op_drop,
    input  logic                               op_expire,
    input  logic                               op_sweep,
    input  logic                               op_flush,
    input  tx_sess_entry_t                     setup_entry,
    input  logic           [    SN_W-1:0]      event_sn,
    input  logic           [WIN_SIZE-1:0]      event_bits,
    input  logic                               event_ack_only,
    input  tx_status_e                         event_status,
    input  logic           [        15:0]      tsf_us,
    input  logic           [         7:0]      short_retry_limit,
    input  logic           [         7:0]      long_retry_limit,
    input  logic           [        15:0]      bar_timeout_us,
    output tba_sess_word_t                     word_out,
    output logic           [WIN_SIZE-1:0]      ok_mask,
    output logic           [WIN_SIZE-1:0]      drop_mask,
    output tx_status_e                         ok_status,
    output tx_status_e                         drop_status,
    output logic           [WIN_SIZE-1:0][3:0] retries,
    output logic           [WIN_SIZE-1:0]      retry_mask,
    output logic           [WIN_SIZE-1:0]      charge_mask,
    output logic                               ssn_set
);

  typedef logic [WIN_SIZE-1:0] window_t;

  localparam window_t ALL_ENTRIES = '1;

  logic       [    SN_W-1:0] used;
  logic       [    SN_W-1:0] event_offset;
  logic                      event_in_window;
  logic       [   WIN_W-1:0] event_index;
  logic       [    SN_W-1:0] delta;
  logic       [    SN_W-1:0] behind;
  logic                      ahead;
  window_t                   event_onehot;
  window_t                   in_window;
  window_t                   covered;
  window_t                   flushed;
  window_t                   event_to_start;
  window_t                   start_to_event;
  window_t                   inflight_before;
  window_t                   late_before;
  logic                      bar_unanswered;
  logic       [         3:0] retry_limit;
  logic       [         3:0] short_limit;
  logic       [         3:0] retry_floor;
  logic       [         3:0] short_floor;
  logic                      bar_released;
  tba_entry_t [WIN_SIZE-1:0] entries;
  tba_entry_t [WIN_SIZE-1:0] entries_before;
  logic                      unused_lifetime;

  // Mark the indices from start up to but not including stop, around the window
  function automatic window_t index_range(input logic [WIN_W-1:0] start,
                                          input logic [WIN_W-1:0] stop);
    window_t from_start;
    window_t from_stop;
    for (int i = 0; i < WIN_SIZE; i++) begin
      from_start[i] = (WIN_W'(i) >= start);
      from_stop[i]  = (WIN_W'(i) >= stop);
    end
    return (start <= stop) ? (from_start & ~from_stop) : (from_start | ~from_stop);
  endfunction

  // Count one failure against the retry limit. The entry drops once its count before the
  // failure reaches the limit less one, which keeps the increment off the state select.
  function automatic tba_entry_t fail_entry(input tba_entry_t entry, input logic [3:0] floor);
    tba_entry_t result;
    result = entry;
    result.retries = (entry.retries == 4'hF) ? entry.retries : entry.retries + 4'd1;
    result.state = (entry.retries >= floor) ? ENTRY_DROPPED : ENTRY_FAILED;
    return result;
  endfunction

  // Return a zero-length MPDU for retry once its PPDU is answered, uncharged
  function automatic tba_entry_t settle_late(input tba_entry_t entry);
    tba_entry_t result;
    result = entry;
    result.state = (entry.sent == '0) ? ENTRY_UNSENT : ENTRY_FAILED;
    return result;
  endfunction

  // The planner applies the lifetime
  assign unused_lifetime = ^setup_entry.lifetime_us;

  // Locate the window and the event in it
  assign used = word_in.next_sn - word_in.ssn;
  assign event_offset = event_sn - word_in.ssn;
  assign event_in_window = (event_offset < used);
  assign event_index = event_sn[WIN_W-1:0];
  assign event_onehot = WIN_SIZE'(1) << event_index;

  // Decode the window from the index ends, and the whole window when it is full
  assign in_window = (used >= SN_W'(WIN_SIZE)) ? ALL_ENTRIES : index_range(
      word_in.ssn[WIN_W-1:0], word_in.next_sn[WIN_W-1:0]
  );

  always_comb begin
    for (int i = 0; i < WIN_SIZE; i++) begin
      entries_before[i] = word_in.entries[i];
      if (!in_window[i]) begin
        entries_before[i].state = ENTRY_IDLE;
      end
      inflight_before[i] = (entries_before[i].state == ENTRY_INFLIGHT);
      late_before[i] = (entries_before[i].state == ENTRY_LATE);
    end
  end

  // Pick the retry limit, at least one attempt
  function automatic logic [3:0] clip_limit(input logic [7:0] limit);
    if (limit == 8'd0) begin
      return 4'd1;
    end else if (limit > 8'd15) begin
      return 4'hF;
    end
    return limit[3:0];
  endfunction

  assign retry_limit = clip_limit(is_ring ? short_retry_limit : long_retry_limit);
  assign short_limit = clip_limit(short_retry_limit);
  assign retry_floor = retry_limit - 4'd1;
  assign short_floor = short_limit - 4'd1;

  // Align the bitmap to the session's SSN modulo 4,096. Only an SSN up to the next SN flushes,
  // which makes the result the same from an SSN that still trails acked and dropped MPDUs.
  // The covered and flushed parts are index ranges between the SSN and the event SN, so they
  // are decoded from the two indices and not shifted.
  assign delta = event_sn - word_in.ssn;
  assign ahead = (delta != '0) && (delta <= used);
  assign behind = word_in.ssn - event_sn;
  assign event_to_start = index_range(event_index, word_in.ssn[WIN_W-1:0]);
  assign start_to_event = index_range(word_in.ssn[WIN_W-1:0], event_index);

  always_comb begin
    if (delta == '0) begin
      covered = ALL_ENTRIES;
      flushed = '0;
    end else if (ahead) begin
      covered = (delta < SN_W'(WIN_SIZE)) ? event_to_start : '0;
      flushed = (delta < SN_W'(WIN_SIZE)) ? start_to_event : ALL_ENTRIES;
    end else begin
      covered = (behind < SN_W'(WIN_SIZE)) ? start_to_event : '0;
      flushed = '0;
    end
    if (event_ack_only) begin
      flushed = '0;
    end
  end

  // Release a held BlockAckReq after BAR_TIMEOUT
  assign bar_released = op_sweep && word_in.bar_wait && ((bar_timeout_us == '0) ||
      ((tsf_us - word_in.flight_since) >= bar_timeout_us));

  // Take a timeout with nothing on air as the queued BlockAckReq's. A PPDU of zero-length
  // delimiters alone, which can go while the BlockAckReq is queued, leaves its MPDUs late.
  assign bar_unanswered = op_timeout && (inflight_before == '0) && (late_before == '0);

  // Apply the event to the entries. Only one operation is set at a time, so each entry takes
  // its result from the entry as read under every operation at once, and the one that applies
  // is picked by an AND-OR rather than a chain of selects.
  always_comb begin
    for (int i = 0; i < WIN_SIZE; i++) begin
      tba_entry_t       original;
      tba_entry_t       settled;
      tba_entry_state_e state;
      logic             at_event;
      logic             waiting;
      tba_entry_t       sent_entry;
      tba_entry_t       late_entry;
      tba_entry_t       bitmap_entry;
      tba_entry_t       timeout_entry;
      tba_entry_t       rts_entry;
      tba_entry_t       unsent_entry;
      tba_entry_t       dropped_entry;
      logic             sent_hit;
      logic             late_hit;
      logic             unsent_hit;
      logic             drop_hit;
      logic             bitmap_retry;
      logic             timeout_retry;
      logic             timeout_charge;
      logic             timeout_late;
      logic             rts_hit;
      logic             timeout_hit;
      logic             kept;
      tba_entry_t       picked;

      original = entries_before[i];
      state = original.state;
      at_event = event_in_window && event_onehot[i];
      waiting = state inside {ENTRY_QUEUED, ENTRY_FAILED, ENTRY_INFLIGHT, ENTRY_UNSENT, ENTRY_LATE};

      // Count each transmission, but not the second report of a ring frame with a bad word
      sent_entry = original;
      sent_entry.state = ENTRY_INFLIGHT;
      if ((event_status != TXS_ECC) && (original.sent != 4'hF)) begin
        sent_entry.sent = original.sent + 4'd1;
      end
      sent_hit   = op_sent && at_event && waiting;

      // Charge a zero-length MPDU here, and mark it so that the answer to its PPDU does not
      // charge it a second time for the same exchange
      late_entry = fail_entry(original, retry_floor);
      if (late_entry.state == ENTRY_FAILED) begin
        late_entry.state = ENTRY_LATE;
      end
      late_hit = op_late && at_event && waiting;

      // Return a new MPDU of a discarded plan for retry, uncharged
      unsent_entry = original;
      unsent_entry.state = ENTRY_UNSENT;
      unsent_hit = op_unsent && at_event && (state == ENTRY_QUEUED);

      // The lifetime sweep names a window index, not an SN. It also takes MPDUs of a plan that
      // has not started, which the planner then plans again without them. A zero-length MPDU
      // waits for the answer to its PPDU, which can still acknowledge an earlier transmission.
      dropped_entry = original;
      dropped_entry.state = ENTRY_DROPPED;
      drop_hit = (op_error && at_event && waiting) ||
          (op_drop && at_event && (state inside {ENTRY_FAILED, ENTRY_UNSENT, ENTRY_LATE})) ||
          (op_expire && event_onehot[i] &&
          (state inside {ENTRY_QUEUED, ENTRY_FAILED, ENTRY_UNSENT}));

      // Settle zero-length MPDUs first, then ack, flush or charge
      settled = (state == ENTRY_LATE) ? settle_late(original) : original;
      bitmap_entry = settled;
      bitmap_retry = 1'b0;
      if (covered[i] && event_bits[i] && (settled.state inside {ENTRY_INFLIGHT, ENTRY_FAILED}))
      begin
        bitmap_entry.state = ENTRY_ACKED;
      end else if (flushed[i] && (settled.state inside {ENTRY_QUEUED, ENTRY_INFLIGHT,
          ENTRY_FAILED, ENTRY_UNSENT})) begin
        bitmap_entry.state = ENTRY_DROPPED;
      end else if (state == ENTRY_INFLIGHT) begin
        bitmap_entry = fail_entry(original, retry_floor);
        bitmap_retry = 1'b1;
      end

      // Charge an unanswered A-MPDU or BlockAckReq to every MPDU of the session not yet acked.
      // Only those on air count as retries, so a silent peer still reaches the retry limit
      // while BlockAckReqs hold back the data. The charge waits for the exchange's own timeout,
      // because the framer reports an MPDU sent well before its PPDU ends and the block ack
      // can still be on its way long after that report.
      timeout_retry = (state == ENTRY_INFLIGHT);
      timeout_late = (state == ENTRY_LATE);
      timeout_charge = !is_ring && (state inside {ENTRY_QUEUED, ENTRY_FAILED, ENTRY_UNSENT});
      timeout_entry = timeout_late ? settled : fail_entry(original, retry_floor);

      // Charge a missing CTS to every MPDU waiting to go, against the short limit. A category
      // ring charges only the frame of the RTS, because the later frames of its window can be
      // to other stations.
      rts_entry = fail_entry(original, short_floor);
      if (((state inside {ENTRY_QUEUED, ENTRY_UNSENT}) ||
          ((state == ENTRY_LATE) && (original.sent == '0))) &&
          (rts_entry.state == ENTRY_FAILED)) begin
        rts_entry.state = ENTRY_UNSENT;
      end
      rts_hit = op_rts_fail && (state inside {ENTRY_QUEUED, ENTRY_FAILED, ENTRY_UNSENT,
          ENTRY_LATE}) && (!is_ring || at_event);

      // Pick the result of the operation that applies
      timeout_hit = op_timeout && (timeout_retry || timeout_late || timeout_charge);
      kept = !(sent_hit || late_hit || unsent_hit || drop_hit || op_bitmap || timeout_hit ||
          rts_hit);
      picked = kept ? original : '0;
      picked = picked | (sent_hit ? sent_entry : '0);
      picked = picked | (late_hit ? late_entry : '0);
      picked = picked | (unsent_hit ? unsent_entry : '0);
      picked = picked | (drop_hit ? dropped_entry : '0);
      picked = picked | (op_bitmap ? bitmap_entry : '0);
      picked = picked | (timeout_hit ? timeout_entry : '0);
      picked = picked | (rts_hit ? rts_entry : '0);
      entries[i] = picked;
      retry_mask[i] = late_hit || (op_bitmap && bitmap_retry) ||
          (op_timeout && timeout_retry) || rts_hit;
      charge_mask[i] = op_timeout && !timeout_retry && !timeout_late && timeout_charge;
    end
  end

  // Report MPDUs that resolved in this event
  always_comb begin
    for (int i = 0; i < WIN_SIZE; i++) begin
      logic was_done;
      was_done = entries_before[i].state inside {ENTRY_ACKED, ENTRY_DROPPED};
      ok_mask[i] = !was_done && (entries[i].state == ENTRY_ACKED);
      drop_mask[i] = !was_done && ((entries[i].state == ENTRY_DROPPED) ||
          (op_setup && (entries_before[i].state != ENTRY_IDLE)));
    end
    // Report transmissions less one
    for (int i = 0; i < WIN_SIZE; i++) begin
      retries[i] = (entries[i].sent == '0) ? '0 : entries[i].sent - 4'd1;
    end
    ok_status = (event_status inside {TXS_GROUP_SENT, TXS_ECC}) ? event_status : TXS_OK;
    if (op_error) begin
      drop_status = event_status;
    end else if (op_late && (event_status == TXS_FETCH_ERROR)) begin
      drop_status = TXS_FETCH_ERROR;
    end else if (op_drop || op_expire) begin
      drop_status = TXS_LIFETIME;
    end else begin
      drop_status = TXS_RETRY_LIMIT;
    end
  end

  // Assemble the new word, leaving the window move to the next stage
  assign ssn_set = op_setup || op_flush;

  always_comb begin
    word_out = word_in;
    word_out.entries = entries;

    // Start a new MPDU
    if (op_new) begin
      if ((event_sn == word_in.next_sn) && (used < SN_W'(word_in.win_size))) begin
        word_out.next_sn = event_sn + 1'b1;
        word_out.entries[event_index] = '{state: ENTRY_QUEUED, retries: '0, sent: '0};
      end
    end

    // Restart the wait of an unanswered BlockAckReq with each MPDU sent
    if (op_sent) begin
      word_out.flight_since = tsf_us;
    end

    // Keep the BlockAckReq state. A lone ACK carries no SSN, so it leaves every flag alone.
    if (!is_ring) begin
      if (op_bitmap && !event_ack_only) begin
        word_out.bar_due = word_in.bar_stale;
        word_out.bar_queued = 1'b0;
        word_out.bar_wait = 1'b0;
        word_out.bar_lost = 1'b0;
        word_out.bar_stale = 1'b0;
      end
      if (op_timeout && (inflight_before != '0)) begin
        word_out.bar_due = 1'b1;
      end

      // Hold an unanswered BlockAckReq for BAR_TIMEOUT, so that a silent peer cannot take every
      // TXOP of its category. The session is planned from then until a block ack comes, also
      // while the BlockAckReq is queued again, because a hold that ends with the wait can end
      // before the session's turn in its category and keep its ring off the air.
      if (bar_unanswered) begin
        word_out.bar_queued = 1'b0;
        if (word_in.bar_queued) begin
          word_out.bar_wait = 1'b1;
          word_out.bar_lost = 1'b1;
          word_out.flight_since = tsf_us;
        end
      end
      if (bar_released) begin
        word_out.bar_wait = 1'b0;
      end
    end

    // Empty a restarted ring past every SN planned before
    if (op_flush) begin
      word_out.ssn = word_in.next_sn + SN_W'(WIN_SIZE);
      word_out.next_sn = word_in.next_sn + SN_W'(WIN_SIZE);
      word_out.entries = '0;
    end

    // Replace the word at set-up. The MPDUs the earlier setup still holds complete as dropped.
    if (op_setup) begin
      word_out = '0;
      word_out.valid = setup_entry.valid;
      word_out.station = setup_entry.station;
      word_out.tid = setup_entry.tid;
      word_out.win_size = (setup_entry.win_size == '0) ? (WIN_W + 1)'(1) :
          ((setup_entry.win_size > (WIN_W + 1)'(WIN_SIZE)) ? (WIN_W + 1)'(WIN_SIZE) :
          setup_entry.win_size);
      word_out.ssn = setup_entry.ssn;
      word_out.next_sn = setup_entry.ssn;
    end
  end

endmodule
