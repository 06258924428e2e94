// Transmit aggregator checker

module clm_tx_agg_chk
  import clm_pkg::*;
  import clm_tx_agg_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           agg_stg_wr_valid,
    input logic                           stg_agg_wr_ready,
    input stg_tx_addr_t                   agg_stg_wr_addr,
    input logic         [           63:0] agg_stg_wr_data,
    input logic                           agg_stg_alloc_valid,
    input logic                           stg_agg_alloc_ready,
    input logic                           agg_dma_desc_req_valid,
    input logic                           dma_agg_desc_req_ready,
    input desc_req_t                      agg_dma_desc_req,
    input logic                           dma_agg_desc_valid,
    input logic                           owner_out_valid,
    input logic                           agg_dma_data_req_valid,
    input logic                           dma_agg_data_req_ready,
    input data_req_t                      agg_dma_data_req,
    input logic                           agg_at_req_valid,
    input logic                           at_agg_req_ready,
    input at_req_t                        agg_at_req,
    input logic                           agg_tba_plan_req_valid,
    input logic                           tba_agg_plan_req_ready,
    input logic                           frm_bld_free_valid,
    input logic                           bld_free_valid,
    input logic                           free_bld_ready,
    input logic                           bld_done_valid,
    input logic                           bld_failed,
    input logic                           bld_pn_only,
    input logic         [MPDU_WORD_W-1:0] bld_words,
    input logic         [ MPDU_LEN_W-1:0] bld_mpdu_len,
    input logic         [     AC_NUM-1:0] agg_ca_plan_valid,
    input logic                           ca_agg_plan_req_valid,
    input logic                           agg_ca_plan_req_ready,
    input plan_req_t                      ca_agg_plan_req,
    input logic                           reg_agg_tbl_rd_valid,
    input logic                           agg_reg_tbl_rd_ready,
    input logic                           agg_reg_tbl_rd_valid,
    input logic         [ TBL_DATA_W-1:0] agg_reg_tbl_rd_data,
    input logic                           sta_rd_planner,
    input logic                           sta_rd_register,
    input logic                           sn_clear,
    input logic                           sn_write_back,
    input logic                           queue_pln_rd,
    input logic         [$clog2(QUEUES)-1:0] queue_pln_rd_index,
    input logic                           queue_pln_wr,
    input logic                           queue_sweep_rd,
    input logic                           queue_sweep_wr,
    input logic         [$clog2(QUEUES)-1:0] queue_sweep_wr_index,
    input logic                           lookup_wait,
    input logic                           lookup_rsp_valid,
    input logic                           lookup_ctrl_valid,
    input logic                           lookup_ready,
    input logic         [     AC_NUM-1:0] plan_stale,
    input logic         [     AC_NUM-1:0] plan_started,
    input logic         [     AC_NUM-1:0] agg_ca_plan_hold,
    input logic                           agg_tba_event_valid,
    input tba_event_t                     agg_tba_event,
    input logic                           tba_agg_event_ready,
    input logic                           frm_tba_event_valid,
    input logic                           feed_take,
    input logic                           feed_key_stale,
    input mpdu_state_e                    feed_state,
    input logic                           disc_free_valid,
    input logic                           disc_free_ready,
    input logic         [            2:0] return_count,
    input logic                           agg_ca_txend_valid,
    input tx_end_t                        agg_ca_txend,
    input logic                           answer_await
);

  // Held requests stay stable until taken
  assert property (@(posedge clk) disable iff (!rst_n)
                   agg_stg_wr_valid && !stg_agg_wr_ready |=>
                   agg_stg_wr_valid && $stable(
      agg_stg_wr_addr
  ) && $stable(
      agg_stg_wr_data
  ))
  else $error("staging write changed while held");

  assert property (@(posedge clk) disable iff (!rst_n)
                   agg_stg_alloc_valid && !stg_agg_alloc_ready |=> agg_stg_alloc_valid)
  else $error("block request withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n)
                   agg_dma_desc_req_valid && !dma_agg_desc_req_ready |=>
                   agg_dma_desc_req_valid && $stable(
      agg_dma_desc_req
  ))
  else $error("descriptor request changed while held");

  // A re-read of a planned MPDU names its slots
  assert property (@(posedge clk) disable iff (!rst_n)
                   agg_dma_desc_req_valid && agg_dma_desc_req.planned |-> agg_dma_desc_req.refetch)
  else $error("planned descriptor read without its index");

  assert property (@(posedge clk) disable iff (!rst_n)
                   agg_dma_data_req_valid && !dma_agg_data_req_ready |=>
                   agg_dma_data_req_valid && $stable(
      agg_dma_data_req
  ))
  else $error("data request changed while held");

  assert property (@(posedge clk) disable iff (!rst_n)
                   agg_at_req_valid && !at_agg_req_ready |=>
                   agg_at_req_valid && $stable(
      agg_at_req
  ))
  else $error("air-time request changed while held");

  assert property (@(posedge clk) disable iff (!rst_n)
                   agg_tba_plan_req_valid && !tba_agg_plan_req_ready |=> agg_tba_plan_req_valid)
  else $error("scoreboard request withdrawn");

  // Every descriptor answer belongs to a request
  assert property (@(posedge clk) disable iff (!rst_n) dma_agg_desc_valid |-> owner_out_valid)
  else $error("descriptor answer without a request");

  // Block returns never collide
  assert property (@(posedge clk) disable iff (!rst_n)
                   bld_free_valid && free_bld_ready |-> !frm_bld_free_valid)
  else $error("two block returns in one cycle");

  // A built MPDU fills exactly its planned length. A job for an MPDU the framer has passed
  // only takes its PN, so it writes no staging word.
  assert property (@(posedge clk) disable iff (!rst_n)
                   bld_done_valid && !bld_failed && !bld_pn_only |->
                   (32'(bld_words) == ((32'(bld_mpdu_len) - 32'd4 + 32'd7) >> 3)))
  else $error("built MPDU length differs from its plan");

  assert property (@(posedge clk) disable iff (!rst_n)
                   bld_done_valid && bld_pn_only |-> (bld_words == '0))
  else $error("PN-only build job wrote staging words");

  // A ready plan is never planned again before it is sent
  assert property (@(posedge clk) disable iff (!rst_n)
                   ca_agg_plan_req_valid && agg_ca_plan_req_ready |->
                   !agg_ca_plan_valid[ca_agg_plan_req.ac])
  else $error("plan request for a category with a ready plan");

  // Every station read taken is answered in the next cycle, and only then
  assert property (@(posedge clk) disable iff (!rst_n)
                   reg_agg_tbl_rd_valid && agg_reg_tbl_rd_ready |=> agg_reg_tbl_rd_valid)
  else $error("station read not answered in the next cycle");

  assert property (@(posedge clk) disable iff (!rst_n) agg_reg_tbl_rd_valid |-> $past(
      reg_agg_tbl_rd_valid && agg_reg_tbl_rd_ready
  ))
  else $error("station read answer without a request");

  // Answer the control-frame address read in the next cycle
  assert property (@(posedge clk) disable iff (!rst_n) lookup_wait |-> lookup_rsp_valid)
  else $error("control-frame address read not answered");

  // Offer an RTS or BlockAckReq to the framer only with its address
  assert property (@(posedge clk) disable iff (!rst_n) lookup_ctrl_valid |-> lookup_ready)
  else $error("control frame offered before its address lookup");

  // A plan marked for rebuild is never offered or started
  assert property (@(posedge clk) disable iff (!rst_n) (plan_stale & agg_ca_plan_valid) == '0)
  else $error("stale plan offered to channel access");

  assert property (@(posedge clk) disable iff (!rst_n) (plan_stale & plan_started) == '0)
  else $error("stale plan started");

  // Hold channel access off a category while its plan is rebuilt
  assert property (@(posedge clk) disable iff (!rst_n) (plan_stale & ~agg_ca_plan_hold) == '0)
  else $error("stale plan without a hold");

  // Only the framer reports while the scoreboard queue is short of room
  assert property (@(posedge clk) disable iff (!rst_n)
                   agg_tba_event_valid && !tba_agg_event_ready |-> frm_tba_event_valid)
  else $error("planner event while the scoreboard queue is short of room");

  // Only a discarded plan reports unsent MPDUs, and never while the framer reports
  assert property (@(posedge clk) disable iff (!rst_n)
                   agg_tba_event_valid && (agg_tba_event.kind == TBA_EV_UNSENT) |->
                   !frm_tba_event_valid && (plan_stale != '0))
  else $error("unsent report outside a discard");

  // A staged MPDU sealed under an older key generation never goes out as staged
  assert property (@(posedge clk) disable iff (!rst_n)
                   feed_take && feed_key_stale |-> (feed_state != MPDU_STAGED))
  else $error("MPDU of a replaced key sent as staged");

  // A data PPDU that was not started has no answer to wait for
  assert property (@(posedge clk) disable iff (!rst_n)
                   agg_ca_txend_valid && agg_ca_txend.withdrawn && !agg_ca_txend.ctrl |=>
                   !answer_await)
  else $error("answer awaited after a PPDU that was not started");

  // A discarded plan's chain stays offered until the walk takes it
  assert property (@(posedge clk) disable iff (!rst_n)
                   disc_free_valid && !disc_free_ready |=> disc_free_valid)
  else $error("discard chain withdrawn");

  // The queue of chains sent empty never holds more than its four entries
  assert property (@(posedge clk) disable iff (!rst_n) return_count <= 3'd4)
  else $error("chain return queue overflow");

  // Bits above the station entry read as zero
  assert property (@(posedge clk) disable iff (!rst_n)
                   agg_reg_tbl_rd_valid |->
                   (agg_reg_tbl_rd_data[TBL_DATA_W-1:$bits(
      sta_entry_t
  )] == '0))
  else $error("station read data above the entry");

  // The station read port and the counter write port are never asked twice at once
  assert property (@(posedge clk) disable iff (!rst_n) !(sta_rd_planner && sta_rd_register))
  else $error("planner and register station reads collide");

  assert property (@(posedge clk) disable iff (!rst_n) !(sn_clear && sn_write_back))
  else $error("SN counter clear meets a write-back");

  // The stamp sweep of the queue table yields both ports to the planner
  assert property (@(posedge clk) disable iff (!rst_n) !(queue_sweep_rd && queue_pln_rd))
  else $error("queue sweep read meets a planner read");

  assert property (@(posedge clk) disable iff (!rst_n) !(queue_sweep_wr && queue_pln_wr))
  else $error("queue sweep write meets a planner write");

  assert property (@(posedge clk) disable iff (!rst_n)
                   queue_sweep_wr && queue_pln_rd |-> (queue_sweep_wr_index != queue_pln_rd_index))
  else $error("queue sweep write lands on the entry the planner reads");

endmodule

bind clm_tx_agg clm_tx_agg_chk u_tx_agg_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .agg_stg_wr_valid      (agg_stg_wr_valid),
    .stg_agg_wr_ready      (stg_agg_wr_ready),
    .agg_stg_wr_addr       (agg_stg_wr_addr),
    .agg_stg_wr_data       (agg_stg_wr_data),
    .agg_stg_alloc_valid   (agg_stg_alloc_valid),
    .stg_agg_alloc_ready   (stg_agg_alloc_ready),
    .agg_dma_desc_req_valid(agg_dma_desc_req_valid),
    .dma_agg_desc_req_ready(dma_agg_desc_req_ready),
    .agg_dma_desc_req      (agg_dma_desc_req),
    .dma_agg_desc_valid    (dma_agg_desc_valid),
    .owner_out_valid       (owner_out_valid),
    .agg_dma_data_req_valid(agg_dma_data_req_valid),
    .dma_agg_data_req_ready(dma_agg_data_req_ready),
    .agg_dma_data_req      (agg_dma_data_req),
    .agg_at_req_valid      (agg_at_req_valid),
    .at_agg_req_ready      (at_agg_req_ready),
    .agg_at_req            (agg_at_req),
    .agg_tba_plan_req_valid(agg_tba_plan_req_valid),
    .tba_agg_plan_req_ready(tba_agg_plan_req_ready),
    .frm_bld_free_valid    (frm_bld_free_valid),
    .bld_free_valid        (bld_free_valid),
    .free_bld_ready        (free_bld_ready),
    .bld_done_valid        (bld_str_done_valid),
    .bld_failed            (u_build.failed_q),
    .bld_pn_only           (u_build.skip_q),
    .bld_words             (u_build.u_write.word_count_q),
    .bld_mpdu_len          (u_build.rec_q.mpdu_len),
    .agg_ca_plan_valid     (agg_ca_plan_valid),
    .ca_agg_plan_req_valid (ca_agg_plan_req_valid),
    .agg_ca_plan_req_ready (agg_ca_plan_req_ready),
    .ca_agg_plan_req       (ca_agg_plan_req),
    .reg_agg_tbl_rd_valid  (reg_agg_tbl_rd_valid),
    .agg_reg_tbl_rd_ready  (agg_reg_tbl_rd_ready),
    .agg_reg_tbl_rd_valid  (agg_reg_tbl_rd_valid),
    .agg_reg_tbl_rd_data   (agg_reg_tbl_rd_data),
    .sta_rd_planner        (u_plan.u_tables.pln_tbl_sta_rd_valid),
    .sta_rd_register       (u_plan.u_tables.pln_tbl_reg_rd_valid),
    .sn_clear              (u_plan.u_record.u_sn.station_new),
    .sn_write_back         (u_plan.u_record.u_sn.spend_q && u_plan.u_record.u_sn.qos_q),
    .queue_pln_rd          (u_plan.u_tables.pln_tbl_queue_rd_valid),
    .queue_pln_rd_index    (u_plan.u_tables.pln_tbl_queue_rd_index),
    .queue_pln_wr          (u_plan.u_tables.pln_tbl_queue_wr_valid),
    .queue_sweep_rd        (u_plan.u_tables.sweep_rd),
    .queue_sweep_wr        (u_plan.u_tables.sweep_wr),
    .queue_sweep_wr_index  (u_plan.u_tables.sweep_hold_index_q),
    .lookup_wait           (u_lookup.lookup_wait_q),
    .lookup_rsp_valid      (plan_tbl_rd_rsp_valid),
    .lookup_ctrl_valid     (ca_ctrl_valid),
    .lookup_ready          (u_lookup.lookup_done_q),
    .plan_stale            (u_store.stale_q),
    .plan_started          (u_store.started_q),
    .agg_ca_plan_hold      (agg_ca_plan_hold),
    .agg_tba_event_valid   (agg_tba_event_valid),
    .agg_tba_event         (agg_tba_event),
    .tba_agg_event_ready   (tba_agg_event_ready),
    .frm_tba_event_valid   (frm_tba_event_valid),
    .feed_take             (u_store.feed_take),
    .feed_key_stale        (u_store.feed_key_stale),
    .feed_state            (u_store.pln_frm_mpdu.state),
    .disc_free_valid       (u_store.disc_free_valid),
    .disc_free_ready       (u_store.disc_free_ready),
    .return_count          (u_store.return_count),
    .agg_ca_txend_valid    (agg_ca_txend_valid),
    .agg_ca_txend          (agg_ca_txend),
    .answer_await          (u_store.await_q)
);
