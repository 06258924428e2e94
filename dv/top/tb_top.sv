// Crestone-LMAC top-level testbench

module tb_top
  import clm_pkg::*;
  import tb_air_pkg::*;
#(
    parameter bit SMALL_BUILD = 1'b0
);

  localparam int unsigned STATIONS = build_stations(SMALL_BUILD);
  localparam int unsigned SESSIONS = build_sessions(SMALL_BUILD);
  localparam int unsigned TABLE_RING_TX_CPL = 260;
  localparam int unsigned TABLE_RING_RX_BUF = TABLE_RING_TX_CPL + 1;
  localparam int unsigned TABLE_RING_RX_CPL = TABLE_RING_TX_CPL + 2;
  localparam int unsigned REG_RING_TX_CPL = 260;
  localparam int unsigned REG_RING_RX_BUF = 261;
  localparam int unsigned REG_RING_RX_CPL = 262;
  localparam int unsigned REG_TIMEOUT_CYC = 25000;
  localparam int unsigned SWEEP_MAX_CYC = 20000;
  localparam int unsigned RECORD_CLEAR_CYC = (AC_NUM + SESSIONS) * WIN_SIZE;

  // Register offsets
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_VERSION = 16'h0004;
  localparam logic [15:0] REG_BUILD = 16'h0008;
  localparam logic [15:0] REG_OWN_ADDR_LO = 16'h0100;
  localparam logic [15:0] REG_OWN_ADDR_HI = 16'h0104;
  localparam logic [15:0] REG_BSSID_LO = 16'h0108;
  localparam logic [15:0] REG_BSSID_HI = 16'h010C;
  localparam logic [15:0] REG_CTRL = 16'h0110;
  localparam logic [15:0] REG_BASIC_RATES = 16'h0114;
  localparam logic [15:0] REG_RTS_THRESHOLD = 16'h0118;
  localparam logic [15:0] REG_RETRY_LIMIT = 16'h011C;
  localparam logic [15:0] REG_MAX_MPDUS = 16'h0120;
  localparam logic [15:0] REG_EDCA_BE = 16'h0144;
  localparam logic [15:0] REG_RING_LIFETIME = 16'h0160;
  localparam logic [15:0] REG_TBL_TABLE = 16'h0300;
  localparam logic [15:0] REG_TBL_INDEX = 16'h0304;
  localparam logic [15:0] REG_TBL_CMD = 16'h0308;
  localparam logic [15:0] REG_TBL_STATUS = 16'h030C;
  localparam logic [15:0] REG_TBL_DATA0 = 16'h0310;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0400;
  localparam logic [15:0] REG_CNT_BAD_FCS = 16'h0500;

  localparam logic [31:0] BUILD_VALUE = SMALL_BUILD ? 32'h0010_0812 : 32'h0100_8024;
  localparam logic [31:0] CTRL_TX_ENABLE = 32'h1;
  localparam logic [31:0] CTRL_RX_ENABLE = 32'h2;

  // Host memory layout
  localparam logic [AXI_ADDR_W-1:0] TX_RING_BASE = 40'h00_0030_0000;
  localparam logic [AXI_ADDR_W-1:0] TX_CPL_BASE = 40'h00_0040_0000;
  localparam logic [AXI_ADDR_W-1:0] RX_BUF_RING_BASE = 40'h00_0010_0000;
  localparam logic [AXI_ADDR_W-1:0] RX_CPL_BASE = 40'h00_0020_0000;
  localparam logic [AXI_ADDR_W-1:0] RX_BUF_BASE = 40'h00_0100_0000;
  localparam logic [AXI_ADDR_W-1:0] TX_BUF_BASE = 40'h00_0200_0000;
  localparam int unsigned RX_BUF_STRIDE = 'h4000;

  logic clk;
  logic rst_n;

  logic mac_phy_txstart_valid;
  txvector_t mac_phy_txvector;
  logic phy_mac_txstart_ready;
  logic mac_phy_tx_valid;
  logic [63:0] mac_phy_tx_data;
  logic mac_phy_tx_last;
  logic phy_mac_tx_ready;
  logic phy_mac_txend;
  logic phy_mac_rxstart;
  rxvector_t phy_mac_rxvector;
  logic phy_mac_rx_valid;
  logic [63:0] phy_mac_rx_data;
  logic mac_phy_rx_ready;
  logic phy_mac_rxend;
  rxend_error_e phy_mac_rxend_error;
  logic phy_mac_cca_busy;

  logic mac_mem_aw_valid;
  axi_ax_t mac_mem_aw;
  logic mem_mac_aw_ready;
  logic mac_mem_w_valid;
  axi_w_t mac_mem_w;
  logic mem_mac_w_ready;
  logic mem_mac_b_valid;
  axi_b_t mem_mac_b;
  logic mac_mem_b_ready;
  logic mac_mem_ar_valid;
  axi_ax_t mac_mem_ar;
  logic mem_mac_ar_ready;
  logic mem_mac_r_valid;
  axi_r_t mem_mac_r;
  logic mac_mem_r_ready;

  logic host_reg_aw_valid;
  axil_ax_t host_reg_aw;
  logic reg_host_aw_ready;
  logic host_reg_w_valid;
  axil_w_t host_reg_w;
  logic reg_host_w_ready;
  logic reg_host_b_valid;
  axi_resp_e reg_host_b_resp;
  logic host_reg_b_ready;
  logic host_reg_ar_valid;
  axil_ax_t host_reg_ar;
  logic reg_host_ar_ready;
  logic reg_host_r_valid;
  axil_r_t reg_host_r;
  logic host_reg_r_ready;

  logic mac_host_irq;

  clm_lmac #(
      .SMALL_BUILD(SMALL_BUILD)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mac_phy_txstart_valid(mac_phy_txstart_valid),
      .mac_phy_txvector     (mac_phy_txvector),
      .phy_mac_txstart_ready(phy_mac_txstart_ready),
      .mac_phy_tx_valid     (mac_phy_tx_valid),
      .mac_phy_tx_data      (mac_phy_tx_data),
      .mac_phy_tx_last      (mac_phy_tx_last),
      .phy_mac_tx_ready     (phy_mac_tx_ready),
      .phy_mac_txend        (phy_mac_txend),
      .phy_mac_rxstart      (phy_mac_rxstart),
      .phy_mac_rxvector     (phy_mac_rxvector),
      .phy_mac_rx_valid     (phy_mac_rx_valid),
      .phy_mac_rx_data      (phy_mac_rx_data),
      .mac_phy_rx_ready     (mac_phy_rx_ready),
      .phy_mac_rxend        (phy_mac_rxend),
      .phy_mac_rxend_error  (phy_mac_rxend_error),
      .phy_mac_cca_busy     (phy_mac_cca_busy),
      .mac_mem_aw_valid     (mac_mem_aw_valid),
      .mac_mem_aw           (mac_mem_aw),
      .mem_mac_aw_ready     (mem_mac_aw_ready),
      .mac_mem_w_valid      (mac_mem_w_valid),
      .mac_mem_w            (mac_mem_w),
      .mem_mac_w_ready      (mem_mac_w_ready),
      .mem_mac_b_valid      (mem_mac_b_valid),
      .mem_mac_b            (mem_mac_b),
      .mac_mem_b_ready      (mac_mem_b_ready),
      .mac_mem_ar_valid     (mac_mem_ar_valid),
      .mac_mem_ar           (mac_mem_ar),
      .mem_mac_ar_ready     (mem_mac_ar_ready),
      .mem_mac_r_valid      (mem_mac_r_valid),
      .mem_mac_r            (mem_mac_r),
      .mac_mem_r_ready      (mac_mem_r_ready),
      .host_reg_aw_valid    (host_reg_aw_valid),
      .host_reg_aw          (host_reg_aw),
      .reg_host_aw_ready    (reg_host_aw_ready),
      .host_reg_w_valid     (host_reg_w_valid),
      .host_reg_w           (host_reg_w),
      .reg_host_w_ready     (reg_host_w_ready),
      .reg_host_b_valid     (reg_host_b_valid),
      .reg_host_b_resp      (reg_host_b_resp),
      .host_reg_b_ready     (host_reg_b_ready),
      .host_reg_ar_valid    (host_reg_ar_valid),
      .host_reg_ar          (host_reg_ar),
      .reg_host_ar_ready    (reg_host_ar_ready),
      .reg_host_r_valid     (reg_host_r_valid),
      .reg_host_r           (reg_host_r),
      .host_reg_r_ready     (host_reg_r_ready),
      .mac_host_irq         (mac_host_irq)
  );

  tb_phy_model u_phy (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mac_phy_txstart_valid(mac_phy_txstart_valid),
      .mac_phy_txvector     (mac_phy_txvector),
      .phy_mac_txstart_ready(phy_mac_txstart_ready),
      .mac_phy_tx_valid     (mac_phy_tx_valid),
      .mac_phy_tx_data      (mac_phy_tx_data),
      .mac_phy_tx_last      (mac_phy_tx_last),
      .phy_mac_tx_ready     (phy_mac_tx_ready),
      .phy_mac_txend        (phy_mac_txend),
      .phy_mac_rxstart      (phy_mac_rxstart),
      .phy_mac_rxvector     (phy_mac_rxvector),
      .phy_mac_rx_valid     (phy_mac_rx_valid),
      .phy_mac_rx_data      (phy_mac_rx_data),
      .mac_phy_rx_ready     (mac_phy_rx_ready),
      .phy_mac_rxend        (phy_mac_rxend),
      .phy_mac_rxend_error  (phy_mac_rxend_error),
      .phy_mac_cca_busy     (phy_mac_cca_busy)
  );

  tb_axi_mem u_mem (
      .clk             (clk),
      .rst_n           (rst_n),
      .mac_mem_aw_valid(mac_mem_aw_valid),
      .mac_mem_aw      (mac_mem_aw),
      .mem_mac_aw_ready(mem_mac_aw_ready),
      .mac_mem_w_valid (mac_mem_w_valid),
      .mac_mem_w       (mac_mem_w),
      .mem_mac_w_ready (mem_mac_w_ready),
      .mem_mac_b_valid (mem_mac_b_valid),
      .mem_mac_b       (mem_mac_b),
      .mac_mem_b_ready (mac_mem_b_ready),
      .mac_mem_ar_valid(mac_mem_ar_valid),
      .mac_mem_ar      (mac_mem_ar),
      .mem_mac_ar_ready(mem_mac_ar_ready),
      .mem_mac_r_valid (mem_mac_r_valid),
      .mem_mac_r       (mem_mac_r),
      .mac_mem_r_ready (mac_mem_r_ready)
  );

  // Clock, one cycle per 320 MHz period
  // Hold the clock low until reset has fallen. The first edge can still run
  // the core on its power-up state when the reset synchronizer powers up low,
  // because an asynchronous reset that starts low sees no edge here, so the
  // checkers start at the first reset.
  initial begin
    clk = 1'b0;
    #4;
    forever #1 clk = ~clk;
  end

  longint cycle = 0;
  always_ff @(posedge clk) cycle <= cycle + 1;

  string test_name;
  string out_dir;
  int unsigned errors = 0;
  longint watchdog_cycles = 2000000;
  longint reset_release_cycle = 0;

  function automatic void fail(input string what);
    errors++;
    $display("[%0d] ERROR %s", cycle, what);
  endfunction

  function automatic void expect_equal(input string what, input logic [63:0] got,
                                       input logic [63:0] want);
    if (got !== want) fail($sformatf("%s: got %h, want %h", what, got, want));
  endfunction

  function automatic void progress(input string what);
    $display("[%0d] %s: %s", cycle, test_name, what);
  endfunction

  // Finish with one verdict line
  task automatic finish_test();
    errors += u_phy.errors + u_mem.protocol_errors;
    $display("[%0d] %s: %0d PSDUs sent, %0d responses, peer MPDUs %0d good %0d bad", cycle,
             test_name, u_phy.psdus_sent, u_phy.responses_sent, u_phy.peer_mpdus_good,
             u_phy.peer_mpdus_bad);
    $display("[%0d] %s: host memory %0d reads (%0d answered with errors), %0d writes", cycle,
             test_name, u_mem.reads_taken, u_mem.read_errors_sent, u_mem.writes_taken);
    u_phy.close_files();
    if (u_mem.log_fd != 0) $fclose(u_mem.log_fd);
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors (phy %0d, host memory %0d)", test_name, errors, u_phy.errors,
               u_mem.protocol_errors);
      $fatal(1, "test %s failed", test_name);
    end
  endtask

  // Watchdog
  // A clocked block, not a waiting process, so no coroutine resumes on every edge
  always @(posedge clk) begin
    if (cycle >= watchdog_cycles) begin
      fail($sformatf("watchdog at %0d cycles", watchdog_cycles));
      finish_test();
    end
  end

  // Ports stay closed while reset is asserted
  // The first edge in reset samples the random power-up state, so the check
  // starts on the second
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    if (!rst_n && reset_seen) begin
      if (reg_host_aw_ready || reg_host_w_ready || reg_host_ar_ready)
        fail("register port ready in reset");
      if (mac_phy_rx_ready) fail("mac_phy_rx_ready high in reset");
      if (mac_mem_aw_valid || mac_mem_w_valid || mac_mem_ar_valid) fail("AXI valid in reset");
      if (mac_phy_txstart_valid) fail("transmit start in reset");
    end else begin
      if (mem_mac_r_valid && !mac_mem_r_ready)
        fail("mac_mem_r_ready low while mem_mac_r_valid is high");
      if (mem_mac_b_valid && !mac_mem_b_ready)
        fail("mac_mem_b_ready low while mem_mac_b_valid is high");
    end
  end

  // Start an appended log empty
  function automatic void clear_file(input string name);
    int fd;
    fd = $fopen({out_dir, "/", name}, "w");
    $fclose(fd);
  endfunction

  `include "tb_host.svh"
  `include "tb_tests.svh"

  initial begin
    $assertoff;
    host_reg_aw_valid = 1'b0;
    host_reg_aw = '0;
    host_reg_w_valid = 1'b0;
    host_reg_w = '0;
    host_reg_b_ready = 1'b0;
    host_reg_ar_valid = 1'b0;
    host_reg_ar = '0;
    host_reg_r_ready = 1'b0;
    rst_n = 1'b1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "reg_smoke";
    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    u_phy.open_files(out_dir);
    clear_file("rx_psdu.txt");
    clear_file("tb_info.txt");
    u_mem.log_fd = $fopen({out_dir, "/mem_writes.txt"}, "w");
    $display("[0] %s: start, %s build", test_name, SMALL_BUILD ? "small" : "large");
    // Apply reset before the first rising edge, from random power-up state
    #2 rst_n = 1'b0;
    // Assert reset on a falling clock edge, so the asynchronous reset sees an edge
    @(negedge clk);
    run_test(test_name);
    finish_test();
  end

endmodule
