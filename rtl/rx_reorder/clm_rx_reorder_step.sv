// Receive reorder event step

module clm_rx_reorder_step
  import clm_pkg::*;
  import clm_rx_reorder_pkg::*;
#(
    parameter int unsigned WINDOW = WIN_SIZE
) (
    input  event_t                              step_event,
    input  ror_types#(WINDOW)::session_t        step_state,
    input  logic                         [15:0] step_now_us,
    output ror_types#(WINDOW)::step_t           step_result
);

  localparam int unsigned SLOT_W = ror_types#(WINDOW)::SLOT_W;
  localparam logic [DIST_W-1:0] HALF_DIST = DIST_W'(HALF_SPACE);

  typedef ror_types#(WINDOW)::session_word_t session_word_t;
  typedef ror_types#(WINDOW)::step_t step_t;

  session_word_t              word;
  logic          [  SN_W-1:0] sn;
  logic          [  SN_W-1:0] window;
  logic                       in_window;
  logic          [  SN_W-1:0] move_distance;
  logic          [  SN_W-1:0] from_start;
  logic          [  SN_W-1:0] from_head;
  logic          [  SN_W-1:0] head_from_start;
  logic          [  SN_W-1:0] lag;
  logic                       head_ahead;
  logic          [SLOT_W-1:0] sn_slot;
  logic          [SLOT_W-1:0] head_slot;
  logic          [  SLOT_W:0] next_held;
  logic          [  SN_W-1:0] move_start;
  logic          [  SN_W-1:0] flush_head;
  logic          [  SN_W-1:0] flush_from_start;
  logic          [  SN_W-1:0] pass_head;
  logic          [SLOT_W-1:0] store_bit;
  logic                       hole_expired;
  logic          [SLOT_W-1:0] orphan_slot;
  logic          [  SLOT_W:0] orphan_offset;
  logic          [WINDOW-1:0] orphan;
  logic          [WINDOW-1:0] orphan_next;
  logic          [      15:0] hole_age;
  step_t                      result;

  // Shift the bitmap toward a later WinStartR
  function automatic logic [WINDOW-1:0] shift_out(input logic [WINDOW-1:0] bits,
                                                  input logic [SN_W-1:0] distance);
    if (distance >= SN_W'(WINDOW)) begin
      return '0;
    end
    return bits >> distance[SLOT_W-1:0];
  endfunction

  // Distance from a slot to the next held slot, WINDOW when none is held
  function automatic logic [SLOT_W:0] first_held(input logic [WINDOW-1:0] held,
                                                 input logic [SLOT_W-1:0] from_slot);
    logic [2*WINDOW-1:0] doubled;
    logic [  WINDOW-1:0] rotated;
    logic [    SLOT_W:0] found;
    doubled = {held, held} >> from_slot;
    rotated = doubled[WINDOW-1:0];
    found   = (SLOT_W + 1)'(WINDOW);
    for (int i = WINDOW - 1; i >= 0; i--) begin
      if (rotated[i]) begin
        found = (SLOT_W + 1)'(i);
      end
    end
    return found;
  endfunction

  // Check that a move keeps the head less than half the space behind
  function automatic logic lag_ok(input logic ahead, input logic [SN_W-1:0] behind,
                                  input logic [SN_W-1:0] distance);
    logic [DIST_W-1:0] total;
    total = {1'b0, behind} + {1'b0, distance};
    return ahead || (total < HALF_DIST);
  endfunction

  // Clamp the entry's window to 1 to WINDOW entries
  function automatic logic [SLOT_W:0] clamp_window(input logic [WIN_W:0] size);
    if (size == '0) begin
      return (SLOT_W + 1)'(1);
    end
    return (size > (WIN_W + 1)'(WINDOW)) ? (SLOT_W + 1)'(WINDOW) : (SLOT_W + 1)'(size);
  endfunction

  // Positions relative to WinStartR and the head
  assign word = step_state.word;
  assign sn = step_event.sn;
  assign window = SN_W'(word.win_size);
  assign from_start = sn - word.start;
  assign in_window = (from_start < window);
  assign from_head = sn - word.head;
  assign head_from_start = word.head - word.start;
  assign lag = word.start - word.head;
  assign head_ahead = (head_from_start <= SN_W'(WINDOW));
  assign sn_slot = sn[SLOT_W-1:0];
  assign head_slot = word.head[SLOT_W-1:0];
  assign next_held = first_held(word.held, head_slot);
  assign move_start = sn - window + 1'b1;
  assign move_distance = from_start - window + 1'b1;
  assign store_bit = in_window ? from_start[SLOT_W-1:0] : SLOT_W'(window - 1'b1);
  assign hole_age = step_now_us - word.mark_us;

  // Orphan slots in SN order from the head of their setup
  assign orphan = step_state.orphans ? word.orphan : '0;
  assign orphan_offset = first_held(orphan, word.orphan_from);
  assign orphan_slot = word.orphan_from + orphan_offset[SLOT_W-1:0];
  assign orphan_next = step_state.valid ? (orphan | (word.held & word.done)) : orphan;

  // Hole at the head with later slots held, past the session's timeout, and
  // no reception that may still report it
  assign hole_expired = step_state.valid && !step_event.hold && (word.timeout_us != '0) &&
                        !word.held[head_slot] &&
                        head_ahead && (word.held != '0) && (hole_age >= word.timeout_us);
  assign flush_head = word.head + SN_W'(next_held);
  assign flush_from_start = flush_head - word.start;

  // Pass empty slots up to the next held slot or WinStartR, whichever is first
  assign pass_head = (SN_W'(next_held) < lag) ? word.head + SN_W'(next_held) : word.start;

  always_comb begin
    result = '0;
    result.state = step_state;
    result.answer = ROR_OLD;
    result.slot = sn_slot;

    case (step_event.kind)
      // Classify, and act only on a commit
      EV_OFFER, EV_COMMIT: begin
        if (!step_state.valid || (from_start >= SN_W'(HALF_SPACE))) begin
          result.answer = ROR_OLD;
        end else if (!in_window && !lag_ok(head_ahead, lag, move_distance)) begin
          // Refuse rather than let the head fall half the space behind.
          result.answer = ROR_REFUSE;
        end else begin
          if (!in_window) begin
            result.state.word.start = move_start;
            result.state.word.bitmap = shift_out(word.bitmap, move_distance);
            result.answer = (from_head >= SN_W'(WINDOW)) ? ROR_REFUSE : ROR_STORE;
          end else if (word.bitmap[from_start[SLOT_W-1:0]]) begin
            result.answer = ROR_DUPLICATE;
          end else if (from_head >= SN_W'(WINDOW)) begin
            result.answer = ROR_REFUSE;
          end else begin
            result.answer = ROR_STORE;
          end

          // Refuse a slot whose MPDU of an earlier setup is not yet released
          if ((result.answer == ROR_STORE) && orphan[sn_slot]) begin
            result.answer = ROR_REFUSE;
          end

          // Store into the slot
          if (result.answer == ROR_STORE) begin
            result.state.word.bitmap[store_bit] = 1'b1;
            result.state.word.held[sn_slot] = 1'b1;
            result.state.word.done[sn_slot] = 1'b0;
            if (word.held == '0) begin
              result.state.word.mark_us = step_now_us;
            end
          end
        end
        if (step_event.kind == EV_OFFER) begin
          result.state = step_state;
        end
        result.write = (step_event.kind == EV_COMMIT) && step_state.valid;
      end

      // Move WinStartR to the BlockAckReq's SSN
      EV_BAR: begin
        if (step_state.valid && (from_start != '0) && (from_start < SN_W'(HALF_SPACE)) && lag_ok(
                head_ahead, lag, from_start
            )) begin
          result.state.word.start = sn;
          result.state.word.bitmap = shift_out(word.bitmap, from_start);
          result.answer = ROR_STORE;
          result.write = 1'b1;
        end
      end

      // Count setups of the session, and keep the slots whose drain result
      // has come as orphans, so that their buffers are completed
      EV_SETUP: begin
        result.state.valid = step_event.setup.valid;
        result.state.gen = step_state.gen + 1'b1;
        result.state.orphans = (orphan_next != '0);
        result.state.word = '0;
        result.state.word.orphan = orphan_next;
        result.state.word.orphan_from = (orphan != '0) ? word.orphan_from : head_slot;
        result.state.word.start = step_event.setup.ssn;
        result.state.word.head = step_event.setup.ssn;
        result.state.word.mark_us = step_now_us;
        result.state.word.timeout_us = step_event.setup.hole_timeout_us;
        result.state.word.station = step_event.setup.station;
        result.state.word.tid = step_event.setup.tid;
        result.state.word.win_size = clamp_window(step_event.setup.win_size);
        result.write = 1'b1;
      end

      // Complete a pending slot that holds this SN. A result of an earlier
      // setup of the session touches no slot and leaves as a flushed MPDU.
      EV_DRAIN: begin
        if (!step_state.valid || (step_event.gen != step_state.gen)) begin
          result.stale = 1'b1;
        end else if (word.held[sn_slot] && !word.done[sn_slot] && (from_head < SN_W'(WINDOW))) begin
          result.state.word.done[sn_slot] = 1'b1;
          result.slot_write = 1'b1;
          result.write = 1'b1;
        end
      end

      // Release an orphan first, then the head, or pass empty slots below WinStartR
      EV_RELEASE: begin
        result.slot = head_slot;
        if (orphan != '0) begin
          result.slot = orphan_slot;
          result.release_valid = 1'b1;
          result.state.word.orphan[orphan_slot] = 1'b0;
          result.state.orphans = ((orphan & ~(WINDOW'(1) << orphan_slot)) != '0);
          result.write = 1'b1;
        end else if (step_state.valid && word.held[head_slot] && word.done[head_slot]) begin
          result.release_valid = 1'b1;
          result.state.word.held[head_slot] = 1'b0;
          result.state.word.done[head_slot] = 1'b0;
          result.state.word.head = word.head + 1'b1;
          result.state.word.mark_us = step_now_us;
          result.write = 1'b1;
        end else if (step_state.valid && !word.held[head_slot] && !head_ahead) begin
          result.state.word.head = pass_head;
          result.state.word.mark_us = step_now_us;
          result.write = 1'b1;
        end
      end

      // Flush the hole and move WinStartR up to the new head
      EV_SWEEP: begin
        if (hole_expired) begin
          result.flushed = 1'b1;
          result.state.word.head = flush_head;
          result.state.word.mark_us = step_now_us;
          if ((flush_from_start != '0) && (flush_from_start <= SN_W'(WINDOW))) begin
            result.state.word.start  = flush_head;
            result.state.word.bitmap = shift_out(word.bitmap, flush_from_start);
          end
          result.write = 1'b1;
        end
      end

      default: begin
      end
    endcase
  end

  assign step_result = result;

endmodule
