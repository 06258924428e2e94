// Channel access proof properties in simulation

module clm_chan_access_prf_chk
  import clm_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        phy_mac_cca_busy,
    input logic        rsp_ca_nav_busy,
    input logic        ca_agg_start_valid,
    input plan_start_t ca_agg_start,
    input logic        ca_agg_ctrl_valid,
    input logic        agg_ca_ctrl_ready,
    input logic        exchange_idle
);

  logic txop_q;
  logic txop_start;

  // Mark the exchange opened by a start checked against the medium
  assign txop_start = (ca_agg_start_valid && !ca_agg_start.sifs_start) ||
                      (ca_agg_ctrl_valid && agg_ca_ctrl_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txop_q <= 1'b0;
    end else if (txop_start) begin
      txop_q <= 1'b1;
    end else if (exchange_idle) begin
      txop_q <= 1'b0;
    end
  end

  // A TXOP starts only on an idle medium
  a_txop_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    txop_start |-> !phy_mac_cca_busy && !rsp_ca_nav_busy);

  // A SIFS start sits inside an exchange the block opened
  a_sifs_start_in_txop :
  assert property (@(posedge clk) disable iff (!rst_n)
    ca_agg_start_valid && ca_agg_start.sifs_start |-> txop_q);

  c_sifs_start :
  cover property (@(posedge clk) disable iff (!rst_n)
    ca_agg_start_valid && ca_agg_start.sifs_start);

endmodule

bind clm_chan_access clm_chan_access_prf_chk u_prf_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .phy_mac_cca_busy  (phy_mac_cca_busy),
    .rsp_ca_nav_busy   (rsp_ca_nav_busy),
    .ca_agg_start_valid(ca_agg_start_valid),
    .ca_agg_start      (ca_agg_start),
    .ca_agg_ctrl_valid (ca_agg_ctrl_valid),
    .agg_ca_ctrl_ready (agg_ca_ctrl_ready),
    .exchange_idle     (contending)
);
