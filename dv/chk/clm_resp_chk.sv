// Response generator assertions

module clm_resp_chk
  import clm_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        dag_rsp_rxend_valid,
    input logic        rsp_at_req_valid,
    input at_req_t     rsp_at_req,
    input logic        at_rsp_req_ready,
    input logic        rsp_agg_ctrl_valid,
    input ctrl_frame_t rsp_agg_ctrl,
    input logic        agg_rsp_ctrl_ready,
    input logic        rsp_ca_nav_busy,
    input logic        rsp_ca_resp_busy,
    input logic        response_start
);

  localparam int unsigned RESPONSE_BOUND = 640;
  localparam int unsigned WAIT_W = 11;

  logic              waiting_q;
  logic [WAIT_W-1:0] wait_q;

  // Count cycles from receive end to the hand-over of the response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= 1'b0;
      wait_q <= '0;
    end else begin
      if (response_start) begin
        waiting_q <= 1'b1;
        wait_q <= '0;
      end else if (waiting_q && (!rsp_ca_resp_busy || (rsp_agg_ctrl_valid && agg_rsp_ctrl_ready))) begin
        waiting_q <= 1'b0;
      end else if (waiting_q) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  // A response starts within the bound
  a_response_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    waiting_q |-> (wait_q < WAIT_W'(RESPONSE_BOUND)));

  // No CTS while the NAV is set
  a_cts_idle_nav :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rsp_agg_ctrl_valid && (rsp_agg_ctrl.kind == CTRL_CTS)) |-> !rsp_ca_nav_busy);

  // Every response starts SIFS after the receive end
  a_sifs_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_agg_ctrl_valid |-> rsp_agg_ctrl.txvector.sifs_start);

  // Air-time request held until taken
  a_at_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rsp_at_req_valid && !at_rsp_req_ready) |=> (rsp_at_req_valid && $stable(
      rsp_at_req
  )));

  // Frame held until taken, unless a CTS is withdrawn
  a_ctrl_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rsp_agg_ctrl_valid && !agg_rsp_ctrl_ready && (rsp_agg_ctrl.kind != CTRL_CTS)) |=>
    (rsp_agg_ctrl_valid && $stable(
      rsp_agg_ctrl
  )));

  // A receive end finds the generator idle
  a_rxend_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) dag_rsp_rxend_valid |-> !rsp_ca_resp_busy);

  c_cts_sent :
  cover property (@(posedge clk) disable iff (!rst_n)
    rsp_agg_ctrl_valid && agg_rsp_ctrl_ready && (rsp_agg_ctrl.kind == CTRL_CTS));

endmodule

bind clm_resp clm_resp_chk u_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .dag_rsp_rxend_valid(dag_rsp_rxend_valid),
    .rsp_at_req_valid   (rsp_at_req_valid),
    .rsp_at_req         (rsp_at_req),
    .at_rsp_req_ready   (at_rsp_req_ready),
    .rsp_agg_ctrl_valid (rsp_agg_ctrl_valid),
    .rsp_agg_ctrl       (rsp_agg_ctrl),
    .agg_rsp_ctrl_ready (agg_rsp_ctrl_ready),
    .rsp_ca_nav_busy    (rsp_ca_nav_busy),
    .rsp_ca_resp_busy   (rsp_ca_resp_busy),
    .response_start     (start)
);
