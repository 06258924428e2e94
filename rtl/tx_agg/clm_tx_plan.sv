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

    // Plan requests
    input  logic                   ca_agg_plan_req_valid,
    output logic                   agg_ca_plan_req_ready,
    input  plan_req_t              ca_agg_plan_req,
    output logic                   pln_str_empty_valid,
    output ac_e                    pln_str_empty_ac,
    input  logic      [AC_NUM-1:0] str_pln_free,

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
    output logic                        pln_str_busy,
    output ac_e                         pln_str_busy_ac,
    output queue_t                      pln_str_busy_txq
);

  localparam int unsigned LEN_W = PSDU_LEN_W;

  typedef enum logic [3:0] {
    PL_IDLE      = 4'd0,
    PL_TABLES    = 4'd1,
    PL_STATION   = 4'd2,
    PL_AT_TIMES  = 4'd3,
    PL_AT_FITS   = 4'd4,
    PL_RETRY_REQ = 4'd5,
    PL_RETRY     = 4'd6,
    PL_NEW_REQ   = 4'd7,
    PL_NEW       = 4'd8,
    PL_CLOSE     = 4'd9,
    PL_AT_PSDU   = 4'd10,
    PL_DONE      = 4'd11
  } pl_state_e;

  pl_state_e                           state_q;
  pl_state_e                           state_next;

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
  logic                                queue_wr_en;
  pln_carry_t                          queue_wr_data;

  // Request and its tables
  plan_req_t                           req_q;
  logic           [$clog2(QUEUES)-1:0] queue_index_q;
  tx_sess_entry_t                      sess_q;
  sta_entry_t                          sta_q;
  logic                                station_known_q;
  logic           [         STA_W-1:0] station_q;
  logic                                lookup_take;
  logic                                reg_rd_take;
  pln_carry_t                          carry_q;
  logic                                carry_pending_q;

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
  logic           [              15:0] plan_next_q;
  logic           [              15:0] known_end_q;
  logic                                desc_seen_q;
  logic                                burst_refetch_q;
  logic           [           WIN_W:0] new_count_q;
  logic           [          SN_W-1:0] next_sn_q;
  logic           [           WIN_W:0] room_count_q;
  logic                                sn_lookup;
  logic                                sta_wr_taken;
  logic           [          SN_W-1:0] new_sn;
  logic                                stop_q;
  logic                                alone_q;
  logic                                ring_retry_q;
  logic           [              15:0] ring_retry_index_q;

  // Open MPDU and MSDU in progress
  logic                                open_valid_q;
  logic           [    MPDU_LEN_W-1:0] open_len_q;
  logic           [              15:0] open_index_q;
  logic           [              31:0] open_cookie_q;
  logic           [               3:0] open_descs_q;
  logic           [               1:0] open_pad_q;
  logic                                msdu_open_q;
  logic           [              15:0] msdu_index_q;
  logic           [              31:0] msdu_cookie_q;
  logic           [              15:0] msdu_len_q;
  logic           [               3:0] msdu_descs_q;
  logic           [               5:0] msdu_hdr_q;
  logic           [               3:0] burst_got_q;
  logic           [               3:0] burst_count_q;
  logic                                burst_short_q;

  // Descriptor beat decode
  tx_desc_t                            desc;
  logic                                desc_take;
  logic                                desc_done_msdu;
  logic           [              15:0] msdu_len_now;
  logic           [               3:0] msdu_descs_now;
  logic           [              15:0] msdu_index_now;
  logic           [              31:0] msdu_cookie_now;
  logic           [               5:0] msdu_hdr_now;
  tx_desc_t                            desc_in;
  logic                                beat_in_take;
  logic           [    MPDU_LEN_W-1:0] single_len_in;

  // Registered beat and its MSDU totals
  logic                                beat_valid_q;
  desc_rsp_t                           beat_q;
  logic           [              15:0] now_len_q;
  logic           [               3:0] now_descs_q;
  logic           [              15:0] now_index_q;
  logic           [              31:0] now_cookie_q;
  logic           [    MPDU_LEN_W-1:0] now_single_len_q;
  logic           [         LEN_W-1:0] now_single_sub_q;
  logic           [    MPDU_LEN_W-1:0] now_grow_add_q;
  logic                                now_huge_q;
  logic           [    MPDU_LEN_W-1:0] grown_len;
  logic                                grow_ok;
  logic                                single_ok;
  logic                                room_ok;
  logic                                commit_open;
  logic                                start_open;
  logic                                grow_open;
  logic                                trim_now;
  logic                                too_long;
  logic                                unanswered_q;
  logic                                drop_pending;

  // Retry beat decode
  logic                                retry_take;
  logic                                retry_fits;
  logic                                retry_ok;
  logic                                retry_beat_valid_q;
  tba_retry_t                          retry_beat_q;
  tba_room_t                           room_q;
  logic           [         LEN_W-1:0] retry_sub_q;
  logic           [         LEN_W-1:0] open_sub_q;
  logic           [         LEN_W-1:0] grown_sub;
  logic           [         LEN_W-1:0] ampdu_with_retry;
  logic           [         LEN_W-1:0] ampdu_with_open;

  // Commit of one MPDU
  logic                                commit_valid;
  pln_rec_t                            commit_rec;
  logic           [         LEN_W-1:0] commit_sub;

  // Keep the station, session and queue tables
  assign agg_reg_tbl_wr_ready = (state_q == PL_IDLE) && !ca_agg_plan_req_valid;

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
      .pln_tbl_queue_wr(queue_wr_data)
  );

  // Read the tables at the start
  assign agg_ca_plan_req_ready = (state_q == PL_IDLE) && str_pln_free[ca_agg_plan_req.ac];
  assign sess_rd_en = agg_ca_plan_req_ready && ca_agg_plan_req_valid;
  assign sess_rd_addr = ca_agg_plan_req.txq.session;
  assign queue_rd_en = sess_rd_en;
  assign queue_rd_addr = ca_agg_plan_req.txq.is_session ? $clog2(
      QUEUES
  )'(AC_NUM) + $clog2(
      QUEUES
  )'(ca_agg_plan_req.txq.session) : $clog2(
      QUEUES
  )'(ca_agg_plan_req.txq.session[1:0]);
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
      .pln_time_vht        (vht_q),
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
  assign agg_tba_plan_req_valid = (state_q == PL_RETRY_REQ);
  assign agg_tba_plan_req = req_q.txq;
  assign agg_tba_retry_ready = (state_q == PL_RETRY);
  assign retry_take = retry_beat_valid_q && !retry_beat_q.last;
  // Take at most one retry on a category ring, which sends one frame per plan
  assign retry_ok = !stop_q && (req_q.txq.is_session ? retry_fits : (count_q == '0));

  // Register each retry beat with its subframe length
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_beat_valid_q <= 1'b0;
      retry_beat_q <= '0;
      room_q <= '0;
      retry_sub_q <= '0;
    end else begin
      retry_beat_valid_q <= (state_q == PL_RETRY) && tba_agg_retry_valid;
      if ((state_q == PL_RETRY) && tba_agg_retry_valid) begin
        retry_beat_q <= tba_agg_retry;
        room_q <= tba_agg_room;
        retry_sub_q <= subframe_len(tba_agg_retry.rec.mpdu_len);
      end
    end
  end

  // Request descriptors, carried ones first
  assign pln_dma_desc_req_valid = (state_q == PL_NEW_REQ);
  always_comb begin
    pln_dma_desc_req = '0;
    pln_dma_desc_req.txq = req_q.txq;
    if (ring_retry_q) begin
      pln_dma_desc_req.refetch = 1'b1;
      pln_dma_desc_req.index   = ring_retry_index_q;
      pln_dma_desc_req.count   = 4'd1;
    end else if (carry_pending_q) begin
      pln_dma_desc_req.refetch = 1'b1;
      pln_dma_desc_req.index   = carry_q.index;
      pln_dma_desc_req.count   = (carry_q.count > 5'd8) ? 4'd8 : carry_q.count[3:0];
    end else begin
      pln_dma_desc_req.refetch = 1'b0;
      pln_dma_desc_req.count   = 4'd8;
    end
  end

  // Follow each MSDU through its descriptors as they arrive
  assign desc_in = dma_pln_desc.desc;
  assign beat_in_take = (state_q == PL_NEW) && dma_pln_desc_valid && !dma_pln_desc.error;

  always_comb begin
    if (desc_in.first || !msdu_open_q) begin
      msdu_index_now = dma_pln_desc.index;
      msdu_cookie_now = desc_in.cookie;
      msdu_len_now = desc_in.buf_len;
      msdu_descs_now = 4'd1;
      unique case (desc_in.kind)
        KIND_QOS_DATA: msdu_hdr_now = desc_in.ht_control ? 6'd30 : 6'd26;
        default: msdu_hdr_now = 6'd24;
      endcase
    end else begin
      msdu_index_now = msdu_index_q;
      msdu_cookie_now = msdu_cookie_q;
      msdu_len_now = msdu_len_q + desc_in.buf_len;
      msdu_descs_now = msdu_descs_q + 4'd1;
      msdu_hdr_now = msdu_hdr_q;
    end
  end

  assign single_len_in = MPDU_LEN_W'(msdu_hdr_now) + (amsdu_mode_q ? MPDU_LEN_W'(14) : '0) +
                         MPDU_LEN_W'(msdu_len_now) + MPDU_LEN_W'(4);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msdu_open_q <= 1'b0;
      msdu_index_q <= '0;
      msdu_cookie_q <= '0;
      msdu_len_q <= '0;
      msdu_descs_q <= '0;
      msdu_hdr_q <= '0;
    end else if (sess_rd_en) begin
      msdu_open_q <= 1'b0;
    end else if (beat_in_take) begin
      msdu_open_q <= !desc_in.last;
      msdu_index_q <= msdu_index_now;
      msdu_cookie_q <= msdu_cookie_now;
      msdu_len_q <= msdu_len_now;
      msdu_descs_q <= msdu_descs_now;
      msdu_hdr_q <= msdu_hdr_now;
    end
  end

  // Register the beat with its MSDU totals, so the limit checks start from flops. The sums
  // that do not depend on the plan so far are formed here.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      beat_q <= '0;
      now_len_q <= '0;
      now_descs_q <= '0;
      now_index_q <= '0;
      now_cookie_q <= '0;
      now_single_len_q <= '0;
      now_single_sub_q <= '0;
      now_grow_add_q <= '0;
      now_huge_q <= 1'b0;
    end else begin
      beat_valid_q <= (state_q == PL_NEW) && dma_pln_desc_valid;
      if ((state_q == PL_NEW) && dma_pln_desc_valid) begin
        beat_q <= dma_pln_desc;
        now_len_q <= msdu_len_now;
        now_descs_q <= msdu_descs_now;
        now_index_q <= msdu_index_now;
        now_cookie_q <= msdu_cookie_now;
        now_single_len_q <= single_len_in;
        now_single_sub_q <= subframe_len(single_len_in);
        now_grow_add_q <= MPDU_LEN_W'(14) + MPDU_LEN_W'(msdu_len_now);
        now_huge_q <= (msdu_len_now[15:MPDU_LEN_W] != '0);
      end
    end
  end

  // Decide on the registered beat. After a read error the rest of the burst is dropped, so
  // the continuation of a failed MSDU never opens an MSDU of its own.
  assign desc = beat_q.desc;
  assign desc_take = beat_valid_q && !beat_q.error && !burst_short_q;
  assign desc_done_msdu = desc_take && desc.last && !stop_q;

  // Decide whether the MSDU joins the open A-MSDU, opens an MPDU, or trims the plan
  clm_tx_plan_fit u_fit (
      .pln_fit_rts_threshold(reg_all_cfg.rts_threshold),
      .pln_fit_plain        (fit_plain),
      .pln_fit_rts          (fit_rts),
      .pln_fit_max          (fit_max),
      .pln_fit_ampdu_limit  (ampdu_limit_q),
      .pln_fit_mpdu_limit   (mpdu_limit_q),
      .pln_fit_count_limit  (count_limit_q),
      .pln_fit_session      (req_q.txq.is_session),
      .pln_fit_amsdu        (amsdu_mode_q),
      .pln_fit_alone        (alone_q),
      .pln_fit_ampdu_len    (ampdu_len_q),
      .pln_fit_count        (count_q),
      .pln_fit_new_count    (new_count_q),
      .pln_fit_room_count   (room_count_q),
      .pln_fit_open_valid   (open_valid_q),
      .pln_fit_open_len     (open_len_q),
      .pln_fit_open_pad     (open_pad_q),
      .pln_fit_open_descs   (open_descs_q),
      .pln_fit_single_len   (now_single_len_q),
      .pln_fit_single_sub   (now_single_sub_q),
      .pln_fit_grow_add     (now_grow_add_q),
      .pln_fit_msdu_huge    (now_huge_q),
      .pln_fit_msdu_descs   (now_descs_q),
      .pln_fit_open_sub     (open_sub_q),
      .pln_fit_retry_sub    (retry_sub_q),
      .fit_pln_retry_ok     (retry_fits),
      .fit_pln_grown_len    (grown_len),
      .fit_pln_grown_sub    (grown_sub),
      .fit_pln_grow_ok      (grow_ok),
      .fit_pln_single_ok    (single_ok),
      .fit_pln_room_ok      (room_ok)
  );

  assign grow_open = desc_done_msdu && grow_ok;
  assign start_open = desc_done_msdu && !grow_ok && single_ok;
  assign trim_now = desc_done_msdu && !grow_ok && !single_ok && !too_long;

  // Drop a first MSDU that no PPDU can carry, so its queue moves on
  assign too_long = desc_done_msdu && (count_q == '0) && !open_valid_q && room_ok &&
                    (now_descs_q <= 4'(MPDU_DESC_MAX)) && !single_ok && !drop_pending;
  assign commit_open = (start_open && open_valid_q) || (trim_now && open_valid_q) ||
                       ((state_q == PL_CLOSE) && open_valid_q);

  // Form the committed record
  always_comb begin
    commit_valid = 1'b0;
    commit_rec   = '0;
    commit_sub   = '0;
    if (retry_take && retry_ok) begin
      commit_valid = 1'b1;
      commit_rec.sn = retry_beat_q.sn;
      commit_rec.mpdu_len = retry_beat_q.rec.mpdu_len;
      commit_rec.desc_index = retry_beat_q.rec.desc_index;
      commit_rec.descs = 4'(retry_beat_q.rec.msdus);
      commit_rec.retry = 1'b1;
      commit_rec.amsdu = amsdu_mode_q;
      commit_sub = retry_sub_q;
    end else if (commit_open) begin
      commit_valid = 1'b1;
      commit_rec.sn = new_sn;
      commit_rec.mpdu_len = open_len_q;
      commit_rec.desc_index = open_index_q;
      commit_rec.descs = open_descs_q;
      commit_rec.retry = 1'b0;
      commit_rec.amsdu = amsdu_mode_q;
      commit_sub = open_sub_q;
    end
  end

  // Add both candidates to the A-MPDU length ahead of the decision
  assign ampdu_with_retry = ampdu_len_q + retry_sub_q;
  assign ampdu_with_open = ampdu_len_q + open_sub_q;

  assign pln_str_rec_wr_valid = commit_valid;
  assign pln_str_rec_wr_ac = req_q.ac;
  assign pln_str_rec_wr_index = PLAN_INDEX_W'(count_q);
  assign pln_str_rec_wr = commit_rec;

  // Record new MPDUs and too-long drops with the scoreboard
  assign sn_lookup = !req_q.txq.is_session && !ring_retry_q && desc_take && desc.first &&
                     !station_known_q;
  assign sta_wr_taken = reg_agg_tbl_wr_valid && agg_reg_tbl_wr_ready &&
                        (reg_agg_tbl_wr.table_id == TBL_STATION);

  clm_tx_plan_record #(
      .SMALL_BUILD(SMALL_BUILD)
  ) u_record (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .pln_rec_station_wr_valid (sta_wr_taken),
      .pln_rec_station_wr_index (reg_agg_tbl_wr.index),
      .pln_rec_station_wr_enable(reg_agg_tbl_wr.data[$bits(sta_entry_t)-1]),
      .pln_rec_txq              (req_q.txq),
      .pln_rec_lookup_valid     (sn_lookup),
      .pln_rec_lookup_desc      (desc),
      .pln_rec_session_sn       (next_sn_q + SN_W'(new_count_q)),
      .rec_pln_sn               (new_sn),
      .pln_rec_commit_valid     (commit_valid),
      .pln_rec_commit           (commit_rec),
      .pln_rec_commit_cookie    (open_cookie_q),
      .pln_rec_drop_valid       (too_long),
      .pln_rec_drop_index       (now_index_q),
      .pln_rec_drop_cookie      (now_cookie_q),
      .pln_rec_drop_descs       (now_descs_q),
      .pln_rec_drop_len         (now_single_len_q),
      .rec_pln_drop_pending     (drop_pending),
      .agg_tba_new_valid        (agg_tba_new_valid),
      .agg_tba_new              (agg_tba_new),
      .pln_tba_event_valid      (pln_tba_event_valid),
      .tba_pln_event_ready      (tba_pln_event_ready),
      .pln_tba_event            (pln_tba_event)
  );

  // Step the planner
  always_comb begin
    state_next = state_q;
    unique case (state_q)
      PL_IDLE: begin
        if (sess_rd_en) begin
          state_next = PL_TABLES;
        end
      end
      PL_TABLES: begin
        if (req_q.txq.is_session && !sess_known) begin
          state_next = PL_DONE;
        end else begin
          state_next = req_q.txq.is_session ? PL_STATION : PL_RETRY_REQ;
        end
      end
      PL_STATION: begin
        state_next = sta_known ? PL_AT_TIMES : PL_DONE;
      end
      PL_AT_TIMES: begin
        if (time_done) begin
          state_next = req_q.txq.is_session ? PL_AT_FITS : PL_CLOSE;
        end
      end
      PL_AT_FITS: begin
        if (time_done) begin
          state_next = PL_RETRY_REQ;
        end
      end
      PL_RETRY_REQ: begin
        if (tba_agg_plan_req_ready) begin
          state_next = PL_RETRY;
        end
      end
      PL_RETRY: begin
        if (retry_beat_valid_q && retry_beat_q.last) begin
          if (req_q.txq.is_session) begin
            state_next = ((room_q.count == '0) || stop_q) ? PL_CLOSE : PL_NEW_REQ;
          end else begin
            state_next = PL_NEW_REQ;
          end
        end
      end
      PL_NEW_REQ: begin
        if (dma_pln_desc_req_ready) begin
          state_next = PL_NEW;
        end
      end
      PL_NEW: begin
        if (beat_valid_q && beat_q.last) begin
          if (trim_now || stop_q || beat_q.error || burst_short_q ||
              (burst_got_q + 4'd1 < burst_count_q) ||
              (!req_q.txq.is_session && (start_open || open_valid_q))) begin
            state_next = (req_q.txq.is_session || !(station_known_q || sta_rd_en)) ? PL_CLOSE :
                                                                                     PL_STATION;
          end else begin
            state_next = PL_NEW_REQ;
          end
        end
      end
      PL_CLOSE: begin
        state_next = ((count_q == '0) && !open_valid_q) ? PL_DONE : PL_AT_PSDU;
      end
      PL_AT_PSDU: begin
        if (time_done) begin
          state_next = PL_DONE;
        end
      end
      default: begin
        state_next = PL_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PL_IDLE;
    end else begin
      state_q <= state_next;
    end
  end

  // Latch the request, tables and limits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
      queue_index_q <= '0;
      sess_q <= '0;
      sta_q <= '0;
      station_known_q <= 1'b0;
      station_q <= '0;
      carry_q <= '0;
      carry_pending_q <= 1'b0;
      ampdu_limit_q <= '0;
      mpdu_limit_q <= '0;
      count_limit_q <= '0;
      vht_q <= 1'b0;
      amsdu_mode_q <= 1'b0;
    end else begin
      if (sess_rd_en) begin
        req_q <= ca_agg_plan_req;
        queue_index_q <= queue_rd_addr;
        station_known_q <= 1'b0;
      end
      if (state_q == PL_TABLES) begin
        sess_q <= sess_rd_entry;
        carry_q <= queue_rd_entry;
        carry_pending_q <= (queue_rd_entry.count != '0);
        station_known_q <= req_q.txq.is_session;
      end
      if (sta_rd_en) begin
        station_known_q <= 1'b1;
        station_q <= sta_rd_addr;
      end

      // Look the station up again for the MSDU after a ring drop
      if (too_long && !req_q.txq.is_session) begin
        station_known_q <= 1'b0;
      end
      if (state_q == PL_STATION) begin
        sta_q <= sta_rd_entry;
        vht_q <= (sta_rd_entry.rate.format == FMT_VHT);
        amsdu_mode_q <= req_q.txq.is_session && sta_rd_entry.amsdu_ok;
        unique case (sta_rd_entry.max_mpdu)
          MAX_MPDU_7991: mpdu_limit_q <= MPDU_LEN_W'(MPDU_MAX_7991);
          MAX_MPDU_11454: mpdu_limit_q <= MPDU_LEN_W'(MPDU_MAX_11454);
          default: mpdu_limit_q <= MPDU_LEN_W'(MPDU_MAX_3895);
        endcase
        ampdu_limit_q <= LEN_W'((24'd1 << (5'd13 + 5'(sta_rd_entry.max_ampdu_exp))) - 24'd1);
        count_limit_q <= (sta_rd_entry.rate.format == FMT_VHT) ? reg_all_cfg.max_mpdus : 7'd1;
      end
      if (!req_q.txq.is_session && (state_q == PL_TABLES)) begin
        mpdu_limit_q  <= MPDU_LEN_W'(MPDU_MAX_11454);
        count_limit_q <= 7'd1;
        amsdu_mode_q  <= 1'b0;
        ampdu_limit_q <= LEN_W'(AMPDU_MAX);
      end
      if ((state_q == PL_NEW_REQ) && dma_pln_desc_req_ready && carry_pending_q &&
          !ring_retry_q) begin
        carry_q.index   <= carry_q.index + 16'(pln_dma_desc_req.count);
        carry_q.count   <= carry_q.count - 5'(pln_dma_desc_req.count);
        carry_pending_q <= (carry_q.count > 5'd8);
      end
    end
  end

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
      open_valid_q <= 1'b0;
      open_len_q <= '0;
      open_sub_q <= '0;
      open_index_q <= '0;
      open_cookie_q <= '0;
      open_descs_q <= '0;
      open_pad_q <= '0;
      burst_got_q <= '0;
      burst_count_q <= '0;
      burst_short_q <= 1'b0;
      first_len_q <= '0;
      plan_next_q <= '0;
      known_end_q <= '0;
      desc_seen_q <= 1'b0;
      unanswered_q <= 1'b0;
      burst_refetch_q <= 1'b0;
    end else begin
      if (sess_rd_en) begin
        count_q <= '0;
        ampdu_len_q <= '0;
        new_count_q <= '0;
        room_count_q <= '0;
        stop_q <= 1'b0;
        alone_q <= 1'b0;
        ring_retry_q <= 1'b0;
        open_valid_q <= 1'b0;
      end

      // Count committed MPDUs
      if (commit_valid) begin
        count_q <= count_q + 7'd1;
        if (count_q == '0) begin
          first_len_q <= commit_rec.mpdu_len;
        end
        ampdu_len_q <= (retry_take && retry_ok) ? ampdu_with_retry : ampdu_with_open;
        if (!commit_rec.retry) begin
          new_count_q <= new_count_q + 1'b1;
        end
        if ((count_q == '0) && req_q.txq.is_session &&
            (commit_sub > ((commit_sub > LEN_W'(reg_all_cfg.rts_threshold)) ? fit_rts :
                                                                            fit_plain))) begin
          alone_q <= 1'b1;
        end
      end

      // Spend an SN on a dropped MSDU
      if (too_long && req_q.txq.is_session) begin
        new_count_q <= new_count_q + 1'b1;
      end

      // Stop at the first limit a retry would break
      if (retry_take && !retry_ok) begin
        stop_q <= 1'b1;
      end

      // Close a ring plan on its retry and fetch its first descriptor for the station
      if (retry_take && retry_ok && !req_q.txq.is_session) begin
        stop_q <= 1'b1;
        ring_retry_q <= 1'b1;
        ring_retry_index_q <= retry_beat_q.rec.desc_index;
      end
      if (retry_beat_valid_q && retry_beat_q.last) begin
        next_sn_q <= room_q.next_sn;
        room_count_q <= room_q.count;
      end

      // Track the burst
      if (state_q == PL_TABLES) begin
        desc_seen_q  <= 1'b0;
        unanswered_q <= 1'b0;
        plan_next_q  <= queue_rd_entry.index;
        known_end_q  <= queue_rd_entry.index + 16'(queue_rd_entry.count);
      end
      if (desc_take) begin
        desc_seen_q <= 1'b1;
        if (!desc_seen_q && !req_q.txq.is_session) begin
          unanswered_q <= desc.group || desc.no_ack;
        end
        if (!desc_seen_q && !ring_retry_q) begin
          plan_next_q <= beat_q.index;
        end
        if (!burst_refetch_q) begin
          known_end_q <= beat_q.index + 16'd1;
        end
      end
      if (grow_open || start_open || too_long) begin
        plan_next_q <= beat_q.index + 16'd1;
      end
      if ((state_q == PL_NEW_REQ) && dma_pln_desc_req_ready) begin
        burst_refetch_q <= pln_dma_desc_req.refetch;
        burst_got_q <= '0;
        burst_count_q <= pln_dma_desc_req.count;
        burst_short_q <= 1'b0;
      end
      if (beat_valid_q) begin
        burst_got_q <= burst_got_q + 4'd1;
        if (beat_q.error) begin
          burst_short_q <= 1'b1;
        end
      end
      // Grow, open or trim
      if (grow_open) begin
        open_len_q   <= grown_len;
        open_sub_q   <= grown_sub;
        open_descs_q <= open_descs_q + now_descs_q;
        open_pad_q   <= 2'd0 - (now_len_q[1:0] + 2'd2);
      end
      if (start_open) begin
        open_valid_q <= 1'b1;
        open_len_q <= now_single_len_q;
        open_sub_q <= now_single_sub_q;
        open_index_q <= now_index_q;
        open_cookie_q <= now_cookie_q;
        open_descs_q <= now_descs_q;
        open_pad_q <= 2'd0 - (now_len_q[1:0] + 2'd2);
      end else if (commit_open) begin
        open_valid_q <= 1'b0;
      end
      if (trim_now) begin
        stop_q <= 1'b1;
      end
    end
  end

  // Save the descriptors left for the next plan of this queue
  assign queue_wr_data = {plan_next_q, 5'(known_end_q - plan_next_q)};

  assign queue_wr_en = (state_q == PL_DONE);

  // Hand the finished plan to its buffer
  assign pln_str_hdr_valid = (state_q == PL_DONE) && (count_q != '0);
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
    pln_str_hdr.info.needs_rts = (ampdu_len_q > LEN_W'(reg_all_cfg.rts_threshold));
    pln_str_hdr.info.needs_ba = req_q.txq.is_session;
    pln_str_hdr.info.needs_ack = !req_q.txq.is_session && !unanswered_q;
    pln_str_hdr.info.mpdus = count_q;
    pln_str_hdr.info.station = station_q;
    pln_str_hdr.info.tid = sess_q.tid;
  end

  // Report a plan whose retries are read and which is not yet written
  assign pln_str_busy = req_q.txq.is_session &&
                        (state_q inside {PL_RETRY, PL_NEW_REQ, PL_NEW, PL_CLOSE, PL_AT_PSDU, PL_DONE});
  assign pln_str_busy_ac = req_q.ac;
  assign pln_str_busy_txq = req_q.txq;

  assign pln_str_empty_valid = (state_q == PL_DONE) && (count_q == '0);
  assign pln_str_empty_ac = req_q.ac;

endmodule
