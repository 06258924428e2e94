// Peak rate with a slow host and a PHY that pulls each symbol in one burst

localparam int unsigned PEAK_HOST_LATENCY_CYC = 1280;
localparam int unsigned PEAK_HOST_MSDUS = 64;
localparam int unsigned PEAK_HOST_RING_EXP = 7;
localparam int unsigned PEAK_HOST_TXOP_US = 2000;

// 64 MSDUs behind one doorbell, every host read answered in exactly 1,280 cycles
task automatic peak_host_run(input string name, input int unsigned msdu_len);
  phy_rate_t rate;
  max_mpdu_e max_mpdu;
  int fd;
  if (SMALL_BUILD) begin
    rate = vht_rate(9, 2, BW_80, 1'b1, 1'b1);
    max_mpdu = MAX_MPDU_7991;
  end else begin
    rate = vht_rate(9, 4, BW_160, 1'b1, 1'b1);
    max_mpdu = MAX_MPDU_11454;
  end
  watchdog_cycles = 3000000;
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  reg_write(REG_RETRY_LIMIT, 32'h0000_0F0F);
  reg_write(REG_EDCA_BE, 32'(PEAK_HOST_TXOP_US << 16) | 32'h0000_0A43);
  station_setup(1, u_phy.peer_addr, rate, max_mpdu, 1'b0);
  session_entry_write(0, 1, 4'd0, 12'd0, 64, 16'd0, 1'b1);
  ring_setup(4, TX_RING_BASE, PEAK_HOST_RING_EXP);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, 8);
  u_phy.peer_open_session(4'd0, 12'd0);
  fd = $fopen({out_dir, "/tx_msdus.txt"}, "w");
  $fwrite(fd, "INFO mac %h peer %h tid 0 ssn 0 rate %h\n", u_phy.mac_addr, u_phy.peer_addr, rate);
  $fclose(fd);
  queue_logged(4, TX_RING_BASE, PEAK_HOST_RING_EXP, 1, 4'd0, KIND_QOS_DATA, 0, PEAK_HOST_MSDUS,
               msdu_len, 32'hC800_0000);

  // Fixed host latency, no bus stalls, and a PHY that pulls a whole symbol at once
  u_mem.fixed_latency = PEAK_HOST_LATENCY_CYC;
  u_mem.ready_percent = 100;
  u_mem.rvalid_gap_percent = 0;
  u_mem.max_outstanding_reads = 0;
  u_phy.symbol_burst = 1'b1;
  progress($sformatf("%0d MSDUs of %0d octets, host latency %0d cycles, symbol bursts",
                     PEAK_HOST_MSDUS, msdu_len, PEAK_HOST_LATENCY_CYC));
  reg_write(ring_host_reg(4), 32'(PEAK_HOST_MSDUS));
  wait_completions(TX_CPL_BASE, PEAK_HOST_MSDUS, 2000000, "completions", 1000000);
  repeat (300 * CYC_PER_US) @(posedge clk);
  progress($sformatf("%0d PSDUs sent, %0d underruns, at most %0d host reads outstanding",
                     u_phy.psdus_sent, u_phy.underruns, u_mem.max_outstanding_reads));
  write_info($sformatf("%s msdus %0d msdu_len %0d latency %0d underruns %0d max_reads %0d", name,
                       PEAK_HOST_MSDUS, msdu_len, PEAK_HOST_LATENCY_CYC, u_phy.underruns,
                       u_mem.max_outstanding_reads));
  dump_region("tx_cpl.txt", TX_CPL_BASE, 2 * PEAK_HOST_MSDUS * 16);
endtask

task automatic test_tx_peak_64();
  peak_host_run("tx_peak_64", 64);
endtask

task automatic test_tx_peak_1500();
  peak_host_run("tx_peak_1500", 1500);
endtask
