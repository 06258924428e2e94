// Category ring bursts, drops and refetch errors

localparam int unsigned BURST_FRAMES = 8;
localparam int unsigned BURST_SIZE_EXP = 4;
localparam logic [3:0] BURST_TID = 4'd6;
localparam logic [15:0] REG_EDCA_VO = 16'h014C;
localparam logic [AXI_ADDR_W-1:0] BURST_SESSION_BASE = TX_RING_BASE + 'h4000;

// Reset, one station, the AC_VO ring and the transmit completion ring
task automatic burst_setup(input string name, input phy_rate_t rate,
                           input int unsigned completion_size_exp);
  int fd;
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  station_setup(1, u_phy.peer_addr, rate, MAX_MPDU_11454, 1'b0);
  ring_setup(AC_VO, TX_RING_BASE, BURST_SIZE_EXP);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, completion_size_exp);
  fd = $fopen({out_dir, "/tx_msdus.txt"}, "w");
  $fwrite(fd, "INFO mac %h peer %h tid %0d rate %h\n", u_phy.mac_addr, u_phy.peer_addr,
          BURST_TID, rate);
  $fclose(fd);
  write_info($sformatf("%s mac %h peer %h tid %0d", name, u_phy.mac_addr, u_phy.peer_addr,
                       BURST_TID));
endtask

// Eight frames of 1,500 octets on AC_VO behind one doorbell, sent in one TXOP
task automatic burst_run(input string name, input int unsigned lost_ack);
  phy_rate_t rate;
  logic [31:0] edca;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 1500000;
  burst_setup(name, rate, 5);
  reg_read(REG_EDCA_VO, edca);
  write_info($sformatf("txop_us %0d lost_ack %0d", edca[31:16], lost_ack));
  if (lost_ack != 0) u_phy.lost_response_psdus = '{lost_ack - 1};
  queue_logged(AC_VO, TX_RING_BASE, BURST_SIZE_EXP, 1, BURST_TID, KIND_QOS_DATA, 0, BURST_FRAMES,
               1500, 32'hB000_0000);
  progress($sformatf("eight frames on AC_VO, TXOP limit %0d us", edca[31:16]));
  reg_write(ring_host_reg(AC_VO), 32'(BURST_FRAMES));
  wait_completions(TX_CPL_BASE, BURST_FRAMES, 1000000, "AC_VO completions", 300000);
  repeat (100 * CYC_PER_US) @(posedge clk);
  dump_region("tx_cpl.txt", TX_CPL_BASE, BURST_FRAMES * 16);
  progress($sformatf("%0d PSDUs sent, %0d responses", u_phy.psdus_sent, u_phy.responses_sent));
endtask

task automatic test_ring_burst_txop();
  burst_run("ring_burst_txop", 0);
endtask

// The ACK of the third frame is lost
task automatic test_ring_burst_lost_ack();
  burst_run("ring_burst_lost_ack", 3);
endtask

// Poll a completion slot until it holds the given phase
task automatic wait_slot_phase(input int unsigned slot, input bit phase, input longint timeout,
                               input string what);
  longint start;
  tx_cpl_t cpl;
  start = cycle;
  cpl   = peek128(TX_CPL_BASE + 16 * slot);
  while (cpl.phase != phase) begin
    repeat (64) @(posedge clk);
    if (cycle - start > timeout) begin
      fail($sformatf("%s: completion slot %0d still holds phase %0d after %0d cycles", what, slot,
                     cpl.phase, timeout));
      return;
    end
    cpl = peek128(TX_CPL_BASE + 16 * slot);
  end
  progress($sformatf("%s: completion slot %0d written", what, slot));
endtask

// A descriptor read error and a good frame behind it, with the completion ring full
task automatic test_ring_drop_cpl_full();
  localparam int unsigned FILL = 16;
  localparam longint HOLD_CYC = 300 * CYC_PER_US;
  phy_rate_t rate;
  int unsigned sent_at_hold;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 2000000;
  burst_setup("ring_drop_cpl_full", rate, 4);
  tx_session_setup(0, 1, 4'd0, 12'd0);
  ring_setup(4, BURST_SESSION_BASE, 6);
  u_phy.peer_open_session(4'd0, 12'd0);

  // Fill all 16 completion slots from a session, and never consume them
  queue_logged(4, BURST_SESSION_BASE, 6, 1, 4'd0, KIND_QOS_DATA, 0, FILL, 100, 32'hC400_0000);
  progress("16 session MSDUs fill the completion ring");
  reg_write(ring_host_reg(4), 32'(FILL));
  wait_completions(TX_CPL_BASE, FILL, 600000, "session completions", 300000);
  dump_region("tx_cpl_first.txt", TX_CPL_BASE, FILL * 16);

  // Slot 0 of AC_VO answers SLVERR, slot 1 is a good frame
  queue_logged(AC_VO, TX_RING_BASE, BURST_SIZE_EXP, 1, BURST_TID, KIND_QOS_DATA, 0, 2, 500,
               32'hC300_0000);
  u_mem.add_read_error(TX_RING_BASE, TX_RING_BASE + 31, AXI_RESP_SLVERR);
  write_info($sformatf("fill %0d error_slot 0 good_slot 1 hold_cycles %0d", FILL, HOLD_CYC));
  progress("AC_VO: a descriptor read error, then a good frame, with the completion ring full");
  sent_at_hold = u_phy.psdus_sent;
  reg_write(ring_host_reg(AC_VO), 32'd2);
  repeat (HOLD_CYC) @(posedge clk);
  progress($sformatf("%0d PSDUs sent while the completion ring was full",
                     u_phy.psdus_sent - sent_at_hold));
  write_info($sformatf("held_psdus %0d release_cycle %0d", u_phy.psdus_sent - sent_at_hold, cycle));

  // Consume the first pass, then expect two completions in the second
  reg_write(ring_host_reg(REG_RING_TX_CPL), 32'(FILL));
  wait_slot_phase(0, 1'b0, 400000, "descriptor error");
  wait_slot_phase(1, 1'b0, 400000, "good frame");
  repeat (300 * CYC_PER_US) @(posedge clk);
  u_mem.clear_read_errors();
  dump_region("tx_cpl.txt", TX_CPL_BASE, FILL * 16);
  progress($sformatf("%0d PSDUs sent, %0d responses", u_phy.psdus_sent, u_phy.responses_sent));
endtask

// A non-HT ring frame whose ACK is lost and whose descriptor refetch fails
task automatic test_ring_refetch_err();
  phy_rate_t rate;
  rate = nonht_rate(4'd4);
  watchdog_cycles = 2000000;
  burst_setup("ring_refetch_err", rate, 5);
  reg_write(REG_RETRY_LIMIT, 32'h0000_0303);
  write_info("retry_limit 3 error_slot 0 good_slot 1");
  queue_logged(AC_VO, TX_RING_BASE, BURST_SIZE_EXP, 1, BURST_TID, KIND_QOS_DATA, 0, 2, 300,
               32'hC500_0000);
  u_phy.lost_response_psdus = '{0};
  progress("two frames at 24 Mb/s, the first ACK lost");
  reg_write(ring_host_reg(AC_VO), 32'd2);

  // Fail every read of slot 0 once the first frame is on its way
  wait (mac_phy_txstart_valid);
  u_mem.add_read_error(TX_RING_BASE, TX_RING_BASE + 31, AXI_RESP_SLVERR);
  progress("descriptor of the first frame now answers SLVERR");
  wait_completions(TX_CPL_BASE, 2, 1000000, "AC_VO completions", 400000);
  repeat (200 * CYC_PER_US) @(posedge clk);
  u_mem.clear_read_errors();
  dump_region("tx_cpl.txt", TX_CPL_BASE, 4 * 16);
  progress($sformatf("%0d PSDUs sent, %0d responses", u_phy.psdus_sent, u_phy.responses_sent));
endtask

// Collect the first-pass transmit completions written so far
task automatic collect_completions(output tx_cpl_t cpls[$]);
  tx_cpl_t cpl;
  cpls.delete();
  cpl = peek128(TX_CPL_BASE);
  while (cpl.phase == 1'b1 && cpls.size() < 32) begin
    cpls.push_back(cpl);
    cpl = peek128(TX_CPL_BASE + 16 * cpls.size());
  end
endtask

// The host writes the AC_VO ring entry again, at a new base, while frames of the old ring are
// in flight and read ahead
task automatic test_ring_rewrite();
  localparam logic [AXI_ADDR_W-1:0] NEW_BASE = TX_RING_BASE + 'h8000;
  localparam logic [AXI_ADDR_W-1:0] NEW_BUF = TX_BUF_BASE + 'h80_0000;
  localparam int unsigned NEW_FRAMES = 2;
  phy_rate_t rate;
  logic [127:0] entry;
  dma_ring_rd_t state;
  tx_cpl_t cpls[$];
  int unsigned old_done;
  int unsigned new_done;
  int unsigned total;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 2000000;
  burst_setup("ring_rewrite", rate, 5);
  queue_logged(AC_VO, TX_RING_BASE, BURST_SIZE_EXP, 1, BURST_TID, KIND_QOS_DATA, 0, BURST_FRAMES,
               1500, 32'hD000_0000);
  progress("eight frames on AC_VO, the ring entry written again once the second is on air");
  reg_write(ring_host_reg(AC_VO), 32'(BURST_FRAMES));
  repeat (2) @(posedge clk iff mac_phy_txstart_valid);

  // Restart the ring at a new base with two frames of its own
  for (int i = 0; i < NEW_FRAMES; i++) begin
    tx_desc_t desc;
    desc = make_desc(1, BURST_TID, NEW_BUF + AXI_ADDR_W'(i) * 'h1000, 300, 32'hD100_0000 + i,
                     1'b0);
    write_desc(NEW_BASE, BURST_SIZE_EXP, i, desc);
  end
  ring_setup(AC_VO, NEW_BASE, BURST_SIZE_EXP);
  reg_write(ring_host_reg(AC_VO), 32'(NEW_FRAMES));
  progress("AC_VO restarted with two frames");

  // Wait for the new ring's completions, then for any straggler
  for (int wait_us = 0; wait_us < 3000; wait_us += 50) begin
    collect_completions(cpls);
    new_done = 0;
    foreach (cpls[i]) if (cpls[i].cookie[31:24] == 8'hD1) new_done++;
    if (new_done == NEW_FRAMES) break;
    repeat (50 * CYC_PER_US) @(posedge clk);
  end
  repeat (300 * CYC_PER_US) @(posedge clk);
  collect_completions(cpls);
  dump_region("tx_cpl.txt", TX_CPL_BASE, 16 * cpls.size());

  // Old frames complete only as a leading run of the old ring, new ones in their own order
  old_done = 0;
  new_done = 0;
  total = cpls.size();
  foreach (cpls[i]) begin
    progress($sformatf("completion %0d: cookie %h status %0d", i, cpls[i].cookie, cpls[i].status));
    if (cpls[i].cookie[31:24] == 8'hD0) begin
      expect_equal($sformatf("old frame completion %0d in ring order", i), cpls[i].cookie,
                   32'hD000_0000 + old_done);
      old_done++;
    end else begin
      expect_equal($sformatf("new frame completion %0d in ring order", i), cpls[i].cookie,
                   32'hD100_0000 + new_done);
      expect_equal($sformatf("new frame completion %0d status", i), cpls[i].status, TXS_OK);
      expect_equal($sformatf("new frame completion %0d ring", i), int'(cpls[i].ring), AC_VO);
      new_done++;
    end
  end
  expect_equal("new frames completed", new_done, NEW_FRAMES);
  if (old_done > RING_WIN) fail($sformatf("%0d old frames completed after the write", old_done));
  table_read(TBL_RING, AC_VO, entry);
  state = dma_ring_rd_t'(entry);
  expect_equal("AC_VO hardware index after the restart", state.hw_index, 16'(NEW_FRAMES));
  expect_equal("AC_VO host index after the restart", state.host_index, 16'(NEW_FRAMES));
  progress($sformatf("%0d old and %0d new completions, %0d PSDUs sent", old_done, new_done,
                     u_phy.psdus_sent));
endtask

// The transmit completion ring halts at a write error while AC_VO frames wait behind it, and
// the host restarts it
task automatic test_ring_cpl_halt();
  localparam int unsigned FAIL_SLOT = 2;
  phy_rate_t rate;
  logic [127:0] entry;
  dma_ring_rd_t state;
  tx_cpl_t cpls[$];
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 3000000;
  burst_setup("ring_cpl_halt", rate, 5);
  u_mem.set_error_range(TX_CPL_BASE + 16 * FAIL_SLOT, TX_CPL_BASE + 16 * FAIL_SLOT + 15,
                        AXI_RESP_DECERR);
  queue_logged(AC_VO, TX_RING_BASE, BURST_SIZE_EXP, 1, BURST_TID, KIND_QOS_DATA, 0, BURST_FRAMES,
               1500, 32'hD200_0000);
  progress("eight frames on AC_VO, completion slot 2 answers DECERR");
  reg_write(ring_host_reg(AC_VO), 32'(BURST_FRAMES));
  repeat (2000 * CYC_PER_US) @(posedge clk);
  table_read(TBL_RING, TABLE_RING_TX_CPL, entry);
  state = dma_ring_rd_t'(entry);
  expect_equal("transmit completion ring halted", state.halted, 1'b1);
  collect_completions(cpls);
  expect_equal("completions before the halt", cpls.size(), FAIL_SLOT);
  progress($sformatf("%0d PSDUs sent while the completion ring is halted", u_phy.psdus_sent));

  // Clear the ring and restart it, and the failed entry and those behind it follow from slot 0
  u_mem.set_error_range('1, '0, AXI_RESP_SLVERR);
  for (int i = 0; i < 32; i++) begin
    for (int k = 0; k < 16; k += 4) u_mem.poke_word32(TX_CPL_BASE + 16 * i + k, 32'd0);
  end
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, 5);
  progress("completion ring restarted");
  wait_completions(TX_CPL_BASE, BURST_FRAMES - FAIL_SLOT, 1000000, "completions after restart");
  repeat (200 * CYC_PER_US) @(posedge clk);
  collect_completions(cpls);
  dump_region("tx_cpl.txt", TX_CPL_BASE, 16 * cpls.size());
  expect_equal("completions after the restart", cpls.size(), BURST_FRAMES - FAIL_SLOT);
  foreach (cpls[i]) begin
    expect_equal($sformatf("completion %0d after the restart in ring order", i), cpls[i].cookie,
                 32'hD200_0000 + FAIL_SLOT + i);
    expect_equal($sformatf("completion %0d after the restart status", i), cpls[i].status, TXS_OK);
  end
  table_read(TBL_RING, AC_VO, entry);
  state = dma_ring_rd_t'(entry);
  expect_equal("AC_VO hardware index", state.hw_index, 16'(BURST_FRAMES));
endtask
