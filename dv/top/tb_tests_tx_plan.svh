// Transmit aggregator tests

localparam logic [15:0] PLAN_REG_ECC_INJECT = 16'h0154;
localparam logic [31:0] PLAN_INJECT_TX_DOUBLE = 32'h2;

// Find the first MPDU of a VHT PSDU past any zero-length delimiters
function automatic int plan_first_mpdu(input octets_t psdu);
  int unsigned pos;
  pos = 0;
  while (pos + 4 <= psdu.size()) begin
    logic [15:0] bits;
    bits = get16(psdu, pos);
    if (psdu[pos+3] == DELIM_SIGNATURE && bits[15:2] != '0) return int'(pos + 4);
    pos += 4;
  end
  return -1;
endfunction

// A block ack misses SN 0 while the next plan of the session waits. With TID 5 the session
// contends as AC_VI, whose reset TXOP limit of 3,008 us makes the next plan a continuation
// (DR-8). With TID 0 it contends as AC_BE with no TXOP limit, so the waiting plan is rebuilt.
task automatic plan_retry_next(input logic [3:0] tid, input bit continuation);
  localparam int unsigned MSDUS = 24;
  localparam int unsigned PER_PPDU = 8;
  phy_rate_t rate;
  int first;
  logic [11:0] sn;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  reg_write(REG_MAX_MPDUS, 32'(PER_PPDU));
  station_setup(1, u_phy.peer_addr, rate, MAX_MPDU_11454, 1'b0);
  tx_session_setup(0, 1, tid, 12'd0);
  ring_setup(4, TX_RING_BASE, 8);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, 8);
  u_phy.peer_open_session(tid, 12'd0);
  for (int i = 0; i < MSDUS; i++) begin
    tx_desc_t desc;
    desc = make_desc(1, tid, TX_BUF_BASE + AXI_ADDR_W'(i) * 'h1000, 1500, 32'hC0DE_0000 + i, 1'b0);
    write_desc(TX_RING_BASE, 8, i, desc);
  end

  // Spoil the first staged word of SN 0, so its FCS is sent bad and the block ack misses it
  progress("arm a two-bit staging error for the first MPDU");
  reg_write(PLAN_REG_ECC_INJECT, PLAN_INJECT_TX_DOUBLE);
  reg_write(ring_host_reg(4), 32'(MSDUS));
  wait_psdus(1, 800000, "first A-MPDU");
  while (u_phy.responses_sent == 0 && u_phy.psdus_sent < 2) @(posedge clk);
  progress($sformatf("first A-MPDU answered, peer has %0d bad MPDUs", u_phy.peer_mpdus_bad));
  if (u_phy.peer_mpdus_bad == 0) fail("the planted error did not spoil an MPDU");
  wait_psdus(2, 800000, "second A-MPDU");
  if (u_phy.psdus_sent >= 2) begin
    expect_equal("second A-MPDU continues the TXOP", u_phy.tx_vector.sifs_start, continuation);
    first = plan_first_mpdu(u_phy.tx_psdu);
    if (first < 0) begin
      fail("second A-MPDU carries no MPDU");
    end else begin
      sn = get16(u_phy.tx_psdu, first + 22) >> 4;
      progress($sformatf("second A-MPDU starts with SN %0d", sn));
      expect_equal("first SN of the second A-MPDU", sn, 12'd0);
      expect_equal("Retry bit of the retried MPDU", u_phy.tx_psdu[first+1][3], 1'b1);
    end
  end

  wait_completions(TX_CPL_BASE, MSDUS, 2000000, "transmit completions");
  for (int i = 0; i < MSDUS; i++) begin
    tx_cpl_t cpl;
    cpl = peek128(TX_CPL_BASE + 16 * i);
    expect_equal($sformatf("completion %0d status", i), cpl.status, TXS_OK);
  end
  progress($sformatf("%0d PSDUs sent, %0d responses", u_phy.psdus_sent, u_phy.responses_sent));
  dump_region("tx_cpl.txt", TX_CPL_BASE, MSDUS * 16);
endtask

task automatic test_tx_retry_cont();
  plan_retry_next(TX_TID, 1'b1);
endtask

task automatic test_tx_retry_next();
  plan_retry_next(4'd0, 1'b0);
endtask

// Saturated session at the build's peak rate with 1,500-octet MSDUs
task automatic test_tx_peak();
  localparam int unsigned PPDUS = 3;
  localparam int unsigned PER_PPDU = 8;
  phy_rate_t rate;
  int unsigned per_mpdu;
  int unsigned msdus;
  int unsigned mpdus;
  max_mpdu_e max_mpdu;
  int fd;
  if (SMALL_BUILD) begin
    rate = vht_rate(9, 2, BW_80, 1'b1, 1'b1);
    max_mpdu = MAX_MPDU_7991;
    per_mpdu = 5;
  end else begin
    rate = vht_rate(9, 4, BW_160, 1'b1, 1'b1);
    max_mpdu = MAX_MPDU_11454;
    per_mpdu = 7;
  end
  mpdus = PPDUS * PER_PPDU;
  msdus = mpdus * per_mpdu;
  watchdog_cycles = 4000000;
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  reg_write(REG_MAX_MPDUS, 32'(PER_PPDU));
  station_setup(1, u_phy.peer_addr, rate, max_mpdu, 1'b1);
  tx_session_setup(0, 1, TX_TID, 12'd0);
  ring_setup(4, TX_RING_BASE, 12);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, 12);
  u_phy.peer_open_session(TX_TID, 12'd0);
  for (int i = 0; i < msdus; i++) begin
    tx_desc_t desc;
    desc = make_desc(1, TX_TID, TX_BUF_BASE + AXI_ADDR_W'(i) * 'h800, 1500, 32'hD0_0000 + i, 1'b1);
    write_desc(TX_RING_BASE, 12, i, desc);
  end
  fd = $fopen({out_dir, "/tx_peak.txt"}, "w");
  $fwrite(fd, "msdus %0d per_mpdu %0d rate %h\n", msdus, per_mpdu, rate);
  $fclose(fd);
  progress($sformatf("ring the doorbell for %0d MSDUs at the peak rate", msdus));
  reg_write(ring_host_reg(4), 32'(msdus));
  wait_completions(TX_CPL_BASE, mpdus, 3000000, "transmit completions");
  for (int i = 0; i < mpdus; i++) begin
    tx_cpl_t cpl;
    cpl = peek128(TX_CPL_BASE + 16 * i);
    expect_equal($sformatf("completion %0d status", i), cpl.status, TXS_OK);
  end
  progress($sformatf("%0d PSDUs sent, %0d underruns", u_phy.psdus_sent, u_phy.underruns));
  if (u_phy.underruns != 0) fail($sformatf("%0d transmit underruns", u_phy.underruns));
endtask
