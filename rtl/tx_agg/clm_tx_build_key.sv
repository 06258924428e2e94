// MPDU builder key check and PN take

module clm_tx_build_key
  import clm_pkg::*;
  import clm_tx_agg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // MPDU at hand and the builder's steps
    input  logic                      bld_key_clear,
    input  logic                      bld_key_protect,
    input  logic                      bld_key_skip,
    input  pln_rec_t                  bld_key_rec,
    input  pln_hdr_t                  bld_key_hdr,
    input  logic     [MPDU_LEN_W-1:0] bld_key_body,
    input  logic     [           5:0] bld_key_header_len,
    input  logic                      bld_key_read,
    input  logic                      bld_key_pick,
    input  logic                      bld_key_pn_req,
    input  logic                      bld_key_pn_wait,
    input  logic                      bld_key_engine_error,
    output logic                      key_bld_fresh,
    output logic                      key_bld_protect,
    output logic                      key_bld_fail,
    output logic                      key_bld_lost,
    output logic                      key_bld_late,
    output logic     [      PN_W-1:0] key_bld_pn,
    output logic     [ KEY_GEN_W-1:0] key_bld_pn_gen,
    output logic     [MPDU_LEN_W-1:0] key_bld_frame_len,

    // Slot state, PN takes and the scoreboard record
    output logic                    [KEY_SLOT_W-1:0] agg_cry_bld_slot,
    input  key_state_t                               cry_agg_bld_state,
    output logic                                     agg_cry_pn_req_valid,
    output logic                    [KEY_SLOT_W-1:0] agg_cry_pn_req_slot,
    input  logic                                     cry_agg_pn_valid,
    input  clm_crypto_pkg::pn_rsp_t                  cry_agg_pn,
    output logic                                     agg_tba_key_valid,
    input  logic                                     tba_agg_key_ready,
    output tba_key_t                                 agg_tba_key
);

  logic                        protect_q;
  logic                        pn_ok_q;
  logic       [      PN_W-1:0] pn_q;
  logic       [ KEY_GEN_W-1:0] pn_gen_q;
  logic       [MPDU_LEN_W-1:0] frame_len_q;
  logic       [MPDU_LEN_W-1:0] planned_sec_q;
  key_state_t                  key_state_q;
  logic                        key_lost_q;
  logic                        key_late_q;
  logic                        key_wr_pending_q;
  tba_key_t                    key_wr_q;

  logic       [MPDU_LEN_W-1:0] current_sec;
  logic                        current_protect;
  logic                        key_reuse;
  logic                        key_moved;
  logic                        key_lost;
  logic                        key_late;
  logic                        pn_current;
  logic                        pn_answer;

  // Check the slot against the plan and the MPDU's recorded PN. A retry reuses its PN while
  // the slot keeps its generation. An MPDU sent under an older key is dropped, because its PN
  // belongs to that key. A slot written since the plan was made leaves every other MPDU of the
  // plan for retry, so that no later SN takes a new PN ahead of it.
  assign agg_cry_bld_slot = bld_key_hdr.key_slot;
  assign current_protect = bld_key_hdr.key_protect && key_state_q.valid;
  assign current_sec = !current_protect ? '0 :
                       key_state_q.gcmp ? MPDU_LEN_W'(SEC_HDR_LEN + MIC_LEN_GCMP) :
                                          MPDU_LEN_W'(SEC_HDR_LEN + MIC_LEN_CCMP);
  assign key_reuse = bld_key_rec.key.pn_valid && (bld_key_rec.key.key_slot == bld_key_hdr.key_slot) &&
                     (bld_key_rec.key.key_gen == key_state_q.key_gen) && key_state_q.valid;
  assign key_moved = bld_key_hdr.key_data && (key_state_q.key_gen != bld_key_hdr.key_gen);
  assign key_lost = bld_key_rec.key.pn_valid && bld_key_rec.on_air && !key_reuse;

  // An MPDU the framer passed before it was built only takes its PN, and has no length to check
  assign key_late = !key_lost && (key_moved || (!bld_key_skip && (planned_sec_q != current_sec)));
  assign key_bld_fresh = current_protect && !key_reuse && !key_lost && !key_late;

  // Keep a PN only when it was taken under the generation the MPDU was checked against
  assign pn_current = cry_agg_pn.valid && (cry_agg_pn.key_gen == key_state_q.key_gen);
  assign pn_answer = bld_key_pn_wait && cry_agg_pn_valid;

  // Take a PN for a protected MPDU, once the last one is in its record
  assign agg_cry_pn_req_valid = bld_key_pn_req && !key_wr_pending_q;
  assign agg_cry_pn_req_slot = bld_key_hdr.key_slot;
  assign agg_tba_key_valid = key_wr_pending_q;
  assign agg_tba_key = key_wr_q;

  // Record a fresh PN with the scoreboard
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_wr_pending_q <= 1'b0;
      key_wr_q <= '0;
    end else begin
      if (agg_tba_key_valid && tba_agg_key_ready) begin
        key_wr_pending_q <= 1'b0;
      end
      if (pn_answer && pn_current) begin
        key_wr_pending_q <= 1'b1;
        key_wr_q.txq <= bld_key_hdr.info.txq;
        key_wr_q.sn <= bld_key_rec.sn;
        key_wr_q.key.pn_valid <= 1'b1;
        key_wr_q.key.key_slot <= bld_key_hdr.key_slot;
        key_wr_q.key.key_gen <= cry_agg_pn.key_gen;
        key_wr_q.key.pn <= cry_agg_pn.pn;
      end
    end
  end

  // Latch the check and the PN of the MPDU
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      protect_q <= 1'b0;
      pn_ok_q <= 1'b0;
      pn_q <= '0;
      pn_gen_q <= '0;
      frame_len_q <= '0;
      key_lost_q <= 1'b0;
      key_late_q <= 1'b0;
      key_state_q <= '0;
      planned_sec_q <= '0;
    end else begin
      if (bld_key_clear) begin
        protect_q <= bld_key_protect;
        pn_ok_q <= 1'b0;
        key_lost_q <= 1'b0;
        key_late_q <= 1'b0;
      end

      // Read the slot and the protection octets the plan allowed for
      if (bld_key_read) begin
        key_state_q <= cry_agg_bld_state;
        planned_sec_q <= bld_key_rec.mpdu_len - MPDU_LEN_W'(bld_key_header_len) -
                         MPDU_LEN_W'(FCS_LEN) - bld_key_body;
      end

      // Pick plain, the recorded PN, a fresh PN, a retry or a drop
      if (bld_key_pick) begin
        frame_len_q <= bld_key_body;
        pn_gen_q <= key_state_q.key_gen;
        if (key_lost) begin
          key_lost_q <= 1'b1;
          protect_q  <= 1'b0;
        end else if (key_late) begin
          key_late_q <= 1'b1;
          protect_q  <= 1'b0;
        end else if (!current_protect) begin
          protect_q <= 1'b0;
        end else if (key_reuse) begin
          pn_ok_q <= 1'b1;
          pn_q <= bld_key_rec.key.pn;
          pn_gen_q <= bld_key_rec.key.key_gen;
        end
      end

      // Take the PN. A slot written or emptied since the check leaves the MPDU for retry.
      if (pn_answer) begin
        pn_ok_q <= pn_current;
        pn_q <= cry_agg_pn.pn;
        pn_gen_q <= cry_agg_pn.key_gen;
        if (!pn_current) begin
          key_late_q <= 1'b1;
          protect_q  <= 1'b0;
        end
      end

      // Drop an MPDU whose key was replaced after the check only if it was on air with its PN
      if (bld_key_engine_error) begin
        if (bld_key_rec.on_air && bld_key_rec.key.pn_valid) begin
          key_lost_q <= 1'b1;
        end else begin
          key_late_q <= 1'b1;
        end
      end
    end
  end

  // Report the protection of the MPDU
  assign key_bld_protect = protect_q && pn_ok_q;
  assign key_bld_fail = (bld_key_pick && (key_lost || key_late)) ||
                        (pn_answer && !pn_current) || bld_key_engine_error;
  assign key_bld_lost = key_lost_q;
  assign key_bld_late = key_late_q;

  assign key_bld_pn = pn_q;
  assign key_bld_pn_gen = pn_gen_q;
  assign key_bld_frame_len = frame_len_q;

endmodule
