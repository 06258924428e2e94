// Channel access checker

module clm_chan_access_chk
  import clm_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       phy_mac_cca_busy,
    input logic                       rsp_ca_nav_busy,
    input logic                       rsp_ca_resp_busy,
    input logic                       dag_ca_rx_busy,
    input logic                       own_tx_busy,
    input logic                       reg_ca_tsf_wr_valid,
    input logic          [      63:0] ca_all_tsf,
    input logic                       ca_agg_plan_req_valid,
    input plan_req_t                  ca_agg_plan_req,
    input logic                       agg_ca_plan_req_ready,
    input logic          [AC_NUM-1:0] agg_ca_plan_valid,
    input logic                       ca_agg_start_valid,
    input plan_start_t                ca_agg_start,
    input logic                       ca_agg_ctrl_valid,
    input ctrl_frame_t                ca_agg_ctrl,
    input logic                       agg_ca_ctrl_ready,
    input logic                       ca_at_req_valid,
    input at_req_t                    ca_at_req,
    input logic                       at_ca_req_ready,
    input logic                       ca_tba_event_valid,
    input tba_event_t                 ca_tba_event,
    input logic                       tba_ca_bar_valid,
    input bar_req_t                   tba_ca_bar,
    input logic                       ca_tba_bar_ready,
    input logic                       tba_ca_fence_valid,
    input logic          [       1:0] append_overflow,
    input logic                       dag_ca_ctrl_valid,
    input rx_ctrl_t                   dag_ca_ctrl,
    input logic                       ba_from_peer,
    input cnt_ac_event_t              ca_reg_cnt_ac
);

  logic medium_busy;

  assign medium_busy = phy_mac_cca_busy || rsp_ca_nav_busy || rsp_ca_resp_busy || dag_ca_rx_busy ||
      own_tx_busy;

  // No TXOP-starting frame while NAV or CCA is busy
  p_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    ca_agg_start_valid && !ca_agg_start.sifs_start |-> !phy_mac_cca_busy && !rsp_ca_nav_busy);

  p_ctrl_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    ca_agg_ctrl_valid && agg_ca_ctrl_ready |-> !phy_mac_cca_busy && !rsp_ca_nav_busy);

  // Count the own transmission as busy medium
  p_start_own_tx :
  assert property (@(posedge clk) disable iff (!rst_n)
    ca_agg_start_valid && !ca_agg_start.sifs_start |-> !own_tx_busy);

  p_ctrl_own_tx :
  assert property (@(posedge clk) disable iff (!rst_n)
    ca_agg_ctrl_valid && agg_ca_ctrl_ready |-> !own_tx_busy);

  // Let an owed response go first
  p_response_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    ca_agg_start_valid || ca_agg_ctrl_valid |-> !rsp_ca_resp_busy);

  // Start only a ready plan, never together with a control frame
  p_start_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    ca_agg_start_valid |-> agg_ca_plan_valid[ca_agg_start.ac]);

  p_start_or_ctrl :
  assert property (@(posedge clk) disable iff (!rst_n) !(ca_agg_start_valid && ca_agg_ctrl_valid));

  // Hold requests until taken
  p_plan_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ca_agg_plan_req_valid && !agg_ca_plan_req_ready |=>
      ca_agg_plan_req_valid && $stable(
      ca_agg_plan_req
  ));

  p_at_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ca_at_req_valid && !at_ca_req_ready |=> ca_at_req_valid && $stable(
      ca_at_req
  ));

  // Withdraw a control frame only when the medium turns busy
  p_ctrl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ca_agg_ctrl_valid && !agg_ca_ctrl_ready |=>
      (ca_agg_ctrl_valid && $stable(
      ca_agg_ctrl
  )) || medium_busy);

  p_ctrl_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    ca_agg_ctrl_valid |-> (ca_agg_ctrl.kind == CTRL_RTS) || (ca_agg_ctrl.kind == CTRL_BAR));

  // Report only merges, timeouts and RTS failures
  p_event_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    ca_tba_event_valid |->
      (ca_tba_event.kind == TBA_EV_BITMAP) || (ca_tba_event.kind == TBA_EV_BLOCK_ACK) ||
      (ca_tba_event.kind == TBA_EV_TIMEOUT) || (ca_tba_event.kind == TBA_EV_RTS_FAIL));

  // Merge a block ack only from the exchange's peer and TID
  p_block_ack_peer :
  assert property (@(posedge clk) disable iff (!rst_n)
    dag_ca_ctrl_valid && (dag_ca_ctrl.frame == RXF_BA) && !ba_from_peer |=>
      !(ca_tba_event_valid && (ca_tba_event.kind == TBA_EV_BLOCK_ACK)));

  // Pulse each counter event for one category at a time, a collision never for the winner
  p_count_one_ac :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      ca_reg_cnt_ac.txop_won
  ) && $onehot0(
      ca_reg_cnt_ac.rts_fail
  ) && $onehot0(
      ca_reg_cnt_ac.response_timeout
  ) && $onehot0(
      ca_reg_cnt_ac.foreign_ignored
  ));

  p_count_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ca_reg_cnt_ac.internal_collision & ca_reg_cnt_ac.txop_won) == '0);

  // Lose no queue activation
  p_append_room :
  assert property (@(posedge clk) disable iff (!rst_n) append_overflow == '0);

  // Hold a BlockAckReq until taken, or until a session write withdraws it
  p_bar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    tba_ca_bar_valid && !ca_tba_bar_ready && !tba_ca_fence_valid |=> tba_ca_bar_valid && $stable(
      tba_ca_bar
  ));

  // Count the TSF up unless the host writes it
  p_tsf_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    !reg_ca_tsf_wr_valid && (ca_all_tsf != '1) |=>
      (ca_all_tsf == $past(
      ca_all_tsf
  )) || (ca_all_tsf == $past(
      ca_all_tsf
  ) + 64'd1));

endmodule

bind clm_chan_access clm_chan_access_chk u_chk (.*);
