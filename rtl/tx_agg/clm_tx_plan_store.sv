// Plan buffers

module clm_tx_plan_store
  import clm_pkg::*;
  import clm_tx_agg_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] ca_str_tsf_us,

    // Planner writes
    input  logic                        pln_str_rec_wr_valid,
    input  ac_e                         pln_str_rec_wr_ac,
    input  logic     [PLAN_INDEX_W-1:0] pln_str_rec_wr_index,
    input  pln_rec_t                    pln_str_rec_wr,
    input  logic                        pln_str_hdr_valid,
    input  ac_e                         pln_str_hdr_ac,
    input  pln_hdr_t                    pln_str_hdr,
    output logic     [      AC_NUM-1:0] str_pln_free,
    output logic     [      AC_NUM-1:0] str_pln_vacant,

    // Channel access
    output logic        [AC_NUM-1:0] agg_ca_plan_valid,
    output plan_info_t  [AC_NUM-1:0] agg_ca_plan_info,
    input  logic                     ca_agg_start_valid,
    input  plan_start_t              ca_agg_start,

    // Framer feed
    output logic       pln_frm_start_valid,
    input  logic       frm_pln_start_ready,
    output frm_start_t pln_frm_start,
    output logic       pln_frm_mpdu_valid,
    input  logic       frm_pln_mpdu_ready,
    output frm_mpdu_t  pln_frm_mpdu,
    input  logic       frm_pln_done_valid,
    input  logic       frm_pln_done_withdrawn,
    input  logic       frm_pln_requeue_valid,
    input  logic       frm_pln_requeue_stale,
    input  logic       frm_pln_fill_hold,

    // Transmit session write taken by the register port
    input sess_hold_t reg_str_sess_hold,

    // Builder jobs and results
    output logic                        str_bld_job_valid,
    input  logic                        bld_str_job_ready,
    output ac_e                         str_bld_job_ac,
    output logic     [PLAN_INDEX_W-1:0] str_bld_job_index,
    output pln_rec_t                    str_bld_job_rec,
    output pln_hdr_t                    str_bld_job_hdr,
    output logic                        str_bld_job_skip,
    input  logic                        bld_str_busy,
    input  logic     [PLAN_INDEX_W-1:0] bld_str_pass_index,
    output logic                        str_bld_passed,
    input  ac_e                         bld_str_busy_ac,
    input  logic                        bld_str_done_valid,
    input  ac_e                         bld_str_done_ac,
    input  logic     [PLAN_INDEX_W-1:0] bld_str_done_index,
    input  logic                        bld_str_done_ok,
    input  logic                        bld_str_done_key_lost,
    input  logic                        bld_str_done_key_late,
    input  logic     [ STG_BLOCK_W-1:0] bld_str_done_block,
    input  logic                        bld_str_done_sealed,
    input  logic     [   KEY_GEN_W-1:0] bld_str_done_key_gen,
    output logic                        str_bld_done_keep,

    // Slot state of the running plan
    output logic       [KEY_SLOT_W-1:0] agg_cry_frm_slot,
    input  key_state_t                  cry_agg_frm_state,

    // Plan rebuild after a merge
    input  logic                          tba_agg_merge_valid,
    input  logic                          cry_agg_key_write_valid,
    input  logic       [  KEY_SLOT_W-1:0] cry_agg_key_write_slot,
    input  logic                          tba_agg_merge_failed,
    input  logic                          tba_agg_merge_answer,
    input  queue_t                        tba_agg_merge,
    input  logic                          pln_str_active,
    input  logic                          pln_str_busy,
    input  ac_e                           pln_str_busy_ac,
    input  queue_t                        pln_str_busy_txq,
    input  logic                          pln_str_setup_stale,
    input  logic                          pln_str_empty_valid,
    input  ac_e                           pln_str_empty_ac,
    output logic                          agg_ca_plan_empty_valid,
    output ac_e                           agg_ca_plan_empty,
    output logic       [      AC_NUM-1:0] agg_ca_plan_hold,
    output logic       [      AC_NUM-1:0] str_pln_rebuild,
    input  logic                          pln_str_rebuild_taken,
    input  ac_e                           pln_str_rebuild_ac,
    output logic                          str_tba_event_valid,
    input  logic                          tba_str_event_ready,
    output tba_event_t                    str_tba_event,
    output logic                          str_tba_air_valid,
    output queue_t                        str_tba_air_txq,
    output logic       [    WIN_SIZE-1:0] str_tba_air_mask,
    output logic                          str_bld_free_valid,
    input  logic                          bld_str_free_ready,
    output ac_e                           str_bld_free_ac,
    output logic       [ STG_BLOCK_W-1:0] str_bld_free_block,
    output logic       [MPDU_BLOCK_W-1:0] str_bld_free_count
);

  localparam int unsigned REC_W = $bits(pln_rec_t);
  localparam int unsigned RAM_ADDR_W = 2 + PLAN_INDEX_W;
  localparam int unsigned BLOCK_BYTES_W = 8;
  localparam int unsigned RETURN_DEPTH = 4;
  localparam int unsigned RETURN_W = $bits(ac_e) + STG_BLOCK_W + MPDU_BLOCK_W;
  localparam int unsigned LEVEL_W = $clog2(RETURN_DEPTH + 1);

  // Plan headers and progress
  pln_hdr_t     [      AC_NUM-1:0]                                  hdr_q;
  logic         [      AC_NUM-1:0]                                  built_q;
  logic         [      AC_NUM-1:0]                                  started_q;
  logic         [      AC_NUM-1:0][           6:0]                  build_next_q;
  stage_state_e [      AC_NUM-1:0][PLAN_MPDUS-1:0]                  stage_q;
  logic         [      AC_NUM-1:0][PLAN_MPDUS-1:0]                  key_lost_q;
  logic         [      AC_NUM-1:0][PLAN_MPDUS-1:0]                  key_late_q;
  logic         [      AC_NUM-1:0][PLAN_MPDUS-1:0][STG_BLOCK_W-1:0] block_q;
  logic         [      AC_NUM-1:0][PLAN_MPDUS-1:0]                  sealed_q;
  logic         [      AC_NUM-1:0][PLAN_MPDUS-1:0][  KEY_GEN_W-1:0] gen_q;

  // Generation check as the framer takes an MPDU
  key_state_t                                                       feed_key_q;
  logic                                                             feed_write_q;
  logic                                                             feed_write;
  logic                                                             feed_key_stale;
  logic                                                             feed_key_sent;
  logic                                                             return_in_valid;
  logic                                                             return_in_ready;
  logic                                                             return_out_valid;
  logic                                                             return_out_ready;
  logic         [    RETURN_W-1:0]                                  return_in;
  logic         [    RETURN_W-1:0]                                  return_out;
  logic         [     LEVEL_W-1:0]                                  return_count;
  ac_e                                                              return_ac;
  logic         [ STG_BLOCK_W-1:0]                                  return_block;
  logic         [MPDU_BLOCK_W-1:0]                                  return_blocks;
  logic                                                             disc_free_valid;
  logic                                                             disc_free_ready;
  ac_e                                                              disc_free_ac;
  logic         [ STG_BLOCK_W-1:0]                                  disc_free_block;
  logic         [MPDU_BLOCK_W-1:0]                                  disc_free_count;
  logic         [MPDU_BLOCK_W-1:0]                                  feed_free_count;

  // Feed state
  logic                                                             feed_active_q;
  ac_e                                                              feed_ac_q;
  logic                                                             feed_start_q;
  logic                                                             feed_held_q;
  ac_e                                                              start_ac;
  logic         [             6:0]                                  feed_next_q;
  logic                                                             feed_rec_valid_q;
  logic                                                             feed_rd_pending_q;
  pln_rec_t                                                         feed_rec_q;
  logic         [PLAN_INDEX_W-1:0]                                  feed_index_q;

  // Builder job state
  logic                                                             job_rd_pending_q;
  ac_e                                                              job_ac_q;
  logic                                                             job_valid_q;
  pln_rec_t                                                         job_rec_q;

  // Record RAM port
  logic                                                             rd_en;
  logic         [  RAM_ADDR_W-1:0]                                  rd_addr;
  logic         [       REC_W-1:0]                                  rd_data;
  logic                                                             feed_rd;
  logic                                                             job_rd;
  logic                                                             job_pick_valid;
  ac_e                                                              job_pick_ac;
  stage_state_e                                                     feed_stage;
  logic                                                             feed_build_wait;
  logic                                                             feed_take;
  logic                                                             done_skipped;
  logic                                                             start_take;
  logic                                                             start_sifs_q;

  // Discard and rebuild
  logic         [      AC_NUM-1:0]                                  stale_q;
  logic         [      AC_NUM-1:0]                                  pending_q;
  logic         [      AC_NUM-1:0]                                  pending_failed_q;
  logic         [      AC_NUM-1:0]                                  rebuild_q;
  logic         [      AC_NUM-1:0]                                  merge_hit;
  logic         [      AC_NUM-1:0]                                  skip_mark;
  logic         [      AC_NUM-1:0]                                  stale_set;
  logic                                                             merge_busy_hit;
  logic                                                             merge_busy_failed;
  logic         [      AC_NUM-1:0]                                  key_hit;
  logic         [      AC_NUM-1:0]                                  expire_hit;
  logic         [      AC_NUM-1:0]                                  held;
  logic         [      AC_NUM-1:0]                                  hold_hit;
  logic         [      AC_NUM-1:0]                                  requeue_hit;
  logic         [            15:0]                                  tsf_us_q;
  logic         [      AC_NUM-1:0]                                  key_pending_q;
  logic                                                             replan;
  ac_e                                                              disc_ac;
  logic         [PLAN_INDEX_W-1:0]                                  disc_index;
  logic         [PLAN_INDEX_W-1:0]                                  disc_rd_index;
  logic                                                             disc_rd;
  logic                                                             disc_finish;

  // Merge awaited after a session PPDU
  logic                                                             await_q;
  ac_e                                                              await_ac_q;
  queue_t                                                           await_txq_q;
  logic                                                             await_hit;
  logic         [      AC_NUM-1:0]                                  offered_q;

  // Answer awaited after a category ring PPDU, per ring
  logic         [      AC_NUM-1:0]                                  ring_wait_q;
  logic                                                             ring_wait_set;
  logic                                                             ring_wait_end;

  clm_ram_1r1w #(
      .WIDTH(REC_W),
      .DEPTH(AC_NUM * PLAN_MPDUS)
  ) u_rec_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (pln_str_rec_wr_valid),
      .wr_addr({pln_str_rec_wr_ac, pln_str_rec_wr_index}),
      .wr_data(pln_str_rec_wr)
  );

  // Offer free buffers to the planner. A buffer whose stale plan is being discarded is offered
  // too, so that the rebuild reads its tables and air times during the discard. The planner
  // asks for retries only once the buffer is vacant.
  always_comb begin
    for (int unsigned a = 0; a < AC_NUM; a++) begin
      str_pln_vacant[a] = !built_q[a] && !(bld_str_busy && (bld_str_busy_ac == ac_e'(a))) &&
                          !(job_valid_q && (job_ac_q == ac_e'(a)));
      str_pln_free[a] = str_pln_vacant[a] || stale_q[a];
    end
  end

  // Report plans whose first MPDU is staged. A category ring's next frame also waits for the
  // merge of the answer to the ring's frame before it, which may fail that frame and then
  // discard this plan, so that the ring's frames go on air in ring order. A plan of a session
  // whose entry write is held is not offered from the cycle after the register port takes it.
  always_comb begin
    for (int unsigned a = 0; a < AC_NUM; a++) begin
      held[a] = sess_held(reg_str_sess_hold, hdr_q[a].info.txq);
      agg_ca_plan_valid[a] = built_q[a] && !started_q[a] && !stale_q[a] && !held[a] &&
                             (stage_q[a][0] != STAGE_WAIT) &&
                             !(!hdr_q[a].info.txq.is_session &&
                               ring_wait_q[hdr_q[a].info.txq.session[1:0]]);
      agg_ca_plan_info[a] = hdr_q[a].info;
    end
  end

  // Pick the next MPDU to build, highest category first
  always_comb begin
    job_pick_valid = 1'b0;
    job_pick_ac = AC_BK;
    for (int unsigned a = 0; a < AC_NUM; a++) begin
      if (built_q[a] && (build_next_q[a] < hdr_q[a].info.mpdus)) begin
        job_pick_valid = 1'b1;
        job_pick_ac = ac_e'(a);
      end
    end
  end

  // Share the record RAM, the framer feed first, then the discard walk
  assign feed_rd = feed_active_q && !feed_rec_valid_q && !feed_rd_pending_q &&
                   (feed_next_q < hdr_q[feed_ac_q].info.mpdus);
  assign job_rd = !feed_rd && !disc_rd && job_pick_valid && !job_valid_q && !job_rd_pending_q &&
                  !(pln_str_rec_wr_valid && (pln_str_rec_wr_ac == job_pick_ac));
  assign rd_en = feed_rd || disc_rd || job_rd;
  always_comb begin
    if (feed_rd) begin
      rd_addr = {feed_ac_q, feed_next_q[PLAN_INDEX_W-1:0]};
    end else if (disc_rd) begin
      rd_addr = {disc_ac, disc_rd_index};
    end else begin
      rd_addr = {job_pick_ac, build_next_q[job_pick_ac][PLAN_INDEX_W-1:0]};
    end
  end

  // Feed the framer. A start reaches the framer in the cycle channel access gives it, so the PHY
  // request is registered in the edge that found the medium idle and no later CCA is missed.
  assign pln_frm_start_valid = feed_start_q || start_take;
  assign start_ac = start_take ? ca_agg_start.ac : feed_ac_q;

  always_comb begin
    pln_frm_start = '0;
    pln_frm_start.txvector = hdr_q[start_ac].info.txvector;
    pln_frm_start.txvector.sifs_start = start_take ? ca_agg_start.sifs_start : start_sifs_q;
    pln_frm_start.duration_us = hdr_q[start_ac].info.duration_us;
    pln_frm_start.ac = start_ac;
    pln_frm_start.txq = hdr_q[start_ac].info.txq;
    pln_frm_start.mpdus = hdr_q[start_ac].info.mpdus;
    pln_frm_start.gen = hdr_q[start_ac].setup_gen;
    pln_frm_start.held = start_take ? held[ca_agg_start.ac] : (feed_held_q || held[feed_ac_q]);
  end

  // Remember a hold that meets a start still waiting for the framer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_held_q <= 1'b0;
    end else if (start_take) begin
      feed_held_q <= held[ca_agg_start.ac];
    end else if (feed_start_q && held[feed_ac_q]) begin
      feed_held_q <= 1'b1;
    end
  end

  assign feed_stage = stage_q[feed_ac_q][feed_index_q];

  // Keep why a failed MPDU failed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_lost_q <= '0;
      key_late_q <= '0;
    end else if (bld_str_done_valid) begin
      key_lost_q[bld_str_done_ac][bld_str_done_index] <= bld_str_done_key_lost;
      key_late_q[bld_str_done_ac][bld_str_done_index] <= bld_str_done_key_late;
    end
  end
  // Hold back an MPDU of a continuation that the builder has not staged while the framer fills
  // its first words. A continuation starts a SIFS after its block ack, often before the short
  // MPDUs behind its first one are staged, and they would go out as zero-length delimiters and
  // be charged an attempt. Once the fill hold ends such an MPDU is sent as it is.
  assign feed_build_wait = start_sifs_q && frm_pln_fill_hold && (feed_stage == STAGE_WAIT);
  assign pln_frm_mpdu_valid = feed_rec_valid_q && (!feed_key_stale || return_in_ready) &&
                              !feed_build_wait;
  assign feed_take = pln_frm_mpdu_valid && frm_pln_mpdu_ready;

  // Send a staged MPDU built under an older generation of its slot as zero-length delimiters.
  // One never on air with its PN is left for retry and is built again, and one sent before is
  // dropped, because its PN belongs to the old key.
  assign feed_key_sent = feed_rec_q.on_air && feed_rec_q.key.pn_valid;

  always_comb begin
    pln_frm_mpdu = '0;
    pln_frm_mpdu.sn = feed_rec_q.sn;
    pln_frm_mpdu.mpdu_len = feed_rec_q.mpdu_len;
    pln_frm_mpdu.sec_words = feed_rec_q.sec_words;
    pln_frm_mpdu.retry = feed_rec_q.on_air;
    pln_frm_mpdu.first_block = block_q[feed_ac_q][feed_index_q];
    pln_frm_mpdu.status = (key_lost_q[feed_ac_q][feed_index_q] || feed_key_stale) ?
                          TXS_KEY_REPLACED : TXS_FETCH_ERROR;
    unique case (feed_stage)
      STAGE_DONE: begin
        if (!feed_key_stale) begin
          pln_frm_mpdu.state = MPDU_STAGED;
        end else begin
          pln_frm_mpdu.state = feed_key_sent ? MPDU_FAILED : MPDU_LATE;
        end
      end
      STAGE_FAILED: begin
        pln_frm_mpdu.state = key_late_q[feed_ac_q][feed_index_q] ? MPDU_LATE : MPDU_FAILED;
      end
      default: pln_frm_mpdu.state = MPDU_LATE;
    endcase
  end

  // Read the running plan's slot state. The read is registered, so a write to the slot in
  // this cycle or the last one counts as a changed generation too.
  assign agg_cry_frm_slot = hdr_q[feed_ac_q].key_slot;
  assign feed_write = cry_agg_key_write_valid && (cry_agg_key_write_slot == agg_cry_frm_slot);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_key_q   <= '0;
      feed_write_q <= 1'b0;
    end else begin
      feed_key_q   <= cry_agg_frm_state;
      feed_write_q <= feed_write;
    end
  end

  // Check plain data MPDUs too, so that none goes out plain once its slot has a key
  assign feed_key_stale = (feed_stage == STAGE_DONE) && hdr_q[feed_ac_q].key_data &&
                          ((feed_key_q.valid != sealed_q[feed_ac_q][feed_index_q]) ||
                           feed_write || feed_write_q ||
                           (feed_key_q.key_gen != gen_q[feed_ac_q][feed_index_q]));

  // Queue the blocks of each MPDU sent empty for its key, ahead of the discard walk
  assign feed_free_count = MPDU_BLOCK_W'((feed_rec_q.mpdu_len +
                                          MPDU_LEN_W'(STG_BLOCK_BYTES - 1 - 4)) >> BLOCK_BYTES_W);
  assign return_in_valid = feed_take && feed_key_stale;
  assign return_in = {feed_ac_q, block_q[feed_ac_q][feed_index_q], feed_free_count};

  clm_fifo #(
      .WIDTH(RETURN_W),
      .DEPTH(RETURN_DEPTH)
  ) u_return_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (return_in_valid),
      .in_ready (return_in_ready),
      .in_data  (return_in),
      .out_valid(return_out_valid),
      .out_ready(return_out_ready),
      .out_data (return_out),
      .count    (return_count)
  );

  assign {return_ac, return_block, return_blocks} = return_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_active_q <= 1'b0;
      feed_ac_q <= AC_BK;
      feed_start_q <= 1'b0;
      feed_next_q <= '0;
      feed_rec_valid_q <= 1'b0;
      feed_rd_pending_q <= 1'b0;
      feed_rec_q <= '0;
      feed_index_q <= '0;
    end else begin
      if (start_take) begin
        feed_active_q <= 1'b1;
        feed_ac_q <= ca_agg_start.ac;
        feed_start_q <= !frm_pln_start_ready;
        feed_next_q <= '0;
      end
      if (feed_start_q && frm_pln_start_ready) begin
        feed_start_q <= 1'b0;
      end
      feed_rd_pending_q <= feed_rd;
      if (feed_rd) begin
        feed_index_q <= feed_next_q[PLAN_INDEX_W-1:0];
        feed_next_q  <= feed_next_q + 7'd1;
      end
      // Drop a record read for a start that the framer gave back before taking it
      if (feed_rd_pending_q && feed_active_q && !frm_pln_requeue_valid) begin
        feed_rec_q <= pln_rec_t'(rd_data);
        feed_rec_valid_q <= 1'b1;
      end else if (feed_take || frm_pln_requeue_valid) begin
        feed_rec_valid_q <= 1'b0;
      end
      if (frm_pln_done_valid || frm_pln_requeue_valid) begin
        feed_active_q <= 1'b0;
      end
    end
  end

  // Name the MPDUs of the PPDU on air to the scoreboard
  clm_tx_plan_air u_air (
      .clk                (clk),
      .rst_n              (rst_n),
      .str_air_rec_valid  (pln_str_rec_wr_valid),
      .str_air_rec_ac     (pln_str_rec_wr_ac),
      .str_air_rec_slot   (pln_str_rec_wr_index),
      .str_air_rec_index  (pln_str_rec_wr.sn[WIN_W-1:0]),
      .str_air_start_valid(start_take),
      .str_air_start_ac   (ca_agg_start.ac),
      .str_air_start_txq  (hdr_q[ca_agg_start.ac].info.txq),
      .str_air_end_valid  (frm_pln_done_valid || frm_pln_requeue_valid),
      .str_tba_air_valid  (str_tba_air_valid),
      .str_tba_air_txq    (str_tba_air_txq),
      .str_tba_air_mask   (str_tba_air_mask)
  );

  // Start a plan that is built, waiting and not being discarded. The PHY start follows
  // channel access, because a plan built for a continuation may open a TXOP of its own.
  assign start_take = ca_agg_start_valid && built_q[ca_agg_start.ac] &&
                      !started_q[ca_agg_start.ac] && !stale_q[ca_agg_start.ac] && !feed_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_sifs_q <= 1'b0;
    end else if (start_take) begin
      start_sifs_q <= ca_agg_start.sifs_start;
    end
  end

  // Present build jobs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_rd_pending_q <= 1'b0;
      job_ac_q <= AC_BK;
      job_valid_q <= 1'b0;
      job_rec_q <= '0;
    end else begin
      job_rd_pending_q <= job_rd;
      if (job_rd) begin
        job_ac_q <= job_pick_ac;
      end
      if (job_rd_pending_q) begin
        job_valid_q <= 1'b1;
        job_rec_q   <= pln_rec_t'(rd_data);
      end else if (bld_str_job_ready || !str_bld_job_valid) begin
        job_valid_q <= 1'b0;
      end
    end
  end

  // Drop a job whose plan has gone or whose MPDU the framer has passed. A passed MPDU of a
  // protected plan still goes to the builder, which only takes its PN, so that PNs are taken
  // in plan order.
  assign str_bld_job_skip = (stage_q[job_ac_q][build_next_q[job_ac_q][PLAN_INDEX_W-1:0]] ==
                             STAGE_SKIPPED);
  assign str_bld_job_valid = job_valid_q && built_q[job_ac_q] && !stale_q[job_ac_q] &&
                             ((stage_q[job_ac_q][build_next_q[job_ac_q][PLAN_INDEX_W-1:0]] ==
                               STAGE_WAIT) ||
                              (str_bld_job_skip && hdr_q[job_ac_q].key_protect));
  assign str_bld_job_ac = job_ac_q;
  assign str_bld_job_index = build_next_q[job_ac_q][PLAN_INDEX_W-1:0];
  assign str_bld_job_rec = job_rec_q;
  assign str_bld_job_hdr = hdr_q[job_ac_q];

  // Keep the staged copy unless the framer passed the MPDU while it was fetched
  assign done_skipped = (stage_q[bld_str_done_ac][bld_str_done_index] == STAGE_SKIPPED) ||
                        (feed_take && (feed_ac_q == bld_str_done_ac) &&
                         (feed_index_q == bld_str_done_index));
  assign str_bld_done_keep = bld_str_done_ok && !done_skipped;

  // Tell the fetch stage which of its MPDUs the framer has passed
  assign str_bld_passed = stage_q[bld_str_busy_ac][bld_str_pass_index] == STAGE_SKIPPED;

  // Track plans and MPDU staging states
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_q <= '0;
      built_q <= '0;
      started_q <= '0;
      build_next_q <= '0;
      stage_q <= '0;
    end else begin
      if (pln_str_hdr_valid) begin
        hdr_q[pln_str_hdr_ac] <= pln_str_hdr;
        built_q[pln_str_hdr_ac] <= 1'b1;
        started_q[pln_str_hdr_ac] <= 1'b0;
        build_next_q[pln_str_hdr_ac] <= '0;
        stage_q[pln_str_hdr_ac] <= '0;
      end
      if (start_take) begin
        started_q[ca_agg_start.ac] <= 1'b1;
      end
      if (str_bld_job_valid && bld_str_job_ready) begin
        build_next_q[job_ac_q] <= build_next_q[job_ac_q] + 7'd1;
      end
      if (job_valid_q && !str_bld_job_valid) begin
        build_next_q[job_ac_q] <= build_next_q[job_ac_q] + 7'd1;
      end
      for (int unsigned a = 0; a < AC_NUM; a++) begin
        if (skip_mark[a]) begin
          for (int unsigned i = 0; i < PLAN_MPDUS; i++) begin
            if (stage_q[a][i] == STAGE_WAIT) begin
              stage_q[a][i] <= STAGE_SKIPPED;
            end
          end
        end
      end
      if (bld_str_done_valid && !done_skipped) begin
        stage_q[bld_str_done_ac][bld_str_done_index] <= bld_str_done_ok ? STAGE_DONE : STAGE_FAILED;
      end
      if (feed_take && (feed_stage == STAGE_WAIT)) begin
        stage_q[feed_ac_q][feed_index_q] <= STAGE_SKIPPED;
      end
      if (frm_pln_done_valid) begin
        built_q[feed_ac_q]   <= 1'b0;
        started_q[feed_ac_q] <= 1'b0;
      end
      // Offer again a non-HT plan whose start the framer gave back for a busy medium
      if (frm_pln_requeue_valid) begin
        started_q[feed_ac_q] <= 1'b0;
      end
      if (disc_finish) begin
        built_q[disc_ac] <= 1'b0;
      end
    end
  end

  // Mark a waiting plan of the merged queue stale, offered or not, when the merge failed an
  // MPDU. A failing merge that meets a plan still being planned after its retries were read marks
  // that plan stale as soon as it is written, and so does a plan whose session entry was
  // written between the planner's table read and its retry read. A plan started in the merge cycle goes on unchanged.
  // A waiting plan is also marked once the first of its MPDUs is past its lifetime, because the
  // lifetime sweep can take thousands of cycles to reach it. While a session entry write is held,
  // every plan of that session is marked, one written meanwhile or given back by the framer too.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tsf_us_q <= '0;
    end else begin
      tsf_us_q <= ca_str_tsf_us;
    end
  end

  always_comb begin
    for (int unsigned a = 0; a < AC_NUM; a++) begin
      logic [15:0] age;
      age = tsf_us_q - hdr_q[a].expiry_us;
      expire_hit[a] = built_q[a] && !started_q[a] && !stale_q[a] && hdr_q[a].expiry_valid &&
                      !age[15] && !(start_take && (ca_agg_start.ac == ac_e'(a)));
      merge_hit[a] = tba_agg_merge_valid && tba_agg_merge_failed && built_q[a] &&
                     !started_q[a] && !stale_q[a] &&
                     (hdr_q[a].info.txq == tba_agg_merge) &&
                     !(start_take && (ca_agg_start.ac == ac_e'(a)));
      key_hit[a] = cry_agg_key_write_valid && built_q[a] && !started_q[a] && !stale_q[a] &&
                   hdr_q[a].key_data &&
                   (hdr_q[a].key_slot == cry_agg_key_write_slot) &&
                   !(start_take && (ca_agg_start.ac == ac_e'(a)));
      hold_hit[a] = held[a] && built_q[a] && !started_q[a] && !stale_q[a] &&
                    !(start_take && (ca_agg_start.ac == ac_e'(a)));
      requeue_hit[a] = frm_pln_requeue_valid && frm_pln_requeue_stale && (feed_ac_q == ac_e'(a));
      skip_mark[a] = merge_hit[a] || key_hit[a] || expire_hit[a] || hold_hit[a] || requeue_hit[a];
      stale_set[a] = skip_mark[a] ||
                     (pln_str_hdr_valid && (pln_str_hdr_ac == ac_e'(a)) &&
                      (pending_failed_q[a] || key_pending_q[a] || pln_str_setup_stale ||
                       sess_held(reg_str_sess_hold, pln_str_hdr.info.txq) ||
          ((merge_busy_failed || cry_agg_key_write_valid) && (pln_str_busy_ac == ac_e'(a)))));
    end
  end

  // A key write marks a waiting plan of its slot stale, so that MPDUs staged under the old key
  // are built again. A plan being planned is marked when it is written, whatever its slot.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_pending_q <= '0;
    end else begin
      for (int unsigned a = 0; a < AC_NUM; a++) begin
        if (pln_str_hdr_valid && (pln_str_hdr_ac == ac_e'(a))) begin
          key_pending_q[a] <= 1'b0;
        end else if (cry_agg_key_write_valid && pln_str_busy && (pln_str_busy_ac == ac_e'(a))) begin
          key_pending_q[a] <= 1'b1;
        end else if (!pln_str_busy) begin
          key_pending_q[a] <= 1'b0;
        end
      end
    end
  end

  assign merge_busy_hit = tba_agg_merge_valid && pln_str_busy &&
                          (pln_str_busy_txq == tba_agg_merge);
  assign merge_busy_failed = merge_busy_hit && tba_agg_merge_failed;

  // Plan again, instead of reporting empty, a session whose window moved while it was planned.
  // Channel access would otherwise drop the session from its list for good, because the merge
  // event reached it while the session was still listed.
  assign replan = pln_str_empty_valid && (pending_q[pln_str_empty_ac] || pln_str_setup_stale ||
                  (merge_busy_hit && (pln_str_busy_ac == pln_str_empty_ac)));
  assign agg_ca_plan_empty_valid = pln_str_empty_valid && !replan;
  assign agg_ca_plan_empty = pln_str_empty_ac;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q <= '0;
      pending_q <= '0;
      pending_failed_q <= '0;
      rebuild_q <= '0;
    end else begin
      for (int unsigned a = 0; a < AC_NUM; a++) begin
        if (stale_set[a]) begin
          stale_q[a]   <= 1'b1;
          rebuild_q[a] <= 1'b1;
        end
        if (pln_str_hdr_valid && (pln_str_hdr_ac == ac_e'(a))) begin
          pending_q[a] <= 1'b0;
          pending_failed_q[a] <= 1'b0;
        end else if (merge_busy_hit && (pln_str_busy_ac == ac_e'(a))) begin
          pending_q[a] <= 1'b1;
          if (tba_agg_merge_failed) begin
            pending_failed_q[a] <= 1'b1;
          end
        end else if (!pln_str_busy) begin
          pending_q[a] <= 1'b0;
          pending_failed_q[a] <= 1'b0;
        end
      end
      if (disc_finish) begin
        stale_q[disc_ac] <= 1'b0;
      end
      if (replan) begin
        rebuild_q[pln_str_empty_ac] <= 1'b1;
      end
      if (pln_str_rebuild_taken) begin
        rebuild_q[pln_str_rebuild_ac] <= 1'b0;
      end
    end
  end

  // Ask for the plan again with the request that built it, ahead of channel access, which may
  // still wait for the plan it asked for
  assign str_pln_rebuild = rebuild_q;

  // Await the merge of the response to a session PPDU, or of its timeout. A sweep merge of the
  // session that lands first does not end the wait. Any later start ends it, so a merge that
  // never comes (a session torn down meanwhile) holds nothing for long.
  assign await_hit = tba_agg_merge_valid && tba_agg_merge_answer && (tba_agg_merge == await_txq_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      await_q <= 1'b0;
      await_ac_q <= AC_BK;
      await_txq_q <= '0;
    end else begin
      // A non-HT PPDU that the framer did not start has no answer to wait for
      if (frm_pln_done_valid && !frm_pln_done_withdrawn &&
          hdr_q[feed_ac_q].info.txq.is_session) begin
        await_q <= 1'b1;
        await_ac_q <= feed_ac_q;
        await_txq_q <= hdr_q[feed_ac_q].info.txq;
      end else if (await_hit || start_take) begin
        await_q <= 1'b0;
      end
    end
  end

  // Await the merge of the answer to every category ring PPDU, whether the frame solicits a
  // response or not, and end the wait only at that merge. Every ring PPDU that ends on air is
  // answered by exactly one bitmap or timeout merge of its ring, also after a restart of the
  // ring, so a wait never outlives it. A non-HT PPDU that was not started has no answer and
  // sets no wait.
  assign ring_wait_set = frm_pln_done_valid && !frm_pln_done_withdrawn &&
                         !hdr_q[feed_ac_q].info.txq.is_session;
  assign ring_wait_end = tba_agg_merge_valid && tba_agg_merge_answer && !tba_agg_merge.is_session;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_wait_q <= '0;
    end else begin
      for (int unsigned r = 0; r < AC_NUM; r++) begin
        if (ring_wait_set && (hdr_q[feed_ac_q].info.txq.session[1:0] == 2'(r))) begin
          ring_wait_q[r] <= 1'b1;
        end else if (ring_wait_end && (tba_agg_merge.session[1:0] == 2'(r))) begin
          ring_wait_q[r] <= 1'b0;
        end
      end
    end
  end

  // Tell channel access that a plan of the category is on its way: a merge is awaited, a stale
  // plan is discarded or asked for again, the planner works for the category, or the first MPDU
  // of a new plan is not yet staged. The hold also covers the first cycle of an offer, because
  // channel access registers the plan's summary before it decides on a continuation.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered_q <= '0;
    end else begin
      offered_q <= agg_ca_plan_valid;
    end
  end

  always_comb begin
    for (int unsigned a = 0; a < AC_NUM; a++) begin
      agg_ca_plan_hold[a] = (await_q && (await_ac_q == ac_e'(a))) || ring_wait_q[a] ||
                            stale_q[a] || rebuild_q[a] ||
                            (pln_str_active && (pln_str_busy_ac == ac_e'(a))) ||
                            (built_q[a] && !started_q[a] && (stage_q[a][0] == STAGE_WAIT)) ||
                            (agg_ca_plan_valid[a] && !offered_q[a]);
    end
  end

  // Discard stale plans
  clm_tx_plan_discard u_discard (
      .clk                (clk),
      .rst_n              (rst_n),
      .str_dsc_stale      (stale_q),
      .str_dsc_mpdus      (hdr_q[disc_ac].info.mpdus),
      .str_dsc_txq        (hdr_q[disc_ac].info.txq),
      .str_dsc_gen        (hdr_q[disc_ac].setup_gen),
      .str_dsc_stage      (stage_q[disc_ac][disc_index]),
      .str_dsc_block      (block_q[disc_ac][disc_index]),
      .str_dsc_feed_rd    (feed_rd),
      .dsc_str_rd         (disc_rd),
      .dsc_str_rd_index   (disc_rd_index),
      .str_dsc_rd_rec     (pln_rec_t'(rd_data)),
      .dsc_str_finish     (disc_finish),
      .dsc_str_ac         (disc_ac),
      .dsc_str_index      (disc_index),
      .bld_str_busy       (bld_str_busy),
      .bld_str_busy_ac    (bld_str_busy_ac),
      .str_tba_event_valid(str_tba_event_valid),
      .tba_str_event_ready(tba_str_event_ready),
      .str_tba_event      (str_tba_event),
      .dsc_str_free_valid (disc_free_valid),
      .str_dsc_free_ready (disc_free_ready),
      .dsc_str_free_ac    (disc_free_ac),
      .dsc_str_free_block (disc_free_block),
      .dsc_str_free_count (disc_free_count)
  );

  // Return chains, those of MPDUs sent empty first
  assign return_out_ready = bld_str_free_ready;
  assign disc_free_ready = bld_str_free_ready && !return_out_valid;
  assign str_bld_free_valid = return_out_valid || disc_free_valid;
  assign str_bld_free_ac = return_out_valid ? return_ac : disc_free_ac;
  assign str_bld_free_block = return_out_valid ? return_block : disc_free_block;
  assign str_bld_free_count = return_out_valid ? return_blocks : disc_free_count;

  // Remember the first block and the key generation of each staged MPDU
  always_ff @(posedge clk) begin
    if (bld_str_done_valid) begin
      block_q[bld_str_done_ac][bld_str_done_index]  <= bld_str_done_block;
      sealed_q[bld_str_done_ac][bld_str_done_index] <= bld_str_done_sealed;
      gen_q[bld_str_done_ac][bld_str_done_index]    <= bld_str_done_key_gen;
    end
  end

endmodule
