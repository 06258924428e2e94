// Aggregate planner

module clm_tx_plan
  import clm_pkg::*;
  import clm_tx_agg_pkg::*;
#(
    parameter bit SMALL_BUILD = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input cfg_t reg_all_cfg,
    input logic [15:0] ca_pln_tsf_us,

    // Tables
    input  logic                      reg_agg_tbl_wr_valid,
    output logic                      agg_reg_tbl_wr_ready,
    input  tbl_wr_t                   reg_agg_tbl_wr,
    input  logic                      reg_agg_tbl_rd_valid,
    input  logic    [TBL_INDEX_W-1:0] reg_agg_tbl_rd_index,
    output logic                      agg_reg_tbl_rd_ready,
    output logic                      agg_reg_tbl_rd_valid,
    output logic    [ TBL_DATA_W-1:0] agg_reg_tbl_rd_data,
    input  logic                      agg_pln_lookup_valid,
    input  logic    [      STA_W-1:0] agg_pln_lookup_station,
    output logic                      pln_agg_lookup_ready,

    // Key slot of the plan
    output logic       [KEY_SLOT_W-1:0] agg_cry_key_slot,
    input  key_state_t                  cry_agg_key_state,

    // Category ring restarts
    input logic       dma_agg_ring_restart_valid,
    input logic [1:0] dma_agg_ring_restart_ring,

    // Plan requests
    input  logic                   ca_agg_plan_req_valid,
    output logic                   agg_ca_plan_req_ready,
    input  plan_req_t              ca_agg_plan_req,
    output logic                   pln_str_empty_valid,
    output ac_e                    pln_str_empty_ac,
    input  logic      [AC_NUM-1:0] str_pln_free,
    input  logic      [AC_NUM-1:0] str_pln_vacant,

    // Transmit scoreboard
    output logic       agg_tba_plan_req_valid,
    input  logic       tba_agg_plan_req_ready,
    output queue_t     agg_tba_plan_req,
    input  logic       tba_agg_retry_valid,
    output logic       agg_tba_retry_ready,
    input  tba_retry_t tba_agg_retry,
    input  tba_room_t  tba_agg_room,
    output logic       agg_tba_new_valid,
    output tba_new_t   agg_tba_new,
    output logic       pln_tba_event_valid,
    input  logic       tba_pln_event_ready,
    input  logic       tba_pln_event_idle,
    output tba_event_t pln_tba_event,

    // Descriptors
    output logic      pln_dma_desc_req_valid,
    input  logic      dma_pln_desc_req_ready,
    output desc_req_t pln_dma_desc_req,
    input  logic      dma_pln_desc_valid,
    input  desc_rsp_t dma_pln_desc,

    // Air time
    output logic    agg_at_req_valid,
    input  logic    at_agg_req_ready,
    output at_req_t agg_at_req,
    input  logic    at_agg_rsp_valid,
    input  at_rsp_t at_agg_rsp,

    // Plan buffers
    output logic                        pln_str_rec_wr_valid,
    output ac_e                         pln_str_rec_wr_ac,
    output logic     [PLAN_INDEX_W-1:0] pln_str_rec_wr_index,
    output pln_rec_t                    pln_str_rec_wr,
    output logic                        pln_str_hdr_valid,
    output ac_e                         pln_str_hdr_ac,
    output pln_hdr_t                    pln_str_hdr,
    output logic                        pln_str_active,
    output logic                        pln_str_busy,
    output ac_e                         pln_str_busy_ac,
    output queue_t                      pln_str_busy_txq,
    output logic                        pln_str_setup_stale
);

  localparam int unsigned LEN_W = PSDU_LEN_W;

  pl_state_e                           state_q;

  // Tables
  logic                                sess_rd_en;
  logic           [        SESS_W-1:0] sess_rd_addr;
  tx_sess_entry_t                      sess_rd_entry;
  logic                                sess_known;
  logic                                sta_rd_en;
  logic           [         STA_W-1:0] sta_rd_addr;
  sta_entry_t                          sta_rd_entry;
  logic                                sta_known;
  logic                                queue_rd_en;
  logic           [$clog2(QUEUES)-1:0] queue_rd_addr;
  pln_carry_t                          queue_rd_entry;
  pln_carry_t                          carry_entry;
  logic           [            AC_NUM-1:0] carry_lost_q;
  logic                                restart_hit_q;
  logic                                restart_now;
  logic                                fresh_burst_q;
  pln_carry_t                          fresh_carry_q;
  logic                                queue_wr_en;
  pln_carry_t                          queue_wr_data;

  // Request and its tables
  plan_req_t                           req_q;
  plan_req_t                           plan_in;
  logic                                again_q;
  logic                                again_set;
  logic                                drop_wait_q;
  logic                                ring_dropped_q;
  logic                                ring_drop_wait;
  logic                                ring_first_now;
  logic                                rec_station_known;
  logic           [         STA_W-1:0] rec_station;
  logic           [$clog2(QUEUES)-1:0] queue_index_q;
  tx_sess_entry_t                      sess_q;
  sta_entry_t                          sta_q;
  logic                                station_known_q;
  logic           [         STA_W-1:0] station_q;
  logic                                lookup_take;
  logic                                reg_rd_take;
  logic           [              15:0] ring_lifetime_us;

  // Air-time results
  time_phase_e                         time_phase;
  logic                                time_done;
  logic           [              15:0] resp_dur;
  logic           [         LEN_W-1:0] fit_plain;
  logic           [         LEN_W-1:0] fit_rts;
  logic           [         LEN_W-1:0] fit_max;
  logic           [         CYC_W-1:0] ppdu_cyc;
  logic           [         LEN_W-1:0] psdu_padded;

  // Limits
  logic           [         LEN_W-1:0] ampdu_limit_q;
  logic           [    MPDU_LEN_W-1:0] mpdu_limit_q;
  logic           [               6:0] count_limit_q;
  logic                                vht_q;
  logic                                amsdu_mode_q;

  // Plan being built
  logic           [               6:0] count_q;
  logic           [         LEN_W-1:0] ampdu_len_q;
  logic           [    MPDU_LEN_W-1:0] first_len_q;
  logic           [           WIN_W:0] new_count_q;
  logic           [          SN_W-1:0] next_sn_q;
  logic           [           WIN_W:0] room_count_q;
  logic                                sn_lookup;
  logic                                sta_wr_taken;
  sta_entry_t                          station_wr_entry;
  logic           [          SN_W-1:0] new_sn;
  logic           [          SN_W-1:0] new_air_sn;
  logic                                stop_q;
  logic                                alone_q;
  logic                                ring_retry_q;
  logic           [              15:0] ring_retry_index_q;
  logic           [          SN_W-1:0] ring_retry_sn_q;
  logic           [          SN_W-1:0] first_sn_q;
  logic                                ring_lost;
  logic                                ring_lost_q;

  // Key slot and protection of the plan
  logic           [    KEY_SLOT_W-1:0] key_slot_q;
  logic           [               1:0] key_id_q;
  logic                                key_seen_q;
  logic                                key_protect_q;
  logic                                key_gcmp_q;
  logic           [     KEY_GEN_W-1:0] key_gen_q;
  logic                                key_data_q;
  logic           [               5:0] sec_len_q;
  logic           [               5:0] sec_len_new;

  // Open MPDU and burst
  logic                                open_valid_q;
  logic           [              31:0] open_cookie_q;
  logic                                burst_short_q;
  logic                                burst_more;

  // Descriptor beat decode
  tx_desc_t                            desc;
  logic                                desc_take;
  logic                                desc_done_msdu;
  logic                                desc_fault;
  logic                                fault_drop;

  // Registered beat and its MSDU totals
  logic                                beat_valid_q;
  desc_rsp_t                           beat_q;
  logic           [              15:0] beat_us_q;
  pln_msdu_t                           msdu_q;
  logic                                start_open;
  logic                                grow_open;
  logic                                trim_now;
  logic                                too_long;
  logic                                unanswered_q;
  logic                                drop_pending;

  // Retry beat decode
  logic                                retry_take;
  logic                                retry_ok;
  logic                                retry_lost;
  logic                                key_drop;
  logic                                retry_beat_valid_q;
  tba_retry_t                          retry_beat_q;
  tba_room_t                           room_q;
  logic           [    SESS_GEN_W-1:0] setup_gen_q;
  logic                                entry_write;
  logic                                setup_stale_q;

  // Commit of one MPDU
  logic                                commit_valid;
  pln_rec_t                            commit_rec;
  logic           [         LEN_W-1:0] commit_sub;
  logic           [         LEN_W-1:0] commit_ampdu_len;
  logic                                resize_valid;
  pln_rec_t                            resize_rec;
  logic           [         LEN_W-1:0] resize_sub;

  // Lifetime of the queue and the earliest expiry of the plan
  logic           [              15:0] tsf_us_q;
  logic           [              15:0] lifetime_us;
  logic           [              15:0] new_expiry_us;
  logic           [              15:0] drop_expiry_us;
  logic           [              15:0] open_age_us;
  logic                                open_expired;
  logic           [              15:0] open_expiry_us_q;
  logic           [              15:0] expiry_in_us;
  logic                                expiry_take;
  logic                                expiry_valid_q;
  logic           [              15:0] expiry_us_q;

  // Keep the station, session and queue tables. A write goes ahead of the next plan, because a
  // plan that reads an entry the scoreboard has already replaced is discarded and made again.
  assign agg_reg_tbl_wr_ready = (state_q == PL_IDLE);

  // Answer register reads while idle, and control-frame lookups in any cycle the planner leaves
  // the station port free. Both are answered one cycle later on the register read answer.
  assign agg_reg_tbl_rd_ready = (state_q == PL_IDLE) && !agg_pln_lookup_valid;
  assign pln_agg_lookup_ready = !sta_rd_en;
  assign lookup_take = agg_pln_lookup_valid && pln_agg_lookup_ready;
  assign reg_rd_take = reg_agg_tbl_rd_valid && agg_reg_tbl_rd_ready;

  clm_tx_plan_tables #(
      .SMALL_BUILD(SMALL_BUILD)
  ) u_tables (
      .clk(clk),
      .rst_n(rst_n),
      .pln_tbl_tsf_us(tsf_us_q),
      .pln_tbl_wr_valid(reg_agg_tbl_wr_valid && agg_reg_tbl_wr_ready),
      .reg_agg_tbl_wr(reg_agg_tbl_wr),
      .pln_tbl_sess_rd_valid(sess_rd_en),
      .pln_tbl_sess_rd_index(sess_rd_addr),
      .tbl_pln_sess(sess_rd_entry),
      .tbl_pln_sess_known(sess_known),
      .pln_tbl_sta_rd_valid(sta_rd_en),
      .pln_tbl_sta_rd_index(sta_rd_addr),
      .tbl_pln_sta(sta_rd_entry),
      .tbl_pln_sta_known(sta_known),
      .pln_tbl_reg_rd_valid(lookup_take || reg_rd_take),
      .pln_tbl_reg_rd_index  (lookup_take ? TBL_INDEX_W'(agg_pln_lookup_station) :
                                            reg_agg_tbl_rd_index),
      .tbl_reg_rd_valid(agg_reg_tbl_rd_valid),
      .tbl_reg_rd_data(agg_reg_tbl_rd_data),
      .pln_tbl_queue_rd_valid(queue_rd_en),
      .pln_tbl_queue_rd_index(queue_rd_addr),
      .tbl_pln_queue(queue_rd_entry),
      .pln_tbl_queue_wr_valid(queue_wr_en),
      .pln_tbl_queue_wr_index(queue_index_q),
      .pln_tbl_queue_wr(restart_hit_q ? fresh_carry_q : queue_wr_data)
  );

  // Read the tables at the start. A drop still waiting to be reported holds the next plan, so
  // that the scoreboard sees it before it is asked for retries again. A ring plan whose retry
  // was lost, and an empty plan that stopped at a fault or too-long MSDU because an earlier drop
  // was still waiting, are planned again with their own request. The queue would otherwise
  // leave channel access with descriptors carried and none left to fetch.
  assign plan_in = again_q ? req_q : ca_agg_plan_req;
  assign agg_ca_plan_req_ready = (state_q == PL_IDLE) && !again_q && !reg_agg_tbl_wr_valid &&
                                 str_pln_free[ca_agg_plan_req.ac] && !drop_pending;
  assign sess_rd_en = (state_q == PL_IDLE) && !drop_pending && !reg_agg_tbl_wr_valid &&
                      (again_q ? str_pln_free[req_q.ac] : ca_agg_plan_req_valid &&
                                                          str_pln_free[ca_agg_plan_req.ac]);
  assign sess_rd_addr = plan_in.txq.session;
  assign queue_rd_en = sess_rd_en;
  assign queue_rd_addr = plan_in.txq.is_session ?
      $clog2(QUEUES)'(AC_NUM) + $clog2(QUEUES)'(plan_in.txq.session) :
      $clog2(QUEUES)'(plan_in.txq.session[1:0]);
  // Read a ring's station from its first descriptor, never from the session table
  assign sta_rd_en = ((state_q == PL_TABLES) && req_q.txq.is_session) ||
                     ((state_q == PL_NEW) && desc_take && desc.first && !station_known_q);
  assign sta_rd_addr = (state_q == PL_TABLES) ? sess_rd_entry.station : desc.station;

  // Query the air-time unit in three phases
  always_comb begin
    unique case (state_q)
      PL_AT_TIMES: time_phase = TIME_CONTROL;
      PL_AT_FITS: time_phase = TIME_FIT;
      PL_AT_PSDU: time_phase = TIME_PSDU;
      default: time_phase = TIME_IDLE;
    endcase
  end

  clm_tx_plan_time u_time (
      .clk                 (clk),
      .rst_n               (rst_n),
      .reg_all_cfg         (reg_all_cfg),
      .pln_time_phase      (time_phase),
      .pln_time_rate       (sta_q.rate),
      .pln_time_vht        (vht_q && req_q.txq.is_session),
      .pln_time_budget     (req_q.budget_cycles),
      .pln_time_length     (vht_q ? ampdu_len_q : LEN_W'(first_len_q)),
      .time_pln_done       (time_done),
      .time_pln_duration   (resp_dur),
      .time_pln_fit_plain  (fit_plain),
      .time_pln_fit_rts    (fit_rts),
      .time_pln_fit_max    (fit_max),
      .time_pln_ppdu_cycles(ppdu_cyc),
      .time_pln_psdu_padded(psdu_padded),
      .agg_at_req_valid    (agg_at_req_valid),
      .at_agg_req_ready    (at_agg_req_ready),
      .agg_at_req          (agg_at_req),
      .at_agg_rsp_valid    (at_agg_rsp_valid),
      .at_agg_rsp          (at_agg_rsp)
  );

  // Decode the retry stream
  assign agg_tba_plan_req_valid = (state_q == PL_RETRY_REQ) && str_pln_vacant[req_q.ac];
  assign agg_tba_plan_req = req_q.txq;
  assign agg_tba_retry_ready = (state_q == PL_RETRY);

  // Request descriptors and follow each MSDU through them
  clm_tx_plan_desc u_desc (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pln_desc_tsf_us       (tsf_us_q),
      .pln_desc_start        (sess_rd_en),
      .pln_desc_tables       (state_q == PL_TABLES),
      .pln_desc_request      (state_q == PL_NEW_REQ),
      .pln_desc_taking       (state_q == PL_NEW),
      .pln_desc_txq          (req_q.txq),
      .pln_desc_ring_retry   (ring_retry_q),
      .pln_desc_ring_index   (ring_retry_index_q),
      .pln_desc_carry        (carry_entry),
      .pln_desc_amsdu        (amsdu_mode_q),
      .pln_desc_sec_len      (sec_len_q),
      .pln_desc_msdu_done    (grow_open || start_open || too_long || fault_drop),
      .pln_desc_fault_drop   (fault_drop),
      .pln_desc_frame_open   (!station_known_q),
      .pln_dma_desc_req_valid(pln_dma_desc_req_valid),
      .dma_pln_desc_req_ready(dma_pln_desc_req_ready),
      .pln_dma_desc_req      (pln_dma_desc_req),
      .dma_pln_desc_valid    (dma_pln_desc_valid),
      .dma_pln_desc          (dma_pln_desc),
      .desc_pln_beat_valid   (beat_valid_q),
      .desc_pln_beat         (beat_q),
      .desc_pln_beat_us      (beat_us_q),
      .desc_pln_take         (desc_take),
      .desc_pln_fault        (desc_fault),
      .desc_pln_msdu         (msdu_q),
      .desc_pln_unanswered   (unanswered_q),
      .desc_pln_burst_short  (burst_short_q),
      .desc_pln_burst_more   (burst_more),
      .desc_pln_queue_wr     (queue_wr_data)
  );

  // Decide on the registered beat
  assign desc = beat_q.desc;
  assign desc_done_msdu = desc_take && (desc.last || msdu_q.cut) && !stop_q;

  // Form MPDUs from the retries and MSDUs
  clm_tx_plan_mpdu u_mpdu (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .reg_all_rts_threshold   (reg_all_cfg.rts_threshold),
      .pln_mpd_start           (sess_rd_en),
      .pln_mpd_retry_phase     (state_q == PL_RETRY),
      .pln_mpd_close           ((state_q == PL_CLOSE) && !ring_drop_wait),
      .pln_mpd_session         (req_q.txq.is_session),
      .pln_mpd_amsdu           (amsdu_mode_q),
      .pln_mpd_alone           (alone_q),
      .pln_mpd_stop            (stop_q),
      .pln_mpd_count           (count_q),
      .pln_mpd_ampdu_len       (ampdu_len_q),
      .pln_mpd_new_count       (new_count_q),
      .pln_mpd_room_count      (room_count_q),
      .pln_mpd_new_sn          (new_sn),
      .pln_mpd_new_air_sn      (new_air_sn),
      .pln_mpd_drop_pending    (drop_pending),
      .pln_mpd_ring_dropped    (ring_dropped_q),
      .pln_mpd_fit_plain       (fit_plain),
      .pln_mpd_fit_rts         (fit_rts),
      .pln_mpd_fit_max         (fit_max),
      .pln_mpd_ampdu_limit     (ampdu_limit_q),
      .pln_mpd_mpdu_limit      (mpdu_limit_q),
      .pln_mpd_count_limit     (count_limit_q),
      .pln_mpd_key_protect     (key_protect_q),
      .pln_mpd_key_slot        (key_slot_q),
      .pln_mpd_key_gen         (key_gen_q),
      .pln_mpd_key_seen        (key_seen_q),
      .pln_mpd_sec_len_new     (sec_len_new),
      .tba_agg_retry_valid     (tba_agg_retry_valid),
      .tba_agg_retry           (tba_agg_retry),
      .tba_agg_room            (tba_agg_room),
      .pln_mpd_msdu_done       (desc_done_msdu),
      .pln_mpd_fault           (desc_fault),
      .pln_mpd_msdu            (msdu_q),
      .mpd_pln_retry_valid     (retry_beat_valid_q),
      .mpd_pln_retry           (retry_beat_q),
      .mpd_pln_room            (room_q),
      .mpd_pln_retry_take      (retry_take),
      .mpd_pln_retry_ok        (retry_ok),
      .mpd_pln_retry_lost      (retry_lost),
      .mpd_pln_open_valid      (open_valid_q),
      .mpd_pln_open_cookie     (open_cookie_q),
      .mpd_pln_grow            (grow_open),
      .mpd_pln_start           (start_open),
      .mpd_pln_trim            (trim_now),
      .mpd_pln_too_long        (too_long),
      .mpd_pln_fault_drop      (fault_drop),
      .mpd_pln_commit_valid    (commit_valid),
      .mpd_pln_commit          (commit_rec),
      .mpd_pln_commit_sub      (commit_sub),
      .mpd_pln_commit_ampdu_len(commit_ampdu_len),
      .mpd_pln_resize_valid    (resize_valid),
      .mpd_pln_resize          (resize_rec),
      .mpd_pln_resize_sub      (resize_sub)
  );

  assign pln_str_rec_wr_valid = commit_valid || resize_valid;
  assign pln_str_rec_wr_ac = req_q.ac;
  assign pln_str_rec_wr_index = resize_valid ? '0 : PLAN_INDEX_W'(count_q);
  assign pln_str_rec_wr = resize_valid ? resize_rec : commit_rec;

  // Name the station of a ring record. A one-descriptor MSDU dropped as it is taken has not
  // reached the registered station and flags yet.
  assign ring_first_now = desc_take && desc.first;
  assign rec_station = ring_first_now ? desc.station : station_q;
  assign rec_station_known = ring_first_now ? !(desc.group || desc.no_ack) : !unanswered_q;

  // Record new MPDUs and too-long drops with the scoreboard
  assign sn_lookup = !req_q.txq.is_session && !ring_retry_q && desc_take && desc.first &&
                     !station_known_q;
  assign sta_wr_taken = reg_agg_tbl_wr_valid && agg_reg_tbl_wr_ready &&
                        (reg_agg_tbl_wr.table_id == TBL_STATION);
  assign station_wr_entry = sta_entry_t'(reg_agg_tbl_wr.data[$bits(sta_entry_t)-1:0]);

  clm_tx_plan_record #(
      .SMALL_BUILD(SMALL_BUILD)
  ) u_record (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .pln_rec_station_wr_valid (sta_wr_taken),
      .pln_rec_station_wr_index (reg_agg_tbl_wr.index),
      .pln_rec_station_wr_enable(station_wr_entry.valid),
      .pln_rec_txq              (req_q.txq),
      .pln_rec_gen              (setup_gen_q),
      .pln_rec_lookup_valid     (sn_lookup),
      .pln_rec_lookup_desc      (desc),
      .pln_rec_session_sn       (next_sn_q + SN_W'(new_count_q)),
      .pln_rec_lifetime_us      (lifetime_us),
      .pln_rec_expiry_us        ((too_long || fault_drop) ? drop_expiry_us : new_expiry_us),
      .rec_pln_sn               (new_sn),
      .rec_pln_air_sn           (new_air_sn),
      .pln_rec_commit_valid     (commit_valid && !restart_hit_q),
      .pln_rec_commit           (commit_rec),
      .pln_rec_commit_cookie    (open_cookie_q),
      .pln_rec_station_known    (rec_station_known),
      .pln_rec_station          (rec_station),
      .pln_rec_drop_first_seen  (msdu_q.first_seen),
      .pln_rec_drop_valid       ((too_long || fault_drop) && !restart_hit_q),
      .pln_rec_drop_fault       (fault_drop),
      .pln_rec_drop_index       (msdu_q.index),
      .pln_rec_drop_cookie      (msdu_q.cookie),
      .pln_rec_drop_descs       (msdu_q.descs),
      .pln_rec_drop_len         (fault_drop ? MPDU_LEN_W'(0) : msdu_q.single_len),
      .rec_pln_drop_pending     (drop_pending),
      .pln_rec_lost_valid       (ring_lost && !restart_hit_q),
      .pln_rec_lost_sn          (ring_retry_sn_q),
      .pln_rec_key_drop_valid   (key_drop),
      .pln_rec_key_drop_sn      (retry_beat_q.sn),
      .pln_rec_key_drop_gen     (retry_beat_q.gen),
      .agg_tba_new_valid        (agg_tba_new_valid),
      .agg_tba_new              (agg_tba_new),
      .pln_tba_event_valid      (pln_tba_event_valid),
      .tba_pln_event_ready      (tba_pln_event_ready),
      .pln_tba_event            (pln_tba_event)
  );

  // Step the planner
  clm_tx_plan_seq u_seq (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pln_seq_start         (sess_rd_en),
      .pln_seq_session       (req_q.txq.is_session),
      .pln_seq_session_known (sess_known),
      .pln_seq_station_valid (sta_known),
      .pln_seq_time_done     (time_done),
      .tba_agg_plan_req_ready(agg_tba_plan_req_valid && tba_agg_plan_req_ready),
      .pln_seq_retry_valid   (retry_beat_valid_q),
      .pln_seq_retry_last    (retry_beat_q.last),
      .pln_seq_room_empty    (room_q.count == '0),
      .pln_seq_stop          (stop_q),
      .dma_pln_desc_req_ready(dma_pln_desc_req_ready),
      .pln_seq_beat_valid    (beat_valid_q),
      .pln_seq_beat_last     (beat_q.last),
      .pln_seq_beat_error    (beat_q.error),
      .pln_seq_trim          (trim_now),
      .pln_seq_fault         (desc_fault),
      .pln_seq_fault_drop    (fault_drop),
      .pln_seq_burst_short   (burst_short_q),
      .pln_seq_burst_more    (burst_more),
      .pln_seq_open_start    (start_open),
      .pln_seq_open_valid    (open_valid_q),
      .pln_seq_station_known (station_known_q),
      .pln_seq_station_read  (sta_rd_en),
      .pln_seq_drop_wait     (ring_drop_wait),
      .pln_seq_ring_retry    (ring_retry_q),
      .pln_seq_ring_lost     (ring_lost),
      .pln_seq_given_up      (restart_hit_q),
      .pln_seq_count         (count_q),
      .seq_pln_state         (state_q)
  );

  // Latch the request and its tables
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
      again_q <= 1'b0;
      queue_index_q <= '0;
      sess_q <= '0;
      station_known_q <= 1'b0;
      station_q <= '0;
    end else begin
      if (sess_rd_en) begin
        req_q <= plan_in;
        queue_index_q <= queue_rd_addr;
        station_known_q <= 1'b0;
      end
      if (sess_rd_en) begin
        again_q <= 1'b0;
      end else if (again_set) begin
        again_q <= 1'b1;
      end
      if (state_q == PL_TABLES) begin
        sess_q <= sess_rd_entry;
        station_known_q <= req_q.txq.is_session;
      end
      if (sta_rd_en) begin
        station_known_q <= 1'b1;
        station_q <= sta_rd_addr;
      end

      // Look the station up again for the MSDU after a ring drop
      if ((too_long || fault_drop) && !req_q.txq.is_session) begin
        station_known_q <= 1'b0;
      end
    end
  end

  // Keep the setup count the scoreboard gives with the retries. A session entry whose write is
  // still waiting here at the grant was taken by the scoreboard first, so the plan mixes the
  // earlier setup's entry with the new setup's window and is marked stale.
  assign entry_write = reg_agg_tbl_wr_valid && (reg_agg_tbl_wr.table_id == TBL_TX_SESS) &&
                       (reg_agg_tbl_wr.index == TBL_INDEX_W'(req_q.txq.session));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_gen_q   <= '0;
      setup_stale_q <= 1'b0;
    end else begin
      if (retry_beat_valid_q) begin
        setup_gen_q <= retry_beat_q.gen;
      end
      if (sess_rd_en) begin
        setup_stale_q <= 1'b0;
      end else if (agg_tba_plan_req_valid && tba_agg_plan_req_ready && req_q.txq.is_session &&
                   entry_write) begin
        setup_stale_q <= 1'b1;
      end
    end
  end

  assign pln_str_setup_stale = setup_stale_q;

  // Take the limits and key slot from the station entry
  clm_tx_plan_station #(
      .SMALL_BUILD(SMALL_BUILD)
  ) u_station (
      .clk                (clk),
      .rst_n              (rst_n),
      .reg_all_max_mpdus  (reg_all_cfg.max_mpdus),
      .pln_sta_start      (sess_rd_en),
      .pln_sta_tables     (state_q == PL_TABLES),
      .pln_sta_read       (state_q == PL_STATION),
      .pln_sta_session    (req_q.txq.is_session),
      .pln_sta_entry      (sta_rd_entry),
      .pln_sta_station    (station_q),
      .pln_sta_first_valid(sta_rd_en && !req_q.txq.is_session),
      .pln_sta_first_desc (desc),
      .agg_cry_key_slot   (agg_cry_key_slot),
      .cry_agg_key_state  (cry_agg_key_state),
      .sta_pln_entry      (sta_q),
      .sta_pln_vht        (vht_q),
      .sta_pln_amsdu      (amsdu_mode_q),
      .sta_pln_ampdu_limit(ampdu_limit_q),
      .sta_pln_mpdu_limit (mpdu_limit_q),
      .sta_pln_count_limit(count_limit_q),
      .sta_pln_key_protect(key_protect_q),
      .sta_pln_key_gcmp   (key_gcmp_q),
      .sta_pln_key_gen    (key_gen_q),
      .sta_pln_key_data   (key_data_q),
      .sta_pln_key_slot   (key_slot_q),
      .sta_pln_key_id     (key_id_q),
      .sta_pln_key_seen   (key_seen_q),
      .sta_pln_sec_len    (sec_len_q),
      .sta_pln_sec_len_new(sec_len_new)
  );

  // Build the plan
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      ampdu_len_q <= '0;
      new_count_q <= '0;
      next_sn_q <= '0;
      room_count_q <= '0;
      stop_q <= 1'b0;
      alone_q <= 1'b0;
      ring_retry_q <= 1'b0;
      ring_retry_index_q <= '0;
      ring_retry_sn_q <= '0;
      ring_lost_q <= 1'b0;
      drop_wait_q <= 1'b0;
      ring_dropped_q <= 1'b0;
      first_len_q <= '0;
      first_sn_q <= '0;
    end else begin
      if (sess_rd_en) begin
        drop_wait_q <= 1'b0;
        ring_dropped_q <= 1'b0;
        count_q <= '0;
        ampdu_len_q <= '0;
        new_count_q <= '0;
        room_count_q <= '0;
        stop_q <= 1'b0;
        alone_q <= 1'b0;
        ring_retry_q <= 1'b0;
        ring_lost_q <= 1'b0;
      end

      // Count committed MPDUs
      if (commit_valid) begin
        count_q <= count_q + 7'd1;
        if (count_q == '0) begin
          first_len_q <= commit_rec.mpdu_len;
          first_sn_q <= commit_rec.sn;
        end
        ampdu_len_q <= commit_ampdu_len;
        if (!commit_rec.retry) begin
          new_count_q <= new_count_q + 1'b1;
        end
        if ((count_q == '0) && req_q.txq.is_session &&
            (commit_sub > (rts_length_above(commit_sub, reg_all_cfg.rts_threshold) ?
                           fit_rts : fit_plain))) begin
          alone_q <= 1'b1;
        end
      end

      // Size a ring plan by its resized retry
      if (resize_valid) begin
        first_len_q <= resize_rec.mpdu_len;
        ampdu_len_q <= resize_sub;
      end

      // Note a ring drop, which the frame behind it must wait for
      if ((too_long || fault_drop) && !req_q.txq.is_session) begin
        ring_dropped_q <= 1'b1;
      end

      // Spend an SN on a dropped MSDU
      if (too_long || fault_drop) begin
        new_count_q <= new_count_q + 1'b1;
      end

      // Stop at the first limit a retry would break, or at a second retry lost with its key
      if (retry_take && !retry_ok && !key_drop) begin
        stop_q <= 1'b1;
      end
      if (retry_lost && drop_pending) begin
        drop_wait_q <= 1'b1;
      end

      // Close a ring plan on its retry and fetch its first descriptor for the station
      if (retry_take && retry_ok && !req_q.txq.is_session) begin
        stop_q <= 1'b1;
        ring_retry_q <= 1'b1;
        ring_retry_index_q <= retry_beat_q.rec.desc_index;
        ring_retry_sn_q <= retry_beat_q.sn;
      end
      if (ring_lost) begin
        ring_lost_q <= 1'b1;
      end
      if (retry_beat_valid_q && retry_beat_q.last) begin
        next_sn_q <= room_q.next_sn;
        room_count_q <= room_q.count;
      end

      // Stop at the MSDU that broke a limit, or at a fault that cannot be dropped now
      if (trim_now || (desc_fault && !fault_drop)) begin
        stop_q <= 1'b1;
      end
      if ((trim_now || (desc_fault && !fault_drop)) && drop_pending && !stop_q) begin
        drop_wait_q <= 1'b1;
      end
    end
  end

  // Take the lifetime of the session or of the category ring. A lifetime is at most half the
  // 16-bit TSF range, so that an expiry compares across the wrap.
  assign ring_lifetime_us = reg_all_cfg.ring_lifetime_us[req_q.txq.session[1:0]];

  always_comb begin
    lifetime_us = req_q.txq.is_session ? sess_q.lifetime_us : ring_lifetime_us;
    if (lifetime_us[15]) begin
      lifetime_us = 16'h7FFF;
    end
  end

  // Time a new MPDU from the first read of its first descriptor, which may have been made by an
  // earlier plan of the queue. An MPDU already past its lifetime expires now, also when its stamp
  // has been aged by the table sweep, so that its expiry lies in the half of the 16-bit range
  // behind the TSF for the next 32 ms. A stamp ahead of the TSF by up to 16 ms is not expired.
  assign open_age_us = tsf_us_q - msdu_q.read_us;
  assign open_expired = (open_age_us[15:14] == 2'b10) ||
                        (!open_age_us[15] && (open_age_us >= lifetime_us));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_expiry_us_q <= '0;
    end else if (start_open) begin
      open_expiry_us_q <= open_expired ? tsf_us_q : msdu_q.read_us + lifetime_us;
    end
  end

  assign new_expiry_us = open_expiry_us_q;
  assign drop_expiry_us = msdu_q.read_us + lifetime_us;

  // Keep the earliest expiry of the plan's MPDUs, so the plan buffer can withdraw a plan that
  // waits past it
  assign expiry_take = (retry_take && retry_ok && !retry_beat_q.rec.no_expiry) ||
                       (commit_valid && !commit_rec.retry && (lifetime_us != '0));
  assign expiry_in_us = commit_rec.retry ? retry_beat_q.rec.expiry_us : new_expiry_us;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tsf_us_q <= '0;
      expiry_valid_q <= 1'b0;
      expiry_us_q <= '0;
    end else begin
      tsf_us_q <= ca_pln_tsf_us;
      if (sess_rd_en) begin
        expiry_valid_q <= 1'b0;
      end else if (expiry_take && (!expiry_valid_q || expiry_in_us - expiry_us_q >= 16'h8000)) begin
        expiry_valid_q <= 1'b1;
        expiry_us_q <= expiry_in_us;
      end
    end
  end

  // Hold a ring frame planned behind a drop until the scoreboard has merged the drop and taken
  // its completion. The ring's single entry is busy until then, and the scoreboard would
  // ignore the frame's record, which the drop's report can trail when completions are short.
  assign ring_drop_wait = !req_q.txq.is_session && ring_dropped_q && open_valid_q &&
                          (drop_pending || !tba_pln_event_idle);

  // Save the descriptors left for the next plan of this queue
  assign queue_wr_en = (state_q == PL_DONE) && (!restart_hit_q || (fresh_carry_q.count != '0));

  // Forget the descriptors carried for a category ring whose table entry was written, because
  // they belong to the old ring. The plan that reads its carry next starts from the new ring.
  assign carry_entry = (!req_q.txq.is_session && carry_lost_q[req_q.txq.session[1:0]]) ? '0 :
                       queue_rd_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_lost_q <= '0;
    end else begin
      if ((state_q == PL_TABLES) && !req_q.txq.is_session) begin
        carry_lost_q[req_q.txq.session[1:0]] <= 1'b0;
      end
      if (queue_wr_en && restart_hit_q) begin
        carry_lost_q[req_q.txq.session[1:0]] <= 1'b0;
      end
      if (dma_agg_ring_restart_valid) begin
        carry_lost_q[dma_agg_ring_restart_ring] <= 1'b1;
      end
    end
  end

  // Give up a plan of a ring restarted while it is planned. Its carried descriptors and room
  // may predate the restart, so it records nothing, is not written and is planned again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_hit_q <= 1'b0;
    end else if (sess_rd_en) begin
      restart_hit_q <= 1'b0;
    end else if (restart_now) begin
      restart_hit_q <= 1'b1;
    end
  end

  // Carry the slots of a new burst taken once the ring has restarted. The DMA reads such a burst
  // from the new ring, so the next plan starts with those slots although this plan is given up.
  // It happens when the plan's request already waited for the DMA at the restart, because a
  // request once raised is not withdrawn.
  assign restart_now = dma_agg_ring_restart_valid && (state_q != PL_IDLE) &&
                       !req_q.txq.is_session &&
                       (req_q.txq.session[1:0] == dma_agg_ring_restart_ring);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_burst_q <= 1'b0;
      fresh_carry_q <= '0;
    end else begin
      if (sess_rd_en || restart_now) begin
        fresh_burst_q <= 1'b0;
        fresh_carry_q <= '0;
      end
      if (pln_dma_desc_req_valid && dma_pln_desc_req_ready && !pln_dma_desc_req.refetch &&
          (restart_hit_q || restart_now)) begin
        fresh_burst_q <= 1'b1;
      end

      // Count the slots the burst read, timed by the burst's own read
      if (fresh_burst_q && beat_valid_q && !beat_q.empty) begin
        if (fresh_carry_q.count == '0) begin
          fresh_carry_q.index <= beat_q.index;
          fresh_carry_q.front_us <= beat_us_q;
          fresh_carry_q.back_us <= beat_us_q;
        end
        fresh_carry_q.count <= fresh_carry_q.count + 5'd1;
      end
    end
  end

  // Charge a ring retry whose descriptor refetch failed, because its station is not known. The
  // scoreboard counts a retry, and drops it with a fetch error at the limit, once an earlier drop
  // has been reported.
  assign ring_lost = (state_q == PL_CLOSE) && ring_retry_q && !station_known_q && !drop_pending;

  // Complete a session retry lost with its key at once. Only one drop waits at a time, so a
  // second one ends the plan, and an empty plan is planned again once the first is reported.
  assign key_drop = retry_lost && !drop_pending;

  // Hand the finished plan to its buffer
  assign pln_str_hdr_valid = (state_q == PL_DONE) && (count_q != '0) && !ring_lost_q &&
                             !restart_hit_q;
  assign pln_str_hdr_ac = req_q.ac;

  always_comb begin
    pln_str_hdr = '0;
    pln_str_hdr.station = sess_q.station;
    pln_str_hdr.ra = sta_q.addr;
    pln_str_hdr.info.txq = req_q.txq;
    pln_str_hdr.info.station = sess_q.station;
    pln_str_hdr.info.tid = sess_q.tid;
    pln_str_hdr.info.txvector.rate = sta_q.rate;
    pln_str_hdr.info.txvector.apep_length = vht_q ? 20'(ampdu_len_q) : 20'(first_len_q);
    pln_str_hdr.info.txvector.psdu_length = vht_q ? psdu_padded : LEN_W'(first_len_q);
    pln_str_hdr.info.txvector.sifs_start = req_q.continuation;
    pln_str_hdr.info.duration_us = unanswered_q ? '0 : resp_dur;
    pln_str_hdr.info.ppdu_cycles = ppdu_cyc;
    pln_str_hdr.info.needs_rts = rts_length_above(ampdu_len_q, reg_all_cfg.rts_threshold);
    pln_str_hdr.info.needs_ba = req_q.txq.is_session && vht_q;
    pln_str_hdr.info.needs_ack = !(req_q.txq.is_session && vht_q) && !unanswered_q;
    pln_str_hdr.info.mpdus = count_q;
    pln_str_hdr.info.station = station_q;
    pln_str_hdr.info.tid = sess_q.tid;
    pln_str_hdr.info.ssn = first_sn_q;
    pln_str_hdr.key_protect = key_protect_q;
    pln_str_hdr.key_gcmp = key_gcmp_q;
    pln_str_hdr.key_gen = key_gen_q;
    pln_str_hdr.key_data = key_data_q;
    pln_str_hdr.key_slot = key_slot_q;
    pln_str_hdr.key_id = key_id_q;
    pln_str_hdr.expiry_valid = expiry_valid_q;
    pln_str_hdr.expiry_us = expiry_us_q;
    pln_str_hdr.setup_gen = setup_gen_q;
  end

  // Report a plan in progress, and one whose retries are read and which is not yet written
  assign pln_str_active = (state_q != PL_IDLE);
  // A ring plan counts from its table read, so that a restart of the ring met after the plan
  // has taken its carried descriptors still discards it
  assign pln_str_busy = (state_q inside {PL_RETRY, PL_NEW_REQ, PL_NEW, PL_CLOSE, PL_AT_PSDU, PL_DONE}) ||
                        (!req_q.txq.is_session && (state_q != PL_IDLE));
  assign pln_str_busy_ac = req_q.ac;
  assign pln_str_busy_txq = req_q.txq;

  assign again_set = (state_q == PL_DONE) &&
                     (ring_lost_q || restart_hit_q || ((count_q == '0) && drop_wait_q));
  assign pln_str_empty_valid = (state_q == PL_DONE) && (count_q == '0) && !again_set;
  assign pln_str_empty_ac = req_q.ac;

endmodule
