// Receive deaggregator

module clm_rx_deagg
  import clm_pkg::*;
  import clm_rx_deagg_pkg::*;
#(
    parameter bit          SMALL_BUILD = 1'b0,
    parameter int unsigned ROR_LATENCY = 4
) (
    input logic        clk,
    input logic        rst_n,
    input cfg_t        reg_all_cfg,
    input logic [31:0] ca_dag_tsf_low,

    // Table writes
    input  logic    reg_dag_tbl_wr_valid,
    input  tbl_wr_t reg_dag_tbl_wr,
    output logic    dag_reg_tbl_wr_ready,

    // PHY receive
    input  logic                phy_mac_rxstart,
    input  rxvector_t           phy_mac_rxvector,
    input  logic                phy_mac_rx_valid,
    input  logic         [63:0] phy_mac_rx_data,
    output logic                mac_phy_rx_ready,
    input  logic                phy_mac_rxend,
    input  rxend_error_e        phy_mac_rxend_error,

    // Receive staging
    output logic                            dag_stg_rsv_valid,
    output logic           [MPDU_LEN_W-1:0] dag_stg_rsv_length,
    output logic           [MPDU_LEN_W-1:0] dag_stg_ask_length,
    input  logic                            stg_dag_rsv_ok,
    output logic                            dag_stg_wr_valid,
    output logic           [          63:0] dag_stg_wr_data,
    output logic                            dag_stg_close_valid,
    output rx_stage_hdr_t                   dag_stg_close_hdr,
    output rx_stage_info_t                  dag_stg_close_info,

    // Host receive buffers
    input  logic dma_dag_buf_avail,
    output logic dag_dma_buf_take,
    output logic dag_dma_buf_return,

    // Reorder engine
    output logic                         dag_ror_req_valid,
    output ror_req_t                     dag_ror_req,
    input  logic                         ror_dag_answer_valid,
    input  ror_answer_e                  ror_dag_answer,
    input  logic        [SESS_GEN_W-1:0] ror_dag_answer_gen,

    // Response generator
    output logic         dag_rsp_rxend_valid,
    output rx_end_info_t dag_rsp_rxend,
    output logic         dag_rsp_nav_valid,
    output nav_update_t  dag_rsp_nav,

    // Channel access
    output logic     dag_ca_rx_busy,
    output logic     dag_ca_rxend_valid,
    output logic     dag_ca_rxend_error,
    output logic     dag_ca_ctrl_valid,
    output rx_ctrl_t dag_ca_ctrl,

    // Counter events
    output logic       [DAG_EV_W-1:0] dag_reg_event,
    output dag_event_t                dag_reg_rx_event
);

  localparam int unsigned STATIONS = build_stations(SMALL_BUILD);
  localparam int unsigned SESSIONS = build_sessions(SMALL_BUILD);

  dag_word_t                     scan_parse_word;
  rxvector_t                     scan_all_rxvector;
  logic         [          31:0] start_tsf_q;
  logic                          scan_all_busy;
  logic                          scan_event_bad_delim;
  logic                          scan_event_phy_error;

  logic                          parse_scan_peer_valid;
  logic         [MPDU_LEN_W-1:0] parse_scan_peer_limit;
  logic                          parse_offer_valid;
  ror_req_t                      parse_offer;
  logic                          parse_commit_valid;
  logic                          parse_commit_ppdu_end;
  rxend_error_e                  parse_commit_error;
  dag_mpdu_t                     parse_commit_mpdu;

  logic                          commit_event_bad_fcs;
  logic                          commit_event_too_long;
  logic                          bad_delim_defer_q;
  logic                          bad_delim_event;
  logic                          commit_event_cut;
  logic                          commit_event_no_space;
  logic                          commit_event_duplicate;
  logic                          commit_event_refused;
  logic                          commit_event_stored;
  logic                          commit_event_other_bss;
  logic                          commit_event_mpdu_valid;
  logic         [     STA_W-1:0] commit_event_station;
  logic         [MPDU_LEN_W-1:0] commit_event_octets;

  // Keep the TSF of the receive start for the staging entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_tsf_q <= '0;
    end else if (phy_mac_rxstart && mac_phy_rx_ready && reg_all_cfg.rx_enable) begin
      start_tsf_q <= ca_dag_tsf_low;
    end
  end

  // Scan delimiters and align MPDU words
  clm_rx_deagg_scan u_scan (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_own_addr         (reg_all_cfg.own_addr),
      .cfg_rx_enable        (reg_all_cfg.rx_enable),
      .phy_mac_rxstart      (phy_mac_rxstart),
      .phy_mac_rxvector     (phy_mac_rxvector),
      .phy_mac_rx_valid     (phy_mac_rx_valid),
      .phy_mac_rx_data      (phy_mac_rx_data),
      .mac_phy_rx_ready     (mac_phy_rx_ready),
      .phy_mac_rxend        (phy_mac_rxend),
      .phy_mac_rxend_error  (phy_mac_rxend_error),
      .dag_stg_rsv_valid    (dag_stg_rsv_valid),
      .dag_stg_rsv_length   (dag_stg_rsv_length),
      .dag_stg_ask_length   (dag_stg_ask_length),
      .stg_dag_rsv_ok       (stg_dag_rsv_ok),
      .dma_dag_buf_avail    (dma_dag_buf_avail),
      .dag_dma_buf_take     (dag_dma_buf_take),
      .parse_scan_peer_valid(parse_scan_peer_valid),
      .parse_scan_peer_limit(parse_scan_peer_limit),
      .scan_parse_word      (scan_parse_word),
      .scan_all_rxvector    (scan_all_rxvector),
      .scan_all_busy        (scan_all_busy),
      .scan_event_bad_delim (scan_event_bad_delim),
      .scan_event_phy_error (scan_event_phy_error)
  );

  // Parse headers, check FCS and match addresses
  clm_rx_deagg_parse #(
      .STATIONS(STATIONS),
      .SESSIONS(SESSIONS)
  ) u_parse (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_own_addr         (reg_all_cfg.own_addr),
      .cfg_bssid            (reg_all_cfg.bssid),
      .reg_dag_tbl_wr_valid (reg_dag_tbl_wr_valid),
      .reg_dag_tbl_wr       (reg_dag_tbl_wr),
      .dag_reg_tbl_wr_ready (dag_reg_tbl_wr_ready),
      .tables_write_allowed (mac_phy_rx_ready && !dag_ca_rx_busy),
      .scan_parse_word      (scan_parse_word),
      .parse_offer_valid    (parse_offer_valid),
      .parse_offer          (parse_offer),
      .parse_scan_peer_valid(parse_scan_peer_valid),
      .parse_scan_peer_limit(parse_scan_peer_limit),
      .parse_commit_valid   (parse_commit_valid),
      .parse_commit_ppdu_end(parse_commit_ppdu_end),
      .parse_commit_error   (parse_commit_error),
      .parse_commit_mpdu    (parse_commit_mpdu)
  );

  // Commit, stage and summarize
  clm_rx_deagg_commit #(
      .STATIONS   (STATIONS),
      .ROR_LATENCY(ROR_LATENCY)
  ) u_commit (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg_accept_group       (reg_all_cfg.accept_group),
      .scan_parse_word        (scan_parse_word),
      .scan_all_rxvector      (scan_all_rxvector),
      .start_tsf_low          (start_tsf_q),
      .scan_all_busy          (scan_all_busy),
      .parse_offer_valid      (parse_offer_valid),
      .parse_offer            (parse_offer),
      .parse_commit_valid     (parse_commit_valid),
      .parse_commit_ppdu_end  (parse_commit_ppdu_end),
      .parse_commit_error     (parse_commit_error),
      .parse_commit_mpdu      (parse_commit_mpdu),
      .parse_peer_valid       (parse_scan_peer_valid),
      .parse_peer_limit       (parse_scan_peer_limit),
      .dag_ror_req_valid      (dag_ror_req_valid),
      .dag_ror_req            (dag_ror_req),
      .ror_dag_answer_valid   (ror_dag_answer_valid),
      .ror_dag_answer         (ror_dag_answer),
      .ror_dag_answer_gen     (ror_dag_answer_gen),
      .dag_stg_wr_valid       (dag_stg_wr_valid),
      .dag_stg_wr_data        (dag_stg_wr_data),
      .dag_stg_close_valid    (dag_stg_close_valid),
      .dag_stg_close_hdr      (dag_stg_close_hdr),
      .dag_stg_close_info     (dag_stg_close_info),
      .dag_dma_buf_return     (dag_dma_buf_return),
      .dag_ca_ctrl_valid      (dag_ca_ctrl_valid),
      .dag_ca_ctrl            (dag_ca_ctrl),
      .dag_rsp_nav_valid      (dag_rsp_nav_valid),
      .dag_rsp_nav            (dag_rsp_nav),
      .dag_rsp_rxend_valid    (dag_rsp_rxend_valid),
      .dag_rsp_rxend          (dag_rsp_rxend),
      .dag_ca_rxend_valid     (dag_ca_rxend_valid),
      .dag_ca_rxend_error     (dag_ca_rxend_error),
      .dag_ca_rx_busy         (dag_ca_rx_busy),
      .commit_event_bad_fcs   (commit_event_bad_fcs),
      .commit_event_too_long  (commit_event_too_long),
      .commit_event_cut       (commit_event_cut),
      .commit_event_no_space  (commit_event_no_space),
      .commit_event_duplicate (commit_event_duplicate),
      .commit_event_refused   (commit_event_refused),
      .commit_event_stored    (commit_event_stored),
      .commit_event_other_bss (commit_event_other_bss),
      .commit_event_mpdu_valid(commit_event_mpdu_valid),
      .commit_event_station   (commit_event_station),
      .commit_event_octets    (commit_event_octets)
  );

  // Count an MPDU too long for its peer as a bad delimiter. When the scan
  // reports one in the same cycle, the later one is counted a cycle late.
  assign bad_delim_event = scan_event_bad_delim || commit_event_too_long || bad_delim_defer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_delim_defer_q <= 1'b0;
    end else begin
      bad_delim_defer_q <= (scan_event_bad_delim && commit_event_too_long) ||
                           (bad_delim_defer_q && (scan_event_bad_delim || commit_event_too_long));
    end
  end

  // Gather counter events
  always_comb begin
    dag_reg_event = '0;
    dag_reg_event[DAG_EV_BAD_DELIM] = bad_delim_event;
    dag_reg_event[DAG_EV_BAD_FCS] = commit_event_bad_fcs;
    dag_reg_event[DAG_EV_CUT] = commit_event_cut;
    dag_reg_event[DAG_EV_NO_SPACE] = commit_event_no_space;
    dag_reg_event[DAG_EV_DUPLICATE] = commit_event_duplicate;
    dag_reg_event[DAG_EV_REFUSED] = commit_event_refused;
    dag_reg_event[DAG_EV_STORED] = commit_event_stored;
    dag_reg_event[DAG_EV_PHY_ERROR] = scan_event_phy_error;
    dag_reg_event[DAG_EV_OTHER_BSS] = commit_event_other_bss;
  end

  always_comb begin
    dag_reg_rx_event = '0;
    dag_reg_rx_event.bad_delim = bad_delim_event;
    dag_reg_rx_event.bad_fcs = commit_event_bad_fcs;
    dag_reg_rx_event.cut = commit_event_cut;
    dag_reg_rx_event.phy_error = scan_event_phy_error;
    dag_reg_rx_event.no_space = commit_event_no_space;
    dag_reg_rx_event.duplicate = commit_event_duplicate;
    dag_reg_rx_event.refused = commit_event_refused;
    dag_reg_rx_event.other_bss = commit_event_other_bss;
    dag_reg_rx_event.stored = commit_event_stored;
    dag_reg_rx_event.mpdu_valid = commit_event_mpdu_valid;
    dag_reg_rx_event.station = commit_event_station;
    dag_reg_rx_event.octets = commit_event_octets;
  end

endmodule
