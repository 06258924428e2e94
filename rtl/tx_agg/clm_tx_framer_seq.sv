// Framer sequencer

module clm_tx_framer_seq
  import clm_pkg::*;
  import clm_tx_agg_pkg::*;
#(
    parameter int unsigned DATA_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    // Plans
    input  logic       pln_frm_start_valid,
    output logic       frm_pln_start_ready,
    input  frm_start_t pln_frm_start,
    input  logic       pln_frm_mpdu_valid,
    output logic       frm_pln_mpdu_ready,
    input  frm_mpdu_t  pln_frm_mpdu,
    output logic       frm_pln_done_valid,
    output logic       frm_pln_requeue_valid,
    output logic       frm_pln_requeue_stale,

    // Transmit session write taken by the register port
    input sess_hold_t reg_frm_sess_hold,

    // Control frames
    input  logic        rsp_agg_ctrl_valid,
    output logic        agg_rsp_ctrl_ready,
    input  ctrl_frame_t rsp_agg_ctrl,
    input  logic        ca_agg_ctrl_valid,
    output logic        agg_ca_ctrl_ready,
    input  ctrl_frame_t ca_agg_ctrl,
    input  logic        ca_agg_sifs_late,
    input  logic        ca_agg_slot_late,

    // Staging reads and block links
    output logic                           agg_stg_rd_valid,
    output stg_tx_addr_t                   agg_stg_rd_addr,
    input  logic                           asm_seq_credit_return,
    input  logic                           asm_seq_mpdu_bad,
    output logic                           frm_bld_link_rd_valid,
    output logic         [STG_BLOCK_W-1:0] frm_bld_link_rd_block,
    input  logic         [STG_BLOCK_W-1:0] bld_frm_link_next,

    // Tokens toward the assembler
    output logic                              seq_asm_token_valid,
    input  logic                              asm_seq_token_ready,
    output frm_token_t                        seq_asm_token,
    output logic       [CTRL_WORDS-1:0][63:0] seq_asm_ctrl_words,
    output logic                              seq_asm_fill_hold,

    // Reports
    output logic       agg_tba_event_valid,
    output tba_event_t agg_tba_event,
    output logic       agg_ca_txend_valid,
    output tx_end_t    agg_ca_txend,

    // PHY start and end
    output logic      mac_phy_txstart_valid,
    output txvector_t mac_phy_txvector,
    input  logic      phy_mac_txstart_ready,
    input  logic      phy_mac_txend
);

  localparam int unsigned CREDIT_W = $clog2(DATA_DEPTH + 1);
  localparam int unsigned ZERO_W = MPDU_LEN_W;
  localparam int unsigned BLOCK_LAST_WORD = STG_BLOCK_WORDS - 1;
  localparam int unsigned FCS_BYTES = 4;
  localparam int unsigned DWORD_BYTES = 4;
  localparam int unsigned FILL_HOLD_CYC = 30 * CYC_PER_US;
  localparam int unsigned FILL_HOLD_W = $clog2(FILL_HOLD_CYC + 1);

  typedef enum logic [3:0] {
    SEQ_IDLE   = 4'd0,
    SEQ_NEXT   = 4'd1,
    SEQ_DELIM  = 4'd2,
    SEQ_WORDS  = 4'd3,
    SEQ_SPILL  = 4'd4,
    SEQ_ZERO   = 4'd5,
    SEQ_EOF    = 4'd6,
    SEQ_END    = 4'd7,
    SEQ_LAUNCH = 4'd8
  } seq_state_e;

  seq_state_e                           state_q;
  seq_state_e                           state_next;

  // PPDU registers
  logic                                 ppdu_ctrl_q;
  ctrl_kind_e                           ppdu_ctrl_kind_q;
  logic                                 ppdu_vht_q;
  logic                                 ppdu_single_q;
  logic        [            15:0]       ppdu_duration_q;
  ac_e                                  ppdu_ac_q;
  queue_t                               ppdu_txq_q;
  logic        [  SESS_GEN_W-1:0]       ppdu_gen_q;
  logic                                 ecc_pending_q;
  logic         [             SN_W-1:0] ring_sn_q;
  logic        [             6:0]       mpdus_left_q;
  logic        [PSDU_DWORD_W-1:0]       dwords_left_q;
  logic                                 psdu_partial_q;
  logic                                 txstart_pending_q;
  logic                                 txstart_shown_q;
  logic                                 ppdu_held_q;
  logic                                 slot_busy_q;
  txvector_t                            txvector_q;
  logic                                 txend_seen_q;
  logic        [  CTRL_WORDS-1:0][63:0] ctrl_words_q;
  logic        [ FILL_HOLD_W-1:0]       fill_hold_q;

  // MPDU registers
  logic        [  MPDU_LEN_W-1:0]       mpdu_len_q;
  logic                                 mpdu_retry_q;
  logic        [ MPDU_WORD_W-1:0]       word_index_q;
  logic        [ MPDU_WORD_W-1:0]       word_last_q;
  logic        [             3:0]       tail_bytes_q;
  logic        [ STG_BLOCK_W-1:0]       block_q;
  logic        [  STG_WORD_W-1:0]       block_word_q;
  logic        [ STG_BLOCK_W-1:0]       next_block_q;
  logic                                 link_pending_q;
  logic        [      ZERO_W-1:0]       zero_left_q;
  logic        [    CREDIT_W-1:0]       outstanding_q;

  // Delimiter values
  logic        [  MPDU_LEN_W-1:0]       delim_len;
  logic                                 delim_eof;
  logic        [            15:0]       delim_bits;
  logic        [             7:0]       delim_crc;
  logic        [             7:0]       zero_delim_crc;
  logic        [             7:0]       eof_delim_crc;
  logic        [            31:0]       delim_dword;
  logic        [            31:0]       zero_delim_dword;
  logic        [            31:0]       eof_delim_dword;

  // Issue signals
  logic                                 start_ctrl_rsp;
  logic                                 start_ctrl_ca;
  logic                                 start_plan;
  logic                                 start_late;
  logic                                 launch_late;
  logic                                 launch_take;
  logic                                 withdraw;
  logic                                 record_checked;
  logic                                 record_launch;
  logic                                 record_void;
  logic                                 record_busy;
  logic                                 record_requeue;
  logic                                 record_report;
  logic                                 plan_held;
  logic                                 start_held;
  ctrl_frame_t                          ctrl_sel;
  logic                                 record_take;
  logic                                 token_push;
  logic        [             1:0]       token_dwords;
  logic                                 read_issue;
  logic                                 credit_ok;
  logic                                 word_is_last;
  logic                                 mpdu_vht;
  logic        [  MPDU_LEN_W-1:0]       record_body_len;
  logic        [  MPDU_LEN_W-1:0]       ctrl_len;
  logic        [  MPDU_LEN_W-1:0]       ctrl_body_len;
  logic        [  MPDU_LEN_W-1:0]       ctrl_dwords;
  frm_token_t                           token;

  // Compute delimiter CRCs
  assign delim_len  = mpdu_len_q;
  assign delim_eof  = ppdu_single_q;
  assign delim_bits = {delim_len, 1'b0, delim_eof};

  clm_crc8_delim u_delim_crc (
      .delim_bits(delim_bits),
      .crc_octet (delim_crc)
  );

  clm_crc8_delim u_zero_delim_crc (
      .delim_bits(16'h0000),
      .crc_octet (zero_delim_crc)
  );

  clm_crc8_delim u_eof_delim_crc (
      .delim_bits(16'h0001),
      .crc_octet (eof_delim_crc)
  );

  assign delim_dword = {DELIM_SIGNATURE, delim_crc, delim_bits};
  assign zero_delim_dword = {DELIM_SIGNATURE, zero_delim_crc, 16'h0000};
  assign eof_delim_dword = {DELIM_SIGNATURE, eof_delim_crc, 16'h0001};

  // Pick the next PPDU, responses first
  assign start_ctrl_rsp = (state_q == SEQ_IDLE) && rsp_agg_ctrl_valid;
  assign start_ctrl_ca = (state_q == SEQ_IDLE) && !rsp_agg_ctrl_valid && ca_agg_ctrl_valid;
  assign start_plan = (state_q == SEQ_IDLE) && !rsp_agg_ctrl_valid && !ca_agg_ctrl_valid &&
                      pln_frm_start_valid;
  assign agg_rsp_ctrl_ready = start_ctrl_rsp;
  assign agg_ca_ctrl_ready = start_ctrl_ca;
  assign frm_pln_start_ready = start_plan;
  assign ctrl_sel = rsp_agg_ctrl_valid ? rsp_agg_ctrl : ca_agg_ctrl;

  // Withdraw a control frame whose moment passed before the PHY took it. A SIFS start must be
  // taken early enough for its preamble, and a TXOP start needs the medium idle until taken.
  // Its words wait for the take, so nothing of it reaches the assembler.
  assign start_late = ctrl_sel.txvector.sifs_start ? ca_agg_sifs_late : ca_agg_slot_late;
  assign launch_late = txvector_q.sifs_start ? ca_agg_sifs_late : ca_agg_slot_late;
  assign launch_take = txstart_pending_q && phy_mac_txstart_ready;
  assign withdraw = (state_q == SEQ_LAUNCH) && !launch_take && (!txstart_pending_q || launch_late);

  // Look up control frame lengths
  always_comb begin
    unique case (ctrl_sel.kind)
      CTRL_ACK: ctrl_len = MPDU_LEN_W'(ACK_LEN);
      CTRL_CTS: ctrl_len = MPDU_LEN_W'(CTS_LEN);
      CTRL_RTS: ctrl_len = MPDU_LEN_W'(RTS_LEN);
      CTRL_BAR: ctrl_len = MPDU_LEN_W'(BAR_LEN);
      default:  ctrl_len = MPDU_LEN_W'(BA_LEN);
    endcase
  end

  assign ctrl_body_len = ctrl_len - MPDU_LEN_W'(FCS_BYTES);
  assign ctrl_dwords   = (ctrl_len + MPDU_LEN_W'(DWORD_BYTES - 1)) >> 2;

  // Build control frame octets
  function automatic logic [CTRL_WORDS-1:0][63:0] ctrl_octets(
      input ctrl_kind_e kind, input logic [15:0] duration_us, input logic [47:0] ra,
      input logic [47:0] ta, input logic [TID_W-1:0] tid, input logic [SN_W-1:0] ssn,
      input logic [63:0] bitmap);
    logic [CTRL_WORDS*64-1:0] octets;
    logic [7:0] frame_control;
    logic [15:0] ba_control;
    logic [15:0] start_seq;
    unique case (kind)
      CTRL_ACK: frame_control = 8'hD4;
      CTRL_CTS: frame_control = 8'hC4;
      CTRL_RTS: frame_control = 8'hB4;
      CTRL_BAR: frame_control = 8'h84;
      default:  frame_control = 8'h94;
    endcase
    ba_control = {tid, 12'h004};
    start_seq = {ssn, 4'h0};
    octets = '0;
    octets[7:0] = frame_control;
    octets[31:16] = duration_us;
    octets[79:32] = ra;
    if (kind inside {CTRL_RTS, CTRL_BAR, CTRL_BA}) begin
      octets[127:80] = ta;
    end
    if (kind inside {CTRL_BAR, CTRL_BA}) begin
      octets[143:128] = ba_control;
      octets[159:144] = start_seq;
    end
    if (kind == CTRL_BA) begin
      octets[223:160] = bitmap;
    end
    return octets;
  endfunction

  // Split an MPDU body into words
  assign record_body_len = pln_frm_mpdu.mpdu_len - MPDU_LEN_W'(FCS_BYTES);

  // Take a plan record when the next MPDU is due
  assign record_take = (state_q == SEQ_NEXT) && !ppdu_ctrl_q && (mpdus_left_q != '0) &&
                       pln_frm_mpdu_valid && !start_held;
  assign frm_pln_mpdu_ready = record_take;
  assign mpdu_vht = ppdu_vht_q;

  // Start a non-HT PPDU only once its MPDU has passed the staging and key checks. It has no
  // delimiter to send in place of the MPDU, so a frame that fails them is not started at all.
  assign record_checked = record_take && !mpdu_vht && (pln_frm_mpdu.state == MPDU_STAGED);
  assign record_launch = record_checked && !record_requeue;
  assign record_void = record_take && !mpdu_vht && (pln_frm_mpdu.state != MPDU_STAGED);

  // Give a checked TXOP start back to the plan store when the medium was busy in any cycle from
  // the win to this one. The request rises some cycles after the win, and it may only rise from
  // an edge that saw the medium idle. The plan is offered again unchanged and its MPDU is not
  // reported, so nothing is charged.
  assign record_busy = !txvector_q.sifs_start && (slot_busy_q || ca_agg_slot_late);
  assign record_requeue = record_checked && (record_busy || plan_held);
  assign record_report = record_take && !record_requeue;

  // Withdraw a plan start, or an RTS or BlockAckReq from channel access, of a session whose entry
  // write the register port has taken, as long as the PHY has not seen its request. The request
  // is masked in the cycle it would rise, because the hold comes from a flop set by the AXI take
  // of the cycle before. A shown request goes on. A hold that has ended since the grant still
  // counts, because the write has been taken. A response latches no session, so it is never held.
  assign plan_held = ppdu_held_q || sess_held(reg_frm_sess_hold, ppdu_txq_q);
  assign start_held = txstart_pending_q && !txstart_shown_q && plan_held;

  // Form the token of this cycle
  assign credit_ok = ppdu_ctrl_q || (outstanding_q < CREDIT_W'(DATA_DEPTH));
  assign word_is_last = (word_index_q == word_last_q);

  always_comb begin
    token = '0;
    token_push = 1'b0;
    read_issue = 1'b0;
    token_dwords = 2'd2;
    unique case (state_q)
      SEQ_DELIM: begin
        token.kind   = TOK_FILL;
        token.fill   = {32'h0, delim_dword};
        token_dwords = 2'd1;
        token_push   = 1'b1;
      end
      SEQ_WORDS: begin
        token.kind = TOK_DATA;
        token.from_ctrl = ppdu_ctrl_q;
        token.ctrl_index = CTRL_INDEX_W'(word_index_q);
        token.first = (word_index_q == '0) && !ppdu_ctrl_q;
        token.last = word_is_last;
        token.bytes = word_is_last ? tail_bytes_q : 4'd8;
        token.duration_us = ppdu_duration_q;
        token.retry = mpdu_retry_q;
        token.free_valid = !ppdu_ctrl_q &&
                           (word_is_last || (block_word_q == STG_WORD_W'(BLOCK_LAST_WORD)));
        token.free_block = block_q;
        token_push = credit_ok;
        read_issue = credit_ok && !ppdu_ctrl_q;
      end
      SEQ_SPILL: begin
        token.kind   = TOK_SPILL;
        token_dwords = 2'd1;
        token_push   = 1'b1;
      end
      SEQ_ZERO: begin
        token.kind   = TOK_FILL;
        token.fill   = {zero_delim_dword, zero_delim_dword};
        token_dwords = (zero_left_q == ZERO_W'(1)) ? 2'd1 : 2'd2;
        token_push   = 1'b1;
      end
      SEQ_EOF: begin
        token.kind = TOK_FILL;
        token_dwords = (dwords_left_q == PSDU_DWORD_W'(1)) ? 2'd1 : 2'd2;
        token.fill[31:0] = (dwords_left_q == PSDU_DWORD_W'(1)) && psdu_partial_q ?
                           32'h0 : eof_delim_dword;
        token.fill[63:32] = (dwords_left_q == PSDU_DWORD_W'(2)) && psdu_partial_q ?
                            32'h0 : eof_delim_dword;
        token_push = 1'b1;
      end
      default: begin
        token_push = 1'b0;
      end
    endcase
    if (start_held) begin
      token_push = 1'b0;
      read_issue = 1'b0;
    end
    token.two_dwords = (token_dwords == 2'd2);
    token.ppdu_last  = (dwords_left_q == PSDU_DWORD_W'(token_dwords));
  end

  assign seq_asm_token_valid = token_push;
  assign seq_asm_token = token;
  assign seq_asm_ctrl_words = ctrl_words_q;

  // Issue staging reads with their tokens
  logic token_taken;
  assign token_taken = token_push && asm_seq_token_ready;
  assign agg_stg_rd_valid = read_issue && asm_seq_token_ready;
  assign agg_stg_rd_addr = '{block: block_q, word: block_word_q};

  // Ask for the next block of the chain at the start of each block
  assign frm_bld_link_rd_valid = agg_stg_rd_valid && (block_word_q == '0) && !word_is_last &&
                                 ((word_last_q - word_index_q) >= MPDU_WORD_W'(STG_BLOCK_WORDS));
  assign frm_bld_link_rd_block = block_q;

  // Step the sequencer
  always_comb begin
    state_next = state_q;
    unique case (state_q)
      SEQ_IDLE: begin
        if (start_ctrl_rsp || start_ctrl_ca) begin
          state_next = SEQ_LAUNCH;
        end else if (start_plan) begin
          state_next = SEQ_NEXT;
        end
      end
      SEQ_LAUNCH: begin
        if (launch_take) begin
          state_next = SEQ_WORDS;
        end else if (withdraw) begin
          state_next = SEQ_IDLE;
        end
      end
      SEQ_NEXT: begin
        if (ppdu_ctrl_q || (mpdus_left_q == '0)) begin
          state_next = (dwords_left_q != '0) ? SEQ_EOF : SEQ_END;
        end else if (record_take) begin
          if (record_void || record_requeue) begin
            state_next = SEQ_IDLE;
          end else if (pln_frm_mpdu.state != MPDU_STAGED) begin
            state_next = SEQ_ZERO;
          end else if (mpdu_vht) begin
            state_next = SEQ_DELIM;
          end else begin
            state_next = SEQ_WORDS;
          end
        end
      end
      SEQ_DELIM: begin
        if (token_taken) begin
          state_next = SEQ_WORDS;
        end
      end
      SEQ_WORDS: begin
        if (token_taken && word_is_last) begin
          state_next = (tail_bytes_q > 4'd4) ? SEQ_SPILL : SEQ_NEXT;
        end
      end
      SEQ_SPILL: begin
        if (token_taken) begin
          state_next = SEQ_NEXT;
        end
      end
      SEQ_ZERO: begin
        if (token_taken && (zero_left_q <= ZERO_W'(token_dwords))) begin
          state_next = SEQ_NEXT;
        end
      end
      SEQ_EOF: begin
        if (token_taken && token.ppdu_last) begin
          state_next = SEQ_END;
        end
      end
      default: begin
        if (txend_seen_q) begin
          state_next = SEQ_IDLE;
        end
      end
    endcase
    if (start_held) begin
      state_next = SEQ_IDLE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SEQ_IDLE;
    end else begin
      state_q <= state_next;
    end
  end

  // Latch the PPDU at its start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ppdu_ctrl_q <= 1'b0;
      ppdu_ctrl_kind_q <= CTRL_ACK;
      ppdu_vht_q <= 1'b0;
      ppdu_single_q <= 1'b0;
      ppdu_duration_q <= '0;
      ppdu_ac_q <= AC_BK;
      ppdu_txq_q <= '0;
      ppdu_gen_q <= '0;
      mpdus_left_q <= '0;
      dwords_left_q <= '0;
      psdu_partial_q <= 1'b0;
      txvector_q <= '0;
    end else begin
      if (start_ctrl_rsp || start_ctrl_ca) begin
        ppdu_ctrl_q <= 1'b1;
        ppdu_ctrl_kind_q <= ctrl_sel.kind;
        ppdu_vht_q <= 1'b0;
        ppdu_single_q <= 1'b0;
        ppdu_duration_q <= ctrl_sel.duration_us;
        mpdus_left_q <= '0;
        dwords_left_q <= PSDU_DWORD_W'(ctrl_dwords);
        psdu_partial_q <= (ctrl_len[1:0] != 2'd0);
        txvector_q <= ctrl_sel.txvector;
        txvector_q.psdu_length <= PSDU_LEN_W'(ctrl_len);
        ppdu_txq_q <= start_ctrl_ca ? ca_agg_ctrl.txq : '0;
      end else if (start_plan) begin
        ppdu_ctrl_q <= 1'b0;
        ppdu_vht_q <= (pln_frm_start.txvector.rate.format == FMT_VHT);
        ppdu_single_q <= (pln_frm_start.mpdus == 7'd1);
        ppdu_duration_q <= pln_frm_start.duration_us;
        ppdu_ac_q <= pln_frm_start.ac;
        ppdu_txq_q <= pln_frm_start.txq;
        ppdu_gen_q <= pln_frm_start.gen;
        mpdus_left_q <= pln_frm_start.mpdus;
        dwords_left_q <= PSDU_DWORD_W'((pln_frm_start.txvector.psdu_length +
                                        PSDU_LEN_W'(DWORD_BYTES - 1)) >> 2);
        psdu_partial_q <= (pln_frm_start.txvector.psdu_length[1:0] != 2'd0);
        txvector_q <= pln_frm_start.txvector;
      end else begin
        if (record_take) begin
          mpdus_left_q <= mpdus_left_q - 7'd1;
        end
        if (token_taken) begin
          dwords_left_q <= dwords_left_q - PSDU_DWORD_W'(token_dwords);
        end
      end
    end
  end

  // Hold the control frame octets for the assembler
  always_ff @(posedge clk) begin
    if (start_ctrl_rsp || start_ctrl_ca) begin
      ctrl_words_q <= ctrl_octets(
          ctrl_sel.kind,
          ctrl_sel.duration_us,
          ctrl_sel.ra,
          ctrl_sel.ta,
          ctrl_sel.tid,
          ctrl_sel.ssn,
          ctrl_sel.bitmap
      );
    end
  end

  // Set up each MPDU or control frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mpdu_len_q <= '0;
      mpdu_retry_q <= 1'b0;
      word_index_q <= '0;
      word_last_q <= '0;
      tail_bytes_q <= '0;
      block_q <= '0;
      block_word_q <= '0;
      zero_left_q <= '0;
    end else begin
      if (start_ctrl_rsp || start_ctrl_ca) begin
        mpdu_retry_q <= 1'b0;
        word_index_q <= '0;
        word_last_q  <= MPDU_WORD_W'((ctrl_body_len - MPDU_LEN_W'(1)) >> 3);
        tail_bytes_q <= {1'b0, ctrl_body_len[2:0] - 3'd1} + 4'd1;
      end else if (record_take) begin
        mpdu_len_q <= pln_frm_mpdu.mpdu_len;
        mpdu_retry_q <= pln_frm_mpdu.retry;
        word_index_q <= '0;
        word_last_q <= MPDU_WORD_W'((record_body_len - MPDU_LEN_W'(1)) >> 3);
        tail_bytes_q <= {1'b0, record_body_len[2:0] - 3'd1} + 4'd1;
        block_q <= pln_frm_mpdu.first_block;
        block_word_q <= '0;
        zero_left_q <= ZERO_W'((pln_frm_mpdu.mpdu_len + MPDU_LEN_W'(7)) >> 2);
      end else if (token_taken) begin
        if (state_q == SEQ_WORDS) begin
          word_index_q <= word_index_q + MPDU_WORD_W'(1);
          block_word_q <= block_word_q + STG_WORD_W'(1);
          if (block_word_q == STG_WORD_W'(BLOCK_LAST_WORD)) begin
            block_q <= next_block_q;
          end
        end
        if (state_q == SEQ_ZERO) begin
          zero_left_q <= zero_left_q - ZERO_W'(token_dwords);
        end
      end
    end
  end

  // Capture the next block of the chain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_pending_q <= 1'b0;
      next_block_q   <= '0;
    end else begin
      link_pending_q <= frm_bld_link_rd_valid;
      if (link_pending_q) begin
        next_block_q <= bld_frm_link_next;
      end
    end
  end

  // Count reads not yet taken from the data FIFO
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (agg_stg_rd_valid != asm_seq_credit_return) begin
      outstanding_q <= agg_stg_rd_valid ? outstanding_q + CREDIT_W'(1) :
                                          outstanding_q - CREDIT_W'(1);
    end
  end

  // Offer TXSTART while the PPDU prefetches
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txstart_pending_q <= 1'b0;
    end else if (start_ctrl_rsp || start_ctrl_ca) begin
      txstart_pending_q <= !start_late;
    end else if (start_plan) begin
      txstart_pending_q <= (pln_frm_start.txvector.rate.format == FMT_VHT);
    end else if (record_launch) begin
      txstart_pending_q <= 1'b1;
    end else if (phy_mac_txstart_ready || withdraw || start_held) begin
      txstart_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txstart_shown_q <= 1'b0;
      ppdu_held_q <= 1'b0;
    end else begin
      txstart_shown_q <= mac_phy_txstart_valid && !phy_mac_txstart_ready;
      if (start_ctrl_rsp || start_ctrl_ca) begin
        ppdu_held_q <= start_ctrl_ca &&
            (ca_agg_ctrl.held || sess_held(reg_frm_sess_hold, ca_agg_ctrl.txq));
      end else if (start_plan) begin
        ppdu_held_q <= pln_frm_start.held;
      end else if (plan_held) begin
        ppdu_held_q <= 1'b1;
      end
    end
  end

  assign mac_phy_txstart_valid = txstart_pending_q && !start_held;
  assign mac_phy_txvector = txvector_q;

  // Hold a VHT plan to the first words of its PSDU until 30 us after the PHY takes TXSTART. The
  // PHY asks for the first symbol one symbol before the data field, at least 36 us after the take
  // (a 40 us preamble), so the queue is still filled in time, and the builder gets those 30 us
  // to stage the MPDUs that the rest of the fill reaches.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_hold_q <= '0;
    end else if (start_ctrl_rsp || start_ctrl_ca || start_held) begin
      fill_hold_q <= '0;
    end else if (start_plan) begin
      fill_hold_q <= (pln_frm_start.txvector.rate.format == FMT_VHT) ?
          FILL_HOLD_W'(FILL_HOLD_CYC) : '0;
    end else if ((fill_hold_q != '0) && !txstart_pending_q) begin
      fill_hold_q <= fill_hold_q - FILL_HOLD_W'(1);
    end
  end

  assign seq_asm_fill_hold = (fill_hold_q != '0);

  // Note a busy medium between the win and a non-HT start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy_q <= 1'b0;
    end else if (start_plan) begin
      slot_busy_q <= ca_agg_slot_late;
    end else if (ca_agg_slot_late) begin
      slot_busy_q <= 1'b1;
    end
  end

  // Remember the transmit end of the open PPDU
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txend_seen_q <= 1'b0;
    end else if (state_q == SEQ_IDLE) begin
      txend_seen_q <= 1'b0;
    end else if (phy_mac_txend) begin
      txend_seen_q <= 1'b1;
    end
  end

  // Report an uncorrectable staging word in a category-ring frame, which no peer retries, with a
  // second sent event at the MPDU's end. A ring PPDU holds one MPDU, so its SN is the last taken.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_pending_q <= 1'b0;
      ring_sn_q <= '0;
    end else begin
      if (record_take) begin
        ring_sn_q <= pln_frm_mpdu.sn;
      end
      if (asm_seq_mpdu_bad && !ppdu_ctrl_q && !ppdu_txq_q.is_session) begin
        ecc_pending_q <= 1'b1;
      end else if (!record_report) begin
        ecc_pending_q <= 1'b0;
      end
    end
  end

  // Report MPDU outcomes and transmit ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agg_tba_event_valid <= 1'b0;
      agg_tba_event <= '0;
      agg_ca_txend_valid <= 1'b0;
      agg_ca_txend <= '0;
      frm_pln_done_valid <= 1'b0;
      frm_pln_requeue_valid <= 1'b0;
      frm_pln_requeue_stale <= 1'b0;
    end else begin
      agg_tba_event_valid <= record_report || ecc_pending_q;
      if (ecc_pending_q && !record_report) begin
        agg_tba_event.txq <= ppdu_txq_q;
        agg_tba_event.gen <= ppdu_gen_q;
        agg_tba_event.ssn <= ring_sn_q;
        agg_tba_event.bitmap <= '0;
        agg_tba_event.kind <= TBA_EV_SENT;
        agg_tba_event.status <= TXS_ECC;
      end
      if (record_report) begin
        agg_tba_event.txq <= ppdu_txq_q;
        agg_tba_event.gen <= ppdu_gen_q;
        agg_tba_event.ssn <= pln_frm_mpdu.sn;
        agg_tba_event.bitmap <= '0;
        agg_tba_event.size.mpdu_len <= pln_frm_mpdu.mpdu_len;
        agg_tba_event.size.sec_words <= pln_frm_mpdu.sec_words;
        unique case (pln_frm_mpdu.state)
          MPDU_STAGED: begin
            agg_tba_event.kind   <= TBA_EV_SENT;
            agg_tba_event.status <= TXS_OK;
          end
          MPDU_LATE: begin
            agg_tba_event.kind   <= TBA_EV_LATE;
            agg_tba_event.status <= TXS_OK;
          end
          default: begin
            // A failed buffer read is retried like a late MPDU, so only a key loss completes
            agg_tba_event.kind   <= (pln_frm_mpdu.status == TXS_FETCH_ERROR) ? TBA_EV_LATE :
                                                                             TBA_EV_ERROR;
            agg_tba_event.status <= pln_frm_mpdu.status;
          end
        endcase
      end
      agg_ca_txend_valid <= ((state_q == SEQ_END) && txend_seen_q) || withdraw || record_void ||
                            record_requeue || start_held;
      frm_pln_done_valid <= ((state_q == SEQ_END) && txend_seen_q && !ppdu_ctrl_q) || record_void;
      frm_pln_requeue_valid <= record_requeue || (start_held && !ppdu_ctrl_q);
      frm_pln_requeue_stale <= (record_requeue && plan_held) || (start_held && !ppdu_ctrl_q);
      if (((state_q == SEQ_END) && txend_seen_q) || withdraw || record_void || record_requeue ||
          start_held) begin
        agg_ca_txend.ac <= ppdu_ac_q;
        agg_ca_txend.ctrl <= ppdu_ctrl_q;
        agg_ca_txend.ctrl_kind <= ppdu_ctrl_kind_q;
        agg_ca_txend.aborted <= 1'b0;
        agg_ca_txend.withdrawn <= withdraw || record_void || record_requeue || start_held;
      end
    end
  end

endmodule
