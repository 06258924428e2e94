// Receive drain split toward the crypto engine

module clm_dma_rx_split
  import clm_pkg::*;
  import clm_crypto_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Start of a protected MPDU, after its staging header word
    input logic                  drain_split_start,
    input rx_security_t          drain_split_security,
    input logic [MPDU_LEN_W-1:0] drain_split_body_octets,

    // Staging words of the MPDU
    input  logic        drain_split_word_valid,
    output logic        split_drain_word_ready,
    input  logic [63:0] drain_split_word,
    input  logic        drain_split_word_last,

    // Beats toward the receive engine
    output logic    split_cry_valid,
    input  logic    cry_split_ready,
    output cry_in_t split_cry,

    // The last body beat is taken, and whether the staging entry ended
    output logic split_drain_done,
    output logic split_drain_done_last
);

  localparam int unsigned INDEX_W = 3;
  localparam int unsigned WORD_BYTES = 8;

  typedef enum logic [1:0] {
    SPLIT_IDLE   = 2'd0,
    SPLIT_HEADER = 2'd1,
    SPLIT_BODY   = 2'd2
  } split_state_e;

  split_state_e                  state_q;
  logic         [   INDEX_W-1:0] index_q;
  logic         [   INDEX_W-1:0] header_words_q;
  logic         [           2:0] shift_q;
  logic         [MPDU_LEN_W-1:0] body_left_q;
  logic         [          63:0] hold_q;
  logic                          saw_last_q;
  cry_frame_t                    frame_q;

  logic                          header_beat;
  logic                          header_skip;
  logic                          hold_load;
  logic                          hold_only;
  logic                          body_beat;
  logic                          word_take;
  logic                          beat_take;
  logic                          body_end;
  logic         [         127:0] joined;
  logic         [          63:0] body_data;
  logic         [           3:0] body_bytes;

  // Classify the word in hand
  assign header_beat = (state_q == SPLIT_HEADER) &&
                       ((index_q < header_words_q) ||
                        ((index_q == header_words_q) && (shift_q != '0)));
  assign header_skip = (state_q == SPLIT_HEADER) && (index_q == header_words_q) &&
                       (shift_q == '0);
  assign hold_load = (state_q == SPLIT_HEADER) && (index_q == header_words_q + 1'b1);
  assign hold_only = (state_q == SPLIT_BODY) &&
                     (body_left_q <= MPDU_LEN_W'(WORD_BYTES - 32'(shift_q)));
  assign body_beat = (state_q == SPLIT_BODY) && !hold_only;

  // Realign the body behind the security header
  assign joined = {drain_split_word, hold_q} >> (8 * shift_q);
  assign body_data = hold_only ? (hold_q >> (8 * shift_q)) : joined[63:0];
  assign body_bytes = (body_left_q < MPDU_LEN_W'(WORD_BYTES)) ? 4'(body_left_q) : 4'(WORD_BYTES);

  always_comb begin
    split_cry = '0;
    split_cry.frame = frame_q;
    split_cry_valid = 1'b0;
    if (header_beat) begin
      split_cry_valid = drain_split_word_valid;
      split_cry.data = drain_split_word;
      split_cry.bytes = (index_q == header_words_q) ? {1'b0, shift_q} : 4'(WORD_BYTES);
      split_cry.header = 1'b1;
    end else if (state_q == SPLIT_BODY) begin
      split_cry_valid = hold_only || drain_split_word_valid;
      split_cry.data = body_data;
      split_cry.bytes = body_bytes;
      split_cry.last = (body_left_q <= MPDU_LEN_W'(WORD_BYTES));
    end
  end

  assign beat_take = split_cry_valid && cry_split_ready;
  assign word_take = drain_split_word_valid &&
                     (((header_beat || body_beat) && cry_split_ready) || header_skip || hold_load);
  assign split_drain_word_ready = word_take;
  assign body_end = beat_take && (state_q == SPLIT_BODY) && split_cry.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SPLIT_IDLE;
      index_q <= '0;
      header_words_q <= '0;
      shift_q <= '0;
      body_left_q <= '0;
      saw_last_q <= 1'b0;
    end else begin
      if (drain_split_start) begin
        state_q <= SPLIT_HEADER;
        index_q <= '0;
        header_words_q <= INDEX_W'(drain_split_security.header_octets[5:3]);
        shift_q <= drain_split_security.header_octets[2:0];
        body_left_q <= drain_split_body_octets;
        saw_last_q <= 1'b0;
      end else begin
        if (word_take) begin
          saw_last_q <= saw_last_q || drain_split_word_last;
          if (state_q == SPLIT_HEADER) begin
            index_q <= index_q + 1'b1;
          end
        end
        if (hold_load && word_take) begin
          state_q <= SPLIT_BODY;
        end
        if (beat_take && (state_q == SPLIT_BODY)) begin
          body_left_q <= body_left_q - MPDU_LEN_W'(body_bytes);
        end
        if (body_end) begin
          state_q <= SPLIT_IDLE;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (drain_split_start) begin
      frame_q <= '{
          key_slot: drain_split_security.key_slot,
          key_gen: '0,
          key_id: '0,
          pn: drain_split_security.pn,
          length: drain_split_body_octets
      };
    end
    if (word_take && (hold_load || body_beat)) begin
      hold_q <= drain_split_word;
    end
  end

  assign split_drain_done = body_end;
  assign split_drain_done_last = saw_last_q || (word_take && drain_split_word_last);

endmodule
