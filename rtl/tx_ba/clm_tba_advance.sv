// Transmit scoreboard window move

module clm_tba_advance
  import clm_pkg::*;
(
    input  tba_sess_word_t            word_in,
    input  logic           [SN_W-1:0] base_ssn,
    input  logic                      is_ring,
    output tba_sess_word_t            word_out,
    output logic           [WIN_SIZE-1:0] passed_out
);

  typedef logic [WIN_SIZE-1:0] window_t;

  logic    [ SN_W-1:0] used;
  logic    [WIN_W-1:0] base_index;
  window_t             in_window;
  window_t             done;
  window_t             dropped;
  window_t             done_offset;
  window_t             run_offset;
  window_t             passed;
  window_t             first_open;
  logic    [  WIN_W:0] run;
  logic                any_passed_drop;

  function automatic window_t rotate_left(input window_t value, input logic [WIN_W-1:0] amount);
    return (value << amount) | (value >> (WIN_W'(WIN_SIZE) - amount));
  endfunction

  function automatic window_t rotate_right(input window_t value, input logic [WIN_W-1:0] amount);
    return (value >> amount) | (value << (WIN_W'(WIN_SIZE) - amount));
  endfunction

  // Mark resolved MPDUs inside the window from the base
  assign used = word_in.next_sn - base_ssn;
  assign base_index = base_ssn[WIN_W-1:0];

  always_comb begin
    for (int i = 0; i < WIN_SIZE; i++) begin
      logic [WIN_W-1:0] offset;
      offset = WIN_W'(i) - base_index;
      in_window[i] = (SN_W'(offset) < used);
      done[i] = in_window[i] && (word_in.entries[i].state inside {ENTRY_ACKED, ENTRY_DROPPED});
      dropped[i] = (word_in.entries[i].state == ENTRY_DROPPED);
    end
  end

  // Take the run of resolved MPDUs at the window start with a parallel prefix
  always_comb begin
    done_offset = rotate_right(done, base_index);
    run_offset  = done_offset;
    for (int span = 1; span < WIN_SIZE; span = span * 2) begin
      for (int i = WIN_SIZE - 1; i >= span; i--) begin
        run_offset[i] = run_offset[i] & run_offset[i-span];
      end
    end
  end

  // Encode the run length from its one-hot end
  always_comb begin
    first_open[0] = !run_offset[0];
    for (int i = 1; i < WIN_SIZE; i++) begin
      first_open[i] = run_offset[i-1] && !run_offset[i];
    end
    run = '0;
    for (int i = 0; i < WIN_SIZE; i++) begin
      if (first_open[i]) begin
        run = run | (WIN_W + 1)'(i);
      end
    end
    if (run_offset[WIN_SIZE-1]) begin
      run = (WIN_W + 1)'(WIN_SIZE);
    end
  end

  assign passed = rotate_left(run_offset, base_index);
  assign passed_out = passed;
  assign any_passed_drop = ((passed & dropped) != '0);

  // Clear passed entries and those left outside the window
  always_comb begin
    word_out = word_in;
    word_out.ssn = base_ssn + SN_W'(run);
    for (int i = 0; i < WIN_SIZE; i++) begin
      if (passed[i] || !in_window[i]) begin
        word_out.entries[i] = '0;
      end
    end
    // Ask again when the window moves past a drop behind a BlockAckReq already queued, so
    // the peer learns the newer SSN once the older one is answered
    if (!is_ring && any_passed_drop) begin
      word_out.bar_due = 1'b1;
      if (word_in.bar_queued || word_in.bar_wait) begin
        word_out.bar_stale = 1'b1;
      end
    end
  end

endmodule
