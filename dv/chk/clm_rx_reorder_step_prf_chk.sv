// Reorder step proof properties in simulation

module clm_rx_reorder_step_prf_chk
  import clm_pkg::*;
#(
    parameter int unsigned WINDOW = 8
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             step_valid,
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

  logic live;

  // Check events on a live session of one setup
  assign live = step_valid && valid && !orphans;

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

  // Every session word the pipeline computes on is well formed
  a_well_formed :
  assert property (@(posedge clk) disable iff (!rst_n) live |-> well_formed(
      start, head, bitmap, held, done, win_size
  ));

  a_stays_well_formed :
  assert property (@(posedge clk) disable iff (!rst_n)
    step_valid && next_valid && !next_orphans |->
      well_formed(
      next_start, next_head, next_bitmap, next_held, next_done, next_win_size
  ));

  // Store only into a free slot, release only a held and drained slot
  a_store_into_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    live && event_is_commit && (answer == ROR_STORE) |-> !held[event_sn[SLOT_W-1:0]]);

  a_release_held_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    live && release_valid |->
      held[release_slot] && done[release_slot] && !next_held[release_slot]);

  // Release the head SN and move the head forward only
  a_release_at_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    live && release_valid |->
      (release_slot == head[SLOT_W-1:0]) && (next_head == head + 1'b1));

  a_head_forward :
  assert property (@(posedge clk) disable iff (!rst_n) live && !event_is_setup |-> (moved < HALF));

  // Pass no held slot, and pass a hole only below WinStartR or on a timeout
  a_no_held_skipped :
  assert property (@(posedge clk) disable iff (!rst_n) live && !event_is_setup |-> !skipped_held);

  a_hole_passed_legally :
  assert property (@(posedge clk) disable iff (!rst_n)
    live && !event_is_setup |->
      (moved == '0) || head_released || (head_behind && ((start - next_head) < HALF)) ||
      (event_is_sweep && flushed && timer_expired));

  a_start_moved_legally :
  assert property (@(posedge clk) disable iff (!rst_n)
    live && !event_is_setup |->
      (next_start == start) || (event_is_bar && (next_start == event_sn)) ||
      (event_is_commit && (next_start == event_sn - window + 1'b1)) ||
      (event_is_sweep && flushed && timer_expired && (next_start == next_head)));

  c_hole_flushed :
  cover property (@(posedge clk) disable iff (!rst_n) live && event_is_sweep && flushed);

endmodule

bind clm_rx_reorder clm_rx_reorder_step_prf_chk #(
    .WINDOW(WINDOW)
) u_step_prf_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .step_valid      (compute_valid_q),
    .event_is_setup  (compute_event_q.kind == EV_SETUP),
    .event_is_commit (compute_event_q.kind == EV_COMMIT),
    .event_is_bar    (compute_event_q.kind == EV_BAR),
    .event_is_sweep  (compute_event_q.kind == EV_SWEEP),
    .event_is_release(compute_event_q.kind == EV_RELEASE),
    .event_hold      (compute_event_q.hold),
    .event_sn        (compute_event_q.sn),
    .now_us          (now_us_q),
    .valid           (compute_state.valid),
    .orphans         (compute_state.orphans),
    .start           (compute_state.word.start),
    .head            (compute_state.word.head),
    .bitmap          (compute_state.word.bitmap),
    .held            (compute_state.word.held),
    .done            (compute_state.word.done),
    .win_size        (compute_state.word.win_size),
    .mark_us         (compute_state.word.mark_us),
    .timeout_us      (compute_state.word.timeout_us),
    .answer          (compute_step.answer),
    .release_valid   (compute_step.release_valid),
    .release_slot    (compute_step.slot),
    .flushed         (compute_step.flushed),
    .next_valid      (compute_step.state.valid),
    .next_orphans    (compute_step.state.orphans),
    .next_start      (compute_step.state.word.start),
    .next_head       (compute_step.state.word.head),
    .next_bitmap     (compute_step.state.word.bitmap),
    .next_held       (compute_step.state.word.held),
    .next_done       (compute_step.state.word.done),
    .next_win_size   (compute_step.state.word.win_size)
);
