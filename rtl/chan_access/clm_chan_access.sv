// Channel access

module clm_chan_access
  import clm_pkg::*;
#(
    parameter bit SMALL_BUILD = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input cfg_t reg_all_cfg,

    // TSF
    input  logic        reg_ca_tsf_wr_valid,
    input  logic [63:0] reg_ca_tsf_wr,
    output logic [63:0] ca_all_tsf,

    // Medium state
    input logic     phy_mac_cca_busy,
    input logic     mac_phy_txstart_valid,
    input logic     phy_mac_txstart_ready,
    input logic     phy_mac_txend,
    input logic     phy_mac_rxend,
    input logic     rsp_ca_nav_busy,
    input logic     rsp_ca_resp_busy,
    input logic     dag_ca_rx_busy,
    input logic     dag_ca_rxend_valid,
    input logic     dag_ca_rxend_error,
    input logic     dag_ca_ctrl_valid,
    input rx_ctrl_t dag_ca_ctrl,

    // Queue activity and BlockAckReq
    input  logic         dma_ca_qevent_valid,
    input  queue_event_t dma_ca_qevent,
    input  logic         tba_ca_qevent_valid,
    input  queue_event_t tba_ca_qevent,
    input  logic         tba_ca_bar_valid,
    input  bar_req_t     tba_ca_bar,
    output logic         ca_tba_bar_ready,
    input  logic         tba_ca_fence_valid,
    input  queue_t       tba_ca_fence,
    input  sess_hold_t   reg_ca_sess_hold,

    // Plans
    output logic                     ca_agg_plan_req_valid,
    output plan_req_t                ca_agg_plan_req,
    input  logic                     agg_ca_plan_req_ready,
    input  logic        [AC_NUM-1:0] agg_ca_plan_valid,
    input  plan_info_t  [AC_NUM-1:0] agg_ca_plan_info,
    input  logic                     agg_ca_plan_empty_valid,
    input  ac_e                      agg_ca_plan_empty,
    input  logic        [AC_NUM-1:0] agg_ca_plan_hold,
    output logic                     ca_agg_start_valid,
    output plan_start_t              ca_agg_start,
    output logic                     ca_agg_ctrl_valid,
    output ctrl_frame_t              ca_agg_ctrl,
    input  logic                     agg_ca_ctrl_ready,
    output logic                     ca_agg_sifs_late,
    output logic                     ca_agg_slot_late,
    input  logic                     agg_ca_txend_valid,
    input  tx_end_t                  agg_ca_txend,
    input  logic                     agg_tba_event_valid,
    input  tba_event_t               agg_tba_event,

    // Air time
    output logic    ca_at_req_valid,
    output at_req_t ca_at_req,
    input  logic    at_ca_req_ready,
    input  logic    at_ca_rsp_valid,
    input  at_rsp_t at_ca_rsp,

    // Transmit scoreboard
    output logic       ca_tba_event_valid,
    output tba_event_t ca_tba_event,
    output logic       ca_tba_event_stale,
    output logic       ca_tba_event_bar_clear,
    output logic       ca_tba_stale_valid,
    output queue_t     ca_tba_stale_txq,

    // Counter events
    output cnt_ac_event_t ca_reg_cnt_ac
);

  localparam int unsigned TIME_W = 26;

  // Exchange
  ac_e                                 xac_q;
  logic                                contending;
  logic                                exchange_open;
  logic                                idle_counts;
  logic                                win;
  logic                                rts_wait;
  logic                                start_now;
  logic                                data_start;
  logic                                data_request;
  logic                                data_cancel;
  logic                                ba_from_peer;

  // TXOP time and plan budgets
  logic        [AC_NUM-1:0][CYC_W-1:0] budget_cycles;
  logic        [AC_NUM-1:0]            budget_continuation;
  logic                                txop_on;
  logic                                next_fits;
  logic        [AC_NUM-1:0]            hold_q;

  // BlockAckReqs
  logic        [AC_NUM-1:0]            bar_pending;
  logic        [AC_NUM-1:0]            bar_contend;
  logic                                bar_first;
  bar_req_t                            xbar;
  logic                                bar_offered;
  logic                                bar_sent;
  logic                                bar_returned;
  logic                                bar_done;
  logic                                merge_valid;
  queue_t                              merge_txq;
  logic        [  SN_W-1:0]            merge_ssn;
  logic                                merge_cleared;

  // RTS Duration per category, asked before the win
  logic        [AC_NUM-1:0]            rts_match;
  logic        [AC_NUM-1:0][ US_W-1:0] rts_duration;

  // Medium and contention
  logic                                medium_free;
  logic                                own_tx_q;
  logic                                own_tx_busy;
  logic                                medium_idle;
  logic        [AC_NUM-1:0]            contend;
  logic                                win_valid;
  ac_e                                 win_ac;
  logic        [AC_NUM-1:0]            collision;
  logic        [AC_NUM-1:0]            cw_fail;
  logic        [AC_NUM-1:0]            cw_fail_long;
  logic        [AC_NUM-1:0]            cw_success;
  logic        [AC_NUM-1:0]            draw;

  // Plan of the exchange and its charges
  plan_info_t                          xplan;
  logic                                xplan_valid;
  logic                                use_rts;
  nonht_rate_e                         control_rate;
  logic                                charge_valid;
  ac_e                                 charge_ac;
  logic        [ CYC_W-1:0]            charge_cycles;
  logic        [       1:0]            append_overflow;
  logic                                unused_fields;

  // Keep the TSF
  clm_ca_tsf u_tsf (
      .clk                (clk),
      .rst_n              (rst_n),
      .reg_ca_tsf_wr_valid(reg_ca_tsf_wr_valid),
      .reg_ca_tsf_wr      (reg_ca_tsf_wr),
      .ca_all_tsf         (ca_all_tsf)
  );

  // Track the own transmission, responses included, from the start request to its end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_tx_q <= 1'b0;
    end else if (phy_mac_txend) begin
      own_tx_q <= 1'b0;
    end else if (mac_phy_txstart_valid && phy_mac_txstart_ready) begin
      own_tx_q <= 1'b1;
    end
  end

  assign own_tx_busy = mac_phy_txstart_valid || own_tx_q;

  // Decode the medium
  assign medium_free = !phy_mac_cca_busy && !rsp_ca_nav_busy && !rsp_ca_resp_busy &&
      !dag_ca_rx_busy && !own_tx_busy;
  assign medium_idle = medium_free && idle_counts;
  assign contend = (agg_ca_plan_valid | bar_contend) & {AC_NUM{reg_all_cfg.tx_enable}};

  clm_ca_backoff u_backoff (
      .clk              (clk),
      .rst_n            (rst_n),
      .edca             (reg_all_cfg.edca),
      .eifs_us          (reg_all_cfg.eifs_us),
      .short_retry_limit(reg_all_cfg.short_retry_limit),
      .long_retry_limit (reg_all_cfg.long_retry_limit),
      .own_addr         (reg_all_cfg.own_addr),
      .medium_idle      (medium_idle),
      .contend          (contend),
      .rxend_valid      (dag_ca_rxend_valid),
      .rxend_error      (dag_ca_rxend_error),
      .cw_fail          (cw_fail),
      .cw_fail_long     (cw_fail_long),
      .cw_success       (cw_success),
      .draw             (draw),
      .win_valid        (win_valid),
      .win_ac           (win_ac),
      .collision        (collision)
  );

  clm_ca_txop #(
      .TIME_W(TIME_W)
  ) u_txop (
      .clk                (clk),
      .rst_n              (rst_n),
      .edca               (reg_all_cfg.edca),
      .agg_ca_plan_valid  (agg_ca_plan_valid),
      .agg_ca_plan_info   (agg_ca_plan_info),
      .contending         (contending),
      .exchange_open      (exchange_open),
      .win_valid          (win_valid),
      .win_ac             (win_ac),
      .exchange_ac        (xac_q),
      .start_valid        (start_now),
      .txop_on            (txop_on),
      .next_fits          (next_fits),
      .budget_cycles      (budget_cycles),
      .budget_continuation(budget_continuation)
  );

  clm_ca_drr #(
      .SMALL_BUILD(SMALL_BUILD)
  ) u_drr (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .drr_quantum_us         (reg_all_cfg.drr_quantum_us),
      .dma_ca_qevent_valid    (dma_ca_qevent_valid),
      .dma_ca_qevent          (dma_ca_qevent),
      .tba_ca_qevent_valid    (tba_ca_qevent_valid),
      .tba_ca_qevent          (tba_ca_qevent),
      .ca_agg_plan_req_valid  (ca_agg_plan_req_valid),
      .ca_agg_plan_req        (ca_agg_plan_req),
      .agg_ca_plan_req_ready  (agg_ca_plan_req_ready),
      .agg_ca_plan_valid      (agg_ca_plan_valid),
      .agg_ca_plan_empty_valid(agg_ca_plan_empty_valid),
      .agg_ca_plan_empty      (agg_ca_plan_empty),
      .ca_agg_start_valid     (start_now),
      .ca_agg_start_ac        (xac_q),
      .agg_ca_late_valid      (agg_tba_event_valid && (agg_tba_event.kind == TBA_EV_LATE)),
      .agg_ca_late_txq        (agg_tba_event.txq),
      .budget_cycles          (budget_cycles),
      .budget_continuation    (budget_continuation),
      .hold                   (hold_q),
      .charge_valid           (charge_valid),
      .charge_ac              (charge_ac),
      .charge_cycles          (charge_cycles),
      .append_overflow        (append_overflow)
  );

  // Select the plan of the exchange
  assign xplan = agg_ca_plan_info[xac_q];
  assign xplan_valid = agg_ca_plan_valid[xac_q];
  assign use_rts = xplan.needs_rts || rts_length_above(
      xplan.txvector.psdu_length, reg_all_cfg.rts_threshold
  );

  // Run the exchange
  clm_ca_exchange #(
      .TIME_W(TIME_W)
  ) u_exchange (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .rts_threshold         (reg_all_cfg.rts_threshold),
      .ack_timeout_us        (reg_all_cfg.ack_timeout_us),
      .ba_timeout_us         (reg_all_cfg.ba_timeout_us),
      .medium_free           (medium_free),
      .own_tx_busy           (own_tx_busy),
      .mac_phy_txstart_valid (mac_phy_txstart_valid),
      .phy_mac_rxend         (phy_mac_rxend),
      .rsp_ca_resp_busy      (rsp_ca_resp_busy),
      .dag_ca_rx_busy        (dag_ca_rx_busy),
      .dag_ca_ctrl_valid     (dag_ca_ctrl_valid),
      .dag_ca_ctrl           (dag_ca_ctrl),
      .win_valid             (win_valid),
      .win_ac                (win_ac),
      .collision             (collision),
      .txop_on               (txop_on),
      .next_fits             (next_fits),
      .exchange_ac           (xac_q),
      .contending            (contending),
      .exchange_open         (exchange_open),
      .idle_counts           (idle_counts),
      .cw_fail               (cw_fail),
      .cw_fail_long          (cw_fail_long),
      .cw_success            (cw_success),
      .draw                  (draw),
      .exchange_plan         (xplan),
      .exchange_plan_valid   (xplan_valid),
      .agg_ca_plan_hold      (agg_ca_plan_hold),
      .use_rts               (use_rts),
      .rts_match             (rts_match),
      .win                   (win),
      .rts_wait              (rts_wait),
      .ca_agg_start_valid    (start_now),
      .ca_agg_start          (ca_agg_start),
      .ca_agg_ctrl_valid     (ca_agg_ctrl_valid),
      .agg_ca_ctrl_ready     (agg_ca_ctrl_ready),
      .ca_agg_sifs_late      (ca_agg_sifs_late),
      .agg_ca_txend_valid    (agg_ca_txend_valid),
      .agg_ca_txend          (agg_ca_txend),
      .agg_tba_event_valid   (agg_tba_event_valid),
      .agg_tba_event         (agg_tba_event),
      .data_start            (data_start),
      .data_request          (data_request),
      .data_cancel           (data_cancel),
      .bar_pending           (bar_pending),
      .bar_first             (bar_first),
      .exchange_bar          (xbar),
      .merge_cleared         (merge_cleared),
      .bar_offered           (bar_offered),
      .bar_sent              (bar_sent),
      .bar_returned          (bar_returned),
      .bar_done              (bar_done),
      .merge_valid           (merge_valid),
      .merge_txq             (merge_txq),
      .merge_ssn             (merge_ssn),
      .tba_ca_fence_valid    (tba_ca_fence_valid),
      .tba_ca_fence          (tba_ca_fence),
      .ca_tba_event_valid    (ca_tba_event_valid),
      .ca_tba_event          (ca_tba_event),
      .ca_tba_event_stale    (ca_tba_event_stale),
      .ca_tba_event_bar_clear(ca_tba_event_bar_clear),
      .ca_tba_stale_valid    (ca_tba_stale_valid),
      .ca_tba_stale_txq      (ca_tba_stale_txq),
      .ba_from_peer          (ba_from_peer),
      .ca_reg_cnt_ac         (ca_reg_cnt_ac)
  );

  assign ca_agg_start_valid = start_now;
  assign ca_agg_slot_late   = phy_mac_cca_busy || rsp_ca_nav_busy || dag_ca_rx_busy;

  // Hold BlockAckReqs and build control frames
  clm_ca_ctrl u_ctrl (
      .clk                (clk),
      .rst_n              (rst_n),
      .basic_rates        (reg_all_cfg.basic_rates),
      .own_addr           (reg_all_cfg.own_addr),
      .tba_ca_bar_valid   (tba_ca_bar_valid),
      .tba_ca_bar         (tba_ca_bar),
      .ca_tba_bar_ready   (ca_tba_bar_ready),
      .exchange_ac        (xac_q),
      .exchange_plan      (xplan),
      .exchange_plan_valid(xplan_valid),
      .win                (win),
      .use_rts            (use_rts),
      .rts_wait           (rts_wait),
      .rts_match          (rts_match[xac_q]),
      .rts_duration       (rts_duration[xac_q]),
      .bar_offered        (bar_offered),
      .bar_sent           (bar_sent),
      .bar_returned       (bar_returned),
      .bar_done           (bar_done),
      .merge_valid        (merge_valid),
      .merge_txq          (merge_txq),
      .merge_ssn          (merge_ssn),
      .fence_valid        (tba_ca_fence_valid),
      .fence_txq          (tba_ca_fence),
      .reg_ca_sess_hold   (reg_ca_sess_hold),
      .bar_pending        (bar_pending),
      .bar_contend        (bar_contend),
      .merge_cleared      (merge_cleared),
      .bar_first          (bar_first),
      .exchange_bar       (xbar),
      .control_rate       (control_rate),
      .ca_agg_ctrl        (ca_agg_ctrl)
  );

  // Ask the RTS Durations and the PPDU charges
  clm_ca_airtime u_airtime (
      .clk                (clk),
      .rst_n              (rst_n),
      .rts_threshold      (reg_all_cfg.rts_threshold),
      .control_rate       (control_rate),
      .agg_ca_plan_valid  (agg_ca_plan_valid),
      .agg_ca_plan_info   (agg_ca_plan_info),
      .charge_start       (start_now),
      .charge_defer       (data_start),
      .charge_commit      (data_request),
      .charge_cancel      (data_cancel),
      .charge_start_ac    (xac_q),
      .charge_start_rate  (xplan.txvector.rate),
      .charge_start_length(xplan.txvector.psdu_length),
      .rts_match          (rts_match),
      .rts_duration       (rts_duration),
      .charge_hold        (hold_q),
      .charge_valid       (charge_valid),
      .charge_ac          (charge_ac),
      .charge_cycles      (charge_cycles),
      .ca_at_req_valid    (ca_at_req_valid),
      .ca_at_req          (ca_at_req),
      .at_ca_req_ready    (at_ca_req_ready),
      .at_ca_rsp_valid    (at_ca_rsp_valid),
      .at_ca_rsp          (at_ca_rsp)
  );

  // Leave the fields used elsewhere, and the checker's taps
  assign unused_fields = ^{reg_all_cfg, append_overflow, ba_from_peer};

endmodule
