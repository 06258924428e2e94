// Transmit aggregator

module clm_tx_agg
  import clm_pkg::*;
  import clm_tx_agg_pkg::*;
#(
    parameter bit SMALL_BUILD = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input cfg_t reg_all_cfg,
    input logic [15:0] ca_agg_tsf_us,

    // Tables
    input  logic                      reg_agg_tbl_wr_valid,
    output logic                      agg_reg_tbl_wr_ready,
    input  tbl_wr_t                   reg_agg_tbl_wr,
    input  sess_hold_t                reg_agg_sess_hold,
    input  logic                      reg_agg_tbl_rd_valid,
    input  logic    [TBL_INDEX_W-1:0] reg_agg_tbl_rd_index,
    output logic                      agg_reg_tbl_rd_ready,
    output logic                      agg_reg_tbl_rd_valid,
    output logic    [ TBL_DATA_W-1:0] agg_reg_tbl_rd_data,

    // Channel access
    input  logic                     ca_agg_plan_req_valid,
    output logic                     agg_ca_plan_req_ready,
    input  plan_req_t                ca_agg_plan_req,
    output logic        [AC_NUM-1:0] agg_ca_plan_valid,
    output plan_info_t  [AC_NUM-1:0] agg_ca_plan_info,
    output logic                     agg_ca_plan_empty_valid,
    output ac_e                      agg_ca_plan_empty,
    output logic        [AC_NUM-1:0] agg_ca_plan_hold,
    input  logic                     ca_agg_start_valid,
    input  plan_start_t              ca_agg_start,
    input  logic                     ca_agg_ctrl_valid,
    output logic                     agg_ca_ctrl_ready,
    input  ctrl_frame_t              ca_agg_ctrl,
    input  logic                     ca_agg_sifs_late,
    input  logic                     ca_agg_slot_late,
    output logic                     agg_ca_txend_valid,
    output tx_end_t                  agg_ca_txend,

    // Response generator
    input  logic        rsp_agg_ctrl_valid,
    output logic        agg_rsp_ctrl_ready,
    input  ctrl_frame_t rsp_agg_ctrl,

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
    output logic       agg_tba_event_valid,
    output tba_event_t agg_tba_event,
    input  logic       tba_agg_event_ready,
    input  logic       tba_agg_event_idle,
    output logic                agg_tba_air_valid,
    output queue_t              agg_tba_air_txq,
    output logic [WIN_SIZE-1:0] agg_tba_air_mask,
    input  logic       tba_agg_merge_valid,
    input  logic       tba_agg_merge_failed,
    input  logic       tba_agg_merge_answer,
    input  queue_t     tba_agg_merge,
    input  logic       dma_agg_ring_restart_valid,
    input  logic [1:0] dma_agg_ring_restart_ring,

    // Host DMA
    output logic      agg_dma_desc_req_valid,
    input  logic      dma_agg_desc_req_ready,
    output desc_req_t agg_dma_desc_req,
    input  logic      dma_agg_desc_valid,
    output logic      agg_dma_desc_ready,
    input  desc_rsp_t dma_agg_desc,
    output logic      agg_dma_data_req_valid,
    input  logic      dma_agg_data_req_ready,
    output data_req_t agg_dma_data_req,
    input  logic      dma_agg_data_valid,
    output logic      agg_dma_data_ready,
    input  data_rsp_t dma_agg_data,

    // Air time
    output logic    agg_at_req_valid,
    input  logic    at_agg_req_ready,
    output at_req_t agg_at_req,
    input  logic    at_agg_rsp_valid,
    input  at_rsp_t at_agg_rsp,

    // Transmit staging
    output logic                           agg_stg_alloc_valid,
    input  logic                           stg_agg_alloc_ready,
    output ac_e                            agg_stg_alloc_ac,
    input  logic         [STG_BLOCK_W-1:0] stg_agg_alloc_block,
    output logic                           agg_stg_wr_valid,
    output stg_tx_addr_t                   agg_stg_wr_addr,
    output logic         [           63:0] agg_stg_wr_data,
    input  logic                           stg_agg_wr_ready,
    output logic                           agg_stg_rd_valid,
    output stg_tx_addr_t                   agg_stg_rd_addr,
    input  logic                           stg_agg_rd_valid,
    input  stg_rd_t                        stg_agg_rd_data,
    output logic                           agg_stg_free_valid,
    output logic         [STG_BLOCK_W-1:0] agg_stg_free_block,
    output ac_e                            agg_stg_free_ac,

    // PHY transmit
    output logic             mac_phy_txstart_valid,
    output txvector_t        mac_phy_txvector,
    input  logic             phy_mac_txstart_ready,
    output logic             mac_phy_tx_valid,
    output logic      [63:0] mac_phy_tx_data,
    output logic             mac_phy_tx_last,
    input  logic             phy_mac_tx_ready,
    input  logic             phy_mac_txend,

    // Crypto unit, and PNs into the scoreboard records
    output logic                                      agg_tba_key_valid,
    input  logic                                      tba_agg_key_ready,
    output tba_key_t                                  agg_tba_key,
    output logic                                      agg_cry_pn_req_valid,
    input  logic                                      cry_agg_pn_req_ready,
    output logic                     [KEY_SLOT_W-1:0] agg_cry_pn_req_slot,
    input  logic                                      cry_agg_pn_valid,
    input  clm_crypto_pkg::pn_rsp_t                   cry_agg_pn,
    output logic                     [KEY_SLOT_W-1:0] agg_cry_key_slot,
    input  key_state_t                                cry_agg_key_state,
    output logic                     [KEY_SLOT_W-1:0] agg_cry_bld_slot,
    input  key_state_t                                cry_agg_bld_state,
    output logic                     [KEY_SLOT_W-1:0] agg_cry_frm_slot,
    input  key_state_t                                cry_agg_frm_state,
    input  logic                                      cry_agg_key_write_valid,
    input  logic                     [KEY_SLOT_W-1:0] cry_agg_key_write_slot,
    output logic                                      agg_cry_tx_valid,
    input  logic                                      cry_agg_tx_ready,
    output clm_crypto_pkg::cry_in_t                   agg_cry_tx,
    input  logic                                      cry_agg_out_valid,
    output logic                                      agg_cry_out_ready,
    input  clm_crypto_pkg::cry_out_t                  cry_agg_out
);

  localparam int unsigned OWNER_DEPTH = 4;

  // Ports open one cycle after reset ends
  logic                                active_q;
  logic                                tbl_wr_valid;
  logic                                tbl_wr_ready;
  logic                                tbl_rd_valid;
  logic                                tbl_rd_ready;
  logic                                plan_req_valid;
  logic                                plan_req_ready;
  logic                                ca_req_valid;
  plan_req_t                           plan_req;
  logic                                start_valid;
  logic                                ca_ctrl_valid;
  logic                                ca_ctrl_ready;
  logic                                rsp_ctrl_valid;
  logic                                rsp_ctrl_ready;
  logic                                retry_valid;
  logic                                retry_ready;
  logic                                desc_valid;
  logic                                data_valid;
  logic                                data_ready;
  logic                                at_rsp_valid;

  // Planner and plan buffers
  logic                                pln_str_rec_wr_valid;
  ac_e                                 pln_str_rec_wr_ac;
  logic        [     PLAN_INDEX_W-1:0] pln_str_rec_wr_index;
  pln_rec_t                            pln_str_rec_wr;
  logic                                pln_str_hdr_valid;
  ac_e                                 pln_str_hdr_ac;
  pln_hdr_t                            pln_str_hdr;
  logic        [           AC_NUM-1:0] str_pln_free;
  logic        [           AC_NUM-1:0] str_pln_vacant;

  // Framer feed
  logic                                pln_frm_start_valid;
  logic                                frm_pln_start_ready;
  frm_start_t                          pln_frm_start;
  logic                                pln_frm_mpdu_valid;
  logic                                frm_pln_mpdu_ready;
  frm_mpdu_t                           pln_frm_mpdu;
  logic                                frm_pln_done_valid;
  logic                                frm_pln_requeue_valid;
  logic                                frm_pln_requeue_stale;
  logic                                frm_pln_fill_hold;

  // Builder
  logic                                str_bld_job_valid;
  logic                                bld_str_job_ready;
  ac_e                                 str_bld_job_ac;
  logic        [     PLAN_INDEX_W-1:0] str_bld_job_index;
  pln_rec_t                            str_bld_job_rec;
  pln_hdr_t                            str_bld_job_hdr;
  logic                                str_bld_job_skip;
  logic                                bld_str_busy;
  ac_e                                 bld_str_busy_ac;
  logic        [     PLAN_INDEX_W-1:0] bld_str_pass_index;
  logic                                str_bld_passed;
  logic                                bld_str_done_valid;
  ac_e                                 bld_str_done_ac;
  logic        [     PLAN_INDEX_W-1:0] bld_str_done_index;
  logic                                bld_str_done_ok;
  logic                                bld_str_done_key_lost;
  logic                                bld_str_done_key_late;
  logic        [      STG_BLOCK_W-1:0] bld_str_done_block;
  logic                                bld_str_done_sealed;
  logic        [        KEY_GEN_W-1:0] bld_str_done_key_gen;
  logic                                str_bld_done_keep;

  // Plan rebuild
  logic                                pln_str_active;
  logic                                pln_str_busy;
  ac_e                                 pln_str_busy_ac;
  queue_t                              pln_str_busy_txq;
  logic                                pln_str_setup_stale;
  logic                                pln_str_empty_valid;
  ac_e                                 pln_str_empty_ac;
  logic        [           AC_NUM-1:0] str_pln_rebuild;
  logic                                rebuild_valid;
  ac_e                                 rebuild_ac;
  logic                                rebuild_taken;
  plan_req_t   [           AC_NUM-1:0] plan_req_q;
  logic                                str_tba_event_valid;
  logic                                tba_str_event_ready;
  tba_event_t                          str_tba_event;
  logic                                str_bld_free_valid;
  logic                                bld_str_free_ready;
  ac_e                                 str_bld_free_ac;
  logic        [      STG_BLOCK_W-1:0] str_bld_free_block;
  logic        [     MPDU_BLOCK_W-1:0] str_bld_free_count;

  // Descriptor port sharing
  logic                                pln_dma_desc_req_valid;
  logic                                dma_pln_desc_req_ready;
  desc_req_t                           pln_dma_desc_req;
  logic                                bld_dma_desc_req_valid;
  logic                                dma_bld_desc_req_ready;
  desc_req_t                           bld_dma_desc_req;
  logic                                bld_dma_desc_hold;
  logic                                owner_in_ready;
  logic                                owner_out_valid;
  logic                                owner_is_builder;
  logic                                owner_pop;
  logic        [$clog2(OWNER_DEPTH):0] owner_fifo_count;

  // Block links and returns
  logic                                frm_bld_link_rd_valid;
  logic        [      STG_BLOCK_W-1:0] frm_bld_link_rd_block;
  logic        [      STG_BLOCK_W-1:0] bld_frm_link_next;
  logic                                frm_bld_free_valid;
  logic        [      STG_BLOCK_W-1:0] frm_bld_free_block;
  logic                                bld_free_valid;
  logic                                free_bld_ready;
  logic        [      STG_BLOCK_W-1:0] bld_free_block;
  ac_e                                 bld_free_ac;
  ac_e                                 frm_ac_q;

  // Scoreboard reports
  logic                                frm_tba_event_valid;
  tba_event_t                          frm_tba_event;
  logic                                pln_tba_event_valid;
  logic                                tba_pln_event_ready;
  tba_event_t                          pln_tba_event;

  // Station address lookup for RTS and BlockAckReq
  ctrl_frame_t                         ca_ctrl_frame;
  logic                                lookup_valid;
  logic                                lookup_ready;
  logic        [            STA_W-1:0] lookup_station;
  logic                                lookup_hold;
  logic                                plan_tbl_rd_rsp_valid;
  logic        [       TBL_DATA_W-1:0] plan_tbl_rd_rsp_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign tbl_wr_valid = reg_agg_tbl_wr_valid && active_q;
  assign agg_reg_tbl_wr_ready = tbl_wr_ready && active_q;
  assign tbl_rd_valid = reg_agg_tbl_rd_valid && active_q;
  assign agg_reg_tbl_rd_ready = tbl_rd_ready && active_q;
  assign ca_req_valid = ca_agg_plan_req_valid && active_q;
  assign agg_ca_plan_req_ready = plan_req_ready && active_q && !rebuild_valid;
  assign start_valid = ca_agg_start_valid && active_q;
  assign ca_ctrl_valid = ca_agg_ctrl_valid && active_q && !lookup_hold;
  assign agg_ca_ctrl_ready = ca_ctrl_ready && active_q && !lookup_hold;
  assign rsp_ctrl_valid = rsp_agg_ctrl_valid && active_q;
  assign agg_rsp_ctrl_ready = rsp_ctrl_ready && active_q;
  assign retry_valid = tba_agg_retry_valid && active_q;
  assign agg_tba_retry_ready = retry_ready && active_q;
  assign desc_valid = dma_agg_desc_valid && agg_dma_desc_ready;
  assign data_valid = dma_agg_data_valid && active_q;
  assign agg_dma_data_ready = data_ready && active_q;
  assign at_rsp_valid = at_agg_rsp_valid && active_q;

  // Rebuild a discarded plan with the request that built it, ahead of channel access
  always_comb begin
    rebuild_valid = 1'b0;
    rebuild_ac = AC_BK;
    for (int unsigned a = 0; a < AC_NUM; a++) begin
      if (str_pln_rebuild[a]) begin
        rebuild_valid = 1'b1;
        rebuild_ac = ac_e'(a);
      end
    end
  end

  assign plan_req_valid = (rebuild_valid || ca_req_valid) && active_q;
  assign plan_req = rebuild_valid ? plan_req_q[rebuild_ac] : ca_agg_plan_req;
  assign rebuild_taken = rebuild_valid && plan_req_ready && active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_req_q <= '0;
    end else if (ca_req_valid && agg_ca_plan_req_ready) begin
      plan_req_q[ca_agg_plan_req.ac] <= ca_agg_plan_req;
    end
  end

  // Look up the RA of each control frame
  clm_tx_agg_lookup u_lookup (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ca_agg_ctrl_valid     (ca_agg_ctrl_valid && active_q),
      .ca_agg_ctrl           (ca_agg_ctrl),
      .reg_lku_sess_hold     (reg_agg_sess_hold),
      .frm_lku_ctrl_ready    (ca_ctrl_ready),
      .lku_agg_ctrl_hold     (lookup_hold),
      .lku_frm_ctrl          (ca_ctrl_frame),
      .agg_pln_lookup_valid  (lookup_valid),
      .agg_pln_lookup_station(lookup_station),
      .pln_agg_lookup_ready  (lookup_ready),
      .pln_agg_tbl_rd_valid  (plan_tbl_rd_rsp_valid),
      .pln_agg_tbl_rd_data   (plan_tbl_rd_rsp_data),
      .agg_reg_tbl_rd_valid  (agg_reg_tbl_rd_valid),
      .agg_reg_tbl_rd_data   (agg_reg_tbl_rd_data)
  );

  clm_tx_plan #(
      .SMALL_BUILD(SMALL_BUILD)
  ) u_plan (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .reg_all_cfg           (reg_all_cfg),
      .ca_pln_tsf_us         (ca_agg_tsf_us),
      .reg_agg_tbl_wr_valid  (tbl_wr_valid),
      .agg_reg_tbl_wr_ready  (tbl_wr_ready),
      .dma_agg_ring_restart_valid(dma_agg_ring_restart_valid && active_q),
      .dma_agg_ring_restart_ring(dma_agg_ring_restart_ring),
      .reg_agg_tbl_wr        (reg_agg_tbl_wr),
      .reg_agg_tbl_rd_valid  (tbl_rd_valid),
      .reg_agg_tbl_rd_index  (reg_agg_tbl_rd_index),
      .agg_reg_tbl_rd_ready  (tbl_rd_ready),
      .agg_reg_tbl_rd_valid  (plan_tbl_rd_rsp_valid),
      .agg_reg_tbl_rd_data   (plan_tbl_rd_rsp_data),
      .agg_pln_lookup_valid  (lookup_valid),
      .agg_pln_lookup_station(lookup_station),
      .pln_agg_lookup_ready  (lookup_ready),
      .agg_cry_key_slot      (agg_cry_key_slot),
      .cry_agg_key_state     (cry_agg_key_state),
      .ca_agg_plan_req_valid (plan_req_valid),
      .agg_ca_plan_req_ready (plan_req_ready),
      .ca_agg_plan_req       (plan_req),
      .pln_str_empty_valid   (pln_str_empty_valid),
      .pln_str_empty_ac      (pln_str_empty_ac),
      .str_pln_free          (str_pln_free),
      .str_pln_vacant        (str_pln_vacant),
      .agg_tba_plan_req_valid(agg_tba_plan_req_valid),
      .tba_agg_plan_req_ready(tba_agg_plan_req_ready),
      .agg_tba_plan_req      (agg_tba_plan_req),
      .tba_agg_retry_valid   (retry_valid),
      .agg_tba_retry_ready   (retry_ready),
      .tba_agg_retry         (tba_agg_retry),
      .tba_agg_room          (tba_agg_room),
      .agg_tba_new_valid     (agg_tba_new_valid),
      .agg_tba_new           (agg_tba_new),
      .pln_tba_event_valid   (pln_tba_event_valid),
      .tba_pln_event_ready   (tba_pln_event_ready),
      .tba_pln_event_idle    (tba_agg_event_idle),
      .pln_tba_event         (pln_tba_event),
      .pln_dma_desc_req_valid(pln_dma_desc_req_valid),
      .dma_pln_desc_req_ready(dma_pln_desc_req_ready),
      .pln_dma_desc_req      (pln_dma_desc_req),
      .dma_pln_desc_valid    (desc_valid && owner_out_valid && !owner_is_builder),
      .dma_pln_desc          (dma_agg_desc),
      .agg_at_req_valid      (agg_at_req_valid),
      .at_agg_req_ready      (at_agg_req_ready),
      .agg_at_req            (agg_at_req),
      .at_agg_rsp_valid      (at_rsp_valid),
      .at_agg_rsp            (at_agg_rsp),
      .pln_str_rec_wr_valid  (pln_str_rec_wr_valid),
      .pln_str_rec_wr_ac     (pln_str_rec_wr_ac),
      .pln_str_rec_wr_index  (pln_str_rec_wr_index),
      .pln_str_rec_wr        (pln_str_rec_wr),
      .pln_str_hdr_valid     (pln_str_hdr_valid),
      .pln_str_hdr_ac        (pln_str_hdr_ac),
      .pln_str_hdr           (pln_str_hdr),
      .pln_str_active        (pln_str_active),
      .pln_str_busy          (pln_str_busy),
      .pln_str_busy_ac       (pln_str_busy_ac),
      .pln_str_busy_txq      (pln_str_busy_txq),
      .pln_str_setup_stale   (pln_str_setup_stale)
  );

  clm_tx_plan_store u_store (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ca_str_tsf_us          (ca_agg_tsf_us),
      .pln_str_rec_wr_valid   (pln_str_rec_wr_valid),
      .pln_str_rec_wr_ac      (pln_str_rec_wr_ac),
      .pln_str_rec_wr_index   (pln_str_rec_wr_index),
      .pln_str_rec_wr         (pln_str_rec_wr),
      .pln_str_hdr_valid      (pln_str_hdr_valid),
      .pln_str_hdr_ac         (pln_str_hdr_ac),
      .pln_str_hdr            (pln_str_hdr),
      .str_pln_free           (str_pln_free),
      .str_pln_vacant         (str_pln_vacant),
      .agg_ca_plan_valid      (agg_ca_plan_valid),
      .agg_ca_plan_info       (agg_ca_plan_info),
      .ca_agg_start_valid     (start_valid),
      .ca_agg_start           (ca_agg_start),
      .pln_frm_start_valid    (pln_frm_start_valid),
      .frm_pln_start_ready    (frm_pln_start_ready),
      .pln_frm_start          (pln_frm_start),
      .pln_frm_mpdu_valid     (pln_frm_mpdu_valid),
      .frm_pln_mpdu_ready     (frm_pln_mpdu_ready),
      .pln_frm_mpdu           (pln_frm_mpdu),
      .frm_pln_done_valid     (frm_pln_done_valid),
      .frm_pln_done_withdrawn (agg_ca_txend.withdrawn),
      .frm_pln_requeue_valid  (frm_pln_requeue_valid),
      .frm_pln_requeue_stale  (frm_pln_requeue_stale),
      .reg_str_sess_hold      (reg_agg_sess_hold),
      .frm_pln_fill_hold      (frm_pln_fill_hold),
      .str_bld_job_valid      (str_bld_job_valid),
      .bld_str_job_ready      (bld_str_job_ready),
      .str_bld_job_ac         (str_bld_job_ac),
      .str_bld_job_index      (str_bld_job_index),
      .str_bld_job_rec        (str_bld_job_rec),
      .str_bld_job_hdr        (str_bld_job_hdr),
      .str_bld_job_skip       (str_bld_job_skip),
      .bld_str_busy           (bld_str_busy),
      .bld_str_busy_ac        (bld_str_busy_ac),
      .bld_str_pass_index     (bld_str_pass_index),
      .str_bld_passed         (str_bld_passed),
      .bld_str_done_valid     (bld_str_done_valid),
      .bld_str_done_ac        (bld_str_done_ac),
      .bld_str_done_index     (bld_str_done_index),
      .bld_str_done_ok        (bld_str_done_ok),
      .bld_str_done_key_lost  (bld_str_done_key_lost),
      .bld_str_done_key_late  (bld_str_done_key_late),
      .bld_str_done_block     (bld_str_done_block),
      .bld_str_done_sealed    (bld_str_done_sealed),
      .bld_str_done_key_gen   (bld_str_done_key_gen),
      .str_bld_done_keep      (str_bld_done_keep),
      .agg_cry_frm_slot       (agg_cry_frm_slot),
      .cry_agg_frm_state      (cry_agg_frm_state),
      .tba_agg_merge_valid    (tba_agg_merge_valid && active_q),
      .cry_agg_key_write_valid(cry_agg_key_write_valid),
      .cry_agg_key_write_slot (cry_agg_key_write_slot),
      .tba_agg_merge_failed   (tba_agg_merge_failed),
      .tba_agg_merge_answer   (tba_agg_merge_answer),
      .tba_agg_merge          (tba_agg_merge),
      .pln_str_active         (pln_str_active),
      .pln_str_busy           (pln_str_busy),
      .pln_str_busy_ac        (pln_str_busy_ac),
      .pln_str_busy_txq       (pln_str_busy_txq),
      .pln_str_setup_stale    (pln_str_setup_stale),
      .pln_str_empty_valid    (pln_str_empty_valid),
      .pln_str_empty_ac       (pln_str_empty_ac),
      .agg_ca_plan_empty_valid(agg_ca_plan_empty_valid),
      .agg_ca_plan_empty      (agg_ca_plan_empty),
      .agg_ca_plan_hold       (agg_ca_plan_hold),
      .str_pln_rebuild        (str_pln_rebuild),
      .pln_str_rebuild_taken  (rebuild_taken),
      .pln_str_rebuild_ac     (rebuild_ac),
      .str_tba_event_valid    (str_tba_event_valid),
      .tba_str_event_ready    (tba_str_event_ready),
      .str_tba_event          (str_tba_event),
      .str_tba_air_valid      (agg_tba_air_valid),
      .str_tba_air_txq        (agg_tba_air_txq),
      .str_tba_air_mask       (agg_tba_air_mask),
      .str_bld_free_valid     (str_bld_free_valid),
      .bld_str_free_ready     (bld_str_free_ready),
      .str_bld_free_ac        (str_bld_free_ac),
      .str_bld_free_block     (str_bld_free_block),
      .str_bld_free_count     (str_bld_free_count)
  );

  clm_tx_build u_build (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .reg_all_cfg           (reg_all_cfg),
      .str_bld_job_valid     (str_bld_job_valid),
      .bld_str_job_ready     (bld_str_job_ready),
      .str_bld_job_ac        (str_bld_job_ac),
      .str_bld_job_index     (str_bld_job_index),
      .str_bld_job_rec       (str_bld_job_rec),
      .str_bld_job_hdr       (str_bld_job_hdr),
      .str_bld_job_skip      (str_bld_job_skip),
      .bld_str_busy          (bld_str_busy),
      .bld_str_busy_ac       (bld_str_busy_ac),
      .bld_str_pass_index    (bld_str_pass_index),
      .str_bld_passed        (str_bld_passed),
      .bld_str_done_valid    (bld_str_done_valid),
      .bld_str_done_ac       (bld_str_done_ac),
      .bld_str_done_index    (bld_str_done_index),
      .bld_str_done_ok       (bld_str_done_ok),
      .bld_str_done_key_lost (bld_str_done_key_lost),
      .bld_str_done_key_late (bld_str_done_key_late),
      .bld_str_done_block    (bld_str_done_block),
      .bld_str_done_sealed   (bld_str_done_sealed),
      .bld_str_done_key_gen  (bld_str_done_key_gen),
      .str_bld_done_keep     (str_bld_done_keep),
      .str_bld_free_valid    (str_bld_free_valid),
      .bld_str_free_ready    (bld_str_free_ready),
      .str_bld_free_ac       (str_bld_free_ac),
      .str_bld_free_block    (str_bld_free_block),
      .str_bld_free_count    (str_bld_free_count),
      .bld_dma_desc_req_valid(bld_dma_desc_req_valid),
      .dma_bld_desc_req_ready(dma_bld_desc_req_ready),
      .bld_dma_desc_req      (bld_dma_desc_req),
      .dma_bld_desc_valid    (desc_valid && owner_out_valid && owner_is_builder),
      .dma_bld_desc          (dma_agg_desc),
      .bld_dma_desc_hold     (bld_dma_desc_hold),
      .agg_dma_data_req_valid(agg_dma_data_req_valid),
      .dma_agg_data_req_ready(dma_agg_data_req_ready),
      .agg_dma_data_req      (agg_dma_data_req),
      .dma_agg_data_valid    (data_valid),
      .agg_dma_data_ready    (data_ready),
      .dma_agg_data          (dma_agg_data),
      .agg_stg_alloc_valid   (agg_stg_alloc_valid),
      .stg_agg_alloc_ready   (stg_agg_alloc_ready),
      .agg_stg_alloc_ac      (agg_stg_alloc_ac),
      .stg_agg_alloc_block   (stg_agg_alloc_block),
      .agg_stg_wr_valid      (agg_stg_wr_valid),
      .agg_stg_wr_addr       (agg_stg_wr_addr),
      .agg_stg_wr_data       (agg_stg_wr_data),
      .stg_agg_wr_ready      (stg_agg_wr_ready),
      .bld_free_valid        (bld_free_valid),
      .free_bld_ready        (free_bld_ready),
      .bld_free_block        (bld_free_block),
      .bld_free_ac           (bld_free_ac),
      .frm_bld_link_rd_valid (frm_bld_link_rd_valid),
      .frm_bld_link_rd_block (frm_bld_link_rd_block),
      .bld_frm_link_next     (bld_frm_link_next),
      .agg_tba_key_valid     (agg_tba_key_valid),
      .tba_agg_key_ready     (tba_agg_key_ready),
      .agg_tba_key           (agg_tba_key),
      .agg_cry_bld_slot      (agg_cry_bld_slot),
      .cry_agg_bld_state     (cry_agg_bld_state),
      .agg_cry_pn_req_valid  (agg_cry_pn_req_valid),
      .cry_agg_pn_req_ready  (cry_agg_pn_req_ready),
      .agg_cry_pn_req_slot   (agg_cry_pn_req_slot),
      .cry_agg_pn_valid      (cry_agg_pn_valid),
      .cry_agg_pn            (cry_agg_pn),
      .agg_cry_tx_valid      (agg_cry_tx_valid),
      .cry_agg_tx_ready      (cry_agg_tx_ready),
      .agg_cry_tx            (agg_cry_tx),
      .cry_bld_tx_valid      (cry_agg_out_valid),
      .bld_cry_tx_ready      (agg_cry_out_ready),
      .cry_bld_tx            (cry_agg_out)
  );

  clm_tx_framer #(
      .SMALL_BUILD(SMALL_BUILD)
  ) u_framer (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pln_frm_start_valid  (pln_frm_start_valid),
      .frm_pln_start_ready  (frm_pln_start_ready),
      .pln_frm_start        (pln_frm_start),
      .pln_frm_mpdu_valid   (pln_frm_mpdu_valid),
      .frm_pln_mpdu_ready   (frm_pln_mpdu_ready),
      .pln_frm_mpdu         (pln_frm_mpdu),
      .frm_pln_done_valid   (frm_pln_done_valid),
      .frm_pln_requeue_valid(frm_pln_requeue_valid),
      .frm_pln_requeue_stale(frm_pln_requeue_stale),
      .frm_pln_fill_hold    (frm_pln_fill_hold),
      .reg_frm_sess_hold    (reg_agg_sess_hold),
      .rsp_agg_ctrl_valid   (rsp_ctrl_valid),
      .agg_rsp_ctrl_ready   (rsp_ctrl_ready),
      .rsp_agg_ctrl         (rsp_agg_ctrl),
      .ca_agg_ctrl_valid    (ca_ctrl_valid),
      .agg_ca_ctrl_ready    (ca_ctrl_ready),
      .ca_agg_ctrl          (ca_ctrl_frame),
      .ca_agg_sifs_late     (ca_agg_sifs_late),
      .ca_agg_slot_late     (ca_agg_slot_late),
      .agg_stg_rd_valid     (agg_stg_rd_valid),
      .agg_stg_rd_addr      (agg_stg_rd_addr),
      .stg_agg_rd_valid     (stg_agg_rd_valid),
      .stg_agg_rd_data      (stg_agg_rd_data),
      .frm_bld_link_rd_valid(frm_bld_link_rd_valid),
      .frm_bld_link_rd_block(frm_bld_link_rd_block),
      .bld_frm_link_next    (bld_frm_link_next),
      .frm_bld_free_valid   (frm_bld_free_valid),
      .frm_bld_free_block   (frm_bld_free_block),
      .agg_tba_event_valid  (frm_tba_event_valid),
      .agg_tba_event        (frm_tba_event),
      .agg_ca_txend_valid   (agg_ca_txend_valid),
      .agg_ca_txend         (agg_ca_txend),
      .mac_phy_txstart_valid(mac_phy_txstart_valid),
      .mac_phy_txvector     (mac_phy_txvector),
      .phy_mac_txstart_ready(phy_mac_txstart_ready),
      .mac_phy_tx_valid     (mac_phy_tx_valid),
      .mac_phy_tx_data      (mac_phy_tx_data),
      .mac_phy_tx_last      (mac_phy_tx_last),
      .phy_mac_tx_ready     (phy_mac_tx_ready),
      .phy_mac_txend        (phy_mac_txend)
  );

  // Share the descriptor port, the planner first, and route answers in request order
  assign agg_dma_desc_req_valid = (pln_dma_desc_req_valid || bld_dma_desc_req_valid) &&
                                  owner_in_ready;
  assign agg_dma_desc_req = pln_dma_desc_req_valid ? pln_dma_desc_req : bld_dma_desc_req;
  assign dma_pln_desc_req_ready = dma_agg_desc_req_ready && owner_in_ready;
  assign dma_bld_desc_req_ready = dma_agg_desc_req_ready && owner_in_ready &&
                                  !pln_dma_desc_req_valid;
  assign agg_dma_desc_ready = active_q && !(bld_dma_desc_hold && owner_is_builder);
  assign owner_pop = desc_valid && dma_agg_desc.last;

  clm_fifo #(
      .WIDTH(1),
      .DEPTH(OWNER_DEPTH)
  ) u_owner_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (agg_dma_desc_req_valid && dma_agg_desc_req_ready),
      .in_ready (owner_in_ready),
      .in_data  (!pln_dma_desc_req_valid),
      .out_valid(owner_out_valid),
      .out_ready(owner_pop),
      .out_data (owner_is_builder),
      .count    (owner_fifo_count)
  );

  // Report MPDU outcomes, the framer first, then drops, then MPDUs of a discarded plan. Only the
  // framer may report while the scoreboard queue is short of room.
  assign tba_pln_event_ready = !frm_tba_event_valid && tba_agg_event_ready;
  assign tba_str_event_ready = !frm_tba_event_valid && !pln_tba_event_valid && tba_agg_event_ready;
  assign agg_tba_event_valid = frm_tba_event_valid || (pln_tba_event_valid && tba_pln_event_ready) ||
                               (str_tba_event_valid && tba_str_event_ready);

  always_comb begin
    if (frm_tba_event_valid) begin
      agg_tba_event = frm_tba_event;
    end else if (pln_tba_event_valid) begin
      agg_tba_event = pln_tba_event;
    end else begin
      agg_tba_event = str_tba_event;
    end
  end

  // Return blocks, the framer first because it cannot wait
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frm_ac_q <= AC_BK;
    end else if (pln_frm_start_valid && frm_pln_start_ready) begin
      frm_ac_q <= pln_frm_start.ac;
    end
  end

  assign agg_stg_free_valid = frm_bld_free_valid || bld_free_valid;
  assign agg_stg_free_block = frm_bld_free_valid ? frm_bld_free_block : bld_free_block;
  assign agg_stg_free_ac = frm_bld_free_valid ? frm_ac_q : bld_free_ac;
  assign free_bld_ready = !frm_bld_free_valid;

endmodule
