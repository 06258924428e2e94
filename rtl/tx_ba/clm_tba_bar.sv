// Transmit scoreboard BlockAckReq withdrawal

module clm_tba_bar
  import clm_pkg::*;
(
    input  tba_sess_word_t            word_in,
    input  logic                      bitmap,
    input  logic                      bar_cleared,
    input  logic           [SN_W-1:0] event_ssn,
    input  logic           [SN_W-1:0] base_ssn,
    input  logic                      due_before,
    input  logic                      queued_before,
    input  logic                      wait_before,
    input  logic                      lost_before,
    input  logic                      stale_before,
    output tba_sess_word_t            word_out
);

  logic [SN_W-1:0] distance;
  logic            passed;
  logic            keep;

  // Take a block ack whose SSN is at or past the window start, modulo 4,096, as the peer's move
  // past every dropped MPDU
  assign distance = event_ssn - base_ssn;
  assign passed = !distance[SN_W-1];

  // Keep a BlockAckReq that channel access still holds, and a due one the peer has not passed
  assign keep = bitmap && !bar_cleared && (queued_before || !passed);

  always_comb begin
    word_out = word_in;
    if (keep) begin
      word_out.bar_due = due_before;
      word_out.bar_queued = queued_before;
      word_out.bar_wait = wait_before;
      word_out.bar_lost = lost_before;
      word_out.bar_stale = stale_before;
    end else if (bitmap && passed) begin
      word_out.bar_due = 1'b0;
    end
  end

endmodule
