// Receive deaggregator assertions

module clm_rx_deagg_chk
  import clm_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                mac_phy_rx_ready,
    input logic                dag_stg_rsv_valid,
    input logic                dag_dma_buf_take,
    input logic                dag_dma_buf_return,
    input logic                dag_stg_wr_valid,
    input logic                dag_stg_close_valid,
    input rx_stage_hdr_t       dag_stg_close_hdr,
    input logic                dag_rsp_rxend_valid,
    input logic                dag_ca_rx_busy,
    input logic                scan_fire,
    input logic          [1:0] scan_unit_start,
    input logic          [1:0] scan_delim_good,
    input logic                scan_tail_valid,
    input logic                scan_held,
    input logic                commit_req_valid,
    input logic                offer_valid,
    input logic                commit_answer_due,
    input logic                ror_dag_answer_valid,
    input logic                decision_push,
    input logic                decision_ready,
    input logic                decision_pop,
    input logic                decision_valid,
    input logic                scan_bad_delim,
    input logic                commit_too_long,
    input logic                bad_delim_defer
);

  localparam int unsigned OPEN_W = 8;

  logic [OPEN_W-1:0] open_q;

  // Count reserved entries not yet closed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      open_q <= open_q + OPEN_W'(dag_stg_rsv_valid) - OPEN_W'(dag_stg_close_valid);
    end
  end

  // PHY receive port held off in reset
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !mac_phy_rx_ready);

  // Every reservation takes one host buffer
  a_take_with_reserve :
  assert property (@(posedge clk) disable iff (!rst_n) dag_stg_rsv_valid == dag_dma_buf_take);

  // No MPDU starts from a failed delimiter
  a_start_needs_good_delimiter :
  assert property (@(posedge clk) disable iff (!rst_n)
    scan_fire |-> ((scan_unit_start & ~scan_delim_good) == '0));

  // Staging writes and closes only inside a reserved entry
  a_write_inside_entry :
  assert property (@(posedge clk) disable iff (!rst_n) dag_stg_wr_valid |-> (open_q != '0));

  a_close_inside_entry :
  assert property (@(posedge clk) disable iff (!rst_n) dag_stg_close_valid |-> (open_q != '0));

  // A buffer is given back only with a skipped close
  a_return_with_skip :
  assert property (@(posedge clk) disable iff (!rst_n)
    dag_dma_buf_return |-> (dag_stg_close_valid && dag_stg_close_hdr.skip));

  // A waiting aligner word never meets a held unit
  a_tail_without_held :
  assert property (@(posedge clk) disable iff (!rst_n) scan_tail_valid |-> !scan_held);

  // Commit and offer requests never meet
  a_request_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(commit_req_valid && offer_valid));

  // Each commit gets its answer after the fixed latency
  a_answer_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) commit_answer_due |-> ror_dag_answer_valid);

  // Decision FIFO neither overflows nor runs dry
  a_decision_room :
  assert property (@(posedge clk) disable iff (!rst_n) decision_push |-> decision_ready);

  a_decision_ready_at_close :
  assert property (@(posedge clk) disable iff (!rst_n) decision_pop |-> decision_valid);

  // Receive end summary only while busy
  a_summary_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) dag_rsp_rxend_valid |-> dag_ca_rx_busy);

  // Cover the corner cases
  c_resync_start :
  cover property (@(posedge clk) disable iff (!rst_n) scan_fire && (scan_unit_start != '0));

  // No bad-delimiter count is lost when the scan and the commit report together
  a_bad_delim_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(scan_bad_delim && commit_too_long && bad_delim_defer));

  c_too_long :
  cover property (@(posedge clk) disable iff (!rst_n) commit_too_long);

  c_skip_close :
  cover property (@(posedge clk) disable iff (!rst_n)
    dag_stg_close_valid && dag_stg_close_hdr.skip);

endmodule

bind clm_rx_deagg clm_rx_deagg_chk u_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .mac_phy_rx_ready    (mac_phy_rx_ready),
    .dag_stg_rsv_valid   (dag_stg_rsv_valid),
    .dag_dma_buf_take    (dag_dma_buf_take),
    .dag_dma_buf_return  (dag_dma_buf_return),
    .dag_stg_wr_valid    (dag_stg_wr_valid),
    .dag_stg_close_valid (dag_stg_close_valid),
    .dag_stg_close_hdr   (dag_stg_close_hdr),
    .dag_rsp_rxend_valid (dag_rsp_rxend_valid),
    .dag_ca_rx_busy      (dag_ca_rx_busy),
    .scan_fire           (u_scan.scan_fire),
    .scan_unit_start     (u_scan.unit_start),
    .scan_delim_good     (u_scan.delim_good),
    .scan_tail_valid     (u_scan.tail_q.valid),
    .scan_held           (u_scan.held_q),
    .commit_req_valid    (u_commit.req_valid_q),
    .offer_valid         (u_commit.parse_offer_valid),
    .commit_answer_due   (u_commit.done.mpdu && u_commit.done.commit),
    .ror_dag_answer_valid(ror_dag_answer_valid),
    .decision_push       (u_commit.decision_push),
    .decision_ready      (u_commit.decision_ready),
    .decision_pop        (u_commit.decision_pop),
    .decision_valid      (u_commit.decision_valid),
    .scan_bad_delim      (scan_event_bad_delim),
    .commit_too_long     (commit_event_too_long),
    .bad_delim_defer     (bad_delim_defer_q)
);
