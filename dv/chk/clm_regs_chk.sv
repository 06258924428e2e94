// Register block checker

module clm_regs_chk
  import clm_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             host_reg_aw_valid,
    input logic             reg_host_aw_ready,
    input logic             host_reg_w_valid,
    input logic             reg_host_w_ready,
    input logic             reg_host_b_valid,
    input axi_resp_e        reg_host_b_resp,
    input logic             host_reg_b_ready,
    input logic             host_reg_ar_valid,
    input logic             reg_host_ar_ready,
    input logic             reg_host_r_valid,
    input axil_r_t          reg_host_r,
    input logic             host_reg_r_ready,
    input logic             reg_agg_tbl_wr_valid,
    input tbl_wr_t          reg_agg_tbl_wr,
    input logic             reg_tba_tbl_wr_valid,
    input tbl_wr_t          reg_tba_tbl_wr,
    input sess_hold_t       reg_agg_sess_hold,
    input logic             cmd_take,
    input logic      [ 2:0] tbl_table,
    input logic [TBL_INDEX_W-1:0] tbl_index,
    input logic             agg_reg_tbl_wr_ready,
    input logic             reg_dma_tbl_wr_valid,
    input tbl_wr_t          reg_dma_tbl_wr,
    input logic             dma_reg_tbl_wr_ready,
    input logic             reg_cry_tbl_wr_valid,
    input tbl_wr_t          reg_cry_tbl_wr,
    input logic             cry_reg_tbl_wr_ready,
    input logic             reg_dma_tbl_rd_valid,
    input logic             dma_reg_tbl_rd_ready,
    input logic             mac_host_irq,
    input logic      [ 5:0] irq_raw,
    input logic      [ 5:0] irq_mask,
    input logic             stg_reg_log_valid,
    input logic             reg_stg_log_ready,
    input logic             ecc_log_read,
    input logic             ecc_log_refill,
    input logic      [31:0] ecc_log_word
);

  // Closed in reset
  a_closed_in_reset :
  assert property (@(posedge clk)
    !rst_n |-> !reg_host_aw_ready && !reg_host_w_ready && !reg_host_ar_ready
        && !reg_host_b_valid && !reg_host_r_valid);

  // Closed in the first cycle after reset
  a_closed_after_reset :
  assert property (@(posedge clk) rst_n && !$past(
      rst_n
  ) |-> !reg_host_aw_ready && !reg_host_w_ready && !reg_host_ar_ready);

  // Responses hold until taken
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_host_b_valid && !host_reg_b_ready |=> reg_host_b_valid && $stable(
      reg_host_b_resp
  ));

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_host_r_valid && !host_reg_r_ready |=> reg_host_r_valid && $stable(
      reg_host_r
  ));

  // Table requests hold until taken
  a_agg_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_agg_tbl_wr_valid && !agg_reg_tbl_wr_ready |=> reg_agg_tbl_wr_valid && $stable(
      reg_agg_tbl_wr
  ));

  a_dma_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_dma_tbl_wr_valid && !dma_reg_tbl_wr_ready |=> reg_dma_tbl_wr_valid && $stable(
      reg_dma_tbl_wr
  ));

  a_cry_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_cry_tbl_wr_valid && !cry_reg_tbl_wr_ready |=> reg_cry_tbl_wr_valid && $stable(
      reg_cry_tbl_wr
  ));

  // Only key tables reach the crypto unit
  a_cry_wr_table :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_cry_tbl_wr_valid |-> (reg_cry_tbl_wr.table_id == TBL_KEY) ||
        (reg_cry_tbl_wr.table_id == TBL_KEY_CTRL));

  // A transmit session is held from the cycle after the AXI take of its write command until
  // every owner has taken the entry. Sixteen sessions exist in both builds.
  a_sess_hold_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_take && (tbl_table == 3'(TBL_TX_SESS)) && (tbl_index < TBL_INDEX_W'(16)) |=>
        reg_agg_sess_hold.valid && (reg_agg_sess_hold.all ||
        (reg_agg_sess_hold.session == SESS_W'($past(tbl_index)))));

  a_sess_hold_owners :
  assert property (@(posedge clk) disable iff (!rst_n)
    (reg_tba_tbl_wr_valid || reg_agg_tbl_wr_valid || reg_dma_tbl_wr_valid) &&
        (reg_tba_tbl_wr.table_id == TBL_TX_SESS) |->
        reg_agg_sess_hold.valid && (reg_agg_sess_hold.all ||
        (reg_agg_sess_hold.session == SESS_W'(reg_tba_tbl_wr.index))));

  a_dma_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_dma_tbl_rd_valid && !dma_reg_tbl_rd_ready |=> reg_dma_tbl_rd_valid);

  // Count transfers on each channel
  int unsigned aw_count_q;
  int unsigned w_count_q;
  int unsigned b_count_q;
  int unsigned ar_count_q;
  int unsigned r_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count_q <= 0;
      w_count_q  <= 0;
      b_count_q  <= 0;
      ar_count_q <= 0;
      r_count_q  <= 0;
    end else begin
      aw_count_q <= aw_count_q + 32'(host_reg_aw_valid && reg_host_aw_ready);
      w_count_q  <= w_count_q + 32'(host_reg_w_valid && reg_host_w_ready);
      b_count_q  <= b_count_q + 32'(reg_host_b_valid && host_reg_b_ready);
      ar_count_q <= ar_count_q + 32'(host_reg_ar_valid && reg_host_ar_ready);
      r_count_q  <= r_count_q + 32'(reg_host_r_valid && host_reg_r_ready);
    end
  end

  // Answer each write once, after both its address and data
  a_b_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_host_b_valid |-> (b_count_q < aw_count_q) && (b_count_q < w_count_q));

  a_write_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
    (aw_count_q - b_count_q <= 2) && (w_count_q - b_count_q <= 2));

  // Answer each read once, one at a time
  a_r_owed :
  assert property (@(posedge clk) disable iff (!rst_n) reg_host_r_valid |-> r_count_q < ar_count_q);

  a_read_depth :
  assert property (@(posedge clk) disable iff (!rst_n) ar_count_q - r_count_q <= 1);

  // Raise the interrupt one cycle after an enabled status bit
  a_irq_follows :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 mac_host_irq == $past(
      |(irq_raw & irq_mask)
  ));

  // Take log records only out of reset and into an empty head
  a_log_closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !reg_stg_log_ready);

  a_log_head_empty :
  assert property (@(posedge clk) disable iff (!rst_n) ecc_log_word[31] |-> !reg_stg_log_ready);

  a_log_head_fills :
  assert property (@(posedge clk) disable iff (!rst_n)
    stg_reg_log_valid && reg_stg_log_ready |=> ecc_log_word[31]);

  // Return the head on a log read, then empty it
  a_log_read_returns_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    ecc_log_read && ecc_log_word[31] |=> reg_host_r_valid && (reg_host_r.data == $past(
      ecc_log_word
  )) && !ecc_log_word[31]);

  // Hold reads while the head refills
  a_log_refill_holds_reads :
  assert property (@(posedge clk) disable iff (!rst_n) ecc_log_refill |-> !reg_host_ar_ready);

endmodule

bind clm_regs clm_regs_chk u_regs_chk (.*);
