// Framer checker

module clm_tx_framer_chk
  import clm_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       mac_phy_txstart_valid,
    input txvector_t                  mac_phy_txvector,
    input logic                       phy_mac_txstart_ready,
    input logic                       ca_agg_slot_late,
    input logic                       mac_phy_tx_valid,
    input logic      [          63:0] mac_phy_tx_data,
    input logic                       mac_phy_tx_last,
    input logic                       phy_mac_tx_ready,
    input logic                       stg_agg_rd_valid,
    input logic                       data_fifo_in_ready,
    input logic                       rsp_agg_ctrl_valid,
    input logic                       agg_rsp_ctrl_ready,
    input logic                       agg_ca_ctrl_ready,
    input ctrl_frame_t                ca_agg_ctrl,
    input logic                       frm_pln_start_ready,
    input logic                       seq_token_taken,
    input logic      [           1:0] seq_token_dwords,
    input logic      [PSDU_LEN_W-2:0] seq_dwords_left,
    input logic                       seq_withdraw,
    input logic                       seq_launch_late,
    input logic                       seq_nonht_untaken,
    input logic                       seq_ppdu_ctrl,
    input logic                       seq_requeue,
    input sess_hold_t                 reg_frm_sess_hold,
    input queue_t                     seq_ppdu_txq,
    input logic                       asm_out_push,
    input logic                       asm_last_queued
);

  logic                  in_ppdu_q;
  logic                  started_q;
  logic [PSDU_LEN_W-1:0] psdu_length_q;
  logic [PSDU_LEN_W-1:0] words_q;
  logic                  beat;
  logic                  plan_busy_q;

  assign beat = mac_phy_tx_valid && phy_mac_tx_ready;

  // Track the open PPDU
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_ppdu_q <= 1'b0;
      started_q <= 1'b0;
      psdu_length_q <= '0;
      words_q <= '0;
    end else begin
      if (mac_phy_txstart_valid && phy_mac_txstart_ready) begin
        started_q <= 1'b1;
        psdu_length_q <= mac_phy_txvector.psdu_length;
        words_q <= '0;
      end
      if (beat) begin
        in_ppdu_q <= !mac_phy_tx_last;
        words_q   <= words_q + 1'b1;
        if (mac_phy_tx_last) begin
          started_q <= 1'b0;
        end
      end
    end
  end

  // Data never runs dry inside a PPDU
  assert property (@(posedge clk) disable iff (!rst_n) in_ppdu_q |-> !(phy_mac_tx_ready && !mac_phy_tx_valid))
  else $error("transmit data ran dry inside a PPDU");

  // Data waits for TXSTART
  assert property (@(posedge clk) disable iff (!rst_n) mac_phy_tx_valid |-> started_q)
  else $error("transmit data before TXSTART");

  // The last word ends the declared PSDU exactly
  assert property (@(posedge clk) disable iff (!rst_n)
                   beat && mac_phy_tx_last |-> ((words_q + 1'b1) == ((psdu_length_q + 7) >> 3)))
  else $error("PSDU word count differs from the declared length");

  assert property (@(posedge clk) disable iff (!rst_n)
                   beat && !mac_phy_tx_last |-> ((words_q + 1'b1) < ((psdu_length_q + 7) >> 3)))
  else $error("PSDU runs past the declared length");

  // Held transfers stay stable
  assert property (@(posedge clk) disable iff (!rst_n)
                   mac_phy_tx_valid && !phy_mac_tx_ready |=>
                   mac_phy_tx_valid && $stable(
      mac_phy_tx_data
  ) && $stable(
      mac_phy_tx_last
  ))
  else $error("transmit data changed while held");

  assert property (@(posedge clk) disable iff (!rst_n)
                   mac_phy_txstart_valid && !phy_mac_txstart_ready && !seq_withdraw |=>
                   mac_phy_txstart_valid && $stable(
      mac_phy_txvector
  ))
  else $error("TXVECTOR changed while held");

  // A TXOP start is raised only from an edge that saw CCA, the NAV and receptions idle
  assert property (@(posedge clk) disable iff (!rst_n)
                   $rose(mac_phy_txstart_valid) && !mac_phy_txvector.sifs_start |->
                   !$past(ca_agg_slot_late))
  else $error("transmit start raised after the medium was seen busy");

  // A plan's TXOP start is raised only if the medium stayed idle from the cycle the framer took
  // the plan, which is the win, to the edge the request rises in. A non-HT start rises a few
  // cycles after its win.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_busy_q <= 1'b0;
    end else if (frm_pln_start_ready) begin
      plan_busy_q <= ca_agg_slot_late;
    end else if (ca_agg_slot_late) begin
      plan_busy_q <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   $rose(mac_phy_txstart_valid) && !mac_phy_txvector.sifs_start && !seq_ppdu_ctrl
                   |-> !plan_busy_q)
  else $error("plan start raised after the medium was seen busy since the win");

  c_nonht_requeue :
  cover property (@(posedge clk) disable iff (!rst_n) seq_requeue);

  // Note the session of an RTS or BlockAckReq at its take
  logic   rts_q;
  logic   bar_q;
  queue_t ctrl_txq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rts_q <= 1'b0;
      bar_q <= 1'b0;
      ctrl_txq_q <= '0;
    end else if (agg_rsp_ctrl_ready || agg_ca_ctrl_ready || frm_pln_start_ready) begin
      rts_q <= agg_ca_ctrl_ready && (ca_agg_ctrl.kind == CTRL_RTS);
      bar_q <= agg_ca_ctrl_ready && (ca_agg_ctrl.kind == CTRL_BAR);
      ctrl_txq_q <= ca_agg_ctrl.txq;
    end
  end

  // No request of a plan, RTS or BlockAckReq rises for a session whose entry write the register
  // port has taken and not every unit has yet
  a_no_start_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   $rose(mac_phy_txstart_valid) && !seq_ppdu_ctrl |->
                   !sess_held(reg_frm_sess_hold, seq_ppdu_txq))
  else $error("plan start raised for a session whose entry write is held");

  a_no_rts_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   $rose(mac_phy_txstart_valid) && seq_ppdu_ctrl && rts_q |->
                   !sess_held(reg_frm_sess_hold, ctrl_txq_q))
  else $error("RTS raised for a plan of a session whose entry write is held");

  a_no_bar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   $rose(mac_phy_txstart_valid) && seq_ppdu_ctrl && bar_q |->
                   !sess_held(reg_frm_sess_hold, ctrl_txq_q))
  else $error("BlockAckReq raised for a session whose entry write is held");

  // Only a start whose moment passed is withdrawn
  assert property (@(posedge clk) disable iff (!rst_n)
                   seq_withdraw && mac_phy_txstart_valid |-> seq_launch_late)
  else $error("transmit start withdrawn in time");

  // A non-HT plan asks for its start only once its MPDU has passed the checks
  assert property (@(posedge clk) disable iff (!rst_n) mac_phy_txstart_valid |-> !seq_nonht_untaken)
  else $error("non-HT start raised before its MPDU was checked");

  // The landing FIFO has room for every read
  assert property (@(posedge clk) disable iff (!rst_n) stg_agg_rd_valid |-> data_fifo_in_ready)
  else $error("staging read landed in a full FIFO");

  // A waiting response goes first
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_agg_ctrl_valid |-> !(agg_ca_ctrl_ready || frm_pln_start_ready))
  else $error("a start was taken ahead of a waiting response");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {agg_rsp_ctrl_ready, agg_ca_ctrl_ready, frm_pln_start_ready}
  ))
  else $error("two PPDUs accepted at once");

  // The output queue holds at most one last word, which the PHY takes before the next PSDU
  assert property (@(posedge clk) disable iff (!rst_n) asm_out_push |-> !asm_last_queued)
  else $error("words queued behind the last word of a PSDU");

  // Tokens never run past the declared PSDU
  assert property (@(posedge clk) disable iff (!rst_n)
                   seq_token_taken |-> (seq_dwords_left >= (PSDU_LEN_W - 1)'(seq_token_dwords)))
  else $error("plan overruns the declared PSDU length");

endmodule

bind clm_tx_framer clm_tx_framer_chk u_tx_framer_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .mac_phy_txstart_valid(mac_phy_txstart_valid),
    .mac_phy_txvector     (mac_phy_txvector),
    .phy_mac_txstart_ready(phy_mac_txstart_ready),
    .ca_agg_slot_late     (ca_agg_slot_late),
    .mac_phy_tx_valid     (mac_phy_tx_valid),
    .mac_phy_tx_data      (mac_phy_tx_data),
    .mac_phy_tx_last      (mac_phy_tx_last),
    .phy_mac_tx_ready     (phy_mac_tx_ready),
    .stg_agg_rd_valid     (stg_agg_rd_valid),
    .data_fifo_in_ready   (data_fifo_in_ready),
    .rsp_agg_ctrl_valid   (rsp_agg_ctrl_valid),
    .agg_rsp_ctrl_ready   (agg_rsp_ctrl_ready),
    .agg_ca_ctrl_ready    (agg_ca_ctrl_ready),
    .ca_agg_ctrl          (ca_agg_ctrl),
    .frm_pln_start_ready  (frm_pln_start_ready),
    .seq_token_taken      (u_seq.token_taken),
    .seq_token_dwords     (u_seq.token_dwords),
    .seq_dwords_left      (u_seq.dwords_left_q),
    .seq_withdraw         (u_seq.withdraw),
    .seq_launch_late      (u_seq.launch_late),
    .seq_nonht_untaken    (!u_seq.ppdu_ctrl_q && !u_seq.ppdu_vht_q && (u_seq.mpdus_left_q != '0)),
    .seq_ppdu_ctrl        (u_seq.ppdu_ctrl_q),
    .seq_requeue          (u_seq.record_requeue),
    .reg_frm_sess_hold    (reg_frm_sess_hold),
    .seq_ppdu_txq         (u_seq.ppdu_txq_q),
    .asm_out_push         (u_asm.out_push),
    .asm_last_queued      (u_asm.last_queued_q)
);
