// Gate-level reset and register test

`timescale 1ns / 1ps

module clm_gates_tb;

  localparam realtime HALF_PERIOD = 1.5625;
  localparam realtime SAMPLE_DELAY = 0.5;
  localparam int RESET_CYCLES = 16;
  localparam int CHECK_FROM_CYCLE = 8;
  localparam int OPEN_TIMEOUT = 50000;
  localparam int SETTLE_CYCLES = 500;
  localparam int ACCESS_TIMEOUT = 200;

  // Expected values from the register map
  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_VERSION = 16'h0004;
  localparam logic [15:0] ADDR_BUILD = 16'h0008;
  localparam logic [15:0] ADDR_RTS_THRESHOLD = 16'h0118;
  localparam logic [31:0] ID_VALUE = 32'h434C_4D41;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [31:0] BUILD_SMALL_VALUE = 32'h0010_0812;
  localparam logic [31:0] RTS_THRESHOLD_RESET = 32'h0000_FFFF;
  localparam logic [31:0] RTS_THRESHOLD_WRITE = 32'h0000_0A5C;
  localparam logic [1:0] RESP_OKAY = 2'd0;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;

  // PHY transmit
  logic         mac_phy_txstart_valid;
  logic [ 65:0] mac_phy_txvector;
  logic         phy_mac_txstart_ready = 1'b0;
  logic         mac_phy_tx_valid;
  logic [ 63:0] mac_phy_tx_data;
  logic         mac_phy_tx_last;
  logic         phy_mac_tx_ready = 1'b0;
  logic         phy_mac_txend = 1'b0;

  // PHY receive
  logic         phy_mac_rxstart = 1'b0;
  logic [ 44:0] phy_mac_rxvector = '0;
  logic         phy_mac_rx_valid = 1'b0;
  logic [ 63:0] phy_mac_rx_data = '0;
  logic         mac_phy_rx_ready;
  logic         phy_mac_rxend = 1'b0;
  logic [  2:0] phy_mac_rxend_error = '0;
  logic         phy_mac_cca_busy = 1'b0;

  // Host memory
  logic         mac_mem_aw_valid;
  logic [ 63:0] mac_mem_aw;
  logic         mem_mac_aw_ready = 1'b0;
  logic         mac_mem_w_valid;
  logic [144:0] mac_mem_w;
  logic         mem_mac_w_ready = 1'b0;
  logic         mem_mac_b_valid = 1'b0;
  logic [  5:0] mem_mac_b = '0;
  logic         mac_mem_b_ready;
  logic         mac_mem_ar_valid;
  logic [ 63:0] mac_mem_ar;
  logic         mem_mac_ar_ready = 1'b0;
  logic         mem_mac_r_valid = 1'b0;
  logic [134:0] mem_mac_r = '0;
  logic         mac_mem_r_ready;

  // Registers
  logic         host_reg_aw_valid = 1'b0;
  logic [ 18:0] host_reg_aw = '0;
  logic         reg_host_aw_ready;
  logic         host_reg_w_valid = 1'b0;
  logic [ 35:0] host_reg_w = '0;
  logic         reg_host_w_ready;
  logic         reg_host_b_valid;
  logic [  1:0] reg_host_b_resp;
  logic         host_reg_b_ready = 1'b0;
  logic         host_reg_ar_valid = 1'b0;
  logic [ 18:0] host_reg_ar = '0;
  logic         reg_host_ar_ready;
  logic         reg_host_r_valid;
  logic [ 33:0] reg_host_r;
  logic         host_reg_r_ready = 1'b0;

  logic         mac_host_irq;

  clm_lmac u_dut (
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

  always #(HALF_PERIOD) clk = !clk;

  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Watch the control outputs
  localparam int CONTROL_COUNT = 14;
  logic [CONTROL_COUNT-1:0] control;
  string control_name[CONTROL_COUNT] = '{
      "mac_phy_txstart_valid", "mac_phy_tx_valid", "mac_phy_rx_ready", "mac_mem_aw_valid",
      "mac_mem_w_valid", "mac_mem_b_ready", "mac_mem_ar_valid", "mac_mem_r_ready",
      "reg_host_aw_ready", "reg_host_w_ready", "reg_host_b_valid", "reg_host_ar_ready",
      "reg_host_r_valid", "mac_host_irq"
  };

  assign control = {
    mac_host_irq, reg_host_r_valid, reg_host_ar_ready, reg_host_b_valid, reg_host_w_ready,
    reg_host_aw_ready, mac_mem_r_ready, mac_mem_ar_valid, mac_mem_b_ready, mac_mem_w_valid,
    mac_mem_aw_valid, mac_phy_rx_ready, mac_phy_tx_valid, mac_phy_txstart_valid
  };

  bit watching = 1'b0;
  int unknown_count = 0;
  int first_unknown_cycle = -1;

  always @(negedge clk) begin
    if (watching) begin
      #(SAMPLE_DELAY);
      for (int i = 0; i < CONTROL_COUNT; i++) begin
        if (control[i] !== 1'b0 && control[i] !== 1'b1) begin
          if (unknown_count < 20) begin
            $display("gates: cycle %0d: %s is %b", cycle, control_name[i], control[i]);
          end
          if (first_unknown_cycle < 0) first_unknown_cycle = cycle;
          unknown_count++;
        end
      end
    end
  end

  // Register accesses, driven after the falling edge and sampled before the rising one
  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data,
                           output logic [1:0] resp, output bit done);
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    bit aw_taken;
    bit w_taken;
    int waited = 0;
    done = 1'b0;
    resp = 2'bxx;
    @(negedge clk);
    host_reg_aw_valid = 1'b1;
    host_reg_aw = {addr, 3'b000};
    host_reg_w_valid = 1'b1;
    host_reg_w = {data, 4'hF};
    while (!(aw_done && w_done) && waited < ACCESS_TIMEOUT) begin
      #(SAMPLE_DELAY);
      aw_taken = host_reg_aw_valid && reg_host_aw_ready === 1'b1;
      w_taken = host_reg_w_valid && reg_host_w_ready === 1'b1;
      @(negedge clk);
      if (aw_taken) begin
        aw_done = 1'b1;
        host_reg_aw_valid = 1'b0;
      end
      if (w_taken) begin
        w_done = 1'b1;
        host_reg_w_valid = 1'b0;
      end
      waited++;
    end
    host_reg_aw_valid = 1'b0;
    host_reg_w_valid = 1'b0;
    if (!(aw_done && w_done)) return;
    host_reg_b_ready = 1'b1;
    while (waited < ACCESS_TIMEOUT) begin
      #(SAMPLE_DELAY);
      if (reg_host_b_valid === 1'b1) begin
        resp = reg_host_b_resp;
        done = 1'b1;
        @(negedge clk);
        break;
      end
      @(negedge clk);
      waited++;
    end
    host_reg_b_ready = 1'b0;
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data,
                          output logic [1:0] resp, output bit done);
    bit taken = 1'b0;
    int waited = 0;
    done = 1'b0;
    data = 'x;
    resp = 2'bxx;
    @(negedge clk);
    host_reg_ar_valid = 1'b1;
    host_reg_ar = {addr, 3'b000};
    while (!taken && waited < ACCESS_TIMEOUT) begin
      #(SAMPLE_DELAY);
      taken = reg_host_ar_ready === 1'b1;
      @(negedge clk);
      waited++;
    end
    host_reg_ar_valid = 1'b0;
    if (!taken) return;
    host_reg_r_ready = 1'b1;
    while (waited < ACCESS_TIMEOUT) begin
      #(SAMPLE_DELAY);
      if (reg_host_r_valid === 1'b1) begin
        {data, resp} = reg_host_r;
        done = 1'b1;
        @(negedge clk);
        break;
      end
      @(negedge clk);
      waited++;
    end
    host_reg_r_ready = 1'b0;
  endtask

  int smoke_errors = 0;

  task automatic expect_read(input string name, input logic [15:0] addr,
                             input logic [31:0] expected);
    logic [31:0] data;
    logic [ 1:0] resp;
    bit          done;
    reg_read(addr, data, resp, done);
    if (!done) begin
      $display("gates: read %s (0x%04h) got no answer", name, addr);
      smoke_errors++;
    end else if (data !== expected || resp !== RESP_OKAY) begin
      $display("gates: read %s (0x%04h) = 0x%08h resp %b, expected 0x%08h OKAY", name, addr,
               data, resp, expected);
      smoke_errors++;
    end else begin
      $display("gates: read %s (0x%04h) = 0x%08h OKAY", name, addr, data);
    end
  endtask

  task automatic expect_write(input string name, input logic [15:0] addr,
                              input logic [31:0] value);
    logic [1:0] resp;
    bit         done;
    reg_write(addr, value, resp, done);
    if (!done || resp !== RESP_OKAY) begin
      $display("gates: write %s (0x%04h) = 0x%08h failed, done %0d resp %b", name, addr, value,
               done, resp);
      smoke_errors++;
    end else begin
      $display("gates: write %s (0x%04h) = 0x%08h OKAY", name, addr, value);
    end
  endtask

  int passed = 0;
  int failed = 0;

  task automatic verdict(input string name, input bit ok);
    $display("gates: %s %s", name, ok ? "PASS" : "FAIL");
    if (ok) passed++;
    else failed++;
  endtask

  // Dump a window of cycles on request, then stop
  string dump_file;
  int dump_from = 0;
  int dump_cycles = 300;

  initial begin
    if ($value$plusargs("dump=%s", dump_file)) begin
      void'($value$plusargs("dump_from=%d", dump_from));
      void'($value$plusargs("dump_cycles=%d", dump_cycles));
      wait (cycle >= dump_from);
      $dumpfile(dump_file);
      $dumpvars(0, u_dut);
      $display("gates: dumping %0d cycles from cycle %0d into %s", dump_cycles, cycle, dump_file);
      repeat (dump_cycles) @(posedge clk);
      #(HALF_PERIOD);
      $dumpflush;
      $display("gates: dump ends at cycle %0d, stopping", cycle);
      $finish(0);
    end
  end

  int open_cycle;
  int unknown_in_reset;
  bit smoke = 1'b1;

  initial begin
    if ($test$plusargs("reset_only")) smoke = 1'b0;

    // Hold reset from unknown state
    $display("gates: reset asserted, every flop and RAM word unknown");
    repeat (CHECK_FROM_CYCLE) @(negedge clk);
    watching = 1'b1;
    repeat (RESET_CYCLES - CHECK_FROM_CYCLE) @(negedge clk);
    rst_n = 1'b1;
    $display("gates: reset released at cycle %0d", cycle);

    // Wait for the register port to open after the staging sweep
    open_cycle = -1;
    for (int i = 0; i < OPEN_TIMEOUT && open_cycle < 0; i++) begin
      @(negedge clk);
      #(SAMPLE_DELAY);
      if (reg_host_aw_ready === 1'b1) open_cycle = cycle;
      if (i % 2000 == 1999) $display("gates: cycle %0d, register port still closed", cycle);
    end
    if (open_cycle < 0) $display("gates: register port closed after %0d cycles", OPEN_TIMEOUT);
    else $display("gates: register port open at cycle %0d", open_cycle);
    repeat (SETTLE_CYCLES) @(negedge clk);

    // Judge the reset from the control outputs alone
    unknown_in_reset = unknown_count;
    $display("gates: %0d unknown control output samples through cycle %0d", unknown_in_reset,
             cycle);
    verdict("reset_x", open_cycle >= 0 && unknown_in_reset == 0);

    // Read the identity and write one configuration register
    if (smoke) begin
      expect_read("ID", ADDR_ID, ID_VALUE);
      expect_read("VERSION", ADDR_VERSION, VERSION_VALUE);
      expect_read("BUILD", ADDR_BUILD, BUILD_SMALL_VALUE);
      expect_read("RTS_THRESHOLD", ADDR_RTS_THRESHOLD, RTS_THRESHOLD_RESET);
      expect_write("RTS_THRESHOLD", ADDR_RTS_THRESHOLD, RTS_THRESHOLD_WRITE);
      expect_read("RTS_THRESHOLD", ADDR_RTS_THRESHOLD, RTS_THRESHOLD_WRITE);
      repeat (20) @(negedge clk);
      if (unknown_count != unknown_in_reset) begin
        $display("gates: %0d unknown control output samples during the register test",
                 unknown_count - unknown_in_reset);
      end
      verdict("reg_smoke", smoke_errors == 0 && unknown_count == unknown_in_reset);
    end

    $display("gates: %0d passed, %0d failed", passed, failed);
    $finish(0);
  end

endmodule
