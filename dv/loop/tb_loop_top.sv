// Two-block loopback testbench

module tb_loop_top
  import clm_pkg::*;
  import tb_air_pkg::*;
;

  localparam int unsigned SESSIONS = 16;
  localparam int unsigned AP = 0;
  localparam int unsigned CLIENT = 1;
  localparam logic [47:0] AP_ADDR = 48'h01_00_00_00_11_02;
  localparam logic [47:0] CLIENT_ADDR = 48'h02_00_00_00_11_02;
  localparam int unsigned AP_STATION_AT_CLIENT = 0;
  localparam int unsigned CLIENT_STATION_AT_AP = 5;

  logic clk;
  logic rst_n;
  longint cycle = 0;

  // Ports of both blocks, index AP or CLIENT
  logic             txstart_valid [2];
  txvector_t        txvector      [2];
  logic             txstart_ready [2];
  logic             tx_valid      [2];
  logic      [63:0] tx_data       [2];
  logic             tx_last       [2];
  logic             tx_ready      [2];
  logic             txend         [2];
  logic             rxstart       [2];
  rxvector_t        rxvector      [2];
  logic             rx_valid      [2];
  logic      [63:0] rx_data       [2];
  logic             rx_ready      [2];
  logic             rxend         [2];
  rxend_error_e     rxend_error   [2];
  logic             cca_busy      [2];
  logic             air_busy      [2];
  logic             tx_busy       [2];
  logic             rx_active     [2];
  logic      [63:0] last_rxend    [2];
  logic      [63:0] air_end       [2];

  logic      mem_aw_valid [2];
  axi_ax_t   mem_aw       [2];
  logic      mem_aw_ready [2];
  logic      mem_w_valid  [2];
  axi_w_t    mem_w        [2];
  logic      mem_w_ready  [2];
  logic      mem_b_valid  [2];
  axi_b_t    mem_b        [2];
  logic      mem_b_ready  [2];
  logic      mem_ar_valid [2];
  axi_ax_t   mem_ar       [2];
  logic      mem_ar_ready [2];
  logic      mem_r_valid  [2];
  axi_r_t    mem_r        [2];
  logic      mem_r_ready  [2];
  logic      reg_aw_valid [2];
  axil_ax_t  reg_aw       [2];
  logic      reg_aw_ready [2];
  logic      reg_w_valid  [2];
  axil_w_t   reg_w        [2];
  logic      reg_w_ready  [2];
  logic      reg_b_valid  [2];
  axi_resp_e reg_b_resp   [2];
  logic      reg_b_ready  [2];
  logic      reg_ar_valid [2];
  axil_ax_t  reg_ar       [2];
  logic      reg_ar_ready [2];
  logic      reg_r_valid  [2];
  axil_r_t   reg_r        [2];
  logic      reg_r_ready  [2];
  logic      irq          [2];

  // A block hears CCA while the other one is on air
  assign cca_busy[AP] = air_busy[CLIENT];
  assign cca_busy[CLIENT] = air_busy[AP];

  // Blocks, hosts and the medium
  for (genvar b = 0; b < 2; b++) begin : g_block
    clm_lmac #(
        .SMALL_BUILD(b == CLIENT)
    ) u_dut (
        .clk                  (clk),
        .rst_n                (rst_n),
        .mac_phy_txstart_valid(txstart_valid[b]),
        .mac_phy_txvector     (txvector[b]),
        .phy_mac_txstart_ready(txstart_ready[b]),
        .mac_phy_tx_valid     (tx_valid[b]),
        .mac_phy_tx_data      (tx_data[b]),
        .mac_phy_tx_last      (tx_last[b]),
        .phy_mac_tx_ready     (tx_ready[b]),
        .phy_mac_txend        (txend[b]),
        .phy_mac_rxstart      (rxstart[b]),
        .phy_mac_rxvector     (rxvector[b]),
        .phy_mac_rx_valid     (rx_valid[b]),
        .phy_mac_rx_data      (rx_data[b]),
        .mac_phy_rx_ready     (rx_ready[b]),
        .phy_mac_rxend        (rxend[b]),
        .phy_mac_rxend_error  (rxend_error[b]),
        .phy_mac_cca_busy     (cca_busy[b]),
        .mac_mem_aw_valid     (mem_aw_valid[b]),
        .mac_mem_aw           (mem_aw[b]),
        .mem_mac_aw_ready     (mem_aw_ready[b]),
        .mac_mem_w_valid      (mem_w_valid[b]),
        .mac_mem_w            (mem_w[b]),
        .mem_mac_w_ready      (mem_w_ready[b]),
        .mem_mac_b_valid      (mem_b_valid[b]),
        .mem_mac_b            (mem_b[b]),
        .mac_mem_b_ready      (mem_b_ready[b]),
        .mac_mem_ar_valid     (mem_ar_valid[b]),
        .mac_mem_ar           (mem_ar[b]),
        .mem_mac_ar_ready     (mem_ar_ready[b]),
        .mem_mac_r_valid      (mem_r_valid[b]),
        .mem_mac_r            (mem_r[b]),
        .mac_mem_r_ready      (mem_r_ready[b]),
        .host_reg_aw_valid    (reg_aw_valid[b]),
        .host_reg_aw          (reg_aw[b]),
        .reg_host_aw_ready    (reg_aw_ready[b]),
        .host_reg_w_valid     (reg_w_valid[b]),
        .host_reg_w           (reg_w[b]),
        .reg_host_w_ready     (reg_w_ready[b]),
        .reg_host_b_valid     (reg_b_valid[b]),
        .reg_host_b_resp      (reg_b_resp[b]),
        .host_reg_b_ready     (reg_b_ready[b]),
        .host_reg_ar_valid    (reg_ar_valid[b]),
        .host_reg_ar          (reg_ar[b]),
        .reg_host_ar_ready    (reg_ar_ready[b]),
        .reg_host_r_valid     (reg_r_valid[b]),
        .reg_host_r           (reg_r[b]),
        .host_reg_r_ready     (reg_r_ready[b]),
        .mac_host_irq         (irq[b])
    );

    tb_loop_host #(
        .HOST_ID(b)
    ) u_host (
        .clk              (clk),
        .rst_n            (rst_n),
        .mac_mem_aw_valid (mem_aw_valid[b]),
        .mac_mem_aw       (mem_aw[b]),
        .mem_mac_aw_ready (mem_aw_ready[b]),
        .mac_mem_w_valid  (mem_w_valid[b]),
        .mac_mem_w        (mem_w[b]),
        .mem_mac_w_ready  (mem_w_ready[b]),
        .mem_mac_b_valid  (mem_b_valid[b]),
        .mem_mac_b        (mem_b[b]),
        .mac_mem_b_ready  (mem_b_ready[b]),
        .mac_mem_ar_valid (mem_ar_valid[b]),
        .mac_mem_ar       (mem_ar[b]),
        .mem_mac_ar_ready (mem_ar_ready[b]),
        .mem_mac_r_valid  (mem_r_valid[b]),
        .mem_mac_r        (mem_r[b]),
        .mac_mem_r_ready  (mem_r_ready[b]),
        .host_reg_aw_valid(reg_aw_valid[b]),
        .host_reg_aw      (reg_aw[b]),
        .reg_host_aw_ready(reg_aw_ready[b]),
        .host_reg_w_valid (reg_w_valid[b]),
        .host_reg_w       (reg_w[b]),
        .reg_host_w_ready (reg_w_ready[b]),
        .reg_host_b_valid (reg_b_valid[b]),
        .reg_host_b_resp  (reg_b_resp[b]),
        .host_reg_b_ready (reg_b_ready[b]),
        .host_reg_ar_valid(reg_ar_valid[b]),
        .host_reg_ar      (reg_ar[b]),
        .reg_host_ar_ready(reg_ar_ready[b]),
        .reg_host_r_valid (reg_r_valid[b]),
        .reg_host_r       (reg_r[b]),
        .host_reg_r_ready (reg_r_ready[b])
    );

    // Link from this block to the other one
    tb_loop_link u_link (
        .clk                  (clk),
        .rst_n                (rst_n),
        .mac_phy_txstart_valid(txstart_valid[b]),
        .mac_phy_txvector     (txvector[b]),
        .phy_mac_txstart_ready(txstart_ready[b]),
        .mac_phy_tx_valid     (tx_valid[b]),
        .mac_phy_tx_data      (tx_data[b]),
        .mac_phy_tx_last      (tx_last[b]),
        .phy_mac_tx_ready     (tx_ready[b]),
        .phy_mac_txend        (txend[b]),
        .phy_mac_rxstart      (rxstart[1-b]),
        .phy_mac_rxvector     (rxvector[1-b]),
        .phy_mac_rx_valid     (rx_valid[1-b]),
        .phy_mac_rx_data      (rx_data[1-b]),
        .mac_phy_rx_ready     (rx_ready[1-b]),
        .phy_mac_rxend        (rxend[1-b]),
        .phy_mac_rxend_error  (rxend_error[1-b]),
        .sender_cca_busy      (cca_busy[b]),
        .sender_rx_active     (rx_active[1-b]),
        .sender_last_rxend    (last_rxend[1-b]),
        .receiver_tx_busy     (tx_busy[1-b]),
        .reverse_air_end      (air_end[1-b]),
        .air_busy             (air_busy[b]),
        .tx_busy              (tx_busy[b]),
        .rx_active            (rx_active[b]),
        .receiver_last_rxend  (last_rxend[b]),
        .air_end              (air_end[b])
    );
  end

  // Clock held low until reset is applied
  initial begin
    clk = 1'b0;
    #4;
    forever #1 clk = ~clk;
  end

  always_ff @(posedge clk) cycle <= cycle + 1;

  // Trace the PHY ports with +trace_ports
  bit trace_ports = 1'b0;
  initial begin
    trace_ports = $test$plusargs("trace_ports");
    g_block[AP].u_link.trace = trace_ports;
    g_block[CLIENT].u_link.trace = trace_ports;
  end
  for (genvar b = 0; b < 2; b++) begin : g_trace
    int unsigned beats = 0;
    always @(posedge clk) begin
      if (trace_ports && rst_n) begin
        if (rxstart[b]) $display("[%0d] trace: block %0d rxstart length %0d", cycle, b, rxvector[b].psdu_length);
        if (rx_valid[b]) beats++;
        if (rxend[b]) begin
          $display("[%0d] trace: block %0d rxend error %0d after %0d beats", cycle, b, rxend_error[b], beats);
          beats = 0;
        end
        if (txstart_valid[b] && txstart_ready[b])
          $display("[%0d] trace: block %0d txstart sifs %0d length %0d", cycle, b, txvector[b].sifs_start, txvector[b].psdu_length);
        if (txend[b]) $display("[%0d] trace: block %0d txend", cycle, b);
      end
    end
  end

  `include "tb_loop_run.svh"

endmodule
