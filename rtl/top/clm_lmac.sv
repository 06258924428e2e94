// Crestone-LMAC top level

module clm_lmac
  import clm_pkg::*;
#(
    parameter bit SMALL_BUILD = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // PHY transmit
    output logic             mac_phy_txstart_valid,
    output txvector_t        mac_phy_txvector,
    input  logic             phy_mac_txstart_ready,
    output logic             mac_phy_tx_valid,
    output logic      [63:0] mac_phy_tx_data,
    output logic             mac_phy_tx_last,
    input  logic             phy_mac_tx_ready,
    input  logic             phy_mac_txend,

    // PHY receive
    input  logic                phy_mac_rxstart,
    input  rxvector_t           phy_mac_rxvector,
    input  logic                phy_mac_rx_valid,
    input  logic         [63:0] phy_mac_rx_data,
    output logic                mac_phy_rx_ready,
    input  logic                phy_mac_rxend,
    input  rxend_error_e        phy_mac_rxend_error,
    input  logic                phy_mac_cca_busy,

    // Host memory, AXI4 manager
    output logic    mac_mem_aw_valid,
    output axi_ax_t mac_mem_aw,
    input  logic    mem_mac_aw_ready,
    output logic    mac_mem_w_valid,
    output axi_w_t  mac_mem_w,
    input  logic    mem_mac_w_ready,
    input  logic    mem_mac_b_valid,
    input  axi_b_t  mem_mac_b,
    output logic    mac_mem_b_ready,
    output logic    mac_mem_ar_valid,
    output axi_ax_t mac_mem_ar,
    input  logic    mem_mac_ar_ready,
    input  logic    mem_mac_r_valid,
    input  axi_r_t  mem_mac_r,
    output logic    mac_mem_r_ready,

    // Registers, AXI4-Lite subordinate
    input  logic      host_reg_aw_valid,
    input  axil_ax_t  host_reg_aw,
    output logic      reg_host_aw_ready,
    input  logic      host_reg_w_valid,
    input  axil_w_t   host_reg_w,
    output logic      reg_host_w_ready,
    output logic      reg_host_b_valid,
    output axi_resp_e reg_host_b_resp,
    input  logic      host_reg_b_ready,
    input  logic      host_reg_ar_valid,
    input  axil_ax_t  host_reg_ar,
    output logic      reg_host_ar_ready,
    output logic      reg_host_r_valid,
    output axil_r_t   reg_host_r,
    input  logic      host_reg_r_ready,

    // Interrupt
    output logic mac_host_irq
);

  // ---------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------

  logic rst_sync_n;
  logic stg_all_init_done;
  logic init_done_q;
  logic core_rst_n;

  clm_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (rst_sync_n)
  );

  // Hold every unit but staging in reset until the staging sweep has
  // written valid codewords, so no port opens before the sweep ends.
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      init_done_q <= 1'b0;
    end else if (stg_all_init_done) begin
      init_done_q <= 1'b1;
    end
  end

  assign core_rst_n = init_done_q;

  // ---------------------------------------------------------------------
  // Connections
  // ---------------------------------------------------------------------

  // Configuration and tables
  cfg_t                             reg_all_cfg;
  logic          [            63:0] ca_all_tsf;
  logic                             reg_ca_tsf_wr_valid;
  logic          [            63:0] reg_ca_tsf_wr;
  logic                             reg_agg_tbl_wr_valid;
  tbl_wr_t                          reg_agg_tbl_wr;
  logic                             agg_reg_tbl_wr_ready;
  logic                             reg_dag_tbl_wr_valid;
  tbl_wr_t                          reg_dag_tbl_wr;
  logic                             dag_reg_tbl_wr_ready;
  logic                             reg_tba_tbl_wr_valid;
  tbl_wr_t                          reg_tba_tbl_wr;
  logic                             tba_reg_tbl_wr_ready;
  logic                             reg_ror_tbl_wr_valid;
  tbl_wr_t                          reg_ror_tbl_wr;
  logic                             ror_reg_tbl_wr_ready;
  logic                             reg_dma_tbl_wr_valid;
  tbl_wr_t                          reg_dma_tbl_wr;
  logic                             dma_reg_tbl_wr_ready;
  logic                             reg_cry_tbl_wr_valid;
  tbl_wr_t                          reg_cry_tbl_wr;
  logic                             cry_reg_tbl_wr_ready;
  sess_hold_t                       reg_agg_sess_hold;
  logic                             reg_agg_tbl_rd_valid;
  logic          [ TBL_INDEX_W-1:0] reg_agg_tbl_rd_index;
  logic                             agg_reg_tbl_rd_ready;
  logic                             agg_reg_tbl_rd_valid;
  logic          [  TBL_DATA_W-1:0] agg_reg_tbl_rd_data;
  logic                             reg_tba_tbl_rd_valid;
  logic          [ TBL_INDEX_W-1:0] reg_tba_tbl_rd_index;
  logic                             tba_reg_tbl_rd_ready;
  logic                             tba_reg_tbl_rd_valid;
  logic          [  TBL_DATA_W-1:0] tba_reg_tbl_rd_data;
  logic                             reg_ror_tbl_rd_valid;
  logic          [ TBL_INDEX_W-1:0] reg_ror_tbl_rd_index;
  logic                             ror_reg_tbl_rd_ready;
  logic                             ror_reg_tbl_rd_valid;
  logic          [  TBL_DATA_W-1:0] ror_reg_tbl_rd_data;
  logic                             reg_dma_tbl_rd_valid;
  logic          [ TBL_INDEX_W-1:0] reg_dma_tbl_rd_index;
  logic                             dma_reg_tbl_rd_ready;
  logic                             dma_reg_tbl_rd_valid;
  logic          [  TBL_DATA_W-1:0] dma_reg_tbl_rd_data;
  logic                             reg_cry_tbl_rd_valid;
  logic          [ TBL_INDEX_W-1:0] reg_cry_tbl_rd_index;
  logic                             cry_reg_tbl_rd_ready;
  logic                             cry_reg_tbl_rd_valid;
  logic          [  TBL_DATA_W-1:0] cry_reg_tbl_rd_data;
  logic                             reg_dma_doorbell_valid;
  logic          [      RING_W-1:0] reg_dma_doorbell_ring;
  logic          [RING_INDEX_W-1:0] reg_dma_doorbell_index;

  // Events toward the registers
  logic          [    DMA_EV_W-1:0] dma_reg_event;
  logic          [      RING_W-1:0] dma_reg_err_ring;
  logic          [    DAG_EV_W-1:0] dag_reg_event;
  logic          [TBA_REG_EV_W-1:0] tba_reg_event;
  logic          [STG_REG_EV_W-1:0] stg_reg_event;
  dma_err_event_t                   dma_reg_err_event;
  stg_ecc_event_t                   stg_reg_ecc_event;
  host_event_t                      host_reg_event;
  logic          [    RSP_EV_W-1:0] rsp_reg_event;

  // Air time
  logic                             rsp_at_req_valid;
  at_req_t                          rsp_at_req;
  logic                             at_rsp_req_ready;
  logic                             at_rsp_rsp_valid;
  at_rsp_t                          at_rsp_rsp;
  logic                             at_rsp_rsp_error;
  logic                             ca_at_req_valid;
  at_req_t                          ca_at_req;
  logic                             at_ca_req_ready;
  logic                             at_ca_rsp_valid;
  at_rsp_t                          at_ca_rsp;
  logic                             at_ca_rsp_error;
  logic                             agg_at_req_valid;
  at_req_t                          agg_at_req;
  logic                             at_agg_req_ready;
  logic                             at_agg_rsp_valid;
  at_rsp_t                          at_agg_rsp;
  logic                             at_agg_rsp_error;

  // Channel access and plans
  logic                             dma_ca_qevent_valid;
  queue_event_t                     dma_ca_qevent;
  logic                             dma_ring_restart_valid;
  logic                       [1:0] dma_ring_restart_ring;
  logic            [RING_EPOCH_W-1:0] dma_ring_restart_epoch;
  logic                             tba_ca_qevent_valid;
  queue_event_t                     tba_ca_qevent;
  logic                             tba_ca_bar_valid;
  bar_req_t                         tba_ca_bar;
  logic                             ca_tba_bar_ready;
  logic                             ca_agg_plan_req_valid;
  plan_req_t                        ca_agg_plan_req;
  logic                             agg_ca_plan_req_ready;
  logic          [      AC_NUM-1:0] agg_ca_plan_valid;
  plan_info_t    [      AC_NUM-1:0] agg_ca_plan_info;
  logic                             agg_ca_plan_empty_valid;
  ac_e                              agg_ca_plan_empty;
  logic          [      AC_NUM-1:0] agg_ca_plan_hold;
  logic                             ca_agg_start_valid;
  plan_start_t                      ca_agg_start;
  logic                             ca_agg_ctrl_valid;
  ctrl_frame_t                      ca_agg_ctrl;
  logic                             agg_ca_ctrl_ready;
  logic                             ca_agg_sifs_late;
  logic                             ca_agg_slot_late;
  logic                             agg_ca_txend_valid;
  tx_end_t                          agg_ca_txend;
  logic                             ca_tba_event_valid;
  tba_event_t                       ca_tba_event;
  logic                             ca_tba_event_stale;
  logic                             ca_tba_event_bar_clear;
  logic                             ca_tba_stale_valid;
  queue_t                           ca_tba_stale_txq;
  logic                             tba_ca_fence_valid;
  queue_t                           tba_ca_fence;

  // Transmit scoreboard and planner
  logic                             agg_tba_plan_req_valid;
  queue_t                           agg_tba_plan_req;
  logic                             tba_agg_plan_req_ready;
  logic                             tba_agg_retry_valid;
  tba_retry_t                       tba_agg_retry;
  logic                             agg_tba_retry_ready;
  tba_room_t                        tba_agg_room;
  logic                             agg_tba_new_valid;
  tba_new_t                         agg_tba_new;
  logic                             agg_tba_event_valid;
  tba_event_t                       agg_tba_event;
  logic                             agg_tba_air_valid;
  queue_t                           agg_tba_air_txq;
  logic             [ WIN_SIZE-1:0] agg_tba_air_mask;
  logic                             tba_agg_merge_valid;
  logic                             tba_agg_merge_failed;
  logic                             tba_agg_merge_answer;
  queue_t                           tba_agg_merge;
  logic                             tba_agg_event_ready;
  logic                             tba_agg_event_idle;
  logic                             tba_dma_cpl_valid;
  tx_cpl_req_t                      tba_dma_cpl;
  logic                             dma_tba_cpl_ready;

  // Descriptors and buffer data
  logic                             agg_dma_desc_req_valid;
  desc_req_t                        agg_dma_desc_req;
  logic                             dma_agg_desc_req_ready;
  logic                             dma_agg_desc_valid;
  desc_rsp_t                        dma_agg_desc;
  logic                             agg_dma_desc_ready;
  logic                             agg_dma_data_req_valid;
  data_req_t                        agg_dma_data_req;
  logic                             dma_agg_data_req_ready;
  logic                             dma_agg_data_valid;
  data_rsp_t                        dma_agg_data;
  logic                             agg_dma_data_ready;

  // Transmit staging
  logic                             agg_stg_alloc_valid;
  ac_e                              agg_stg_alloc_ac;
  logic                             stg_agg_alloc_ready;
  logic          [ STG_BLOCK_W-1:0] stg_agg_alloc_block;
  logic                             agg_stg_wr_valid;
  stg_tx_addr_t                     agg_stg_wr_addr;
  logic          [            63:0] agg_stg_wr_data;
  logic                             stg_agg_wr_ready;
  logic                             agg_stg_rd_valid;
  stg_tx_addr_t                     agg_stg_rd_addr;
  logic                             stg_agg_rd_valid;
  stg_rd_t                          stg_agg_rd_data;
  logic                             agg_stg_free_valid;
  logic          [ STG_BLOCK_W-1:0] agg_stg_free_block;
  ac_e                              agg_stg_free_ac;

  // Receive staging and drain
  logic                             dag_stg_rsv_valid;
  logic          [  MPDU_LEN_W-1:0] dag_stg_rsv_length;
  logic          [  MPDU_LEN_W-1:0] dag_stg_ask_length;
  rx_stage_info_t                   dag_stg_close_info;
  rx_stage_info_t                   stg_dma_rx_info;
  logic                             stg_dag_rsv_ok;
  logic                             dag_stg_wr_valid;
  logic          [            63:0] dag_stg_wr_data;
  logic                             dag_stg_close_valid;
  rx_stage_hdr_t                    dag_stg_close_hdr;
  logic                             stg_dma_rx_valid;
  logic                             dma_stg_rx_ready;
  logic          [            63:0] stg_dma_rx_data;
  logic                             stg_dma_rx_last;
  logic                             stg_dma_rx_error;
  logic          [            15:0] reg_stg_scrub_interval;
  logic                             reg_stg_inject_valid;
  logic                             reg_stg_inject_rx;
  logic                             reg_stg_inject_double;
  logic                             reg_stg_log_ready;
  logic                             stg_reg_log_valid;
  stg_err_log_t                     stg_reg_log;
  logic          [            15:0] stg_reg_corrected_count;
  logic          [            15:0] stg_reg_uncorrectable_count;
  logic          [            15:0] stg_reg_lost_count;

  // Receive, reorder and responses
  logic                             dma_dag_buf_avail;
  logic                             dag_dma_buf_take;
  logic                             dag_dma_buf_return;
  logic                             dag_ror_req_valid;
  ror_req_t                         dag_ror_req;
  logic                             ror_dag_answer_valid;
  ror_answer_e                      ror_dag_answer;
  logic          [  SESS_GEN_W-1:0] ror_dag_answer_gen;
  dag_event_t                       dag_reg_rx_event;
  ror_event_t                       ror_reg_event;
  logic                             rsp_ror_ba_req_valid;
  logic          [      SESS_W-1:0] rsp_ror_ba_req_session;
  logic                             ror_rsp_ba_valid;
  logic          [        SN_W-1:0] ror_rsp_ba_ssn;
  logic          [            63:0] ror_rsp_ba_bitmap;
  logic                             dma_ror_result_valid;
  logic                             ror_dma_result_ready;
  ror_key_t                         dma_ror_result_key;
  ror_result_t                      dma_ror_result;
  logic                             ror_dma_release_valid;
  rx_cpl_t                          ror_dma_release;
  logic                             dma_ror_release_ready;
  logic                             dag_rsp_rxend_valid;

  // Receive decryption and replay checks
  logic                             dma_cry_rx_valid;
  logic                             cry_dma_rx_ready;
  clm_crypto_pkg::cry_in_t          dma_cry_rx;
  logic                             cry_dma_rx_valid;
  logic                             dma_cry_rx_ready;
  clm_crypto_pkg::cry_out_t         cry_dma_rx;
  logic          [       STA_W-1:0] dma_cry_key_station;
  logic          [             1:0] cry_dma_key_valid;
  logic                             cry_dma_group_key_valid;
  logic                             ror_mux_replay_valid;
  logic                             mux_ror_replay_ready;
  clm_crypto_pkg::replay_req_t      ror_mux_replay;
  logic                             mux_ror_answer_valid;
  clm_crypto_pkg::replay_answer_e   mux_ror_answer;
  logic                             dma_mux_replay_valid;
  logic                             mux_dma_replay_ready;
  clm_crypto_pkg::replay_req_t      dma_mux_replay;
  logic                             mux_dma_answer_valid;
  clm_crypto_pkg::replay_answer_e   mux_dma_answer;
  logic                             ror_cry_replay_valid;
  logic                             cry_ror_replay_ready;
  clm_crypto_pkg::replay_req_t      ror_cry_replay;
  logic                             cry_ror_replay_answer_valid;
  clm_crypto_pkg::replay_answer_e   cry_ror_replay_answer;
  logic          [CRY_REG_EV_W-1:0] cry_reg_event;
  rx_end_info_t                     dag_rsp_rxend;
  logic                             dag_rsp_nav_valid;
  nav_update_t                      dag_rsp_nav;
  logic                             rsp_agg_ctrl_valid;
  ctrl_frame_t                      rsp_agg_ctrl;
  logic                             agg_rsp_ctrl_ready;
  logic                             rsp_ca_nav_busy;
  logic                             rsp_ca_resp_busy;
  logic                             dag_ca_rx_busy;
  logic                             dag_ca_rxend_valid;
  logic                             dag_ca_rxend_error;
  logic                             dag_ca_ctrl_valid;
  rx_ctrl_t                         dag_ca_ctrl;

  // ---------------------------------------------------------------------
  // Counter events
  // ---------------------------------------------------------------------

  logic                             tba_reg_cnt_tx_valid;
  cnt_tx_event_t                    tba_reg_cnt_tx;
  logic                             dma_reg_cnt_rx_valid;
  cnt_rx_event_t                    dma_reg_cnt_rx;
  logic                             reg_dma_cnt_rx_ready;
  logic                             dma_reg_cnt_mic_short;
  cnt_ac_event_t                    ca_reg_cnt_ac;
  cnt_err_event_t                   top_reg_cnt_err;

  // Count each transmit completion as the DMA takes it
  assign tba_reg_cnt_tx_valid = tba_dma_cpl_valid && dma_tba_cpl_ready;
  assign tba_reg_cnt_tx = '{
          txq: tba_dma_cpl.txq,
          status: tba_dma_cpl.cpl.status,
          retries: tba_dma_cpl.cpl.retries,
          octets: tba_dma_cpl.mpdu_len,
          station_known: tba_dma_cpl.station_known,
          station: tba_dma_cpl.station
      };

  // Gather the error events. A replay is counted at its answer, which comes
  // once per replayed MPDU whichever lane asked.
  assign top_reg_cnt_err = '{
          bad_fcs: dag_reg_event[DAG_EV_BAD_FCS],
          bad_delim: dag_reg_event[DAG_EV_BAD_DELIM],
          phy_error: dag_reg_event[DAG_EV_CUT],
          ecc_uncorr: {host_reg_event.ecc.rx_uncorrectable, host_reg_event.ecc.tx_uncorrectable},
          replay: cry_ror_replay_answer_valid &&
                  (cry_ror_replay_answer == clm_crypto_pkg::REPLAY_REPLAY),
          mic_fail: cry_reg_event[CRY_REG_EV_MIC_FAIL],
          mic_short: dma_reg_cnt_mic_short,
          dma_error: host_reg_event.dma
      };

  // ---------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------

  clm_regs #(
      .SMALL_BUILD(SMALL_BUILD)
  ) u_regs (
      .clk                        (clk),
      .rst_n                      (core_rst_n),
      .host_reg_aw_valid          (host_reg_aw_valid),
      .host_reg_aw                (host_reg_aw),
      .reg_host_aw_ready          (reg_host_aw_ready),
      .host_reg_w_valid           (host_reg_w_valid),
      .host_reg_w                 (host_reg_w),
      .reg_host_w_ready           (reg_host_w_ready),
      .reg_host_b_valid           (reg_host_b_valid),
      .reg_host_b_resp            (reg_host_b_resp),
      .host_reg_b_ready           (host_reg_b_ready),
      .host_reg_ar_valid          (host_reg_ar_valid),
      .host_reg_ar                (host_reg_ar),
      .reg_host_ar_ready          (reg_host_ar_ready),
      .reg_host_r_valid           (reg_host_r_valid),
      .reg_host_r                 (reg_host_r),
      .host_reg_r_ready           (host_reg_r_ready),
      .reg_all_cfg                (reg_all_cfg),
      .reg_agg_tbl_wr_valid       (reg_agg_tbl_wr_valid),
      .reg_agg_tbl_wr             (reg_agg_tbl_wr),
      .agg_reg_tbl_wr_ready       (agg_reg_tbl_wr_ready),
      .reg_dag_tbl_wr_valid       (reg_dag_tbl_wr_valid),
      .reg_dag_tbl_wr             (reg_dag_tbl_wr),
      .dag_reg_tbl_wr_ready       (dag_reg_tbl_wr_ready),
      .reg_tba_tbl_wr_valid       (reg_tba_tbl_wr_valid),
      .reg_tba_tbl_wr             (reg_tba_tbl_wr),
      .tba_reg_tbl_wr_ready       (tba_reg_tbl_wr_ready),
      .reg_ror_tbl_wr_valid       (reg_ror_tbl_wr_valid),
      .reg_ror_tbl_wr             (reg_ror_tbl_wr),
      .ror_reg_tbl_wr_ready       (ror_reg_tbl_wr_ready),
      .reg_dma_tbl_wr_valid       (reg_dma_tbl_wr_valid),
      .reg_dma_tbl_wr             (reg_dma_tbl_wr),
      .dma_reg_tbl_wr_ready       (dma_reg_tbl_wr_ready),
      .reg_cry_tbl_wr_valid       (reg_cry_tbl_wr_valid),
      .reg_cry_tbl_wr             (reg_cry_tbl_wr),
      .cry_reg_tbl_wr_ready       (cry_reg_tbl_wr_ready),
      .reg_agg_sess_hold          (reg_agg_sess_hold),
      .reg_agg_tbl_rd_valid       (reg_agg_tbl_rd_valid),
      .reg_agg_tbl_rd_index       (reg_agg_tbl_rd_index),
      .agg_reg_tbl_rd_ready       (agg_reg_tbl_rd_ready),
      .agg_reg_tbl_rd_valid       (agg_reg_tbl_rd_valid),
      .agg_reg_tbl_rd_data        (agg_reg_tbl_rd_data),
      .reg_tba_tbl_rd_valid       (reg_tba_tbl_rd_valid),
      .reg_tba_tbl_rd_index       (reg_tba_tbl_rd_index),
      .tba_reg_tbl_rd_ready       (tba_reg_tbl_rd_ready),
      .tba_reg_tbl_rd_valid       (tba_reg_tbl_rd_valid),
      .tba_reg_tbl_rd_data        (tba_reg_tbl_rd_data),
      .reg_ror_tbl_rd_valid       (reg_ror_tbl_rd_valid),
      .reg_ror_tbl_rd_index       (reg_ror_tbl_rd_index),
      .ror_reg_tbl_rd_ready       (ror_reg_tbl_rd_ready),
      .ror_reg_tbl_rd_valid       (ror_reg_tbl_rd_valid),
      .ror_reg_tbl_rd_data        (ror_reg_tbl_rd_data),
      .reg_dma_tbl_rd_valid       (reg_dma_tbl_rd_valid),
      .reg_dma_tbl_rd_index       (reg_dma_tbl_rd_index),
      .dma_reg_tbl_rd_ready       (dma_reg_tbl_rd_ready),
      .dma_reg_tbl_rd_valid       (dma_reg_tbl_rd_valid),
      .dma_reg_tbl_rd_data        (dma_reg_tbl_rd_data),
      .reg_cry_tbl_rd_valid       (reg_cry_tbl_rd_valid),
      .reg_cry_tbl_rd_index       (reg_cry_tbl_rd_index),
      .cry_reg_tbl_rd_ready       (cry_reg_tbl_rd_ready),
      .cry_reg_tbl_rd_valid       (cry_reg_tbl_rd_valid),
      .cry_reg_tbl_rd_data        (cry_reg_tbl_rd_data),
      .reg_ca_tsf_wr_valid        (reg_ca_tsf_wr_valid),
      .reg_ca_tsf_wr              (reg_ca_tsf_wr),
      .ca_all_tsf                 (ca_all_tsf),
      .reg_dma_doorbell_valid     (reg_dma_doorbell_valid),
      .reg_dma_doorbell_ring      (reg_dma_doorbell_ring),
      .reg_dma_doorbell_index     (reg_dma_doorbell_index),
      .dma_reg_event              (dma_reg_event),
      .dma_reg_err_ring           (dma_reg_err_ring),
      .dag_reg_event              (dag_reg_event),
      .tba_reg_event              (tba_reg_event),
      .cry_reg_event              (cry_reg_event),
      .stg_reg_event              (stg_reg_event),
      .rsp_reg_event              (rsp_reg_event),
      .tba_reg_cnt_tx_valid       (tba_reg_cnt_tx_valid),
      .tba_reg_cnt_tx             (tba_reg_cnt_tx),
      .dma_reg_cnt_rx_valid       (dma_reg_cnt_rx_valid),
      .dma_reg_cnt_rx             (dma_reg_cnt_rx),
      .reg_dma_cnt_rx_ready       (reg_dma_cnt_rx_ready),
      .ca_reg_cnt_ac              (ca_reg_cnt_ac),
      .top_reg_cnt_err            (top_reg_cnt_err),
      .reg_stg_scrub_interval     (reg_stg_scrub_interval),
      .reg_stg_inject_valid       (reg_stg_inject_valid),
      .reg_stg_inject_rx          (reg_stg_inject_rx),
      .reg_stg_inject_double      (reg_stg_inject_double),
      .stg_reg_log_valid          (stg_reg_log_valid),
      .reg_stg_log_ready          (reg_stg_log_ready),
      .stg_reg_log                (stg_reg_log),
      .stg_reg_corrected_count    (stg_reg_corrected_count),
      .stg_reg_uncorrectable_count(stg_reg_uncorrectable_count),
      .stg_reg_lost_count         (stg_reg_lost_count),
      .mac_host_irq               (mac_host_irq)
  );

  // ---------------------------------------------------------------------
  // Air time
  // ---------------------------------------------------------------------

  clm_airtime #(
      .SMALL_BUILD(SMALL_BUILD)
  ) u_airtime (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .rsp_at_req_valid(rsp_at_req_valid),
      .rsp_at_req      (rsp_at_req),
      .at_rsp_req_ready(at_rsp_req_ready),
      .at_rsp_rsp_valid(at_rsp_rsp_valid),
      .at_rsp_rsp      (at_rsp_rsp),
      .at_rsp_rsp_error(at_rsp_rsp_error),
      .ca_at_req_valid (ca_at_req_valid),
      .ca_at_req       (ca_at_req),
      .at_ca_req_ready (at_ca_req_ready),
      .at_ca_rsp_valid (at_ca_rsp_valid),
      .at_ca_rsp       (at_ca_rsp),
      .at_ca_rsp_error (at_ca_rsp_error),
      .agg_at_req_valid(agg_at_req_valid),
      .agg_at_req      (agg_at_req),
      .at_agg_req_ready(at_agg_req_ready),
      .at_agg_rsp_valid(at_agg_rsp_valid),
      .at_agg_rsp      (at_agg_rsp),
      .at_agg_rsp_error(at_agg_rsp_error)
  );

  // ---------------------------------------------------------------------
  // Channel access
  // ---------------------------------------------------------------------

  clm_chan_access #(
      .SMALL_BUILD(SMALL_BUILD)
  ) u_chan_access (
      .clk                    (clk),
      .rst_n                  (core_rst_n),
      .reg_all_cfg            (reg_all_cfg),
      .reg_ca_tsf_wr_valid    (reg_ca_tsf_wr_valid),
      .reg_ca_tsf_wr          (reg_ca_tsf_wr),
      .ca_all_tsf             (ca_all_tsf),
      .phy_mac_cca_busy       (phy_mac_cca_busy),
      .mac_phy_txstart_valid  (mac_phy_txstart_valid),
      .phy_mac_txstart_ready  (phy_mac_txstart_ready),
      .phy_mac_txend          (phy_mac_txend),
      .phy_mac_rxend          (phy_mac_rxend),
      .rsp_ca_nav_busy        (rsp_ca_nav_busy),
      .rsp_ca_resp_busy       (rsp_ca_resp_busy),
      .dag_ca_rx_busy         (dag_ca_rx_busy),
      .dag_ca_rxend_valid     (dag_ca_rxend_valid),
      .dag_ca_rxend_error     (dag_ca_rxend_error),
      .dag_ca_ctrl_valid      (dag_ca_ctrl_valid),
      .dag_ca_ctrl            (dag_ca_ctrl),
      .dma_ca_qevent_valid    (dma_ca_qevent_valid),
      .dma_ca_qevent          (dma_ca_qevent),
      .tba_ca_qevent_valid    (tba_ca_qevent_valid),
      .tba_ca_qevent          (tba_ca_qevent),
      .tba_ca_bar_valid       (tba_ca_bar_valid),
      .tba_ca_bar             (tba_ca_bar),
      .ca_tba_bar_ready       (ca_tba_bar_ready),
      .tba_ca_fence_valid     (tba_ca_fence_valid),
      .tba_ca_fence           (tba_ca_fence),
      .reg_ca_sess_hold       (reg_agg_sess_hold),
      .ca_agg_plan_req_valid  (ca_agg_plan_req_valid),
      .ca_agg_plan_req        (ca_agg_plan_req),
      .agg_ca_plan_req_ready  (agg_ca_plan_req_ready),
      .agg_ca_plan_valid      (agg_ca_plan_valid),
      .agg_ca_plan_info       (agg_ca_plan_info),
      .agg_ca_plan_empty_valid(agg_ca_plan_empty_valid),
      .agg_ca_plan_empty      (agg_ca_plan_empty),
      .agg_ca_plan_hold       (agg_ca_plan_hold),
      .ca_agg_start_valid     (ca_agg_start_valid),
      .ca_agg_start           (ca_agg_start),
      .ca_agg_ctrl_valid      (ca_agg_ctrl_valid),
      .ca_agg_ctrl            (ca_agg_ctrl),
      .agg_ca_ctrl_ready      (agg_ca_ctrl_ready),
      .ca_agg_sifs_late       (ca_agg_sifs_late),
      .ca_agg_slot_late       (ca_agg_slot_late),
      .agg_ca_txend_valid     (agg_ca_txend_valid),
      .agg_ca_txend           (agg_ca_txend),
      .agg_tba_event_valid    (agg_tba_event_valid),
      .agg_tba_event          (agg_tba_event),
      .ca_at_req_valid        (ca_at_req_valid),
      .ca_at_req              (ca_at_req),
      .at_ca_req_ready        (at_ca_req_ready),
      .at_ca_rsp_valid        (at_ca_rsp_valid),
      .at_ca_rsp              (at_ca_rsp),
      .ca_tba_event_valid     (ca_tba_event_valid),
      .ca_tba_event           (ca_tba_event),
      .ca_tba_event_stale     (ca_tba_event_stale),
      .ca_tba_event_bar_clear (ca_tba_event_bar_clear),
      .ca_tba_stale_valid     (ca_tba_stale_valid),
      .ca_tba_stale_txq       (ca_tba_stale_txq),
      .ca_reg_cnt_ac          (ca_reg_cnt_ac)
  );

  // ---------------------------------------------------------------------
  // Transmit aggregator
  // ---------------------------------------------------------------------

  // Builder to crypto unit and scoreboard
  logic                                     agg_tba_key_valid;
  logic                                     tba_agg_key_ready;
  tba_key_t                                 agg_tba_key;
  logic                                     agg_cry_pn_req_valid;
  logic                    [KEY_SLOT_W-1:0] agg_cry_pn_req_slot;
  logic                    [KEY_SLOT_W-1:0] agg_cry_key_slot;
  key_state_t                               cry_agg_key_state;
  logic                    [KEY_SLOT_W-1:0] agg_cry_bld_slot;
  key_state_t                               cry_agg_bld_state;
  logic                    [KEY_SLOT_W-1:0] agg_cry_frm_slot;
  key_state_t                               cry_agg_frm_state;
  logic                                     cry_agg_key_write_valid;
  logic                    [KEY_SLOT_W-1:0] cry_agg_key_write_slot;
  logic                                     agg_cry_tx_valid;
  clm_crypto_pkg::cry_in_t                  agg_cry_tx;
  logic                                     agg_cry_out_ready;
  logic                                     cry_agg_tx_ready;
  logic                                     cry_stg_tx_valid;
  clm_crypto_pkg::cry_out_t                 cry_stg_tx;
  logic                                     cry_agg_pn_req_ready;
  logic                                     cry_agg_pn_valid;
  clm_crypto_pkg::pn_rsp_t                  cry_agg_pn;

  clm_tx_agg #(
      .SMALL_BUILD(SMALL_BUILD)
  ) u_tx_agg (
      .clk                     (clk),
      .rst_n                   (core_rst_n),
      .reg_all_cfg             (reg_all_cfg),
      .ca_agg_tsf_us           (ca_all_tsf[15:0]),
      .reg_agg_tbl_wr_valid    (reg_agg_tbl_wr_valid),
      .agg_reg_tbl_wr_ready    (agg_reg_tbl_wr_ready),
      .reg_agg_tbl_wr          (reg_agg_tbl_wr),
      .reg_agg_sess_hold       (reg_agg_sess_hold),
      .reg_agg_tbl_rd_valid    (reg_agg_tbl_rd_valid),
      .reg_agg_tbl_rd_index    (reg_agg_tbl_rd_index),
      .agg_reg_tbl_rd_ready    (agg_reg_tbl_rd_ready),
      .agg_reg_tbl_rd_valid    (agg_reg_tbl_rd_valid),
      .agg_reg_tbl_rd_data     (agg_reg_tbl_rd_data),
      .ca_agg_plan_req_valid   (ca_agg_plan_req_valid),
      .agg_ca_plan_req_ready   (agg_ca_plan_req_ready),
      .ca_agg_plan_req         (ca_agg_plan_req),
      .agg_ca_plan_valid       (agg_ca_plan_valid),
      .agg_ca_plan_info        (agg_ca_plan_info),
      .agg_ca_plan_empty_valid (agg_ca_plan_empty_valid),
      .agg_ca_plan_empty       (agg_ca_plan_empty),
      .agg_ca_plan_hold        (agg_ca_plan_hold),
      .ca_agg_start_valid      (ca_agg_start_valid),
      .ca_agg_start            (ca_agg_start),
      .ca_agg_ctrl_valid       (ca_agg_ctrl_valid),
      .agg_ca_ctrl_ready       (agg_ca_ctrl_ready),
      .ca_agg_ctrl             (ca_agg_ctrl),
      .ca_agg_sifs_late        (ca_agg_sifs_late),
      .ca_agg_slot_late        (ca_agg_slot_late),
      .agg_ca_txend_valid      (agg_ca_txend_valid),
      .agg_ca_txend            (agg_ca_txend),
      .rsp_agg_ctrl_valid      (rsp_agg_ctrl_valid),
      .agg_rsp_ctrl_ready      (agg_rsp_ctrl_ready),
      .rsp_agg_ctrl            (rsp_agg_ctrl),
      .agg_tba_plan_req_valid  (agg_tba_plan_req_valid),
      .tba_agg_plan_req_ready  (tba_agg_plan_req_ready),
      .agg_tba_plan_req        (agg_tba_plan_req),
      .tba_agg_retry_valid     (tba_agg_retry_valid),
      .agg_tba_retry_ready     (agg_tba_retry_ready),
      .tba_agg_retry           (tba_agg_retry),
      .tba_agg_room            (tba_agg_room),
      .agg_tba_new_valid       (agg_tba_new_valid),
      .agg_tba_new             (agg_tba_new),
      .agg_tba_event_valid     (agg_tba_event_valid),
      .agg_tba_event           (agg_tba_event),
      .tba_agg_event_ready     (tba_agg_event_ready),
      .tba_agg_event_idle      (tba_agg_event_idle),
      .agg_tba_air_valid       (agg_tba_air_valid),
      .agg_tba_air_txq         (agg_tba_air_txq),
      .agg_tba_air_mask        (agg_tba_air_mask),
      .tba_agg_merge_valid     (tba_agg_merge_valid),
      .tba_agg_merge_failed    (tba_agg_merge_failed),
      .tba_agg_merge_answer    (tba_agg_merge_answer),
      .tba_agg_merge           (tba_agg_merge),
      .dma_agg_ring_restart_valid(dma_ring_restart_valid),
      .dma_agg_ring_restart_ring(dma_ring_restart_ring),
      .agg_dma_desc_req_valid  (agg_dma_desc_req_valid),
      .dma_agg_desc_req_ready  (dma_agg_desc_req_ready),
      .agg_dma_desc_req        (agg_dma_desc_req),
      .dma_agg_desc_valid      (dma_agg_desc_valid),
      .agg_dma_desc_ready      (agg_dma_desc_ready),
      .dma_agg_desc            (dma_agg_desc),
      .agg_dma_data_req_valid  (agg_dma_data_req_valid),
      .dma_agg_data_req_ready  (dma_agg_data_req_ready),
      .agg_dma_data_req        (agg_dma_data_req),
      .dma_agg_data_valid      (dma_agg_data_valid),
      .agg_dma_data_ready      (agg_dma_data_ready),
      .dma_agg_data            (dma_agg_data),
      .agg_at_req_valid        (agg_at_req_valid),
      .at_agg_req_ready        (at_agg_req_ready),
      .agg_at_req              (agg_at_req),
      .at_agg_rsp_valid        (at_agg_rsp_valid),
      .at_agg_rsp              (at_agg_rsp),
      .agg_stg_alloc_valid     (agg_stg_alloc_valid),
      .stg_agg_alloc_ready     (stg_agg_alloc_ready),
      .agg_stg_alloc_ac        (agg_stg_alloc_ac),
      .stg_agg_alloc_block     (stg_agg_alloc_block),
      .agg_stg_wr_valid        (agg_stg_wr_valid),
      .agg_stg_wr_addr         (agg_stg_wr_addr),
      .agg_stg_wr_data         (agg_stg_wr_data),
      .stg_agg_wr_ready        (stg_agg_wr_ready),
      .agg_stg_rd_valid        (agg_stg_rd_valid),
      .agg_stg_rd_addr         (agg_stg_rd_addr),
      .stg_agg_rd_valid        (stg_agg_rd_valid),
      .stg_agg_rd_data         (stg_agg_rd_data),
      .agg_stg_free_valid      (agg_stg_free_valid),
      .agg_stg_free_block      (agg_stg_free_block),
      .agg_stg_free_ac         (agg_stg_free_ac),
      .mac_phy_txstart_valid   (mac_phy_txstart_valid),
      .mac_phy_txvector        (mac_phy_txvector),
      .phy_mac_txstart_ready   (phy_mac_txstart_ready),
      .mac_phy_tx_valid        (mac_phy_tx_valid),
      .mac_phy_tx_data         (mac_phy_tx_data),
      .mac_phy_tx_last         (mac_phy_tx_last),
      .phy_mac_tx_ready        (phy_mac_tx_ready),
      .phy_mac_txend           (phy_mac_txend),
      .agg_tba_key_valid       (agg_tba_key_valid),
      .tba_agg_key_ready       (tba_agg_key_ready),
      .agg_tba_key             (agg_tba_key),
      .agg_cry_pn_req_valid    (agg_cry_pn_req_valid),
      .cry_agg_pn_req_ready    (cry_agg_pn_req_ready),
      .agg_cry_pn_req_slot     (agg_cry_pn_req_slot),
      .cry_agg_pn_valid        (cry_agg_pn_valid),
      .cry_agg_pn              (cry_agg_pn),
      .agg_cry_key_slot        (agg_cry_key_slot),
      .cry_agg_key_state       (cry_agg_key_state),
      .agg_cry_bld_slot        (agg_cry_bld_slot),
      .cry_agg_bld_state       (cry_agg_bld_state),
      .agg_cry_frm_slot        (agg_cry_frm_slot),
      .cry_agg_frm_state       (cry_agg_frm_state),
      .cry_agg_key_write_valid (cry_agg_key_write_valid),
      .cry_agg_key_write_slot  (cry_agg_key_write_slot),
      .agg_cry_tx_valid        (agg_cry_tx_valid),
      .cry_agg_tx_ready        (cry_agg_tx_ready),
      .agg_cry_tx              (agg_cry_tx),
      .cry_agg_out_valid       (cry_stg_tx_valid),
      .agg_cry_out_ready       (agg_cry_out_ready),
      .cry_agg_out             (cry_stg_tx)
  );

  // ---------------------------------------------------------------------
  // Transmit scoreboard
  // ---------------------------------------------------------------------

  clm_tx_ba #(
      .SMALL_BUILD(SMALL_BUILD)
  ) u_tx_ba (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .reg_all_cfg           (reg_all_cfg),
      .ca_all_tsf            (ca_all_tsf),
      .reg_tba_tbl_wr_valid  (reg_tba_tbl_wr_valid),
      .reg_tba_tbl_wr        (reg_tba_tbl_wr),
      .tba_reg_tbl_wr_ready  (tba_reg_tbl_wr_ready),
      .reg_tba_tbl_rd_valid  (reg_tba_tbl_rd_valid),
      .reg_tba_tbl_rd_index  (reg_tba_tbl_rd_index),
      .tba_reg_tbl_rd_ready  (tba_reg_tbl_rd_ready),
      .tba_reg_tbl_rd_valid  (tba_reg_tbl_rd_valid),
      .tba_reg_tbl_rd_data   (tba_reg_tbl_rd_data),
      .tba_reg_event         (tba_reg_event),
      .agg_tba_new_valid     (agg_tba_new_valid),
      .agg_tba_new_txq       (agg_tba_new.txq),
      .agg_tba_new_sn        (agg_tba_new.sn),
      .agg_tba_new_air_sn    (agg_tba_new.air_sn),
      .agg_tba_new_rec       (agg_tba_new.rec),
      .agg_tba_new_station_known(agg_tba_new.station_known),
      .agg_tba_new_station   (agg_tba_new.station),
      .agg_tba_new_gen       (agg_tba_new.gen),
      .agg_tba_key_valid     (agg_tba_key_valid),
      .tba_agg_key_ready     (tba_agg_key_ready),
      .agg_tba_key           (agg_tba_key),
      .agg_tba_plan_req_valid(agg_tba_plan_req_valid),
      .agg_tba_plan_req      (agg_tba_plan_req),
      .tba_agg_plan_req_ready(tba_agg_plan_req_ready),
      .tba_agg_retry_valid   (tba_agg_retry_valid),
      .tba_agg_retry_sn      (tba_agg_retry.sn),
      .tba_agg_retry_air_sn  (tba_agg_retry.air_sn),
      .tba_agg_retry_rec     (tba_agg_retry.rec),
      .tba_agg_retry_last    (tba_agg_retry.last),
      .tba_agg_retry_gen     (tba_agg_retry.gen),
      .agg_tba_retry_ready   (agg_tba_retry_ready),
      .tba_agg_room_sn       (tba_agg_room.next_sn),
      .tba_agg_room_count    (tba_agg_room.count),
      .tba_agg_merge_valid   (tba_agg_merge_valid),
      .tba_agg_merge_failed  (tba_agg_merge_failed),
      .tba_agg_merge_answer  (tba_agg_merge_answer),
      .tba_agg_merge         (tba_agg_merge),
      .agg_tba_event_valid   (agg_tba_event_valid),
      .agg_tba_event         (agg_tba_event),
      .tba_agg_event_ready   (tba_agg_event_ready),
      .tba_agg_event_idle    (tba_agg_event_idle),
      .ca_tba_event_valid    (ca_tba_event_valid),
      .ca_tba_event          (ca_tba_event),
      .ca_tba_event_stale    (ca_tba_event_stale),
      .ca_tba_event_bar_clear(ca_tba_event_bar_clear),
      .ca_tba_stale_valid    (ca_tba_stale_valid),
      .ca_tba_stale_txq      (ca_tba_stale_txq),
      .agg_tba_air_valid     (agg_tba_air_valid),
      .agg_tba_air_txq       (agg_tba_air_txq),
      .agg_tba_air_mask      (agg_tba_air_mask),
      .dma_tba_ring_restart_valid(dma_ring_restart_valid),
      .dma_tba_ring_restart_ring(dma_ring_restart_ring),
      .dma_tba_ring_restart_epoch(dma_ring_restart_epoch),
      .tba_ca_fence_valid    (tba_ca_fence_valid),
      .tba_ca_fence          (tba_ca_fence),
      .tba_ca_qevent_valid   (tba_ca_qevent_valid),
      .tba_ca_qevent         (tba_ca_qevent),
      .tba_ca_bar_valid      (tba_ca_bar_valid),
      .tba_ca_bar            (tba_ca_bar),
      .ca_tba_bar_ready      (ca_tba_bar_ready),
      .tba_dma_cpl_valid     (tba_dma_cpl_valid),
      .tba_dma_cpl           (tba_dma_cpl),
      .dma_tba_cpl_ready     (dma_tba_cpl_ready)
  );

  // ---------------------------------------------------------------------
  // Receive deaggregator
  // ---------------------------------------------------------------------

  clm_rx_deagg #(
      .SMALL_BUILD(SMALL_BUILD)
  ) u_rx_deagg (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .reg_all_cfg         (reg_all_cfg),
      .ca_dag_tsf_low      (ca_all_tsf[31:0]),
      .reg_dag_tbl_wr_valid(reg_dag_tbl_wr_valid),
      .reg_dag_tbl_wr      (reg_dag_tbl_wr),
      .dag_reg_tbl_wr_ready(dag_reg_tbl_wr_ready),
      .phy_mac_rxstart     (phy_mac_rxstart),
      .phy_mac_rxvector    (phy_mac_rxvector),
      .phy_mac_rx_valid    (phy_mac_rx_valid),
      .phy_mac_rx_data     (phy_mac_rx_data),
      .mac_phy_rx_ready    (mac_phy_rx_ready),
      .phy_mac_rxend       (phy_mac_rxend),
      .phy_mac_rxend_error (phy_mac_rxend_error),
      .dag_stg_rsv_valid   (dag_stg_rsv_valid),
      .dag_stg_rsv_length  (dag_stg_rsv_length),
      .dag_stg_ask_length  (dag_stg_ask_length),
      .stg_dag_rsv_ok      (stg_dag_rsv_ok),
      .dag_stg_wr_valid    (dag_stg_wr_valid),
      .dag_stg_wr_data     (dag_stg_wr_data),
      .dag_stg_close_valid (dag_stg_close_valid),
      .dag_stg_close_hdr   (dag_stg_close_hdr),
      .dag_stg_close_info  (dag_stg_close_info),
      .dma_dag_buf_avail   (dma_dag_buf_avail),
      .dag_dma_buf_take    (dag_dma_buf_take),
      .dag_dma_buf_return  (dag_dma_buf_return),
      .dag_ror_req_valid   (dag_ror_req_valid),
      .dag_ror_req         (dag_ror_req),
      .ror_dag_answer_valid(ror_dag_answer_valid),
      .ror_dag_answer      (ror_dag_answer),
      .ror_dag_answer_gen  (ror_dag_answer_gen),
      .dag_rsp_rxend_valid (dag_rsp_rxend_valid),
      .dag_rsp_rxend       (dag_rsp_rxend),
      .dag_rsp_nav_valid   (dag_rsp_nav_valid),
      .dag_rsp_nav         (dag_rsp_nav),
      .dag_ca_rx_busy      (dag_ca_rx_busy),
      .dag_ca_rxend_valid  (dag_ca_rxend_valid),
      .dag_ca_rxend_error  (dag_ca_rxend_error),
      .dag_ca_ctrl_valid   (dag_ca_ctrl_valid),
      .dag_ca_ctrl         (dag_ca_ctrl),
      .dag_reg_event       (dag_reg_event),
      .dag_reg_rx_event    (dag_reg_rx_event)
  );

  // ---------------------------------------------------------------------
  // Response generator
  // ---------------------------------------------------------------------

  clm_resp u_resp (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .reg_all_cfg           (reg_all_cfg),
      .phy_mac_rxstart       (phy_mac_rxstart),
      .dag_rsp_rxend_valid   (dag_rsp_rxend_valid),
      .dag_rsp_rxend         (dag_rsp_rxend),
      .dag_rsp_nav_valid     (dag_rsp_nav_valid),
      .dag_rsp_nav           (dag_rsp_nav),
      .rsp_at_req_valid      (rsp_at_req_valid),
      .rsp_at_req            (rsp_at_req),
      .at_rsp_req_ready      (at_rsp_req_ready),
      .at_rsp_rsp_valid      (at_rsp_rsp_valid),
      .at_rsp_rsp            (at_rsp_rsp),
      .at_rsp_rsp_error      (at_rsp_rsp_error),
      .rsp_ror_ba_req_valid  (rsp_ror_ba_req_valid),
      .rsp_ror_ba_req_session(rsp_ror_ba_req_session),
      .ror_rsp_ba_valid      (ror_rsp_ba_valid),
      .ror_rsp_ba_ssn        (ror_rsp_ba_ssn),
      .ror_rsp_ba_bitmap     (ror_rsp_ba_bitmap),
      .rsp_agg_ctrl_valid    (rsp_agg_ctrl_valid),
      .rsp_agg_ctrl          (rsp_agg_ctrl),
      .agg_rsp_ctrl_ready    (agg_rsp_ctrl_ready),
      .rsp_ca_nav_busy       (rsp_ca_nav_busy),
      .rsp_ca_resp_busy      (rsp_ca_resp_busy),
      .rsp_reg_event         (rsp_reg_event)
  );

  // ---------------------------------------------------------------------
  // Receive reorder
  // ---------------------------------------------------------------------

  clm_rx_reorder #(
      .SMALL_BUILD(SMALL_BUILD)
  ) u_rx_reorder (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .reg_ror_tbl_wr_valid  (reg_ror_tbl_wr_valid),
      .reg_ror_tbl_wr        (reg_ror_tbl_wr),
      .ror_reg_tbl_wr_ready  (ror_reg_tbl_wr_ready),
      .reg_ror_tbl_rd_valid  (reg_ror_tbl_rd_valid),
      .reg_ror_tbl_rd_index  (reg_ror_tbl_rd_index),
      .ror_reg_tbl_rd_ready  (ror_reg_tbl_rd_ready),
      .ror_reg_tbl_rd_valid  (ror_reg_tbl_rd_valid),
      .ror_reg_tbl_rd_data   (ror_reg_tbl_rd_data),
      .dag_ror_req_valid     (dag_ror_req_valid),
      .dag_ror_req           (dag_ror_req),
      .ror_dag_answer_valid  (ror_dag_answer_valid),
      .ror_dag_answer        (ror_dag_answer),
      .ror_dag_answer_gen    (ror_dag_answer_gen),
      .rsp_ror_ba_req_valid  (rsp_ror_ba_req_valid),
      .rsp_ror_ba_req_session(rsp_ror_ba_req_session),
      .ror_rsp_ba_valid      (ror_rsp_ba_valid),
      .ror_rsp_ba_ssn        (ror_rsp_ba_ssn),
      .ror_rsp_ba_bitmap     (ror_rsp_ba_bitmap),
      .dag_ror_rx_busy       (dag_ca_rx_busy),
      .dma_ror_result_valid  (dma_ror_result_valid),
      .ror_dma_result_ready  (ror_dma_result_ready),
      .dma_ror_result        (dma_ror_result),
      .dma_ror_result_key    (dma_ror_result_key),
      .ror_dma_release_valid (ror_dma_release_valid),
      .dma_ror_release_ready (dma_ror_release_ready),
      .ror_dma_release       (ror_dma_release),
      .ror_cry_replay_valid       (ror_mux_replay_valid),
      .cry_ror_replay_ready       (mux_ror_replay_ready),
      .ror_cry_replay             (ror_mux_replay),
      .cry_ror_replay_answer_valid(mux_ror_answer_valid),
      .cry_ror_replay_answer      (mux_ror_answer),
      .ror_reg_event         (ror_reg_event)
  );

  // ---------------------------------------------------------------------
  // Host DMA
  // ---------------------------------------------------------------------

  clm_dma #(
      .SMALL_BUILD(SMALL_BUILD)
  ) u_dma (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .reg_all_cfg           (reg_all_cfg),
      .reg_dma_tbl_wr_valid  (reg_dma_tbl_wr_valid),
      .dma_reg_tbl_wr_ready  (dma_reg_tbl_wr_ready),
      .reg_dma_tbl_wr        (reg_dma_tbl_wr),
      .reg_dma_tbl_rd_valid  (reg_dma_tbl_rd_valid),
      .dma_reg_tbl_rd_ready  (dma_reg_tbl_rd_ready),
      .reg_dma_tbl_rd_index  (reg_dma_tbl_rd_index),
      .dma_reg_tbl_rd_valid  (dma_reg_tbl_rd_valid),
      .dma_reg_tbl_rd_data   (dma_reg_tbl_rd_data),
      .reg_dma_doorbell_valid(reg_dma_doorbell_valid),
      .reg_dma_doorbell_ring (reg_dma_doorbell_ring),
      .reg_dma_doorbell_index(reg_dma_doorbell_index),
      .dma_reg_event         (dma_reg_event),
      .dma_reg_err_ring      (dma_reg_err_ring),
      .dma_reg_err_event     (dma_reg_err_event),
      .dma_reg_cnt_rx_valid  (dma_reg_cnt_rx_valid),
      .dma_reg_cnt_rx        (dma_reg_cnt_rx),
      .reg_dma_cnt_rx_ready  (reg_dma_cnt_rx_ready),
      .dma_reg_cnt_mic_short (dma_reg_cnt_mic_short),
      .dma_ca_qevent_valid   (dma_ca_qevent_valid),
      .dma_ca_qevent         (dma_ca_qevent),
      .dma_ring_restart_valid(dma_ring_restart_valid),
      .dma_ring_restart_ring (dma_ring_restart_ring),
      .dma_ring_restart_epoch(dma_ring_restart_epoch),
      .agg_dma_desc_req_valid(agg_dma_desc_req_valid),
      .dma_agg_desc_req_ready(dma_agg_desc_req_ready),
      .agg_dma_desc_req      (agg_dma_desc_req),
      .dma_agg_desc_valid    (dma_agg_desc_valid),
      .agg_dma_desc_ready    (agg_dma_desc_ready),
      .dma_agg_desc          (dma_agg_desc),
      .agg_dma_data_req_valid(agg_dma_data_req_valid),
      .dma_agg_data_req_ready(dma_agg_data_req_ready),
      .agg_dma_data_req      (agg_dma_data_req),
      .dma_agg_data_valid    (dma_agg_data_valid),
      .agg_dma_data_ready    (agg_dma_data_ready),
      .dma_agg_data          (dma_agg_data),
      .tba_dma_cpl_valid     (tba_dma_cpl_valid),
      .dma_tba_cpl_ready     (dma_tba_cpl_ready),
      .tba_dma_cpl           (tba_dma_cpl),
      .dma_dag_buf_avail     (dma_dag_buf_avail),
      .dag_dma_buf_take      (dag_dma_buf_take),
      .dag_dma_buf_return    (dag_dma_buf_return),
      .stg_dma_rx_valid      (stg_dma_rx_valid),
      .dma_stg_rx_ready      (dma_stg_rx_ready),
      .stg_dma_rx_data       (stg_dma_rx_data),
      .stg_dma_rx_info       (stg_dma_rx_info),
      .stg_dma_rx_last       (stg_dma_rx_last),
      .stg_dma_rx_error      (stg_dma_rx_error),
      .dma_cry_rx_valid           (dma_cry_rx_valid),
      .cry_dma_rx_ready           (cry_dma_rx_ready),
      .dma_cry_rx                 (dma_cry_rx),
      .cry_dma_rx_valid           (cry_dma_rx_valid),
      .dma_cry_rx_ready           (dma_cry_rx_ready),
      .cry_dma_rx                 (cry_dma_rx),
      .dma_cry_key_station        (dma_cry_key_station),
      .cry_dma_key_valid          (cry_dma_key_valid),
      .cry_dma_group_key_valid    (cry_dma_group_key_valid),
      .dma_cry_replay_valid       (dma_mux_replay_valid),
      .cry_dma_replay_ready       (mux_dma_replay_ready),
      .dma_cry_replay             (dma_mux_replay),
      .cry_dma_replay_answer_valid(mux_dma_answer_valid),
      .cry_dma_replay_answer      (mux_dma_answer),
      .dma_ror_result_valid  (dma_ror_result_valid),
      .ror_dma_result_ready  (ror_dma_result_ready),
      .dma_ror_result        (dma_ror_result),
      .dma_ror_result_key    (dma_ror_result_key),
      .ror_dma_release_valid (ror_dma_release_valid),
      .dma_ror_release_ready (dma_ror_release_ready),
      .ror_dma_release       (ror_dma_release),
      .mac_mem_aw_valid      (mac_mem_aw_valid),
      .mac_mem_aw            (mac_mem_aw),
      .mem_mac_aw_ready      (mem_mac_aw_ready),
      .mac_mem_w_valid       (mac_mem_w_valid),
      .mac_mem_w             (mac_mem_w),
      .mem_mac_w_ready       (mem_mac_w_ready),
      .mem_mac_b_valid       (mem_mac_b_valid),
      .mem_mac_b             (mem_mac_b),
      .mac_mem_b_ready       (mac_mem_b_ready),
      .mac_mem_ar_valid      (mac_mem_ar_valid),
      .mac_mem_ar            (mac_mem_ar),
      .mem_mac_ar_ready      (mem_mac_ar_ready),
      .mem_mac_r_valid       (mem_mac_r_valid),
      .mem_mac_r             (mem_mac_r),
      .mac_mem_r_ready       (mac_mem_r_ready)
  );

  // ---------------------------------------------------------------------
  // Staging buffers
  // ---------------------------------------------------------------------

  clm_stage #(
      .SMALL_BUILD(SMALL_BUILD)
  ) u_stage (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .agg_stg_alloc_valid        (agg_stg_alloc_valid),
      .agg_stg_alloc_ac           (agg_stg_alloc_ac),
      .stg_agg_alloc_ready        (stg_agg_alloc_ready),
      .stg_agg_alloc_block        (stg_agg_alloc_block),
      .agg_stg_free_valid         (agg_stg_free_valid),
      .agg_stg_free_block         (agg_stg_free_block),
      .agg_stg_wr_valid           (agg_stg_wr_valid),
      .agg_stg_wr_addr            (agg_stg_wr_addr),
      .agg_stg_wr_data            (agg_stg_wr_data),
      .stg_agg_wr_ready           (stg_agg_wr_ready),
      .agg_stg_rd_valid           (agg_stg_rd_valid),
      .agg_stg_rd_addr            (agg_stg_rd_addr),
      .stg_agg_rd_valid           (stg_agg_rd_valid),
      .stg_agg_rd_data            (stg_agg_rd_data),
      .dag_stg_rsv_valid          (dag_stg_rsv_valid),
      .dag_stg_rsv_length         (dag_stg_rsv_length),
      .dag_stg_ask_length         (dag_stg_ask_length),
      .stg_dag_rsv_ok             (stg_dag_rsv_ok),
      .dag_stg_wr_valid           (dag_stg_wr_valid),
      .dag_stg_wr_data            (dag_stg_wr_data),
      .dag_stg_close_valid        (dag_stg_close_valid),
      .dag_stg_close_hdr          (dag_stg_close_hdr),
      .dag_stg_close_info         (dag_stg_close_info),
      .stg_dma_rx_valid           (stg_dma_rx_valid),
      .dma_stg_rx_ready           (dma_stg_rx_ready),
      .stg_dma_rx_data            (stg_dma_rx_data),
      .stg_dma_rx_info            (stg_dma_rx_info),
      .stg_dma_rx_last            (stg_dma_rx_last),
      .stg_dma_rx_error           (stg_dma_rx_error),
      .reg_stg_scrub_interval     (reg_stg_scrub_interval),
      .reg_stg_inject_valid       (reg_stg_inject_valid),
      .reg_stg_inject_rx          (reg_stg_inject_rx),
      .reg_stg_inject_double      (reg_stg_inject_double),
      .stg_reg_log_valid          (stg_reg_log_valid),
      .reg_stg_log_ready          (reg_stg_log_ready),
      .stg_reg_log                (stg_reg_log),
      .stg_reg_corrected_count    (stg_reg_corrected_count),
      .stg_reg_uncorrectable_count(stg_reg_uncorrectable_count),
      .stg_reg_lost_count         (stg_reg_lost_count),
      .stg_reg_event              (stg_reg_event),
      .stg_reg_ecc_event          (stg_reg_ecc_event),
      .stg_all_init_done          (stg_all_init_done)
  );

  // ---------------------------------------------------------------------
  // Inline crypto
  // ---------------------------------------------------------------------

  // Share the replay port between release order and MPDUs outside sessions
  clm_rx_replay_mux u_replay_mux (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .ror_mux_replay_valid(ror_mux_replay_valid),
      .mux_ror_replay_ready(mux_ror_replay_ready),
      .ror_mux_replay      (ror_mux_replay),
      .mux_ror_answer_valid(mux_ror_answer_valid),
      .mux_ror_answer      (mux_ror_answer),
      .dma_mux_replay_valid(dma_mux_replay_valid),
      .mux_dma_replay_ready(mux_dma_replay_ready),
      .dma_mux_replay      (dma_mux_replay),
      .mux_dma_answer_valid(mux_dma_answer_valid),
      .mux_dma_answer      (mux_dma_answer),
      .mux_cry_replay_valid(ror_cry_replay_valid),
      .cry_mux_replay_ready(cry_ror_replay_ready),
      .mux_cry_replay      (ror_cry_replay),
      .cry_mux_answer_valid(cry_ror_replay_answer_valid),
      .cry_mux_answer      (cry_ror_replay_answer)
  );

  clm_crypto #(
      .SMALL_BUILD(SMALL_BUILD)
  ) u_crypto (
      .clk                        (clk),
      .rst_n                      (core_rst_n),
      .reg_cry_tbl_wr_valid       (reg_cry_tbl_wr_valid),
      .reg_cry_tbl_wr             (reg_cry_tbl_wr),
      .cry_reg_tbl_wr_ready       (cry_reg_tbl_wr_ready),
      .reg_cry_tbl_rd_valid       (reg_cry_tbl_rd_valid),
      .reg_cry_tbl_rd_index       (reg_cry_tbl_rd_index),
      .cry_reg_tbl_rd_ready       (cry_reg_tbl_rd_ready),
      .cry_reg_tbl_rd_valid       (cry_reg_tbl_rd_valid),
      .cry_reg_tbl_rd_data        (cry_reg_tbl_rd_data),
      .agg_cry_tx_valid           (agg_cry_tx_valid),
      .cry_agg_tx_ready           (cry_agg_tx_ready),
      .agg_cry_tx                 (agg_cry_tx),
      .cry_stg_tx_valid           (cry_stg_tx_valid),
      .stg_cry_tx_ready           (agg_cry_out_ready),
      .cry_stg_tx                 (cry_stg_tx),
      .dma_cry_rx_valid           (dma_cry_rx_valid),
      .cry_dma_rx_ready           (cry_dma_rx_ready),
      .dma_cry_rx                 (dma_cry_rx),
      .cry_dma_rx_valid           (cry_dma_rx_valid),
      .dma_cry_rx_ready           (dma_cry_rx_ready),
      .cry_dma_rx                 (cry_dma_rx),
      .agg_cry_pn_req_valid       (agg_cry_pn_req_valid),
      .cry_agg_pn_req_ready       (cry_agg_pn_req_ready),
      .agg_cry_pn_req_slot        (agg_cry_pn_req_slot),
      .cry_agg_pn_valid           (cry_agg_pn_valid),
      .cry_agg_pn                 (cry_agg_pn),
      .agg_cry_key_slot           (agg_cry_key_slot),
      .cry_agg_key_state          (cry_agg_key_state),
      .agg_cry_bld_slot           (agg_cry_bld_slot),
      .cry_agg_bld_state          (cry_agg_bld_state),
      .agg_cry_frm_slot           (agg_cry_frm_slot),
      .cry_agg_frm_state          (cry_agg_frm_state),
      .cry_agg_key_write_valid    (cry_agg_key_write_valid),
      .cry_agg_key_write_slot     (cry_agg_key_write_slot),
      .dma_cry_key_station        (dma_cry_key_station),
      .cry_dma_key_valid          (cry_dma_key_valid),
      .cry_dma_group_key_valid    (cry_dma_group_key_valid),
      .ror_cry_replay_valid       (ror_cry_replay_valid),
      .cry_ror_replay_ready       (cry_ror_replay_ready),
      .ror_cry_replay             (ror_cry_replay),
      .cry_ror_replay_answer_valid(cry_ror_replay_answer_valid),
      .cry_ror_replay_answer      (cry_ror_replay_answer),
      .cry_reg_event              (cry_reg_event)
  );

  // Host DMA and staging events toward the error counters
  assign host_reg_event = '{dma: dma_reg_err_event, ecc: stg_reg_ecc_event};

endmodule
