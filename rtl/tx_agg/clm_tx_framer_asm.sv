// Framer assembler

module clm_tx_framer_asm
  import clm_pkg::*;
  import clm_tx_agg_pkg::*;
#(
    parameter int unsigned OUT_DEPTH = 256
) (
    input logic clk,
    input logic rst_n,

    // Tokens and staging data in PSDU order
    input  logic                              seq_asm_token_valid,
    output logic                              asm_seq_token_ready,
    input  frm_token_t                        seq_asm_token,
    input  logic       [CTRL_WORDS-1:0][63:0] seq_asm_ctrl_words,
    input  logic                              seq_asm_fill_hold,
    input  logic                              data_asm_valid,
    output logic                              asm_data_ready,
    input  stg_rd_t                           data_asm_word,
    output logic                              asm_seq_credit_return,
    output logic                              asm_seq_mpdu_bad,

    // Block returns
    output logic                   frm_bld_free_valid,
    output logic [STG_BLOCK_W-1:0] frm_bld_free_block,

    // PHY data
    input  logic        mac_phy_txstart_valid,
    input  logic        phy_mac_txstart_ready,
    output logic        mac_phy_tx_valid,
    output logic [63:0] mac_phy_tx_data,
    output logic        mac_phy_tx_last,
    input  logic        phy_mac_tx_ready
);

  localparam int unsigned COUNT_W = $clog2(OUT_DEPTH) + 1;
  localparam int unsigned HOLD_WORDS = 32;

  typedef enum logic [1:0] {
    ASM_RUN   = 2'd0,
    ASM_WAIT  = 2'd1,
    ASM_TAIL  = 2'd2,
    ASM_FLUSH = 2'd3
  } asm_state_e;

  asm_state_e               state_q;
  asm_state_e               state_next;

  // Packer state
  logic       [       31:0] hold_q;
  logic                     hold_valid_q;

  // Tail and FCS state
  logic       [       63:0] tail_word_q;
  logic       [        3:0] tail_bytes_q;
  logic                     tail_ppdu_last_q;
  logic                     bad_q;
  logic       [       31:0] fcs_q;
  logic       [       31:0] spill_q;
  logic       [        1:0] crc_pending_q;

  // CRC port
  logic                     crc_in_valid;
  logic                     crc_in_start;
  logic       [        7:0] crc_in_mask;
  logic       [       63:0] crc_in_data;
  logic                     crc_out_valid;
  logic       [       31:0] crc_out_fcs;
  logic                     crc_done;

  // Token handling
  frm_token_t               token;
  logic                     out_space;
  logic                     token_go;
  logic                     token_pop;
  logic       [       63:0] data_word;
  logic       [       63:0] data_filled;
  logic       [       63:0] data_masked;
  logic       [        7:0] byte_mask;
  logic       [       95:0] tail_merged;

  // Packer input
  logic                     pack_valid;
  logic                     pack_two;
  logic                     pack_last;
  logic       [       31:0] pack_dword0;
  logic       [       31:0] pack_dword1;
  logic                     out_push;
  logic       [       63:0] out_word;
  logic                     out_last;
  logic                     hold_valid_next;
  logic       [       31:0] hold_next;
  logic                     flush_needed;

  // Output queue and PHY gating
  logic                     fifo_in_ready;
  logic                     fifo_out_valid;
  logic                     fifo_out_ready;
  logic       [       63:0] fifo_out_data;
  logic       [COUNT_W-1:0] fifo_count;
  logic                     fifo_pop;
  logic                     txstart_done_q;
  logic                     streaming_q;
  logic                     last_queued_q;
  logic       [COUNT_W-1:0] last_ahead_q;
  logic                     stream_open;

  assign token = seq_asm_token;
  assign out_space = fifo_in_ready && !(seq_asm_fill_hold && (fifo_count >= COUNT_W'(HOLD_WORDS)));

  // Decide whether the head token can go this cycle
  always_comb begin
    token_go = 1'b0;
    if ((state_q == ASM_RUN) && seq_asm_token_valid && out_space) begin
      token_go = (token.kind != TOK_DATA) || token.from_ctrl || data_asm_valid;
    end
  end

  assign token_pop = token_go;
  assign asm_seq_token_ready = token_pop;
  assign asm_data_ready = token_pop && (token.kind == TOK_DATA) && !token.from_ctrl;
  assign asm_seq_credit_return = asm_data_ready;

  // Fill Duration and Retry into the first word
  assign data_word = token.from_ctrl ? seq_asm_ctrl_words[token.ctrl_index] : data_asm_word.data;

  always_comb begin
    data_filled = data_word;
    if (token.first) begin
      data_filled[11] = data_word[11] | token.retry;
      data_filled[31:16] = token.duration_us;
    end
  end

  // Clear octets past the end of the MPDU body
  always_comb begin
    for (int unsigned i = 0; i < 8; i++) begin
      byte_mask[i] = (4'(i) < token.bytes);
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < 8; i++) begin
      data_masked[8*i+:8] = byte_mask[i] ? data_filled[8*i+:8] : 8'h00;
    end
  end

  // Run the FCS over every body word
  assign crc_in_valid = token_pop && (token.kind == TOK_DATA);
  assign crc_in_start = token.first || (token.from_ctrl && (token.ctrl_index == '0));
  assign crc_in_mask  = byte_mask;
  assign crc_in_data  = data_masked;

  clm_crc32_64 u_fcs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (crc_in_valid),
      .in_start (crc_in_start),
      .in_mask  (crc_in_mask),
      .in_data  (crc_in_data),
      .out_valid(crc_out_valid),
      .out_fcs  (crc_out_fcs)
  );

  // Count beats inside the CRC pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_pending_q <= '0;
    end else if (crc_in_valid != crc_out_valid) begin
      crc_pending_q <= crc_in_valid ? crc_pending_q + 2'd1 : crc_pending_q - 2'd1;
    end
  end

  assign crc_done = crc_out_valid && (crc_pending_q == 2'd1);

  // Merge the FCS behind the last body octet
  always_comb begin
    tail_merged = {32'h0, tail_word_q} | ({64'h0, fcs_q} << (8 * tail_bytes_q));
  end

  // Feed the packer
  always_comb begin
    pack_valid = 1'b0;
    pack_two = 1'b0;
    pack_last = 1'b0;
    pack_dword0 = '0;
    pack_dword1 = '0;
    if (state_q == ASM_TAIL) begin
      pack_valid = out_space;
      pack_two = 1'b1;
      pack_last = tail_ppdu_last_q;
      pack_dword0 = tail_merged[31:0];
      pack_dword1 = tail_merged[63:32];
    end else if (token_pop) begin
      unique case (token.kind)
        TOK_FILL: begin
          pack_valid = 1'b1;
          pack_two = token.two_dwords;
          pack_last = token.ppdu_last;
          pack_dword0 = token.fill[31:0];
          pack_dword1 = token.fill[63:32];
        end
        TOK_SPILL: begin
          pack_valid  = 1'b1;
          pack_last   = token.ppdu_last;
          pack_dword0 = spill_q;
        end
        default: begin
          pack_valid = !token.last;
          pack_two = 1'b1;
          pack_last = token.ppdu_last;
          pack_dword0 = data_masked[31:0];
          pack_dword1 = data_masked[63:32];
        end
      endcase
    end
  end

  // Pack lanes into words, shifting by 0 or 4 octets
  always_comb begin
    out_push = 1'b0;
    out_word = '0;
    out_last = 1'b0;
    hold_valid_next = hold_valid_q;
    hold_next = hold_q;
    flush_needed = 1'b0;
    if (state_q == ASM_FLUSH) begin
      out_push = out_space;
      out_word = {32'h0, hold_q};
      out_last = 1'b1;
      if (out_space) begin
        hold_valid_next = 1'b0;
      end
    end else if (pack_valid) begin
      unique case ({
        hold_valid_q, pack_two
      })
        2'b01: begin
          out_push = 1'b1;
          out_word = {pack_dword1, pack_dword0};
          out_last = pack_last;
        end
        2'b00: begin
          hold_valid_next = 1'b1;
          hold_next = pack_dword0;
          flush_needed = pack_last;
        end
        2'b11: begin
          out_push = 1'b1;
          out_word = {pack_dword0, hold_q};
          hold_next = pack_dword1;
          flush_needed = pack_last;
        end
        default: begin
          out_push = 1'b1;
          out_word = {pack_dword0, hold_q};
          out_last = pack_last;
          hold_valid_next = 1'b0;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
      hold_q <= '0;
    end else begin
      hold_valid_q <= hold_valid_next;
      if (hold_valid_next) begin
        hold_q <= hold_next;
      end
    end
  end

  // Step the assembler
  always_comb begin
    state_next = state_q;
    unique case (state_q)
      ASM_RUN: begin
        if (token_pop && (token.kind == TOK_DATA) && token.last) begin
          state_next = ASM_WAIT;
        end else if (pack_valid && flush_needed) begin
          state_next = ASM_FLUSH;
        end
      end
      ASM_WAIT: begin
        if (crc_done) begin
          state_next = ASM_TAIL;
        end
      end
      ASM_TAIL: begin
        if (out_space) begin
          state_next = flush_needed ? ASM_FLUSH : ASM_RUN;
        end
      end
      default: begin
        if (out_space) begin
          state_next = ASM_RUN;
        end
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ASM_RUN;
    end else begin
      state_q <= state_next;
    end
  end

  // Keep the tail word and the error flag of the MPDU
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_word_q <= '0;
      tail_bytes_q <= '0;
      tail_ppdu_last_q <= 1'b0;
      bad_q <= 1'b0;
      fcs_q <= '0;
      asm_seq_mpdu_bad <= 1'b0;
      spill_q <= '0;
    end else begin
      if (token_pop && (token.kind == TOK_DATA)) begin
        bad_q <= (crc_in_start ? 1'b0 : bad_q) || (!token.from_ctrl && data_asm_word.uncorrectable);
        if (token.last) begin
          tail_word_q <= data_masked;
          tail_bytes_q <= token.bytes;
          tail_ppdu_last_q <= token.ppdu_last;
        end
      end
      // Invert the FCS after an uncorrectable word, so the peer reports the MPDU missing
      if ((state_q == ASM_WAIT) && crc_done) begin
        fcs_q <= bad_q ? ~crc_out_fcs : crc_out_fcs;
      end
      asm_seq_mpdu_bad <= (state_q == ASM_WAIT) && crc_done && bad_q;
      if ((state_q == ASM_TAIL) && out_space) begin
        spill_q <= tail_merged[95:64];
      end
    end
  end

  // Return staging blocks once their last word is used
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frm_bld_free_valid <= 1'b0;
      frm_bld_free_block <= '0;
    end else begin
      frm_bld_free_valid <= token_pop && (token.kind == TOK_DATA) && token.free_valid;
      if (token_pop && token.free_valid) begin
        frm_bld_free_block <= token.free_block;
      end
    end
  end

  // Queue words for the PHY
  clm_fifo_ram #(
      .WIDTH(64),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_push),
      .in_ready (fifo_in_ready),
      .in_data  (out_word),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data (fifo_out_data),
      .count    (fifo_count)
  );

  // Track the place of the last word of the PSDU in the queue. A PSDU starts only after the PHY
  // has taken the last word of the one before, so at most one last word is queued.
  assign fifo_pop = fifo_out_valid && fifo_out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_queued_q <= 1'b0;
      last_ahead_q  <= '0;
    end else if (out_push && out_last) begin
      last_queued_q <= 1'b1;
      last_ahead_q  <= fifo_count + COUNT_W'(1) - COUNT_W'(fifo_pop);
    end else if (fifo_pop && last_queued_q) begin
      last_queued_q <= (last_ahead_q != COUNT_W'(1));
      last_ahead_q  <= last_ahead_q - COUNT_W'(1);
    end
  end

  // Start the data stream only with a full queue or the whole PSDU queued. The queue holds more
  // than one symbol at the build's peak rate, so a PHY that pulls a symbol in one burst is served
  // from the queue while the assembler refills it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txstart_done_q <= 1'b0;
      streaming_q <= 1'b0;
    end else begin
      if (mac_phy_txstart_valid && phy_mac_txstart_ready) begin
        txstart_done_q <= 1'b1;
      end else if (mac_phy_tx_valid && phy_mac_tx_ready && mac_phy_tx_last) begin
        txstart_done_q <= 1'b0;
      end
      if (mac_phy_tx_valid && phy_mac_tx_ready && mac_phy_tx_last) begin
        streaming_q <= 1'b0;
      end else if (stream_open) begin
        streaming_q <= 1'b1;
      end
    end
  end

  assign stream_open = txstart_done_q && fifo_out_valid &&
                       (streaming_q || (fifo_count == COUNT_W'(OUT_DEPTH)) || last_queued_q);
  assign mac_phy_tx_valid = stream_open;
  assign mac_phy_tx_data = fifo_out_data;
  assign mac_phy_tx_last = last_queued_q && (last_ahead_q == COUNT_W'(1));
  assign fifo_out_ready = stream_open && phy_mac_tx_ready;

endmodule
