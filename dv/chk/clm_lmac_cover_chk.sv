// Test plan cover points

module clm_lmac_cover_chk
  import clm_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        ror_dma_release_valid,
    input logic                        dma_ror_release_ready,
    input rx_cpl_t                     ror_dma_release,
    input logic                        dag_ca_ctrl_valid,
    input rx_ctrl_t                    dag_ca_ctrl,
    input logic                        bar_moves_held,
    input logic                  [2:0] framer_state,
    input logic                        framer_token_taken,
    input logic                        framer_vht,
    input logic                        scan_fire,
    input logic                  [1:0] scan_mode_first,
    input logic                  [1:0] scan_mode_second,
    input logic                  [1:0] scan_delim_good,
    input logic                  [1:0] scan_header_sane,
    input logic                  [1:0] scan_unit_in_psdu,
    input logic                        tba_reg_cnt_tx_valid,
    input cnt_tx_event_t               tba_reg_cnt_tx,
    input logic                        dma_reg_cnt_rx_valid,
    input cnt_rx_event_t               dma_reg_cnt_rx,
    input logic                        agg_tba_event_valid,
    input logic                        tba_agg_event_ready,
    input tba_event_t                  agg_tba_event,
    input logic                        ca_agg_ctrl_valid,
    input logic                        agg_ca_ctrl_ready,
    input ctrl_frame_t                 ca_agg_ctrl,
    input logic                        ca_agg_plan_req_valid,
    input logic                        agg_ca_plan_req_ready,
    input plan_req_t                   ca_agg_plan_req,
    input cnt_ac_event_t               ca_reg_cnt_ac,
    input logic         [RSP_EV_W-1:0] rsp_reg_event,
    input dag_event_t                  dag_reg_rx_event,
    input ror_event_t                  ror_reg_event,
    input stg_ecc_event_t              stg_reg_ecc_event,
    input dma_err_event_t              dma_reg_err_event
);

  // State encodings of clm_tx_framer_seq and clm_rx_deagg_scan, which keep
  // their enums local
  localparam logic [2:0] FRAMER_SEQ_EOF = 3'd6;
  localparam logic [1:0] SCAN_MODE_RESYNC = 2'd3;
  localparam logic [SN_W-1:0] WRAP_LOW = SN_W'(SN_MOD - WIN_SIZE);

  logic            release_taken;
  logic            release_high_q;
  logic [SN_W-1:0] ba_wrap_distance;
  logic [    63:0] ba_wrap_mask;
  logic [     1:0] scan_resync;

  // Remember whether the last release sat in the window below the wrap
  assign release_taken = ror_dma_release_valid && dma_ror_release_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_high_q <= 1'b0;
    end else if (release_taken) begin
      release_high_q <= (ror_dma_release.sn >= WRAP_LOW);
    end
  end

  // Select the bitmap bits past SN 4,095
  assign ba_wrap_distance = SN_W'(0) - dag_ca_ctrl.ssn;
  assign ba_wrap_mask = ~((64'd1 << ba_wrap_distance) - 64'd1);

  // Mark the scan units walked in resync mode
  assign scan_resync = {scan_mode_second == SCAN_MODE_RESYNC, scan_mode_first == SCAN_MODE_RESYNC};

  // Corner cases
  c_rx_release_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
    release_taken && release_high_q && (ror_dma_release.sn < SN_W'(WIN_SIZE)));

  c_tx_bitmap_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
    dag_ca_ctrl_valid && (dag_ca_ctrl.frame == RXF_BA) && (dag_ca_ctrl.ssn > WRAP_LOW) &&
    ((dag_ca_ctrl.bitmap & ba_wrap_mask) != '0));

  c_bar_past_held :
  cover property (@(posedge clk) disable iff (!rst_n) bar_moves_held);

  c_vht_eof_pad :
  cover property (@(posedge clk) disable iff (!rst_n)
    (framer_state == FRAMER_SEQ_EOF) && framer_token_taken && framer_vht);

  c_signature_in_payload :
  cover property (@(posedge clk) disable iff (!rst_n)
    scan_fire && ((scan_resync & scan_unit_in_psdu & scan_delim_good & ~scan_header_sane) != '0));

  c_key_replaced :
  cover property (@(posedge clk) disable iff (!rst_n)
    tba_reg_cnt_tx_valid && (tba_reg_cnt_tx.status == TXS_KEY_REPLACED));

  // Transmit completions and retries
  c_tx_retried_ok :
  cover property (@(posedge clk) disable iff (!rst_n)
    tba_reg_cnt_tx_valid && (tba_reg_cnt_tx.status == TXS_OK) && (tba_reg_cnt_tx.retries != '0));

  c_tx_retry_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
    tba_reg_cnt_tx_valid && (tba_reg_cnt_tx.status == TXS_RETRY_LIMIT));

  c_tx_fetch_error :
  cover property (@(posedge clk) disable iff (!rst_n)
    tba_reg_cnt_tx_valid && (tba_reg_cnt_tx.status == TXS_FETCH_ERROR));

  c_tx_group_sent :
  cover property (@(posedge clk) disable iff (!rst_n)
    tba_reg_cnt_tx_valid && (tba_reg_cnt_tx.status == TXS_GROUP_SENT));

  c_tx_late_zero_delimiters :
  cover property (@(posedge clk) disable iff (!rst_n)
    agg_tba_event_valid && tba_agg_event_ready && (agg_tba_event.kind == TBA_EV_LATE));

  // Channel access
  c_rts_sent :
  cover property (@(posedge clk) disable iff (!rst_n)
    ca_agg_ctrl_valid && agg_ca_ctrl_ready && (ca_agg_ctrl.kind == CTRL_RTS));

  c_bar_sent :
  cover property (@(posedge clk) disable iff (!rst_n)
    ca_agg_ctrl_valid && agg_ca_ctrl_ready && (ca_agg_ctrl.kind == CTRL_BAR));

  c_txop_continuation :
  cover property (@(posedge clk) disable iff (!rst_n)
    ca_agg_plan_req_valid && agg_ca_plan_req_ready && ca_agg_plan_req.continuation);

  c_internal_collision :
  cover property (@(posedge clk) disable iff (!rst_n) ca_reg_cnt_ac.internal_collision != '0);

  c_response_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) ca_reg_cnt_ac.response_timeout != '0);

  c_rts_fail :
  cover property (@(posedge clk) disable iff (!rst_n) ca_reg_cnt_ac.rts_fail != '0);

  c_foreign_ack_ignored :
  cover property (@(posedge clk) disable iff (!rst_n) ca_reg_cnt_ac.foreign_ignored != '0);

  // Responses
  c_ack_sent :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_reg_event[RSP_EV_ACK]);

  c_block_ack_sent :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_reg_event[RSP_EV_BA]);

  c_cts_withheld_nav :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_reg_event[RSP_EV_CTS_NAV]);

  // Receive errors and reordering
  c_rx_bad_fcs :
  cover property (@(posedge clk) disable iff (!rst_n) dag_reg_rx_event.bad_fcs);

  c_rx_cut :
  cover property (@(posedge clk) disable iff (!rst_n) dag_reg_rx_event.cut);

  c_rx_no_space :
  cover property (@(posedge clk) disable iff (!rst_n) dag_reg_rx_event.no_space);

  c_rx_duplicate :
  cover property (@(posedge clk) disable iff (!rst_n) dag_reg_rx_event.duplicate);

  c_rx_refused :
  cover property (@(posedge clk) disable iff (!rst_n) dag_reg_rx_event.refused);

  c_rx_other_bss :
  cover property (@(posedge clk) disable iff (!rst_n) dag_reg_rx_event.other_bss);

  c_hole_flushed :
  cover property (@(posedge clk) disable iff (!rst_n) ror_reg_event.hole_flushed);

  c_stale_result :
  cover property (@(posedge clk) disable iff (!rst_n) ror_reg_event.stale_result);

  // Receive completions with an error status
  c_rx_mic_fail :
  cover property (@(posedge clk) disable iff (!rst_n)
    dma_reg_cnt_rx_valid && (dma_reg_cnt_rx.status == RXS_MIC));

  c_rx_replay :
  cover property (@(posedge clk) disable iff (!rst_n)
    dma_reg_cnt_rx_valid && (dma_reg_cnt_rx.status == RXS_REPLAY));

  c_rx_flushed :
  cover property (@(posedge clk) disable iff (!rst_n)
    dma_reg_cnt_rx_valid && (dma_reg_cnt_rx.status == RXS_FLUSHED));

  c_rx_key_old :
  cover property (@(posedge clk) disable iff (!rst_n)
    dma_reg_cnt_rx_valid && (dma_reg_cnt_rx.status == RXS_KEY_OLD));

  // Host and staging errors
  c_tx_ecc_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) stg_reg_ecc_event.tx_uncorrectable);

  c_rx_ecc_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) stg_reg_ecc_event.rx_uncorrectable);

  c_ecc_log_full :
  cover property (@(posedge clk) disable iff (!rst_n) stg_reg_ecc_event.log_lost);

  c_desc_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) dma_reg_err_event.desc_read_err);

  c_rx_ring_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) dma_reg_err_event.rx_ring_read_err);

  c_rx_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) dma_reg_err_event.rx_data_write_err);

  c_cpl_write_error :
  cover property (@(posedge clk) disable iff (!rst_n)
    dma_reg_err_event.tx_cpl_write_err || dma_reg_err_event.rx_cpl_write_err);

endmodule

bind clm_lmac clm_lmac_cover_chk u_cover_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .ror_dma_release_valid(ror_dma_release_valid),
    .dma_ror_release_ready(dma_ror_release_ready),
    .ror_dma_release      (ror_dma_release),
    .dag_ca_ctrl_valid    (dag_ca_ctrl_valid),
    .dag_ca_ctrl          (dag_ca_ctrl),
    .bar_moves_held       (u_rx_reorder.compute_valid_q &&
                           (u_rx_reorder.compute_event_q.kind == clm_rx_reorder_pkg::EV_BAR) &&
                           u_rx_reorder.compute_step.write &&
                           (u_rx_reorder.compute_state.word.held != '0)),
    .framer_state         (u_tx_agg.u_framer.u_seq.state_q),
    .framer_token_taken   (u_tx_agg.u_framer.u_seq.token_taken),
    .framer_vht           (u_tx_agg.u_framer.u_seq.ppdu_vht_q),
    .scan_fire            (u_rx_deagg.u_scan.scan_fire),
    .scan_mode_first      (u_rx_deagg.u_scan.mode_u[0]),
    .scan_mode_second     (u_rx_deagg.u_scan.mode_u[1]),
    .scan_delim_good      (u_rx_deagg.u_scan.delim_good),
    .scan_header_sane     (u_rx_deagg.u_scan.header_sane),
    .scan_unit_in_psdu    (u_rx_deagg.u_scan.unit_in_psdu),
    .tba_reg_cnt_tx_valid (tba_reg_cnt_tx_valid),
    .tba_reg_cnt_tx       (tba_reg_cnt_tx),
    .dma_reg_cnt_rx_valid (dma_reg_cnt_rx_valid),
    .dma_reg_cnt_rx       (dma_reg_cnt_rx),
    .agg_tba_event_valid  (agg_tba_event_valid),
    .tba_agg_event_ready  (tba_agg_event_ready),
    .agg_tba_event        (agg_tba_event),
    .ca_agg_ctrl_valid    (ca_agg_ctrl_valid),
    .agg_ca_ctrl_ready    (agg_ca_ctrl_ready),
    .ca_agg_ctrl          (ca_agg_ctrl),
    .ca_agg_plan_req_valid(ca_agg_plan_req_valid),
    .agg_ca_plan_req_ready(agg_ca_plan_req_ready),
    .ca_agg_plan_req      (ca_agg_plan_req),
    .ca_reg_cnt_ac        (ca_reg_cnt_ac),
    .rsp_reg_event        (rsp_reg_event),
    .dag_reg_rx_event     (dag_reg_rx_event),
    .ror_reg_event        (ror_reg_event),
    .stg_reg_ecc_event    (stg_reg_ecc_event),
    .dma_reg_err_event    (dma_reg_err_event)
);
