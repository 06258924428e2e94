// MPDU builder checker

module clm_tx_build_chk
  import clm_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     agg_cry_pn_req_valid,
    input logic                                     cry_agg_pn_req_ready,
    input logic                    [KEY_SLOT_W-1:0] agg_cry_pn_req_slot,
    input logic                                     cry_agg_pn_valid,
    input logic                                     pn_wait,
    input logic                                     agg_cry_tx_valid,
    input logic                                     cry_agg_tx_ready,
    input clm_crypto_pkg::cry_in_t                  agg_cry_tx,
    input logic                                     cry_bld_tx_valid,
    input logic                                     bld_cry_tx_ready,
    input logic                                     protect_on,
    input logic                                     agg_tba_key_valid,
    input logic                                     tba_agg_key_ready,
    input tba_key_t                                 agg_tba_key,
    input logic                                     pack_in_valid,
    input logic                    [           191:0] acc,
    input logic                                     fetch_job_take,
    input logic                                     fetch_in_flight,
    input logic                                     fetch_same_plan,
    input logic                                     fetch_desc_push,
    input logic                                     fetch_desc_room,
    input logic                                     fetch_buf_push,
    input logic                                     fetch_buf_room,
    input logic                                     fetch_answer_last,
    input logic                                     fetch_read_known,
    input logic                                     fetch_fate_push,
    input logic                                     fetch_fate_room,
    input logic                                     fetch_land_job_known,
    input logic                                     fetch_land_job_room,
    input logic                                     fetch_land_job_push,
    input logic                                     data_take,
    input logic                                     fate_dropped,
    input logic                                     fate_valid,
    input logic                                     desc_req_valid,
    input logic                                     desc_req_ready,
    input desc_req_t                                desc_req,
    input logic                    [             4:0] acc_len,
    input logic                                     pack_last_seen,
    input logic                                     job_take,
    input logic                                     job_skip,
    input logic                                     job_protect,
    input logic                                     done_valid,
    input logic                                     done_key_lost,
    input logic                                     done_failed
);

  // Held requests stay stable until taken
  a_pn_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    agg_cry_pn_req_valid && !cry_agg_pn_req_ready |=>
      agg_cry_pn_req_valid && $stable(
      agg_cry_pn_req_slot
  ));

  a_engine_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    agg_cry_tx_valid && !cry_agg_tx_ready |=> agg_cry_tx_valid && $stable(
      agg_cry_tx
  ));

  a_key_record_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    agg_tba_key_valid && !tba_agg_key_ready |=> agg_tba_key_valid && $stable(
      agg_tba_key
  ));

  // A PN answer comes only for the builder's one take
  a_pn_answer_awaited :
  assert property (@(posedge clk) disable iff (!rst_n) cry_agg_pn_valid |-> pn_wait);

  // Engine output is taken only for a protected MPDU
  a_engine_out_protected :
  assert property (@(posedge clk) disable iff (!rst_n) bld_cry_tx_ready |-> protect_on);

  a_engine_in_protected :
  assert property (@(posedge clk) disable iff (!rst_n) agg_cry_tx_valid |-> protect_on);

  // Nothing is packed past the last beat of an MPDU
  a_pack_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) pack_in_valid |-> !pack_last_seen);

  // The accumulator holds zeros above its length
  a_acc_tail_zero :
  assert property (@(posedge clk) disable iff (!rst_n) (acc >> (8 * acc_len)) == '0);

  // Jobs fetched ahead belong to the plan and category already in flight
  a_fetch_one_plan :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_job_take && fetch_in_flight |-> fetch_same_plan);

  // Reservations keep the landing queues from filling, so answers are never held for room
  a_fetch_desc_room :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_desc_push |-> fetch_desc_room);

  a_fetch_buf_room :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_buf_push |-> fetch_buf_room);

  a_fetch_answer_asked :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_answer_last |-> fetch_read_known);

  a_fetch_fate_room :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_fate_push |-> fetch_fate_room);

  a_fetch_land_job_room :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_land_job_push |-> fetch_land_job_room);

  a_fetch_land_job_known :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_desc_push |-> fetch_land_job_known);

  // Buffer data is taken only for a request that was sent
  a_data_sent :
  assert property (@(posedge clk) disable iff (!rst_n) data_take |-> fate_valid && !fate_dropped);

  // A descriptor read stays offered until taken, and reads at most one MPDU's worth
  a_fetch_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_req_valid && !desc_req_ready |=> desc_req_valid && $stable(
      desc_req
  ));

  a_fetch_read_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_req_valid |-> desc_req.count != '0 && desc_req.count <= 4'd8);

  // Only protected plans hand over MPDUs the framer has passed
  a_skip_protected :
  assert property (@(posedge clk) disable iff (!rst_n) job_take && job_skip |-> job_protect);

  // An MPDU dropped for its key is reported failed
  a_key_lost_failed :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid && done_key_lost |-> done_failed);

endmodule

bind clm_tx_build clm_tx_build_chk u_tx_build_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .agg_cry_pn_req_valid(agg_cry_pn_req_valid),
    .cry_agg_pn_req_ready(cry_agg_pn_req_ready),
    .agg_cry_pn_req_slot (agg_cry_pn_req_slot),
    .cry_agg_pn_valid    (cry_agg_pn_valid),
    .pn_wait             (state_q == BD_PN_WAIT),
    .agg_cry_tx_valid    (agg_cry_tx_valid),
    .cry_agg_tx_ready    (cry_agg_tx_ready),
    .agg_cry_tx          (agg_cry_tx),
    .cry_bld_tx_valid    (cry_bld_tx_valid),
    .bld_cry_tx_ready    (bld_cry_tx_ready),
    .protect_on          (protect_on),
    .agg_tba_key_valid   (agg_tba_key_valid),
    .tba_agg_key_ready   (tba_agg_key_ready),
    .agg_tba_key         (agg_tba_key),
    .pack_in_valid       (pack_in_valid),
    .acc                 (acc_q),
    .fetch_job_take      (u_fetch.job_take),
    .fetch_in_flight     (u_fetch.in_flight),
    .fetch_same_plan     ((str_bld_job_ac == u_fetch.ac_q) && (str_bld_job_hdr == u_fetch.hdr_q)),
    .fetch_desc_push     (u_fetch.land_valid),
    .fetch_desc_room     (u_fetch.desc_in_ready),
    .fetch_buf_push      (u_fetch.buf_valid),
    .fetch_buf_room      (u_fetch.buf_in_ready),
    .fetch_answer_last   (dma_bld_desc_valid && dma_bld_desc.last && !bld_dma_desc_hold),
    .fetch_read_known    (u_fetch.read_valid),
    .fetch_fate_push     (u_fetch.buf_pop),
    .fetch_fate_room     (u_fetch.fate_in_ready),
    .fetch_land_job_known(u_fetch.land_job_valid),
    .fetch_land_job_room (u_fetch.land_job_in_ready),
    .fetch_land_job_push (u_fetch.land_job_push),
    .data_take           (dma_agg_data_valid && agg_dma_data_ready),
    .fate_dropped        (fate_dropped),
    .fate_valid          (fate_valid),
    .desc_req_valid      (bld_dma_desc_req_valid),
    .desc_req_ready      (dma_bld_desc_req_ready),
    .desc_req            (bld_dma_desc_req),
    .acc_len             (acc_len_q),
    .pack_last_seen      (u_write.u_pack.last_seen_q),
    .job_take            (job_take),
    .job_skip            (job.skip),
    .job_protect         (fetch_hdr.key_protect),
    .done_valid          (bld_str_done_valid),
    .done_key_lost       (bld_str_done_key_lost),
    .done_failed         (!bld_str_done_ok)
);
