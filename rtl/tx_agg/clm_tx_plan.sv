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

    // Plan requests
    input  logic                   ca_agg_plan_req_valid,
    output logic                   agg_ca_plan_req_ready,
    input  plan_req_t              ca_agg_plan_req,
    output logic                   agg_ca_plan_empty_valid,
    output ac_e                    agg_ca_plan_empty,
    input  logic      [AC_NUM-1:0] str_pln_free,

    // Transmit scoreboard
    output logic                    agg_tba_plan_req_valid,
    input  logic                    tba_agg_plan_req_ready,
    output logic       [SESS_W-1:0] agg_tba_plan_req_session,
    input  logic                    tba_agg_retry_valid,
    output logic                    agg_tba_retry_ready,
    input  tba_retry_t              tba_agg_retry,
    input  tba_room_t               tba_agg_room,
    output logic                    agg_tba_new_valid,
    output tba_new_t                agg_tba_new,
    output logic                    pln_tba_event_valid,
    input  logic                    tba_pln_event_ready,
    output tba_event_t              pln_tba_event,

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
    output pln_hdr_t                    pln_str_hdr
);

  localparam int unsigned SUBFRAME_HDR = 14;
  localparam int unsigned DELIM_BYTES = 4;
  localparam int unsigned FCS_BYTES = 4;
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
  logic                                sn_spend;
  logic                                sta_wr_taken;
  logic           [          SN_W-1:0] ring_sn;
  logic           [          SN_W-1:0] ring_sn_spent;
  logic                                new_from_ring_q;
  tba_new_t                            new_q;
  logic                                drop_from_ring_q;
  logic                                stop_q;
  logic                                alone_q;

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
  logic           [    MPDU_LEN_W-1:0] grown_len;
  logic           [    MPDU_LEN_W-1:0] single_len;
  logic           [         LEN_W-1:0] open_sub;
  logic           [         LEN_W-1:0] grown_total;
  logic           [         LEN_W-1:0] single_total;
  logic                                grow_ok;
  logic                                single_ok;
  logic                                room_ok;
  logic                                commit_open;
  logic                                start_open;
  logic                                grow_open;
  logic                                trim_now;
  logic                                too_long;
  logic                                unanswered_q;
  logic           [          SN_W-1:0] drop_sn;
  logic                                drop_pending_q;
  logic                                drop_aged_q;
  logic           [          SN_W-1:0] drop_sn_q;
  queue_t                              drop_txq_q;

  // Retry beat decode
  logic                                retry_take;
  logic           [         LEN_W-1:0] retry_total;
  logic                                retry_ok;

  // Commit of one MPDU
  logic                                commit_valid;
  pln_rec_t                            commit_rec;
  logic           [         LEN_W-1:0] commit_sub;

  // Keep the station, session and queue tables
  assign agg_reg_tbl_wr_ready = (state_q == PL_IDLE) && !ca_agg_plan_req_valid;

  assign agg_reg_tbl_rd_ready = (state_q == PL_IDLE);

  clm_tx_plan_tables #(
      .SMALL_BUILD(SMALL_BUILD)
  ) u_tables (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pln_tbl_wr_valid      (reg_agg_tbl_wr_valid && agg_reg_tbl_wr_ready),
      .reg_agg_tbl_wr        (reg_agg_tbl_wr),
      .pln_tbl_sess_rd_valid (sess_rd_en),
      .pln_tbl_sess_rd_index (sess_rd_addr),
      .tbl_pln_sess          (sess_rd_entry),
      .tbl_pln_sess_known    (sess_known),
      .pln_tbl_sta_rd_valid  (sta_rd_en),
      .pln_tbl_sta_rd_index  (sta_rd_addr),
      .tbl_pln_sta           (sta_rd_entry),
      .tbl_pln_sta_known     (sta_known),
      .pln_tbl_reg_rd_valid  (reg_agg_tbl_rd_valid && agg_reg_tbl_rd_ready),
      .pln_tbl_reg_rd_index  (reg_agg_tbl_rd_index),
      .tbl_reg_rd_valid      (agg_reg_tbl_rd_valid),
      .tbl_reg_rd_data       (agg_reg_tbl_rd_data),
      .pln_tbl_queue_rd_valid(queue_rd_en),
      .pln_tbl_queue_rd_index(queue_rd_addr),
      .tbl_pln_queue         (queue_rd_entry),
      .pln_tbl_queue_wr_valid(queue_wr_en),
      .pln_tbl_queue_wr_index(queue_index_q),
      .pln_tbl_queue_wr      (queue_wr_data)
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

  // Check a candidate A-MPDU length against every limit
  function automatic logic fits(input logic [LEN_W-1:0] total, input logic [6:0] mpdus,
                                input logic first_alone);
    logic time_ok;
    if (first_alone) begin
      time_ok = (total <= fit_max);
    end else if (alone_q) begin
      time_ok = 1'b0;
    end else if (total > LEN_W'(reg_all_cfg.rts_threshold)) begin
      time_ok = (total <= fit_rts);
    end else begin
      time_ok = (total <= fit_plain);
    end
    return time_ok && (total <= ampdu_limit_q) && (mpdus <= count_limit_q);
  endfunction

  function automatic logic [LEN_W-1:0] subframe(input logic [MPDU_LEN_W-1:0] mpdu_len);
    logic [1:0] pad;
    pad = 2'd0 - mpdu_len[1:0];
    return LEN_W'(mpdu_len) + LEN_W'(DELIM_BYTES) + LEN_W'(pad);
  endfunction

  // Decode the retry stream
  assign agg_tba_plan_req_valid = (state_q == PL_RETRY_REQ);
  assign agg_tba_plan_req_session = req_q.txq.session;
  assign agg_tba_retry_ready = (state_q == PL_RETRY);
  assign retry_take = (state_q == PL_RETRY) && tba_agg_retry_valid && !tba_agg_retry.last;
  assign retry_total = ampdu_len_q + subframe(tba_agg_retry.rec.mpdu_len);
  assign retry_ok = !stop_q && (count_q < count_limit_q) && fits(
      retry_total, count_q + 7'd1, count_q == '0
  );

  // Request descriptors, carried ones first
  assign pln_dma_desc_req_valid = (state_q == PL_NEW_REQ);
  always_comb begin
    pln_dma_desc_req = '0;
    pln_dma_desc_req.txq = req_q.txq;
    if (carry_pending_q) begin
      pln_dma_desc_req.refetch = 1'b1;
      pln_dma_desc_req.index   = carry_q.index;
      pln_dma_desc_req.count   = (carry_q.count > 5'd8) ? 4'd8 : carry_q.count[3:0];
    end else begin
      pln_dma_desc_req.refetch = 1'b0;
      pln_dma_desc_req.count   = 4'd8;
    end
  end

  // Follow each MSDU through its descriptors
  assign desc = dma_pln_desc.desc;
  assign desc_take = (state_q == PL_NEW) && dma_pln_desc_valid && !dma_pln_desc.error;

  always_comb begin
    if (desc.first || !msdu_open_q) begin
      msdu_index_now = dma_pln_desc.index;
      msdu_cookie_now = desc.cookie;
      msdu_len_now = desc.buf_len;
      msdu_descs_now = 4'd1;
      unique case (desc.kind)
        KIND_QOS_DATA: msdu_hdr_now = desc.ht_control ? 6'd30 : 6'd26;
        default: msdu_hdr_now = 6'd24;
      endcase
    end else begin
      msdu_index_now = msdu_index_q;
      msdu_cookie_now = msdu_cookie_q;
      msdu_len_now = msdu_len_q + desc.buf_len;
      msdu_descs_now = msdu_descs_q + 4'd1;
      msdu_hdr_now = msdu_hdr_q;
    end
  end

  assign desc_done_msdu = desc_take && desc.last && !stop_q;

  // Decide whether the MSDU joins the open A-MSDU, opens an MPDU, or trims the plan
  assign grown_len = open_len_q + MPDU_LEN_W'(open_pad_q) + MPDU_LEN_W'(SUBFRAME_HDR) +
                     MPDU_LEN_W'(msdu_len_now);
  assign single_len = amsdu_mode_q ?
                      MPDU_LEN_W'(msdu_hdr_now) + MPDU_LEN_W'(SUBFRAME_HDR) +
                      MPDU_LEN_W'(msdu_len_now) + MPDU_LEN_W'(FCS_BYTES) :
                      MPDU_LEN_W'(msdu_hdr_now) + MPDU_LEN_W'(msdu_len_now) +
                      MPDU_LEN_W'(FCS_BYTES);
  assign open_sub = open_valid_q ? subframe(open_len_q) : '0;
  assign grown_total = ampdu_len_q + subframe(grown_len);
  assign single_total = ampdu_len_q + open_sub + subframe(single_len);
  assign room_ok = req_q.txq.is_session ? ((new_count_q + (open_valid_q ? 1 : 0)) < room_count_q) :
                                          !open_valid_q;

  assign grow_ok = open_valid_q && amsdu_mode_q &&
                   ({1'b0, open_descs_q} + {1'b0, msdu_descs_now} <= 5'(MPDU_DESC_MAX)) &&
                   (grown_len <= mpdu_limit_q) &&
                   (!req_q.txq.is_session ||
                    fits(
      grown_total, count_q + 7'd1, 1'b0
  ));
  assign single_ok = room_ok && (single_len <= mpdu_limit_q) &&
                     (msdu_descs_now <= 4'(MPDU_DESC_MAX)) &&
                     (!req_q.txq.is_session ||
                      fits(
      single_total, count_q + (open_valid_q ? 7'd2 : 7'd1), (count_q == '0) && !open_valid_q
  ));

  assign grow_open = desc_done_msdu && grow_ok;
  assign start_open = desc_done_msdu && !grow_ok && single_ok;
  assign trim_now = desc_done_msdu && !grow_ok && !single_ok && !too_long;

  // Drop a first MSDU that no PPDU can carry, so its queue moves on
  assign too_long = desc_done_msdu && (count_q == '0) && !open_valid_q && room_ok &&
                    (msdu_descs_now <= 4'(MPDU_DESC_MAX)) && !single_ok && !drop_pending_q;
  assign drop_sn = req_q.txq.is_session ? next_sn_q + SN_W'(new_count_q) : ring_sn;
  assign commit_open = (start_open && open_valid_q) || (trim_now && open_valid_q) ||
                       ((state_q == PL_CLOSE) && open_valid_q);

  // Form the committed record
  always_comb begin
    commit_valid = 1'b0;
    commit_rec   = '0;
    commit_sub   = '0;
    if (retry_take && retry_ok) begin
      commit_valid = 1'b1;
      commit_rec.sn = tba_agg_retry.sn;
      commit_rec.mpdu_len = tba_agg_retry.rec.mpdu_len;
      commit_rec.desc_index = tba_agg_retry.rec.desc_index;
      commit_rec.descs = 4'(tba_agg_retry.rec.msdus);
      commit_rec.retry = 1'b1;
      commit_rec.amsdu = amsdu_mode_q;
      commit_sub = subframe(tba_agg_retry.rec.mpdu_len);
    end else if (commit_open) begin
      commit_valid = 1'b1;
      commit_rec.sn = req_q.txq.is_session ? next_sn_q + SN_W'(new_count_q) : ring_sn;
      commit_rec.mpdu_len = open_len_q;
      commit_rec.desc_index = open_index_q;
      commit_rec.descs = open_descs_q;
      commit_rec.retry = 1'b0;
      commit_rec.amsdu = amsdu_mode_q;
      commit_sub = subframe(open_len_q);
    end
  end

  assign pln_str_rec_wr_valid = commit_valid;
  assign pln_str_rec_wr_ac = req_q.ac;
  assign pln_str_rec_wr_index = PLAN_INDEX_W'(count_q);
  assign pln_str_rec_wr = commit_rec;

  // Take category ring SNs per station and TID for QoS data, else from one shared counter
  assign sn_lookup = !req_q.txq.is_session && desc_take && desc.first && !station_known_q;
  assign sn_spend = !req_q.txq.is_session && ((commit_valid && !commit_rec.retry) || too_long);
  assign sta_wr_taken = reg_agg_tbl_wr_valid && agg_reg_tbl_wr_ready &&
                        (reg_agg_tbl_wr.table_id == TBL_STATION);

  clm_tx_plan_sn #(
      .SMALL_BUILD(SMALL_BUILD)
  ) u_sn (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .pln_sn_station_wr_valid (sta_wr_taken),
      .pln_sn_station_wr_index (reg_agg_tbl_wr.index),
      .pln_sn_station_wr_enable(reg_agg_tbl_wr.data[$bits(sta_entry_t)-1]),
      .pln_sn_lookup_valid     (sn_lookup),
      .pln_sn_lookup_station   (desc.station),
      .pln_sn_lookup_tid       (desc.tid),
      .pln_sn_lookup_qos       (desc.kind == KIND_QOS_DATA),
      .sn_pln_current          (ring_sn),
      .pln_sn_spend_valid      (sn_spend),
      .sn_pln_spent            (ring_sn_spent)
  );

  // Record every new MPDU with the scoreboard
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agg_tba_new_valid <= 1'b0;
      new_q <= '0;
      new_from_ring_q <= 1'b0;
    end else begin
      agg_tba_new_valid <= (commit_valid && !commit_rec.retry) || too_long;
      new_from_ring_q   <= sn_spend;
      if (too_long) begin
        new_q.txq <= req_q.txq;
        new_q.sn <= drop_sn;
        new_q.rec <= '0;
        new_q.rec.desc_index <= msdu_index_now;
        new_q.rec.cookie <= msdu_cookie_now;
        new_q.rec.msdus <= 6'(msdu_descs_now);
        new_q.rec.mpdu_len <= single_len;
        new_q.rec.pad <= 2'd0 - single_len[1:0];
        new_q.rec.no_expiry <= 1'b1;
      end else if (commit_valid && !commit_rec.retry) begin
        new_q.txq <= req_q.txq;
        new_q.sn <= commit_rec.sn;
        new_q.rec <= '0;
        new_q.rec.desc_index <= commit_rec.desc_index;
        new_q.rec.cookie <= open_cookie_q;
        new_q.rec.msdus <= 6'(commit_rec.descs);
        new_q.rec.mpdu_len <= commit_rec.mpdu_len;
        new_q.rec.pad <= (~commit_rec.mpdu_len[1:0] + 2'd1) & 2'd3;
        new_q.rec.no_expiry <= 1'b1;
      end
    end
  end

  // A ring MPDU dropped as it is looked up learns its SN one cycle later
  always_comb begin
    agg_tba_new = new_q;
    if (new_from_ring_q) begin
      agg_tba_new.sn = ring_sn_spent;
    end
  end

  // Report the drop one cycle after its record, when the framer is not reporting
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_pending_q <= 1'b0;
      drop_aged_q <= 1'b0;
      drop_from_ring_q <= 1'b0;
      drop_sn_q <= '0;
      drop_txq_q <= '0;
    end else if (too_long) begin
      drop_txq_q <= req_q.txq;
      drop_pending_q <= 1'b1;
      drop_aged_q <= 1'b0;
      drop_from_ring_q <= !req_q.txq.is_session;
      drop_sn_q <= drop_sn;
    end else if (pln_tba_event_valid && tba_pln_event_ready) begin
      drop_pending_q <= 1'b0;
    end else begin
      drop_aged_q <= drop_pending_q;
      drop_from_ring_q <= 1'b0;
      if (drop_from_ring_q) begin
        drop_sn_q <= ring_sn_spent;
      end
    end
  end

  assign pln_tba_event_valid = drop_pending_q && drop_aged_q;

  always_comb begin
    pln_tba_event = '0;
    pln_tba_event.kind = TBA_EV_ERROR;
    pln_tba_event.txq = drop_txq_q;
    pln_tba_event.ssn = drop_sn_q;
    pln_tba_event.status = TXS_TOO_LONG;
  end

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
          state_next = req_q.txq.is_session ? PL_STATION : PL_NEW_REQ;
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
        if (tba_agg_retry_valid && tba_agg_retry.last) begin
          state_next = ((tba_agg_room.count == '0) || stop_q) ? PL_CLOSE : PL_NEW_REQ;
        end
      end
      PL_NEW_REQ: begin
        if (dma_pln_desc_req_ready) begin
          state_next = PL_NEW;
        end
      end
      PL_NEW: begin
        if (dma_pln_desc_valid && dma_pln_desc.last) begin
          if (trim_now || stop_q || dma_pln_desc.error || burst_short_q ||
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
      if ((state_q == PL_NEW_REQ) && dma_pln_desc_req_ready && carry_pending_q) begin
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
      open_valid_q <= 1'b0;
      open_len_q <= '0;
      open_index_q <= '0;
      open_cookie_q <= '0;
      open_descs_q <= '0;
      open_pad_q <= '0;
      msdu_open_q <= 1'b0;
      msdu_index_q <= '0;
      msdu_cookie_q <= '0;
      msdu_len_q <= '0;
      msdu_descs_q <= '0;
      msdu_hdr_q <= '0;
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
        open_valid_q <= 1'b0;
        msdu_open_q <= 1'b0;
      end

      // Count committed MPDUs
      if (commit_valid) begin
        count_q <= count_q + 7'd1;
        if (count_q == '0) begin
          first_len_q <= commit_rec.mpdu_len;
        end
        ampdu_len_q <= ampdu_len_q + commit_sub;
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
      if ((state_q == PL_RETRY) && tba_agg_retry_valid && tba_agg_retry.last) begin
        next_sn_q <= tba_agg_room.next_sn;
        room_count_q <= tba_agg_room.count;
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
        if (!desc_seen_q) begin
          plan_next_q <= dma_pln_desc.index;
        end
        if (!burst_refetch_q) begin
          known_end_q <= dma_pln_desc.index + 16'd1;
        end
      end
      if (grow_open || start_open || too_long) begin
        plan_next_q <= dma_pln_desc.index + 16'd1;
      end
      if ((state_q == PL_NEW_REQ) && dma_pln_desc_req_ready) begin
        burst_refetch_q <= pln_dma_desc_req.refetch;
        burst_got_q <= '0;
        burst_count_q <= pln_dma_desc_req.count;
        burst_short_q <= 1'b0;
      end
      if ((state_q == PL_NEW) && dma_pln_desc_valid) begin
        burst_got_q <= burst_got_q + 4'd1;
        if (dma_pln_desc.error) begin
          burst_short_q <= 1'b1;
        end
      end
      if (desc_take) begin
        if (!stop_q) begin
          msdu_open_q <= !desc.last;
          msdu_index_q <= msdu_index_now;
          msdu_cookie_q <= msdu_cookie_now;
          msdu_len_q <= msdu_len_now;
          msdu_descs_q <= msdu_descs_now;
          msdu_hdr_q <= msdu_hdr_now;
        end
      end

      // Grow, open or trim
      if (grow_open) begin
        open_len_q   <= grown_len;
        open_descs_q <= open_descs_q + msdu_descs_now;
        open_pad_q   <= 2'd0 - (msdu_len_now[1:0] + 2'd2);
      end
      if (start_open) begin
        open_valid_q <= 1'b1;
        open_len_q <= single_len;
        open_index_q <= msdu_index_now;
        open_cookie_q <= msdu_cookie_now;
        open_descs_q <= msdu_descs_now;
        open_pad_q <= 2'd0 - (msdu_len_now[1:0] + 2'd2);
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
  end

  assign agg_ca_plan_empty_valid = (state_q == PL_DONE) && (count_q == '0);
  assign agg_ca_plan_empty = req_q.ac;

endmodule
