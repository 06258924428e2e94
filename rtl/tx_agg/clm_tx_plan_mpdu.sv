// Planner MPDU formation

module clm_tx_plan_mpdu
  import clm_pkg::*;
  import clm_tx_agg_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] reg_all_rts_threshold,

    // Planner phase and the plan so far
    input logic                  pln_mpd_start,
    input logic                  pln_mpd_retry_phase,
    input logic                  pln_mpd_close,
    input logic                  pln_mpd_session,
    input logic                  pln_mpd_amsdu,
    input logic                  pln_mpd_alone,
    input logic                  pln_mpd_stop,
    input logic [           6:0] pln_mpd_count,
    input logic [PSDU_LEN_W-1:0] pln_mpd_ampdu_len,
    input logic [       WIN_W:0] pln_mpd_new_count,
    input logic [       WIN_W:0] pln_mpd_room_count,
    input logic [      SN_W-1:0] pln_mpd_new_sn,
    input logic [      SN_W-1:0] pln_mpd_new_air_sn,
    input logic                  pln_mpd_drop_pending,
    input logic                  pln_mpd_ring_dropped,

    // Limits and time fits
    input logic [PSDU_LEN_W-1:0] pln_mpd_fit_plain,
    input logic [PSDU_LEN_W-1:0] pln_mpd_fit_rts,
    input logic [PSDU_LEN_W-1:0] pln_mpd_fit_max,
    input logic [PSDU_LEN_W-1:0] pln_mpd_ampdu_limit,
    input logic [MPDU_LEN_W-1:0] pln_mpd_mpdu_limit,
    input logic [           6:0] pln_mpd_count_limit,

    // Key slot of the plan, and that of a ring frame learnt after its length
    input logic                  pln_mpd_key_protect,
    input logic [KEY_SLOT_W-1:0] pln_mpd_key_slot,
    input logic [ KEY_GEN_W-1:0] pln_mpd_key_gen,
    input logic                  pln_mpd_key_seen,
    input logic [           5:0] pln_mpd_sec_len_new,

    // Retries from the scoreboard and MSDUs from the descriptors
    input logic       tba_agg_retry_valid,
    input tba_retry_t tba_agg_retry,
    input tba_room_t  tba_agg_room,
    input logic       pln_mpd_msdu_done,
    input logic       pln_mpd_fault,
    input pln_msdu_t  pln_mpd_msdu,

    // Retry beat and the decisions on it
    output logic       mpd_pln_retry_valid,
    output tba_retry_t mpd_pln_retry,
    output tba_room_t  mpd_pln_room,
    output logic       mpd_pln_retry_take,
    output logic       mpd_pln_retry_ok,
    output logic       mpd_pln_retry_lost,

    // MSDU decisions and the committed MPDU
    output logic                      mpd_pln_open_valid,
    output logic     [          31:0] mpd_pln_open_cookie,
    output logic                      mpd_pln_grow,
    output logic                      mpd_pln_start,
    output logic                      mpd_pln_trim,
    output logic                      mpd_pln_too_long,
    output logic                      mpd_pln_fault_drop,
    output logic                      mpd_pln_commit_valid,
    output pln_rec_t                  mpd_pln_commit,
    output logic     [PSDU_LEN_W-1:0] mpd_pln_commit_sub,
    output logic     [PSDU_LEN_W-1:0] mpd_pln_commit_ampdu_len,

    // Ring retry written again with its key's length
    output logic                      mpd_pln_resize_valid,
    output pln_rec_t                  mpd_pln_resize,
    output logic     [PSDU_LEN_W-1:0] mpd_pln_resize_sub
);

  localparam int unsigned LEN_W = PSDU_LEN_W;

  // Retry beat
  logic                        retry_beat_valid_q;
  tba_retry_t                  retry_beat_q;
  tba_room_t                   room_q;
  logic       [     LEN_W-1:0] retry_sub_q;
  logic       [MPDU_LEN_W-1:0] retry_len;
  logic       [MPDU_LEN_W-1:0] retry_len_q;
  logic       [           1:0] sec_words_new;
  logic                        retry_take;
  logic                        retry_fits;
  logic                        retry_ok;
  logic                        retry_key_kept;
  logic                        retry_lost;

  // Open MPDU
  logic                        open_valid_q;
  logic       [MPDU_LEN_W-1:0] open_len_q;
  logic       [     LEN_W-1:0] open_sub_q;
  logic       [          15:0] open_index_q;
  logic       [          31:0] open_cookie_q;
  logic       [           3:0] open_descs_q;
  logic       [           1:0] open_pad_q;
  logic       [MPDU_LEN_W-1:0] open_len_sec;

  // Decisions
  logic       [MPDU_LEN_W-1:0] grown_len;
  logic       [     LEN_W-1:0] grown_sub;
  logic                        grow_ok;
  logic                        single_ok;
  logic                        room_ok;
  logic                        grow_open;
  logic                        start_open;
  logic                        trim_now;
  logic                        too_long;
  logic                        fault_drop;
  logic                        commit_open;
  logic                        commit_valid;
  pln_rec_t                    commit_rec;
  logic       [     LEN_W-1:0] commit_sub;
  logic       [     LEN_W-1:0] ampdu_with_retry;
  logic       [     LEN_W-1:0] ampdu_with_open;

  // Ring retry
  logic                        ring_retry_q;
  pln_rec_t                    ring_rec_q;
  logic       [     LEN_W-1:0] ring_sub_q;
  logic                        ring_resize_q;
  logic       [MPDU_LEN_W-1:0] ring_len;

  // Give a session retry the security octets of the slot as it is now. A slot written since
  // the MPDU was first planned may have changed them, and a build with the old length would
  // fail its key check in every later plan.
  assign sec_words_new = 2'(pln_mpd_sec_len_new >> 3);
  assign retry_len = !pln_mpd_session ? tba_agg_retry.rec.mpdu_len :
                     tba_agg_retry.rec.mpdu_len - MPDU_LEN_W'({tba_agg_retry.rec.sec_words, 3'd0}) +
                     MPDU_LEN_W'(pln_mpd_sec_len_new);

  // Register each retry beat with its subframe length
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_beat_valid_q <= 1'b0;
      retry_beat_q <= '0;
      room_q <= '0;
      retry_len_q <= '0;
      retry_sub_q <= '0;
    end else begin
      retry_beat_valid_q <= pln_mpd_retry_phase && tba_agg_retry_valid;
      if (pln_mpd_retry_phase && tba_agg_retry_valid) begin
        retry_beat_q <= tba_agg_retry;
        room_q <= tba_agg_room;
        retry_len_q <= retry_len;
        retry_sub_q <= subframe_len(retry_len);
      end
    end
  end

  // Drop a session retry that went on air with a PN its slot no longer holds, before it takes
  // any room. A ring retry learns its slot later, so the builder fails it instead.
  assign retry_take = retry_beat_valid_q && !retry_beat_q.last;
  assign retry_key_kept = pln_mpd_key_protect &&
                          (retry_beat_q.rec.key.key_slot == pln_mpd_key_slot) &&
                          (retry_beat_q.rec.key.key_gen == pln_mpd_key_gen);
  assign retry_lost = retry_take && pln_mpd_session && !pln_mpd_stop &&
                      retry_beat_q.rec.on_air && retry_beat_q.rec.key.pn_valid && !retry_key_kept;

  // Take at most one retry on a category ring, which sends one frame per plan
  assign retry_ok = !pln_mpd_stop && !retry_lost &&
                    (pln_mpd_session ? retry_fits : (pln_mpd_count == '0));

  // Decide whether the MSDU joins the open A-MSDU, opens an MPDU, or trims the plan
  clm_tx_plan_fit u_fit (
      .pln_fit_rts_threshold(reg_all_rts_threshold),
      .pln_fit_plain        (pln_mpd_fit_plain),
      .pln_fit_rts          (pln_mpd_fit_rts),
      .pln_fit_max          (pln_mpd_fit_max),
      .pln_fit_ampdu_limit  (pln_mpd_ampdu_limit),
      .pln_fit_mpdu_limit   (pln_mpd_mpdu_limit),
      .pln_fit_count_limit  (pln_mpd_count_limit),
      .pln_fit_session      (pln_mpd_session),
      .pln_fit_amsdu        (pln_mpd_amsdu),
      .pln_fit_alone        (pln_mpd_alone),
      .pln_fit_ampdu_len    (pln_mpd_ampdu_len),
      .pln_fit_count        (pln_mpd_count),
      .pln_fit_new_count    (pln_mpd_new_count),
      .pln_fit_room_count   (pln_mpd_room_count),
      .pln_fit_open_valid   (open_valid_q),
      .pln_fit_open_len     (open_len_q),
      .pln_fit_open_pad     (open_pad_q),
      .pln_fit_open_descs   (open_descs_q),
      .pln_fit_single_len   (pln_mpd_msdu.single_len),
      .pln_fit_single_sub   (pln_mpd_msdu.single_sub),
      .pln_fit_grow_add     (pln_mpd_msdu.grow_add),
      .pln_fit_msdu_huge    (pln_mpd_msdu.oversize || pln_mpd_msdu.cut),
      .pln_fit_msdu_descs   (pln_mpd_msdu.descs),
      .pln_fit_open_sub     (open_sub_q),
      .pln_fit_retry_sub    (retry_sub_q),
      .fit_pln_retry_ok     (retry_fits),
      .fit_pln_grown_len    (grown_len),
      .fit_pln_grown_sub    (grown_sub),
      .fit_pln_grow_ok      (grow_ok),
      .fit_pln_single_ok    (single_ok),
      .fit_pln_room_ok      (room_ok)
  );

  assign grow_open = pln_mpd_msdu_done && grow_ok;
  assign start_open = pln_mpd_msdu_done && !grow_ok && single_ok;
  assign trim_now = pln_mpd_msdu_done && !grow_ok && !single_ok && !too_long;

  // Drop a first MSDU that no PPDU can carry, or the first eight descriptors of a longer chain,
  // so its queue moves on. A ring plan drops at most one MSDU, because the scoreboard ignores a
  // ring record that comes before the ring's last drop has merged.
  assign too_long = pln_mpd_msdu_done && (pln_mpd_count == '0) && !open_valid_q && room_ok &&
                    !single_ok && !pln_mpd_drop_pending &&
                    (pln_mpd_session || !pln_mpd_ring_dropped);
  // Drop a failed descriptor or orphan MSDU once every MPDU before it has its SN, so that SNs
  // stay in ring order. A ring plan drops it only as its first frame.
  assign fault_drop = pln_mpd_fault && !open_valid_q && room_ok && !pln_mpd_drop_pending &&
                      !pln_mpd_stop &&
                      (pln_mpd_session || ((pln_mpd_count == '0) && !pln_mpd_ring_dropped));

  // A ring frame is committed only at the close, once its key and length are known
  assign commit_open = open_valid_q &&
                       (pln_mpd_close || (pln_mpd_session && (start_open || trim_now)));

  // Form the committed record
  always_comb begin
    commit_valid = 1'b0;
    commit_rec   = '0;
    commit_sub   = '0;
    if (retry_take && retry_ok) begin
      commit_valid = 1'b1;
      commit_rec.sn = retry_beat_q.sn;
      commit_rec.air_sn = retry_beat_q.air_sn;
      commit_rec.mpdu_len = retry_len_q;
      commit_rec.sec_words = pln_mpd_session ? sec_words_new : retry_beat_q.rec.sec_words;
      commit_rec.desc_index = retry_beat_q.rec.desc_index;
      commit_rec.descs = 4'(retry_beat_q.rec.msdus);
      commit_rec.retry = 1'b1;
      commit_rec.on_air = retry_beat_q.rec.on_air;
      commit_rec.key = retry_beat_q.rec.key;
      commit_rec.amsdu = pln_mpd_amsdu;
      commit_sub = retry_sub_q;
    end else if (commit_open) begin
      commit_valid = 1'b1;
      commit_rec.sn = pln_mpd_new_sn;
      commit_rec.air_sn = pln_mpd_new_air_sn;
      commit_rec.mpdu_len = open_len_q;
      commit_rec.sec_words = sec_words_new;
      commit_rec.desc_index = open_index_q;
      commit_rec.descs = open_descs_q;
      commit_rec.retry = 1'b0;
      commit_rec.amsdu = pln_mpd_amsdu;
      commit_sub = open_sub_q;
    end
  end

  // Add both candidates to the A-MPDU length ahead of the decision
  assign ampdu_with_retry = pln_mpd_ampdu_len + retry_sub_q;
  assign ampdu_with_open = pln_mpd_ampdu_len + open_sub_q;
  assign mpd_pln_commit_ampdu_len = (retry_take && retry_ok) ? ampdu_with_retry : ampdu_with_open;

  // Grow, open or close the open MPDU
  assign open_len_sec = open_len_q + MPDU_LEN_W'(pln_mpd_sec_len_new);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_valid_q <= 1'b0;
      open_len_q <= '0;
      open_sub_q <= '0;
      open_index_q <= '0;
      open_cookie_q <= '0;
      open_descs_q <= '0;
      open_pad_q <= '0;
    end else begin
      if (pln_mpd_start) begin
        open_valid_q <= 1'b0;
      end
      if (grow_open) begin
        open_len_q   <= grown_len;
        open_sub_q   <= grown_sub;
        open_descs_q <= open_descs_q + pln_mpd_msdu.descs;
        open_pad_q   <= 2'd0 - (pln_mpd_msdu.len[1:0] + 2'd2);
      end
      if (start_open) begin
        open_valid_q <= 1'b1;
        open_len_q <= pln_mpd_msdu.single_len;
        open_sub_q <= pln_mpd_msdu.single_sub;
        open_index_q <= pln_mpd_msdu.index;
        open_cookie_q <= pln_mpd_msdu.cookie;
        open_descs_q <= pln_mpd_msdu.descs;
        open_pad_q <= 2'd0 - (pln_mpd_msdu.len[1:0] + 2'd2);
      end else if (commit_open) begin
        open_valid_q <= 1'b0;
      end

      // A ring frame learns its key after its length, during the air-time queries
      if (pln_mpd_key_seen && !pln_mpd_session && open_valid_q) begin
        open_len_q <= open_len_sec;
        open_sub_q <= subframe_len(open_len_sec);
      end
    end
  end

  // Resize a ring retry once its key is seen. The retry is committed before its first
  // descriptor names the slot, so its record is written again the cycle after the air-time
  // queries read the slot, with the security octets of the slot as it is now.
  assign ring_len = ring_rec_q.mpdu_len - MPDU_LEN_W'({ring_rec_q.sec_words, 3'd0}) +
                    MPDU_LEN_W'(pln_mpd_sec_len_new);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_retry_q <= 1'b0;
      ring_rec_q <= '0;
      ring_sub_q <= '0;
      ring_resize_q <= 1'b0;
    end else begin
      ring_resize_q <= 1'b0;
      if (pln_mpd_start) begin
        ring_retry_q <= 1'b0;
      end
      if (retry_take && retry_ok && !pln_mpd_session) begin
        ring_retry_q <= 1'b1;
        ring_rec_q   <= commit_rec;
      end
      if (pln_mpd_key_seen && !pln_mpd_session && ring_retry_q) begin
        ring_rec_q.mpdu_len <= ring_len;
        ring_rec_q.sec_words <= sec_words_new;
        ring_sub_q <= subframe_len(ring_len);
        ring_resize_q <= 1'b1;
      end
    end
  end

  assign mpd_pln_retry_valid = retry_beat_valid_q;
  assign mpd_pln_retry = retry_beat_q;
  assign mpd_pln_room = room_q;
  assign mpd_pln_retry_take = retry_take;
  assign mpd_pln_retry_ok = retry_ok;
  assign mpd_pln_retry_lost = retry_lost;
  assign mpd_pln_open_valid = open_valid_q;
  assign mpd_pln_open_cookie = open_cookie_q;
  assign mpd_pln_grow = grow_open;
  assign mpd_pln_start = start_open;
  assign mpd_pln_trim = trim_now;
  assign mpd_pln_too_long = too_long;
  assign mpd_pln_fault_drop = fault_drop;
  assign mpd_pln_commit_valid = commit_valid;
  assign mpd_pln_commit = commit_rec;
  assign mpd_pln_commit_sub = commit_sub;
  assign mpd_pln_resize_valid = ring_resize_q;
  assign mpd_pln_resize = ring_rec_q;
  assign mpd_pln_resize_sub = ring_sub_q;

endmodule
