// Reorder step proofs

module clm_rx_reorder_step_prf
  import clm_pkg::*;
#(
    parameter int unsigned WINDOW = 8
) (
    input logic                             event_is_setup,
    input logic                             event_is_commit,
    input logic                             event_is_bar,
    input logic                             event_is_sweep,
    input logic                             event_is_release,
    input logic                             event_hold,
    input logic        [          SN_W-1:0] event_sn,
    input logic        [              15:0] now_us,
    input logic                             valid,
    input logic                             orphans,
    input logic        [          SN_W-1:0] start,
    input logic        [          SN_W-1:0] head,
    input logic        [        WINDOW-1:0] bitmap,
    input logic        [        WINDOW-1:0] held,
    input logic        [        WINDOW-1:0] done,
    input logic        [        WINDOW-1:0] orphan,
    input logic        [  $clog2(WINDOW):0] win_size,
    input logic        [              15:0] mark_us,
    input logic        [              15:0] timeout_us,
    input ror_answer_e                      answer,
    input logic                             release_valid,
    input logic        [$clog2(WINDOW)-1:0] release_slot,
    input logic                             flushed,
    input logic                             next_valid,
    input logic                             next_orphans,
    input logic        [          SN_W-1:0] next_start,
    input logic        [          SN_W-1:0] next_head,
    input logic        [        WINDOW-1:0] next_bitmap,
    input logic        [        WINDOW-1:0] next_held,
    input logic        [        WINDOW-1:0] next_done,
    input logic        [        WINDOW-1:0] next_orphan,
    input logic        [  $clog2(WINDOW):0] next_win_size
);

  localparam int unsigned SLOT_W = $clog2(WINDOW);
  localparam logic [SN_W-1:0] HALF = SN_W'(SN_MOD / 2);
  localparam logic [SN_W-1:0] WIDE = SN_W'(WINDOW);

  logic [SN_W-1:0] moved;
  logic [SN_W-1:0] window;
  logic            timer_expired;
  logic            head_behind;
  logic            skipped_held;
  logic            head_released;

  // Keep a session word well formed: head at most one window ahead of WinStartR
  // or less than half the space behind it, every held SN below the window end,
  // done slots held, window 1 to WINDOW
  function automatic logic well_formed(
      input logic [SN_W-1:0] start_sn, input logic [SN_W-1:0] head_sn,
      input logic [WINDOW-1:0] bitmap_bits, input logic [WINDOW-1:0] held_bits,
      input logic [WINDOW-1:0] done_bits, input logic [SLOT_W:0] size);
    logic              held_inside;
    logic [  SN_W-1:0] held_sn;
    logic [SLOT_W-1:0] slot_offset;
    held_inside = 1'b1;
    for (int j = 0; j < WINDOW; j++) begin
      slot_offset = SLOT_W'(j) - head_sn[SLOT_W-1:0];
      held_sn = head_sn + SN_W'(slot_offset);
      if (held_bits[j] && !(((held_sn - start_sn) < WIDE) || ((start_sn - held_sn) < HALF))) begin
        held_inside = 1'b0;
      end
      if (held_bits[j] && ((held_sn - start_sn) < WIDE) &&
          (((held_sn - start_sn) >= SN_W'(size)) || !bitmap_bits[SLOT_W'(held_sn - start_sn)])) begin
        held_inside = 1'b0;
      end
    end
    return (((head_sn - start_sn) <= WIDE) || ((start_sn - head_sn) < HALF)) && held_inside &&
           ((done_bits & ~held_bits) == '0) && (size != '0) &&
           (size <= (SLOT_W + 1)'(WINDOW));
  endfunction

  // Assume a well-formed live session of one setup
  always_comb begin
    assume (valid && !orphans && (orphan == '0));
    assume (well_formed(start, head, bitmap, held, done, win_size));
  end

  assign moved = next_head - head;
  assign window = SN_W'(win_size);
  assign timer_expired = (timeout_us != '0) && !event_hold && ((now_us - mark_us) >= timeout_us);
  assign head_behind = ((head - start) > WIDE);
  assign head_released = event_is_release && held[head[SLOT_W-1:0]] && done[head[SLOT_W-1:0]];

  // Find a held slot among the SNs the head passes over
  always_comb begin
    logic [SLOT_W-1:0] slot_offset;
    logic [  SN_W-1:0] offset;
    skipped_held = 1'b0;
    for (int j = 0; j < WINDOW; j++) begin
      slot_offset = SLOT_W'(j) - head[SLOT_W-1:0];
      offset = SN_W'(slot_offset);
      if (held[j] && (offset < moved) && !(head_released && (offset == '0))) begin
        skipped_held = 1'b1;
      end
    end
  end

  always_comb begin
    if (!event_is_setup) begin
      // Property 1: store only into a free slot, release only a held and drained slot
      store_into_free_slot :
      assert (!(event_is_commit && (answer == ROR_STORE)) || !held[event_sn[SLOT_W-1:0]]);
      release_held_done :
      assert (!release_valid ||
                                  (held[release_slot] && done[release_slot] &&
                                   !next_held[release_slot]));

      // Property 2: release the head SN and move the head forward only
      release_at_head :
      assert (!release_valid || ((release_slot == head[SLOT_W-1:0]) && (next_head == head + 1'b1)));
      head_forward : assert (moved < HALF);

      // Property 3: pass no held slot, and pass a hole only below WinStartR or on a timeout
      no_held_skipped : assert (!skipped_held);
      hole_passed_legally :
      assert ((moved == '0) || head_released ||
                                    (head_behind && ((start - next_head) < HALF)) ||
                                    (event_is_sweep && flushed && timer_expired));
      start_moved_legally :
      assert ((next_start == start) ||
                                    (event_is_bar && (next_start == event_sn)) ||
                                    (event_is_commit &&
                                     (next_start == event_sn - window + 1'b1)) ||
                                    (event_is_sweep && flushed && timer_expired &&
                                     (next_start == next_head)));
    end

    // Keep the session word well formed after every event
    stays_well_formed :
    assert (!next_valid || well_formed(
        next_start, next_head, next_bitmap, next_held, next_done, next_win_size
    ));
  end

endmodule

bind clm_rx_reorder_step clm_rx_reorder_step_prf #(
    .WINDOW(WINDOW)
) u_prf (
    .event_is_setup  (step_event.kind == EV_SETUP),
    .event_is_commit (step_event.kind == EV_COMMIT),
    .event_is_bar    (step_event.kind == EV_BAR),
    .event_is_sweep  (step_event.kind == EV_SWEEP),
    .event_is_release(step_event.kind == EV_RELEASE),
    .event_hold      (step_event.hold),
    .event_sn        (step_event.sn),
    .now_us          (step_now_us),
    .valid           (step_state.valid),
    .orphans         (step_state.orphans),
    .start           (step_state.word.start),
    .head            (step_state.word.head),
    .bitmap          (step_state.word.bitmap),
    .held            (step_state.word.held),
    .done            (step_state.word.done),
    .orphan          (step_state.word.orphan),
    .win_size        (step_state.word.win_size),
    .mark_us         (step_state.word.mark_us),
    .timeout_us      (step_state.word.timeout_us),
    .answer          (step_result.answer),
    .release_valid   (step_result.release_valid),
    .release_slot    (step_result.slot),
    .flushed         (step_result.flushed),
    .next_valid      (step_result.state.valid),
    .next_orphans    (step_result.state.orphans),
    .next_start      (step_result.state.word.start),
    .next_head       (step_result.state.word.head),
    .next_bitmap     (step_result.state.word.bitmap),
    .next_held       (step_result.state.word.held),
    .next_done       (step_result.state.word.done),
    .next_orphan     (step_result.state.word.orphan),
    .next_win_size   (step_result.state.word.win_size)
);
