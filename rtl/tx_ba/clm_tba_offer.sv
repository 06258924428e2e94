// Transmit scoreboard write-stage offers

module clm_tba_offer
  import clm_pkg::*;
(
    input  logic                          write_valid,
    input  logic                          is_ring,
    input  logic                          bar_allowed,
    input  logic                          bar_room,
    input  tba_sess_word_t                word_merged,
    output tba_sess_word_t                word_out,
    output logic                          bar_push,
    output logic           [WIN_SIZE-1:0] failed_mask,
    output logic           [WIN_SIZE-1:0] fresh_mask,
    output logic           [     WIN_W:0] room,
    output logic                          has_work
);

  logic [SN_W-1:0] used;
  logic            plans_held;

  // Queue a due BlockAckReq
  assign bar_push = write_valid && bar_allowed && word_merged.valid && !is_ring &&
      word_merged.bar_due && !word_merged.bar_queued && !word_merged.bar_wait && bar_room;

  always_comb begin
    word_out = word_merged;
    if (bar_push) begin
      word_out.bar_queued = 1'b1;
      word_out.bar_stale  = 1'b0;
    end
  end

  // Hold plans while a BlockAckReq is due, except once one has gone unanswered. A peer that
  // stops answering would otherwise keep the rest of its ring off the air.
  assign plans_held = word_merged.bar_due && !word_merged.bar_lost;

  // Offer failed MPDUs and room
  always_comb begin
    for (int i = 0; i < WIN_SIZE; i++) begin
      failed_mask[i] = (word_merged.entries[i].state inside {ENTRY_FAILED, ENTRY_UNSENT,
          ENTRY_LATE}) && !plans_held;
      fresh_mask[i] = (word_merged.entries[i].sent == '0);
    end
  end

  assign used = word_merged.next_sn - word_merged.ssn;

  always_comb begin
    if (!word_merged.valid || plans_held) begin
      room = '0;
    end else if (used >= SN_W'(word_merged.win_size)) begin
      room = '0;
    end else begin
      room = word_merged.win_size - (WIN_W + 1)'(used);
    end
  end

  assign has_work = word_merged.valid && ((failed_mask != '0) || word_merged.bar_due);

endmodule
