// Register block tests: interrupt coalescing and event counters

localparam logic [15:0] REGS_IRQ_MASK = 16'h0404;
localparam logic [15:0] REGS_IRQ_COAL_TX = 16'h0410;
localparam logic [15:0] REGS_IRQ_COAL_RX = 16'h0414;
localparam logic [15:0] REGS_ECC_SCRUB = 16'h0150;
localparam logic [15:0] REGS_ECC_INJECT = 16'h0154;
localparam logic [15:0] REGS_CNT_ECC_UNCORR = 16'h0548;
localparam logic [15:0] REGS_CNT_AC_BASE = 16'h0600;
localparam logic [15:0] REGS_CNT_STA_BASE = 16'h2000;
localparam logic [31:0] REGS_IRQ_TX_CPL = 32'h1;
localparam logic [31:0] REGS_IRQ_RX_CPL = 32'h2;
localparam int unsigned REGS_AXI_ID_TX_CPL = 1;
localparam int unsigned REGS_AXI_ID_RX_CPL = 2;
localparam int unsigned REGS_FIRE_LATENCY_MAX = 16;

// Completion writes and interrupt edges seen at the ports
longint regs_tx_cpl_cycles[$];
longint regs_rx_cpl_cycles[$];
longint regs_irq_rise_cycles[$];
bit regs_monitor_on = 1'b0;

task automatic regs_monitor();
  bit irq_before;
  irq_before = 1'b0;
  regs_monitor_on = 1'b1;
  forever begin
    @(posedge clk);
    if (!rst_n) continue;
    if (mem_mac_b_valid && mac_mem_b_ready) begin
      if (int'(mem_mac_b.id) == REGS_AXI_ID_TX_CPL) regs_tx_cpl_cycles.push_back(cycle);
      if (int'(mem_mac_b.id) == REGS_AXI_ID_RX_CPL) regs_rx_cpl_cycles.push_back(cycle);
    end
    if (mac_host_irq && !irq_before) regs_irq_rise_cycles.push_back(cycle);
    irq_before = mac_host_irq;
  end
endtask

// Clear every completion interrupt the host has seen
task automatic regs_service_irq();
  reg_write(REG_IRQ_STATUS, REGS_IRQ_TX_CPL | REGS_IRQ_RX_CPL);
  repeat (4) @(posedge clk);
endtask

// Check that interrupt rise number index came when the rule says
task automatic regs_expect_fire(input int unsigned index, input longint due, input longint slack,
                                input string what);
  if (regs_irq_rise_cycles.size() <= index) begin
    fail($sformatf("%s: no interrupt, %0d rises seen", what, regs_irq_rise_cycles.size()));
    return;
  end
  if (regs_irq_rise_cycles[index] < due || regs_irq_rise_cycles[index] > due + slack) begin
    fail($sformatf(
         "%s: interrupt at %0d, due from %0d to %0d",
         what,
         regs_irq_rise_cycles[index],
         due,
         due + slack
         ));
  end else begin
    progress($sformatf(
             "%s: interrupt %0d cycles after it was due", what, regs_irq_rise_cycles[index] - due));
  end
endtask

task automatic regs_expect_rises(input int unsigned count, input string what);
  if (regs_irq_rise_cycles.size() != count) begin
    fail($sformatf("%s: %0d interrupts, want %0d", what, regs_irq_rise_cycles.size(), count));
  end
endtask

task automatic regs_wait_rx_cpl(input int unsigned count);
  longint start;
  start = cycle;
  while (regs_rx_cpl_cycles.size() < count && cycle - start < 400000) @(posedge clk);
  if (regs_rx_cpl_cycles.size() < count) begin
    fail($sformatf("%0d of %0d receive completions written", regs_rx_cpl_cycles.size(), count));
  end
endtask

task automatic regs_wait_tx_cpl(input int unsigned count);
  longint start;
  start = cycle;
  while (regs_tx_cpl_cycles.size() < count && cycle - start < 2000000) @(posedge clk);
  if (regs_tx_cpl_cycles.size() < count) begin
    fail($sformatf("%0d of %0d transmit completions written", regs_tx_cpl_cycles.size(), count));
  end
endtask

// Coalescing of both completion rings by count and by timer
task automatic test_irq_coalesce();
  octets_t psdu;
  octets_t mpdus[$];
  phy_rate_t rate;
  logic [11:0] sn;
  longint written;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  sn   = 12'd100;
  rx_setup(64, 6, sn);
  u_phy.peer_answers = 1'b0;
  fork
    regs_monitor();
  join_none
  wait (regs_monitor_on);

  // Receive ring by count: three completions per interrupt, timer off
  progress("receive coalescing, count 3, timer off, five PPDUs of two MPDUs");
  reg_write(REGS_IRQ_COAL_RX, 32'h0000_0003);
  reg_write(REGS_IRQ_MASK, REGS_IRQ_TX_CPL | REGS_IRQ_RX_CPL);
  for (int p = 0; p < 5; p++) begin
    build_rx_ampdu(rate, 2, sn, 200, 600, psdu, mpdus);
    sn = sn + 12'd2;
    rx_exchange(rate, psdu, 1'b1);
    regs_wait_rx_cpl(2 * (p + 1));
    repeat (2000) @(posedge clk);
    regs_service_irq();
  end
  regs_expect_rises(3, "count 3 over ten completions");
  for (int k = 0; k < 3; k++) begin
    if (regs_rx_cpl_cycles.size() >= 3 * (k + 1)) begin
      regs_expect_fire(k, regs_rx_cpl_cycles[3*k+2], REGS_FIRE_LATENCY_MAX, $sformatf(
                       "receive completion %0d", 3 * k + 3));
    end
  end

  // Receive ring by timer. The tenth completion is still pending, so a timer
  // written more than its value after it fires at once.
  progress("receive coalescing, count 255, timer 40 us");
  written = cycle;
  reg_write(REGS_IRQ_COAL_RX, {16'd40, 16'h00FF});
  repeat (3 * CYC_PER_US) @(posedge clk);
  regs_expect_rises(4, "timer written after the pending completion had waited 40 us");
  if (regs_irq_rise_cycles.size() == 4 && regs_irq_rise_cycles[3] - written > 2 * CYC_PER_US) begin
    fail($sformatf(
         "pending completion fired %0d cycles after the timer write",
         regs_irq_rise_cycles[3] - written
         ));
  end
  regs_service_irq();
  build_rx_ampdu(rate, 2, sn, 200, 600, psdu, mpdus);
  sn = sn + 12'd2;
  rx_exchange(rate, psdu, 1'b1);
  regs_wait_rx_cpl(12);
  repeat (45 * CYC_PER_US) @(posedge clk);
  regs_expect_rises(5, "timer 40 us after two completions");
  if (regs_rx_cpl_cycles.size() >= 12) begin
    regs_expect_fire(4, regs_rx_cpl_cycles[10] + 39 * CYC_PER_US, 2 * CYC_PER_US + 16,
                     "receive timer 40 us");
  end
  regs_service_irq();

  // Transmit ring by count, then by timer for the rest of the batch
  progress("transmit coalescing, count 5, timer off, eight MSDUs");
  tx_session_setup(0, 1, TX_TID, 12'd0);
  ring_setup(4, TX_RING_BASE, 8);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, 8);
  u_phy.peer_answers = 1'b1;
  u_phy.peer_open_session(TX_TID, 12'd0);
  for (int i = 0; i < 8; i++) begin
    write_desc(TX_RING_BASE, 8, i, make_desc(
               1,
               TX_TID,
               TX_BUF_BASE + AXI_ADDR_W'(i) * 'h1000,
               $urandom_range(
                   1500, 100
               ),
               32'hC0DE_0000 + i,
               1'b0
               ));
  end
  reg_write(REGS_IRQ_COAL_TX, 32'h0000_0005);
  reg_write(ring_host_reg(4), 32'd8);
  regs_wait_tx_cpl(8);
  repeat (2000) @(posedge clk);
  regs_expect_rises(6, "count 5 over eight transmit completions");
  if (regs_tx_cpl_cycles.size() >= 5) begin
    regs_expect_fire(5, regs_tx_cpl_cycles[4], REGS_FIRE_LATENCY_MAX, "transmit completion 5");
  end
  regs_service_irq();
  progress("transmit coalescing, count 255, timer 30 us, three completions pending");
  reg_write(REGS_IRQ_COAL_TX, {16'd30, 16'h00FF});
  repeat (35 * CYC_PER_US) @(posedge clk);
  regs_expect_rises(7, "timer 30 us after the sixth transmit completion");
  if (regs_tx_cpl_cycles.size() >= 6) begin
    regs_expect_fire(6, regs_tx_cpl_cycles[5] + 29 * CYC_PER_US, 2 * CYC_PER_US + 16,
                     "transmit timer 30 us");
  end
  regs_service_irq();
  repeat (50 * CYC_PER_US) @(posedge clk);
  regs_expect_rises(7, "no interrupt without completions");

  // Both thresholds at once: two completions fire by the timer, six by the count first
  progress("transmit coalescing, count 4 and timer 30 us, two MSDUs");
  reg_write(REGS_IRQ_COAL_TX, {16'd30, 16'h0004});
  regs_tx_more(8, 2);
  regs_wait_tx_cpl(10);
  repeat (35 * CYC_PER_US) @(posedge clk);
  regs_expect_rises(8, "timer 30 us before the count of 4");
  if (regs_tx_cpl_cycles.size() >= 10) begin
    regs_expect_fire(7, regs_tx_cpl_cycles[8] + 29 * CYC_PER_US, 2 * CYC_PER_US + 16,
                     "timer 30 us after completion 9");
  end
  regs_service_irq();
  progress("transmit coalescing, count 4 and timer 30 us, six MSDUs");
  regs_tx_more(10, 6);
  regs_wait_tx_cpl(16);
  repeat (200) @(posedge clk);
  regs_expect_rises(9, "count of 4 before the timer");
  if (regs_tx_cpl_cycles.size() >= 16) begin
    regs_expect_fire(8, regs_tx_cpl_cycles[13], REGS_FIRE_LATENCY_MAX, "count at completion 14");
  end

  // Clear the count's interrupt before the timer of the last two runs out
  regs_service_irq();
  repeat (35 * CYC_PER_US) @(posedge clk);
  regs_expect_rises(10, "timer for the two completions after the count");
  if (regs_tx_cpl_cycles.size() >= 16) begin
    regs_expect_fire(9, regs_tx_cpl_cycles[14] + 29 * CYC_PER_US, 2 * CYC_PER_US + 16,
                     "timer 30 us after completion 15");
  end
  regs_service_irq();
endtask

// Queue more MSDUs on session ring 4 and ring its doorbell
task automatic regs_tx_more(input int unsigned first, input int unsigned count);
  for (int i = first; i < first + count; i++) begin
    write_desc(TX_RING_BASE, 8, i, make_desc(1, TX_TID, TX_BUF_BASE + AXI_ADDR_W'(i) * 'h1000,
                                             300 + 50 * i, 32'hC0DE_0000 + i, 1'b0));
  end
  reg_write(ring_host_reg(4), 32'(first + count));
endtask

// Read every counter and write name and value for the checker
task automatic regs_dump_counters(input string name);
  string names[11] = '{
      "BAD_FCS",
      "BAD_DELIM",
      "PHY_ERR",
      "NO_BUFFER",
      "DUPLICATE",
      "RETRY",
      "DROP",
      "ACK_SENT",
      "CTS_SENT",
      "BA_SENT",
      "CTS_NAV"
  };
  string errors_named[4] = '{"ECC_UNCORR", "REPLAY", "MIC_FAIL", "DMA_ERR"};
  string kinds[5] = '{"TXOP_WON", "COLLISION", "RTS_FAIL", "RESP_TIMEOUT", "FOREIGN"};
  string acs[4] = '{"BK", "BE", "VI", "VO"};
  string station_names[7] = '{
      "TX_MPDUS",
      "TX_OCTETS",
      "TX_RETRIES",
      "TX_DROPS",
      "BA_MISSED",
      "RX_MPDUS",
      "RX_OCTETS"
  };
  logic [31:0] value;
  int fd;
  fd = $fopen({out_dir, "/", name}, "w");
  for (int i = 0; i < 11; i++) begin
    reg_read(REG_CNT_BAD_FCS + 16'(4 * i), value);
    $fwrite(fd, "CNT_%s %0d\n", names[i], value);
  end
  for (int i = 0; i < 4; i++) begin
    reg_read(REGS_CNT_ECC_UNCORR + 16'(4 * i), value);
    $fwrite(fd, "CNT_%s %0d\n", errors_named[i], value);
  end
  for (int k = 0; k < 5; k++) begin
    for (int ac = 0; ac < AC_NUM; ac++) begin
      reg_read(REGS_CNT_AC_BASE + 16'(16 * k + 4 * ac), value);
      $fwrite(fd, "CNT_%s(%s) %0d\n", kinds[k], acs[ac], value);
    end
  end
  for (int sta = 0; sta < STATIONS; sta++) begin
    for (int k = 0; k < 7; k++) begin
      reg_read(REGS_CNT_STA_BASE + 16'(32 * sta + 4 * k), value);
      $fwrite(fd, "CNT_STA_%s(%0d) %0d\n", station_names[k], sta, value);
    end
  end
  $fclose(fd);
  progress($sformatf("counters written to %s", name));
endtask

// Receive counters: errors, a PHY error and delivered MPDUs
task automatic test_cnt_rx();
  octets_t psdu;
  octets_t mpdus[$];
  int unsigned sns[$];
  int unsigned flags[$];
  phy_rate_t rate;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  rx_setup(64, 6, 12'd200);
  u_phy.peer_answers = 1'b0;
  write_info(
      $sformatf(
      "cnt_rx mac %h peer %h ssn 200 station 1 tid %0d", u_phy.mac_addr, u_phy.peer_addr, RX_TID));
  for (int i = 0; i < 20; i++) begin
    sns.push_back(200 + i);
    flags.push_back(
        i == 2 || i == 11 ? FLAG_BAD_FCS : i == 6 ? FLAG_BAD_DELIM | FLAG_FAKE_DELIM :
                    i == 15 ? FLAG_BAD_DELIM : 0);
  end
  build_rx_psdu(rate, sns, flags, 60, 1200, psdu, mpdus);
  progress("A-MPDU of 20 with two bad FCS and two bad delimiters");
  rx_exchange(rate, psdu, 1'b1);

  // Retries of the lost ones, one of them twice
  sns   = '{202, 206, 211, 215, 211, 220, 221};
  flags = '{0, 0, 0, 0, 0, 0, 0};
  build_rx_psdu(rate, sns, flags, 60, 1200, psdu, mpdus);
  progress("retries with a duplicate");
  rx_exchange(rate, psdu, 1'b1);

  // PHY error in the middle of the third MPDU
  sns.delete();
  flags.delete();
  for (int i = 0; i < 6; i++) begin
    sns.push_back(222 + i);
    flags.push_back(0);
  end
  build_rx_psdu(rate, sns, flags, 400, 400, psdu, mpdus);
  progress("PHY error in mid-MPDU");
  rx_exchange(rate, psdu, 1'b0, 2 * 432 + 200, RXEND_DECODE_ERR);
  finish_rx(22 + 2, 400000);
  regs_dump_counters("counters.txt");
endtask

// Write count descriptors of one MSDU each, from ring slot first, and log them
task automatic regs_tx_batch(input int unsigned first, input int unsigned count,
                             input int unsigned error_index, input string label);
  int fd;
  fd = $fopen({out_dir, "/tx_batches.txt"}, "a");
  $fwrite(fd, "BATCH %s tid %0d", label, TX_TID);
  for (int i = 0; i < count; i++) begin
    tx_desc_t desc;
    int unsigned len;
    len = $urandom_range(1500, 60);
    desc = make_desc(
        1,
        TX_TID,
        TX_BUF_BASE + AXI_ADDR_W'(first + i) * 'h1000,
        len,
        32'hC0DE_0000 + first + i,
        1'b0
    );
    write_desc(TX_RING_BASE, 8, first + i, desc);
    $fwrite(fd, " %0d", len);
    if (i == error_index) begin
      u_mem.set_error_range(desc.buf_addr, desc.buf_addr + 'hFFF, AXI_RESP_SLVERR);
    end
  end
  $fwrite(fd, "\n");
  $fclose(fd);
endtask

task automatic regs_tx_setup();
  phy_rate_t rate;
  int fd;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  station_setup(1, u_phy.peer_addr, rate, MAX_MPDU_11454, 1'b0);
  tx_session_setup(0, 1, TX_TID, 12'd0);
  ring_setup(4, TX_RING_BASE, 8);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, 8);
  u_phy.peer_open_session(TX_TID, 12'd0);
  fd = $fopen({out_dir, "/tx_batches.txt"}, "w");
  $fclose(fd);
endtask

// Send one batch and wait for its completions
task automatic regs_tx_run(input int unsigned total, input int unsigned lost, input string label);
  int unsigned sent_before;
  sent_before = u_phy.psdus_sent;
  u_phy.lost_response_percent = (lost != 0) ? 100 : 0;
  reg_write(ring_host_reg(4), 32'(total));
  if (lost != 0) begin
    // The peer model decides on the response in the cycle the PSDU ends
    wait_psdus(sent_before + 1, 400000, {label, " first PPDU"});
    repeat (2) @(posedge clk);
    u_phy.lost_response_percent = 0;
  end
  wait_completions(TX_CPL_BASE, total, 2000000, {label, " completions"});
  repeat (5000) @(posedge clk);
endtask

// Transmit counters: delivered MPDUs, a fetch error, a lost block ack and an ECC error
task automatic test_cnt_tx();
  regs_tx_setup();
  write_info($sformatf("cnt_tx station 1 tid %0d", TX_TID));
  reg_write(REGS_ECC_SCRUB, 32'h0);

  progress("batch a: eight MSDUs in one A-MPDU");
  regs_tx_batch(0, 8, 99, "a");
  regs_tx_run(8, 0, "batch a");
  regs_dump_counters("counters_a.txt");

  // The fetch error moves the window and a BlockAckReq follows, so it comes
  // after the batch whose block ack is lost
  progress("batch c: eight MSDUs, the first response lost");
  regs_tx_batch(8, 8, 99, "c");
  regs_tx_run(16, 1, "batch c");

  progress("batch b: six MSDUs, the fourth read with SLVERR");
  regs_tx_batch(16, 6, 3, "b");
  regs_tx_run(22, 0, "batch b");
  regs_dump_counters("counters.txt");

  // The MPDU with the bad word is retried alone, so only the ECC count and
  // the delivered MPDUs are compared after this batch
  progress("batch d: four MSDUs, a double-bit error planted in the first staged word");
  reg_write(REGS_ECC_INJECT, 32'h2);
  regs_tx_batch(22, 4, 99, "d");
  regs_tx_run(26, 0, "batch d");
  regs_dump_counters("counters_d.txt");
endtask

// Counters whose events are not driven yet: RTS failures, response timeouts and octets
task automatic test_cnt_pending();
  regs_tx_setup();
  write_info($sformatf("cnt_pending station 1 tid %0d", TX_TID));
  reg_write(REG_RTS_THRESHOLD, 32'd100);

  progress("batch a: four MSDUs behind an RTS whose CTS is lost");
  regs_tx_batch(0, 4, 99, "a");
  regs_tx_run(4, 1, "batch a");

  progress("batch b: four MSDUs, the block ack lost");
  reg_write(REG_RTS_THRESHOLD, 32'hFFFF);
  regs_tx_batch(4, 4, 99, "b");
  regs_tx_run(8, 1, "batch b");
  regs_dump_counters("counters.txt");
endtask

// Answer the next data PPDU with another station's block ack in place of the peer's
task automatic regs_answer_foreign(input logic [47:0] other);
  int unsigned sent;
  phy_rate_t rate;
  octets_t frame;
  sent = u_phy.psdus_sent;
  wait (u_phy.psdus_sent != sent);
  rate = nonht_rate(response_rate(u_phy.tx_vector.rate, u_phy.peer_basic_rates));
  frame = block_ack_frame(u_phy.mac_addr, other, TX_TID, u_phy.peer_win_start[TX_TID], '1, 16'd0);
  while (cycle < u_phy.last_txend_cycle + SIFS_CYC - 1) @(posedge clk);
  progress("block ack from another station");
  u_phy.send_ppdu(rate, frame);
endtask

// Counters the other counter tests leave at zero: ignored foreign block acks, block acks
// received with no receive buffer, and MPDUs of a known station outside any session
task automatic test_cnt_station();
  octets_t psdu;
  octets_t mpdus[$];
  phy_rate_t rate;
  int unsigned sns[$];
  int unsigned flags[$];
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  regs_tx_setup();
  write_info($sformatf("cnt_station mac %h peer %h station 1 tid %0d", u_phy.mac_addr,
                       u_phy.peer_addr, TX_TID));

  // No receive ring yet, so every block ack arrives while no buffer is free. The
  // exchange times out, and the peer answers the BlockAckReq that follows.
  progress("batch a: four MSDUs answered by another station's block ack");
  u_phy.peer_answers = 1'b0;
  regs_tx_batch(0, 4, 99, "a");
  reg_write(ring_host_reg(4), 32'd4);
  regs_answer_foreign(48'h09_00_00_00_11_02);
  u_phy.peer_answers = 1'b1;
  wait_completions(TX_CPL_BASE, 4, 2000000, "batch a completions");
  repeat (5000) @(posedge clk);

  // Single MPDUs of station 1 on a TID without a receive session
  progress("three single MPDUs from station 1 outside any session");
  rx_rings_setup(5, 32);
  u_phy.peer_answers = 1'b0;
  for (int i = 0; i < 3; i++) begin
    sns = '{300 + i};
    flags = '{0};
    build_rx_psdu(rate, sns, flags, 100 + 200 * i, 100 + 200 * i, psdu, mpdus);
    rx_exchange(rate, psdu, 1'b1);
  end
  finish_rx(3, 200000);
  regs_dump_counters("counters.txt");
endtask
