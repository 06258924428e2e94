// Transmit scoreboard checker

module clm_tx_ba_chk
  import clm_pkg::*;
#(
    parameter int unsigned REC_ADDR_W = 11
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      ca_tba_event_valid,
    input logic                      ca_in_ready,
    input logic                      agg_tba_event_valid,
    input logic                      agg_in_ready,
    input logic                      agg_tba_new_valid,
    input logic                      new_in_ready,
    input logic                      cpl_push,
    input logic           [     3:0] cpl_count,
    input logic                      bar_push,
    input logic                      bar_in_ready,
    input logic                      write_valid,
    input tba_sess_word_t            write_word,
    input logic                      tba_dma_cpl_valid,
    input tx_cpl_req_t               tba_dma_cpl,
    input logic                      dma_tba_cpl_ready,
    input logic                      tba_agg_retry_valid,
    input logic           [SN_W-1:0] tba_agg_retry_sn,
    input logic                      tba_agg_retry_last,
    input mpdu_rec_t                 tba_agg_retry_rec,
    input logic [REC_ADDR_W-1:0]     retry_addr,
    input logic                      new_write,
    input logic [REC_ADDR_W-1:0]     new_addr,
    input logic                      rec_cleared,
    input logic                      rec_read,
    input logic                      key_write,
    input logic [REC_ADDR_W-1:0]     key_addr,
    input logic [SN_W-1:0]           key_sn,
    input logic                      agg_tba_retry_ready,
    input logic                      tba_ca_bar_valid,
    input bar_req_t                  tba_ca_bar,
    input logic                      ca_tba_bar_ready,
    input logic                      tba_ca_fence_valid,
    input logic                      reg_tba_tbl_rd_valid,
    input logic                      tba_reg_tbl_rd_ready,
    input logic                      tba_reg_tbl_rd_valid,
    input logic                      reg_tba_tbl_wr_valid,
    input logic                      plan_grant,
    input logic                      count_full,
    input logic           [    12:0] merge_ops
);

  logic [SN_W-1:0] used;
  logic [SN_W-1:0] pn_sn     [2**REC_ADDR_W];
  logic            pn_taken  [2**REC_ADDR_W];

  assign used = write_word.next_sn - write_word.ssn;

  // Never drop an event that arrives without a ready
  p_ca_room :
  assert property (@(posedge clk) disable iff (!rst_n) ca_tba_event_valid |-> ca_in_ready);

  p_agg_room :
  assert property (@(posedge clk) disable iff (!rst_n) agg_tba_event_valid |-> agg_in_ready);

  p_new_room :
  assert property (@(posedge clk) disable iff (!rst_n) agg_tba_new_valid |-> new_in_ready);

  p_cpl_room :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_push |-> cpl_count < 4'd4);

  p_bar_room :
  assert property (@(posedge clk) disable iff (!rst_n) bar_push |-> bar_in_ready);

  // Keep every written window inside its size
  p_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid && write_word.valid |-> (used <= SN_W'(write_word.win_size)));

  p_window_edges :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid && write_word.valid |->
      (write_word.entries[write_word.ssn[WIN_W-1:0]].state != ENTRY_ACKED) &&
      (write_word.entries[write_word.ssn[WIN_W-1:0]].state != ENTRY_DROPPED));

  // Hold offers until taken
  p_cpl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    tba_dma_cpl_valid && !dma_tba_cpl_ready |=> tba_dma_cpl_valid && $stable(
      tba_dma_cpl
  ));

  p_retry_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    tba_agg_retry_valid && !agg_tba_retry_ready |=>
      tba_agg_retry_valid && $stable(
      tba_agg_retry_sn
  ) && $stable(
      tba_agg_retry_last
  ));

  // Answer each session read four cycles after it is taken
  p_read_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_tba_tbl_rd_valid && tba_reg_tbl_rd_ready |-> ##4 tba_reg_tbl_rd_valid);

  p_read_asked :
  assert property (@(posedge clk) disable iff (!rst_n) tba_reg_tbl_rd_valid |-> $past(
      reg_tba_tbl_rd_valid && tba_reg_tbl_rd_ready, 4
  ));

  // Never lose a counter event
  p_count_room :
  assert property (@(posedge clk) disable iff (!rst_n) !count_full);

  // Hold an offered BlockAckReq until it is taken, or until a write of a session entry, which
  // withdraws the requests of that session's earlier setup
  p_bar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    tba_ca_bar_valid && !ca_tba_bar_ready && !tba_ca_fence_valid |=> tba_ca_bar_valid && $stable(
      tba_ca_bar
  ));

  // Give the merge one operation at a time, which its result select relies on
  p_merge_one_op :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(merge_ops));

  // Track the SN of the last PN written to each record, cleared by a new MPDU
  always_ff @(posedge clk) begin
    if (new_write) begin
      pn_taken[new_addr] <= 1'b0;
    end else if (key_write) begin
      pn_taken[key_addr] <= 1'b1;
      pn_sn[key_addr] <= key_sn;
    end
  end

  // Leave the records to the clear after reset, so no reader sees a word it has not written
  p_rec_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
    !rec_cleared |-> !rec_read && !new_write && !key_write);

  // Look up the offered record outside the property. A property that indexes the
  // tables makes the simulator sample both whole tables on every clock.
  logic            retry_pn_taken;
  logic [SN_W-1:0] retry_pn_sn;

  assign retry_pn_taken = pn_taken[retry_addr];
  assign retry_pn_sn = pn_sn[retry_addr];

  // Offer a PN only to the SN it was taken for, also when the record was reused by SN + 64
  p_pn_own_sn :
  assert property (@(posedge clk) disable iff (!rst_n)
    tba_agg_retry_valid && !tba_agg_retry_last && tba_agg_retry_rec.key.pn_valid |->
      retry_pn_taken && (retry_pn_sn == tba_agg_retry_sn));

  // Hold back only a due BlockAckReq that is not queued
  p_bar_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid && write_word.valid && write_word.bar_wait |->
      write_word.bar_due && !write_word.bar_queued);

  // Wait only after a BlockAckReq has gone unanswered
  // Grant a plan only once a waiting session write is taken. The planner checks its own copy
  // of the entry at the grant and relies on this order.
  p_plan_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) plan_grant |-> !reg_tba_tbl_wr_valid);

  p_bar_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid && write_word.valid && write_word.bar_wait |-> write_word.bar_lost);

endmodule

bind clm_tx_ba clm_tx_ba_chk #(
    .REC_ADDR_W(REC_ADDR_W)
) u_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ca_tba_event_valid  (ca_tba_event_valid),
    .ca_in_ready         (u_issue.ca_in_ready),
    .agg_tba_event_valid (agg_tba_event_valid),
    .agg_in_ready        (u_issue.agg_in_ready),
    .agg_tba_new_valid   (agg_tba_new_valid),
    .new_in_ready        (u_issue.new_in_ready),
    .cpl_push            ((ok_mask_s3_q | drop_mask_s3_q) != '0),
    .cpl_count           (4'(cpl_count)),
    .bar_push            (u_write.bar_push_s4_q),
    .bar_in_ready        (u_write.bar_in_ready),
    .write_valid         (s3_q.valid),
    .write_word          (word_s3),
    .tba_dma_cpl_valid   (tba_dma_cpl_valid),
    .tba_dma_cpl         (tba_dma_cpl),
    .dma_tba_cpl_ready   (dma_tba_cpl_ready),
    .tba_agg_retry_valid (tba_agg_retry_valid),
    .tba_agg_retry_sn    (tba_agg_retry_sn),
    .tba_agg_retry_last  (tba_agg_retry_last),
    .tba_agg_retry_rec   (tba_agg_retry_rec),
    .retry_addr          ({u_retry.session_q, tba_agg_retry_sn[WIN_W-1:0]}),
    .new_write           (agg_tba_new_valid),
    .new_addr            ({new_session, agg_tba_new_sn[WIN_W-1:0]}),
    .rec_cleared         (rec_cleared),
    .rec_read            (rec_rd_req),
    .key_write           (agg_tba_key_valid && tba_agg_key_ready),
    .key_addr            ({QUEUE_ID_W'(queue_index(agg_tba_key.txq)), agg_tba_key.sn[WIN_W-1:0]}),
    .key_sn              (agg_tba_key.sn),
    .agg_tba_retry_ready (agg_tba_retry_ready),
    .tba_ca_bar_valid    (tba_ca_bar_valid),
    .tba_ca_bar          (tba_ca_bar),
    .ca_tba_bar_ready    (ca_tba_bar_ready),
    .tba_ca_fence_valid  (tba_ca_fence_valid),
    .reg_tba_tbl_rd_valid(reg_tba_tbl_rd_valid),
    .tba_reg_tbl_rd_ready(tba_reg_tbl_rd_ready),
    .tba_reg_tbl_rd_valid(tba_reg_tbl_rd_valid),
    .reg_tba_tbl_wr_valid(reg_tba_tbl_wr_valid),
    .plan_grant          (agg_tba_plan_req_valid && tba_agg_plan_req_ready),
    .count_full          (u_write.count_full),
    .merge_ops           ({u_merge.op_setup, u_merge.op_new, u_merge.op_sent, u_merge.op_late,
        u_merge.op_unsent, u_merge.op_error, u_merge.op_bitmap, u_merge.op_timeout,
        u_merge.op_rts_fail, u_merge.op_drop, u_merge.op_expire, u_merge.op_sweep,
        u_merge.op_flush})
);
