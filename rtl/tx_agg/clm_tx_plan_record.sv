// Planner records toward the scoreboard

module clm_tx_plan_record
  import clm_pkg::*;
  import clm_tx_agg_pkg::*;
#(
    parameter bit SMALL_BUILD = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Station table writes
    input logic                   pln_rec_station_wr_valid,
    input logic [TBL_INDEX_W-1:0] pln_rec_station_wr_index,
    input logic                   pln_rec_station_wr_enable,

    // Queue of the plan and the first descriptor of a ring MSDU
    input  queue_t                    pln_rec_txq,
    input  logic     [SESS_GEN_W-1:0] pln_rec_gen,
    input  logic                      pln_rec_lookup_valid,
    input  tx_desc_t                  pln_rec_lookup_desc,
    input  logic     [      SN_W-1:0] pln_rec_session_sn,
    input  logic     [          15:0] pln_rec_lifetime_us,
    input  logic     [          15:0] pln_rec_expiry_us,
    output logic     [      SN_W-1:0] rec_pln_sn,
    output logic     [      SN_W-1:0] rec_pln_air_sn,

    // New MPDUs and MSDUs dropped as too long
    input  logic                      pln_rec_commit_valid,
    input  pln_rec_t                  pln_rec_commit,
    input  logic     [          31:0] pln_rec_commit_cookie,
    input  logic                      pln_rec_station_known,
    input  logic     [     STA_W-1:0] pln_rec_station,
    input  logic                      pln_rec_drop_valid,
    input  logic     [          15:0] pln_rec_drop_index,
    input  logic     [          31:0] pln_rec_drop_cookie,
    input  logic     [           3:0] pln_rec_drop_descs,
    input  logic     [MPDU_LEN_W-1:0] pln_rec_drop_len,
    input  logic                      pln_rec_drop_fault,
    input  logic                      pln_rec_drop_first_seen,
    output logic                      rec_pln_drop_pending,

    // Ring retries whose refetch failed, and session retries sent under a replaced key
    input logic                  pln_rec_lost_valid,
    input logic [      SN_W-1:0] pln_rec_lost_sn,
    input logic                  pln_rec_key_drop_valid,
    input logic [      SN_W-1:0] pln_rec_key_drop_sn,
    input logic [SESS_GEN_W-1:0] pln_rec_key_drop_gen,

    // Scoreboard
    output logic       agg_tba_new_valid,
    output tba_new_t   agg_tba_new,
    output logic       pln_tba_event_valid,
    input  logic       tba_pln_event_ready,
    output tba_event_t pln_tba_event
);

  logic                        sn_spend;
  logic       [      SN_W-1:0] ring_sn;
  logic       [      SN_W-1:0] ring_sn_spent;
  logic                        new_valid_q;
  logic                        new_from_ring_q;
  tba_new_t                    new_q;
  logic                        drop_pending_q;
  logic                        drop_aged_q;
  logic                        drop_ripe_q;
  logic       [      SN_W-1:0] drop_sn_q;
  queue_t                      drop_txq_q;
  logic       [SESS_GEN_W-1:0] drop_gen_q;
  tx_status_e                  drop_status_q;
  tba_event_e                  drop_kind_q;
  logic                        drop_load;
  logic       [      SN_W-1:0] drop_sn;
  logic       [SESS_GEN_W-1:0] drop_gen;
  tx_status_e                  drop_status;
  tba_event_e                  drop_kind;
  logic                        ring_fault;

  // Number every MPDU in its queue's window. A category ring frame is sent with an SN of its
  // flow, per station and TID for QoS data, else from one shared counter. A failed ring
  // descriptor names no flow, so it spends no flow SN and is recorded with flow SN 0.
  assign ring_fault = !pln_rec_txq.is_session && pln_rec_drop_valid && pln_rec_drop_fault;
  assign rec_pln_sn = pln_rec_session_sn;
  assign rec_pln_air_sn = pln_rec_txq.is_session ? pln_rec_session_sn : (ring_fault ? '0 : ring_sn);
  assign sn_spend = !pln_rec_txq.is_session &&
                    ((pln_rec_commit_valid && !pln_rec_commit.retry) ||
                     (pln_rec_drop_valid && !pln_rec_drop_fault));

  clm_tx_plan_sn #(
      .SMALL_BUILD(SMALL_BUILD)
  ) u_sn (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .pln_sn_station_wr_valid (pln_rec_station_wr_valid),
      .pln_sn_station_wr_index (pln_rec_station_wr_index),
      .pln_sn_station_wr_enable(pln_rec_station_wr_enable),
      .pln_sn_lookup_valid     (pln_rec_lookup_valid),
      .pln_sn_lookup_station   (pln_rec_lookup_desc.station),
      .pln_sn_lookup_tid       (pln_rec_lookup_desc.tid),
      .pln_sn_lookup_qos       (pln_rec_lookup_desc.kind == KIND_QOS_DATA),
      .sn_pln_current          (ring_sn),
      .pln_sn_spend_valid      (sn_spend),
      .sn_pln_spent            (ring_sn_spent)
  );

  // Record every new MPDU with the scoreboard
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_valid_q <= 1'b0;
      new_q <= '0;
      new_from_ring_q <= 1'b0;
    end else begin
      new_valid_q <= (pln_rec_commit_valid && !pln_rec_commit.retry) || pln_rec_drop_valid;
      new_from_ring_q <= sn_spend;
      if (pln_rec_drop_valid) begin
        new_q.txq <= pln_rec_txq;
        new_q.sn <= rec_pln_sn;
        new_q.air_sn <= rec_pln_air_sn;
        new_q.rec <= '0;
        new_q.rec.desc_index <= pln_rec_drop_index;
        new_q.rec.cookie <= pln_rec_drop_cookie;
        new_q.rec.msdus <= 6'(pln_rec_drop_descs);
        new_q.rec.mpdu_len <= pln_rec_drop_len;
        new_q.rec.expiry_us <= pln_rec_expiry_us;
        new_q.rec.no_expiry <= (pln_rec_lifetime_us == '0);
        new_q.station_known <= pln_rec_station_known && pln_rec_drop_first_seen;
        new_q.station <= pln_rec_station;
        new_q.gen <= pln_rec_gen;
      end else if (pln_rec_commit_valid && !pln_rec_commit.retry) begin
        new_q.txq <= pln_rec_txq;
        new_q.sn <= pln_rec_commit.sn;
        new_q.air_sn <= pln_rec_commit.air_sn;
        new_q.rec <= '0;
        new_q.rec.desc_index <= pln_rec_commit.desc_index;
        new_q.rec.cookie <= pln_rec_commit_cookie;
        new_q.rec.msdus <= 6'(pln_rec_commit.descs);
        new_q.rec.mpdu_len <= pln_rec_commit.mpdu_len;
        new_q.rec.sec_words <= pln_rec_commit.sec_words;
        new_q.rec.expiry_us <= pln_rec_expiry_us;
        new_q.rec.no_expiry <= (pln_rec_lifetime_us == '0);
        new_q.station_known <= pln_rec_station_known;
        new_q.station <= pln_rec_station;
        new_q.gen <= pln_rec_gen;
      end
    end
  end

  // Register the record again, so the SN counter RAM does not reach the scoreboard's queue.
  // A ring MPDU dropped as it is looked up learns its flow SN one cycle later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agg_tba_new_valid <= 1'b0;
      agg_tba_new <= '0;
    end else begin
      agg_tba_new_valid <= new_valid_q;
      if (new_valid_q) begin
        agg_tba_new <= new_q;
        if (new_from_ring_q) begin
          agg_tba_new.air_sn <= ring_sn_spent;
        end
      end
    end
  end

  // Pick the drop to report, in the order drop, lost ring retry, key drop
  assign drop_load = pln_rec_drop_valid || pln_rec_lost_valid || pln_rec_key_drop_valid;

  always_comb begin
    if (pln_rec_drop_valid) begin
      drop_sn = rec_pln_sn;
      drop_gen = pln_rec_gen;
      drop_status = pln_rec_drop_fault ? TXS_FETCH_ERROR : TXS_TOO_LONG;
      drop_kind = TBA_EV_ERROR;
    end else if (pln_rec_lost_valid) begin
      // Charge a lost ring retry like a late MPDU, so it is dropped only at its retry limit
      drop_sn = pln_rec_lost_sn;
      drop_gen = pln_rec_gen;
      drop_status = TXS_FETCH_ERROR;
      drop_kind = TBA_EV_LATE;
    end else begin
      // Take the count with the retry beat, which leads the plan's stored count by a cycle
      drop_sn = pln_rec_key_drop_sn;
      drop_gen = pln_rec_key_drop_gen;
      drop_status = TXS_KEY_REPLACED;
      drop_kind = TBA_EV_ERROR;
    end
  end

  // Report the drop one cycle after its record, when the framer is not reporting. A lost ring
  // retry has its record already and takes the same path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_pending_q <= 1'b0;
      drop_aged_q <= 1'b0;
      drop_ripe_q <= 1'b0;
      drop_sn_q <= '0;
      drop_txq_q <= '0;
      drop_gen_q <= '0;
      drop_status_q <= TXS_TOO_LONG;
      drop_kind_q <= TBA_EV_ERROR;
    end else if (drop_load) begin
      drop_pending_q <= 1'b1;
      drop_aged_q <= 1'b0;
      drop_ripe_q <= 1'b0;
      drop_sn_q <= drop_sn;
      drop_txq_q <= pln_rec_txq;
      drop_gen_q <= drop_gen;
      drop_status_q <= drop_status;
      drop_kind_q <= drop_kind;
    end else if (pln_tba_event_valid && tba_pln_event_ready) begin
      drop_pending_q <= 1'b0;
    end else begin
      drop_aged_q <= drop_pending_q;
      drop_ripe_q <= drop_aged_q;
    end
  end

  assign rec_pln_drop_pending = drop_pending_q;
  assign pln_tba_event_valid  = drop_pending_q && drop_ripe_q;

  always_comb begin
    pln_tba_event = '0;
    pln_tba_event.kind = drop_kind_q;
    pln_tba_event.txq = drop_txq_q;
    pln_tba_event.ssn = drop_sn_q;
    pln_tba_event.status = drop_status_q;
    pln_tba_event.gen = drop_gen_q;
  end

endmodule
