// Planner station settings and key slot

module clm_tx_plan_station
  import clm_pkg::*;
  import clm_tx_agg_pkg::*;
#(
    parameter bit SMALL_BUILD = 1'b0
) (
    input logic       clk,
    input logic       rst_n,
    input logic [6:0] reg_all_max_mpdus,

    // Planner phase and the entries it read
    input logic                   pln_sta_start,
    input logic                   pln_sta_tables,
    input logic                   pln_sta_read,
    input logic                   pln_sta_session,
    input sta_entry_t             pln_sta_entry,
    input logic       [STA_W-1:0] pln_sta_station,
    input logic                   pln_sta_first_valid,
    input tx_desc_t               pln_sta_first_desc,

    // Key slot state
    output logic       [KEY_SLOT_W-1:0] agg_cry_key_slot,
    input  key_state_t                  cry_agg_key_state,

    // Settings of the plan
    output sta_entry_t                  sta_pln_entry,
    output logic                        sta_pln_vht,
    output logic                        sta_pln_amsdu,
    output logic       [PSDU_LEN_W-1:0] sta_pln_ampdu_limit,
    output logic       [MPDU_LEN_W-1:0] sta_pln_mpdu_limit,
    output logic       [           6:0] sta_pln_count_limit,
    output logic                        sta_pln_key_protect,
    output logic                        sta_pln_key_gcmp,
    output logic       [ KEY_GEN_W-1:0] sta_pln_key_gen,
    output logic                        sta_pln_key_data,
    output logic       [KEY_SLOT_W-1:0] sta_pln_key_slot,
    output logic       [           1:0] sta_pln_key_id,
    output logic                        sta_pln_key_seen,
    output logic       [           5:0] sta_pln_sec_len,
    output logic       [           5:0] sta_pln_sec_len_new
);

  localparam int unsigned LEN_W = PSDU_LEN_W;

  // Limits from the station entry
  sta_entry_t                  sta_q;
  logic                        vht_q;
  logic                        amsdu_mode_q;
  logic       [     LEN_W-1:0] ampdu_limit_q;
  logic       [MPDU_LEN_W-1:0] mpdu_limit_q;
  logic       [           6:0] count_limit_q;

  // Key slot and protection
  logic                        group_q;
  logic                        mgmt_q;
  logic       [           1:0] group_key_id_q;
  logic       [KEY_SLOT_W-1:0] key_slot_q;
  logic       [           1:0] key_id_q;
  logic                        key_ask_q;
  logic                        key_seen_q;
  logic                        key_protect_q;
  logic                        key_gcmp_q;
  logic       [ KEY_GEN_W-1:0] key_gen_q;
  logic       [           5:0] sec_len_q;
  logic       [           5:0] sec_len_new;

  // Latch the station entry and its limits. A category ring keeps the ring limits.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sta_q <= '0;
      ampdu_limit_q <= '0;
      mpdu_limit_q <= '0;
      count_limit_q <= '0;
      vht_q <= 1'b0;
      amsdu_mode_q <= 1'b0;
    end else begin
      if (pln_sta_read) begin
        sta_q <= pln_sta_entry;
        vht_q <= (pln_sta_entry.rate.format == FMT_VHT);
        amsdu_mode_q <= pln_sta_session && pln_sta_entry.amsdu_ok;
        unique case (pln_sta_entry.max_mpdu)
          MAX_MPDU_7991: mpdu_limit_q <= MPDU_LEN_W'(MPDU_MAX_7991);
          MAX_MPDU_11454: mpdu_limit_q <= MPDU_LEN_W'(MPDU_MAX_11454);
          default: mpdu_limit_q <= MPDU_LEN_W'(MPDU_MAX_3895);
        endcase
        ampdu_limit_q <= LEN_W'((24'd1 << (5'd13 + 5'(pln_sta_entry.max_ampdu_exp))) - 24'd1);
        count_limit_q <= (pln_sta_entry.rate.format == FMT_VHT) ? reg_all_max_mpdus : 7'd1;
      end
      if (!pln_sta_session && pln_sta_tables) begin
        mpdu_limit_q  <= MPDU_LEN_W'(MPDU_MAX_11454);
        count_limit_q <= 7'd1;
        amsdu_mode_q  <= 1'b0;
        ampdu_limit_q <= LEN_W'(AMPDU_MAX);
      end
    end
  end

  // Pick the key slot once the station entry is read: a group slot named by the first
  // descriptor, else the station's pairwise slot
  assign agg_cry_key_slot = key_slot_q;
  assign sec_len_new = !key_protect_q ? 6'd0 :
                       key_gcmp_q ? 6'(SEC_HDR_LEN + MIC_LEN_GCMP) : 6'(SEC_HDR_LEN + MIC_LEN_CCMP);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_q <= 1'b0;
      mgmt_q <= 1'b0;
      group_key_id_q <= '0;
      key_slot_q <= '0;
      key_id_q <= '0;
      key_ask_q <= 1'b0;
      key_seen_q <= 1'b0;
      key_protect_q <= 1'b0;
      key_gcmp_q <= 1'b0;
      key_gen_q <= '0;
      sec_len_q <= '0;
    end else begin
      key_ask_q  <= pln_sta_read;
      key_seen_q <= key_ask_q;
      if (pln_sta_start) begin
        group_q <= 1'b0;
        mgmt_q <= 1'b0;
        key_protect_q <= 1'b0;
        key_gcmp_q <= 1'b0;
        sec_len_q <= '0;
      end
      if (pln_sta_first_valid) begin
        group_q <= pln_sta_first_desc.group;
        mgmt_q <= (pln_sta_first_desc.kind == KIND_MGMT);
        group_key_id_q <= pln_sta_first_desc.key_id;
      end
      if (pln_sta_read) begin
        key_slot_q <= group_q ? KEY_SLOT_W'(2 * build_stations(
            SMALL_BUILD
        )) + KEY_SLOT_W'(group_key_id_q) : {1'b0, pln_sta_station, pln_sta_entry.tx_key_id};
        key_id_q <= group_q ? group_key_id_q : {1'b0, pln_sta_entry.tx_key_id};
      end
      // Management frames are never protected
      if (key_ask_q) begin
        key_protect_q <= cry_agg_key_state.valid && !mgmt_q;
        key_gcmp_q <= cry_agg_key_state.gcmp;
        key_gen_q <= cry_agg_key_state.key_gen;
      end
      if (key_seen_q) begin
        sec_len_q <= sec_len_new;
      end
    end
  end

  assign sta_pln_entry = sta_q;
  assign sta_pln_vht = vht_q;
  assign sta_pln_amsdu = amsdu_mode_q;
  assign sta_pln_ampdu_limit = ampdu_limit_q;
  assign sta_pln_mpdu_limit = mpdu_limit_q;
  assign sta_pln_count_limit = count_limit_q;
  assign sta_pln_key_protect = key_protect_q;
  assign sta_pln_key_gcmp = key_gcmp_q;
  assign sta_pln_key_gen = key_gen_q;
  assign sta_pln_key_data = !mgmt_q;
  assign sta_pln_key_slot = key_slot_q;
  assign sta_pln_key_id = key_id_q;
  assign sta_pln_key_seen = key_seen_q;
  assign sta_pln_sec_len = sec_len_q;
  assign sta_pln_sec_len_new = sec_len_new;

endmodule
