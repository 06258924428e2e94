// Channel access proofs

module clm_chan_access_prf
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

  logic started_q;
  logic txop_q;
  logic txop_start;

  // Hold reset in the first cycle only
  initial started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  // Mark the exchange opened by a start checked against the medium
  assign txop_start = (ca_agg_start_valid && !ca_agg_start.sifs_start) ||
                      (ca_agg_ctrl_valid && agg_ca_ctrl_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      txop_q <= 1'b0;
    end else if (txop_start) begin
      txop_q <= 1'b1;
    end else if (exchange_idle) begin
      txop_q <= 1'b0;
    end
  end

  // Check that TXOP starts see an idle medium and SIFS starts sit inside one
  always_comb begin
    if (rst_n) begin
      txop_start_idle : assert (!txop_start || (!phy_mac_cca_busy && !rsp_ca_nav_busy));
      sifs_start_in_txop : assert (!(ca_agg_start_valid && ca_agg_start.sifs_start) || txop_q);
    end
  end

endmodule

bind clm_chan_access clm_chan_access_prf u_prf (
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
