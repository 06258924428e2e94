// Crestone-LMAC top level

module clm_lmac
  import clm_pkg::*;
#(
  parameter bit SMALL_BUILD = 1'b0
) (
  input  logic                  clk,
  input  logic                  rst_n,

  // PHY transmit
  output logic                  mac_phy_txstart_valid,
  output txvector_t             mac_phy_txvector,
  input  logic                  phy_mac_txstart_ready,
  output logic                  mac_phy_tx_valid,
  output logic [63:0]           mac_phy_tx_data,
  output logic                  mac_phy_tx_last,
  input  logic                  phy_mac_tx_ready,
  input  logic                  phy_mac_txend,

  // PHY receive
  input  logic                  phy_mac_rxstart,
  input  rxvector_t             phy_mac_rxvector,
  input  logic                  phy_mac_rx_valid,
  input  logic [63:0]           phy_mac_rx_data,
  output logic                  mac_phy_rx_ready,
  input  logic                  phy_mac_rxend,
  input  rxend_error_e          phy_mac_rxend_error,
  input  logic                  phy_mac_cca_busy,

  // Host memory, AXI4 manager
  output logic                  mac_mem_aw_valid,
  output axi_ax_t               mac_mem_aw,
  input  logic                  mem_mac_aw_ready,
  output logic                  mac_mem_w_valid,
  output axi_w_t                mac_mem_w,
  input  logic                  mem_mac_w_ready,
  input  logic                  mem_mac_b_valid,
  input  axi_b_t                mem_mac_b,
  output logic                  mac_mem_b_ready,
  output logic                  mac_mem_ar_valid,
  output axi_ax_t               mac_mem_ar,
  input  logic                  mem_mac_ar_ready,
  input  logic                  mem_mac_r_valid,
  input  axi_r_t                mem_mac_r,
  output logic                  mac_mem_r_ready,

  // Registers, AXI4-Lite subordinate
  input  logic                  host_reg_aw_valid,
  input  axil_ax_t              host_reg_aw,
  output logic                  reg_host_aw_ready,
  input  logic                  host_reg_w_valid,
  input  axil_w_t               host_reg_w,
  output logic                  reg_host_w_ready,
  output logic                  reg_host_b_valid,
  output axi_resp_e             reg_host_b_resp,
  input  logic                  host_reg_b_ready,
  input  logic                  host_reg_ar_valid,
  input  axil_ax_t              host_reg_ar,
  output logic                  reg_host_ar_ready,
  output logic                  reg_host_r_valid,
  output axil_r_t               reg_host_r,
  input  logic                  host_reg_r_ready,

  // Interrupt
  output logic                  mac_host_irq
);

  // Units are wired in below as they land. Until then every port is held
  // idle so that nothing is accepted or requested.
  assign mac_phy_txstart_valid = 1'b0;
  assign mac_phy_txvector = '0;
  assign mac_phy_tx_valid = 1'b0;
  assign mac_phy_tx_data = '0;
  assign mac_phy_tx_last = 1'b0;
  assign mac_phy_rx_ready = 1'b0;
  assign mac_mem_aw_valid = 1'b0;
  assign mac_mem_aw = '0;
  assign mac_mem_w_valid = 1'b0;
  assign mac_mem_w = '0;
  assign mac_mem_b_ready = 1'b0;
  assign mac_mem_ar_valid = 1'b0;
  assign mac_mem_ar = '0;
  assign mac_mem_r_ready = 1'b0;
  assign reg_host_aw_ready = 1'b0;
  assign reg_host_w_ready = 1'b0;
  assign reg_host_b_valid = 1'b0;
  assign reg_host_b_resp = AXI_RESP_OKAY;
  assign reg_host_ar_ready = 1'b0;
  assign reg_host_r_valid = 1'b0;
  assign reg_host_r = '0;
  assign mac_host_irq = 1'b0;

endmodule
