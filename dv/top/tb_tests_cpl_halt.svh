// A completion write that fails while later ones follow it

localparam int unsigned HALT_MSDUS = 24;
localparam int unsigned HALT_FAIL_SLOT = 9;
localparam int unsigned HALT_CPL_EXP = 8;
localparam int unsigned HALT_CPL_ID = 1;
localparam logic [15:0] HALT_REG_IRQ_RAW = 16'h0408;
localparam logic [15:0] HALT_REG_CNT_DMA_ERR = 16'h0554;
localparam int unsigned HALT_IRQ_CPL_WR_ERR = 3;

longint halt_fail_cycle = -1;
bit halt_watching = 1'b0;
bit halt_aw_held = 1'b0;

// Watch the transmit completion writes: no new address after the failing response
always @(posedge clk) begin
  if (halt_watching) begin
    if (halt_fail_cycle >= 0 && mac_mem_aw_valid && mac_mem_aw.id == AXI_ID_W'(HALT_CPL_ID) &&
        !halt_aw_held) begin
      fail($sformatf(
           "completion write address %h %0d cycles after the failing response",
           mac_mem_aw.addr,
           cycle - halt_fail_cycle
           ));
    end
    halt_aw_held <= mac_mem_aw_valid && !mem_mac_aw_ready;
    if (halt_fail_cycle < 0 && mem_mac_b_valid && mac_mem_b_ready &&
        mem_mac_b.id == AXI_ID_W'(HALT_CPL_ID) && mem_mac_b.resp != AXI_RESP_OKAY) begin
      halt_fail_cycle = cycle;
    end
  end
end

// 24 short MSDUs behind one doorbell, completion slot 9 answered SLVERR once
task automatic test_cpl_halt_inflight();
  phy_rate_t rate;
  logic [127:0] entry;
  dma_ring_rd_t state;
  tx_cpl_t cpls[$];
  tx_cpl_t cpl;
  logic [31:0] value;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 2000000;
  tx_setup(HALT_MSDUS, 40, 120, 12'd200, rate);
  // Take every address at once and answer writes two cycles after their last beat, so the
  // next completion write is ready to go as the failing response comes back
  u_mem.ready_percent = 100;
  u_mem.latency_min = 4;
  u_mem.latency_max = 4;
  u_mem.write_error_lo = TX_CPL_BASE + 16 * HALT_FAIL_SLOT;
  u_mem.write_error_hi = TX_CPL_BASE + 16 * HALT_FAIL_SLOT + 15;
  u_mem.write_error_resp = AXI_RESP_SLVERR;
  u_mem.write_errors_left = 1;
  halt_watching = 1'b1;
  progress("24 MSDUs behind one doorbell, the write of completion slot 9 answers SLVERR");
  reg_write(ring_host_reg(4), 32'(HALT_MSDUS));
  wait_psdus(1, 400000, "A-MPDU");
  repeat (400 * CYC_PER_US) @(posedge clk);
  if (halt_fail_cycle < 0) fail("no completion write was answered SLVERR");
  table_read(TBL_RING, TABLE_RING_TX_CPL, entry);
  state = dma_ring_rd_t'(entry);
  expect_equal("transmit completion ring halted", state.halted, 1'b1);
  reg_read(HALT_REG_IRQ_RAW, value);
  expect_equal("CPL_WR_ERR in IRQ_RAW", value[HALT_IRQ_CPL_WR_ERR], 1'b1);
  reg_read(HALT_REG_CNT_DMA_ERR, value);
  expect_equal("CNT_DMA_ERR", value, 32'd1);

  // Take the entries up to the first empty slot, as the host does
  cpls.delete();
  cpl = peek128(TX_CPL_BASE);
  while (cpl.phase == 1'b1 && cpls.size() < HALT_MSDUS) begin
    cpls.push_back(cpl);
    cpl = peek128(TX_CPL_BASE + 16 * cpls.size());
  end
  dump_region("tx_cpl_before.txt", TX_CPL_BASE, 16 * 64);
  expect_equal("completions taken before the halt", cpls.size(), HALT_FAIL_SLOT);
  progress($sformatf(
           "ring halted after %0d completions, failing response at cycle %0d",
           cpls.size(),
           halt_fail_cycle
           ));

  // Clear the ring and restart it
  for (int i = 0; i < 64; i++) begin
    for (int k = 0; k < 16; k += 4) u_mem.poke_word32(TX_CPL_BASE + 16 * i + k, 32'd0);
  end
  write_info($sformatf(
             "halt fail_slot %0d fail_cycle %0d restart_cycle %0d msdus %0d",
             HALT_FAIL_SLOT,
             halt_fail_cycle,
             cycle,
             HALT_MSDUS
             ));
  halt_watching = 1'b0;
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, HALT_CPL_EXP);
  progress("completion ring cleared and restarted");
  wait_completions(TX_CPL_BASE, HALT_MSDUS - HALT_FAIL_SLOT, 600000,
                   "completions after the restart", 200000);
  repeat (100 * CYC_PER_US) @(posedge clk);
  dump_region("tx_cpl.txt", TX_CPL_BASE, 16 * 64);
endtask

// Take the entries up to the first one without phase 1, as the host does
task automatic halt_take(ref tx_cpl_t cpls[$]);
  tx_cpl_t cpl;
  cpls.delete();
  cpl = peek128(TX_CPL_BASE);
  while (cpl.phase == 1'b1 && cpls.size() < HALT_MSDUS) begin
    cpls.push_back(cpl);
    cpl = peek128(TX_CPL_BASE + 16 * cpls.size());
  end
endtask

// Wait for halted and CPL_WR_ERR, then dump the ring the host sees
task automatic halt_wait(input string what, input string dump, input int unsigned errors);
  logic [127:0] entry;
  dma_ring_rd_t state;
  logic [31:0] value;
  int unsigned polls;
  polls = 0;
  do begin
    repeat (20 * CYC_PER_US) @(posedge clk);
    table_read(TBL_RING, TABLE_RING_TX_CPL, entry);
    state = dma_ring_rd_t'(entry);
    polls++;
  end while (!state.halted && polls < 50);
  expect_equal({"transmit completion ring halted ", what}, state.halted, 1'b1);
  reg_read(HALT_REG_IRQ_RAW, value);
  expect_equal({"CPL_WR_ERR in IRQ_RAW ", what}, value[HALT_IRQ_CPL_WR_ERR], 1'b1);
  reg_write(REG_IRQ_STATUS, 32'(1) << HALT_IRQ_CPL_WR_ERR);
  reg_read(HALT_REG_CNT_DMA_ERR, value);
  expect_equal({"CNT_DMA_ERR ", what}, value, 32'(errors));
  dump_region(dump, TX_CPL_BASE, 16 * 64);
endtask

// Clear the ring memory and write the ring's table entry
task automatic halt_restart();
  for (int i = 0; i < 64; i++) begin
    for (int k = 0; k < 16; k += 4) u_mem.poke_word32(TX_CPL_BASE + 16 * i + k, 32'd0);
  end
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, HALT_CPL_EXP);
endtask

// Completion slot 9 answered SLVERR, and after the restart the same completion at slot 0 again
task automatic test_cpl_halt_twice();
  phy_rate_t rate;
  tx_cpl_t   cpls [$];
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 3000000;
  tx_setup(HALT_MSDUS, 40, 120, 12'd200, rate);
  u_mem.ready_percent = 100;
  u_mem.latency_min = 4;
  u_mem.latency_max = 4;
  u_mem.write_error_lo = TX_CPL_BASE + 16 * HALT_FAIL_SLOT;
  u_mem.write_error_hi = TX_CPL_BASE + 16 * HALT_FAIL_SLOT + 15;
  u_mem.write_error_resp = AXI_RESP_SLVERR;
  u_mem.write_errors_left = 1;
  halt_watching = 1'b1;
  progress("24 MSDUs behind one doorbell, the write of completion slot 9 answers SLVERR");
  reg_write(ring_host_reg(4), 32'(HALT_MSDUS));
  wait_psdus(1, 400000, "A-MPDU");
  repeat (300 * CYC_PER_US) @(posedge clk);
  if (halt_fail_cycle < 0) fail("no completion write was answered SLVERR");
  halt_wait("after the first failure", "tx_cpl_first.txt", 1);
  halt_take(cpls);
  expect_equal("completions taken before the first halt", cpls.size(), HALT_FAIL_SLOT);
  write_info($sformatf(
             "halt fail_slot %0d first_fail_cycle %0d first_restart_cycle %0d",
             HALT_FAIL_SLOT,
             halt_fail_cycle,
             cycle
             ));

  // Fail the write at slot 0 of the restarted ring once more
  u_mem.write_error_lo = TX_CPL_BASE;
  u_mem.write_error_hi = TX_CPL_BASE + 15;
  u_mem.write_errors_left = 1;
  halt_fail_cycle = -1;
  halt_restart();
  progress("completion ring cleared and restarted, its slot 0 answers SLVERR");
  repeat (300 * CYC_PER_US) @(posedge clk);
  if (halt_fail_cycle < 0) fail("the write at slot 0 after the restart was not answered SLVERR");
  halt_wait("after the second failure", "tx_cpl_second.txt", 2);
  halt_take(cpls);
  expect_equal("completions taken before the second halt", cpls.size(), 0);
  write_info(
      $sformatf(
      "second_fail_cycle %0d second_restart_cycle %0d msdus %0d", halt_fail_cycle, cycle, HALT_MSDUS
      ));

  // Restart again with no error left
  halt_watching = 1'b0;
  halt_restart();
  progress("completion ring cleared and restarted a second time");
  wait_completions(TX_CPL_BASE, HALT_MSDUS - HALT_FAIL_SLOT, 600000,
                   "completions after the second restart", 200000);
  repeat (100 * CYC_PER_US) @(posedge clk);
  dump_region("tx_cpl.txt", TX_CPL_BASE, 16 * 64);
endtask
