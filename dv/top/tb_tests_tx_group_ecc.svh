// Transmit scoreboard tests

// Group frame with an uncorrectable staging word, then one sent whole
task automatic test_tx_group_ecc();
  phy_rate_t rate;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  station_setup(1, u_phy.peer_addr, rate, MAX_MPDU_11454, 1'b0);
  ring_setup(AC_BE, TX_RING_BASE, 4);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, 4);
  for (int i = 0; i < 2; i++) begin
    tx_desc_t desc;
    desc = make_desc(1, 4'd0, TX_BUF_BASE + AXI_ADDR_W'(i) * 'h1000, 200 + 100 * i,
                     32'hBB00_0000 + i, 1'b0);
    desc.group = 1'b1;
    desc.da = 48'hFF_FF_FF_FF_FF_FF;
    write_desc(TX_RING_BASE, 4, i, desc);
  end
  reg_write(HOST_REG_ECC_SCRUB, 32'd0);

  progress("two-bit error planted in the first transmit staging write, under a group frame");
  reg_write(HOST_REG_ECC_INJECT, 32'h2);
  reg_write(ring_host_reg(AC_BE), 32'd1);
  wait_completions(TX_CPL_BASE, 1, 400000, "first group completion");
  progress("second group frame, sent whole");
  reg_write(ring_host_reg(AC_BE), 32'd2);
  wait_completions(TX_CPL_BASE, 2, 400000, "second group completion");

  for (int i = 0; i < 2; i++) begin
    tx_cpl_t cpl;
    cpl = peek128(TX_CPL_BASE + 16 * i);
    expect_equal($sformatf("group completion %0d status", i), cpl.status,
                 (i == 0) ? TXS_ECC : TXS_GROUP_SENT);
    expect_equal($sformatf("group completion %0d cookie", i), cpl.cookie, 32'hBB00_0000 + i);
    expect_equal($sformatf("group completion %0d retries", i), cpl.retries, 4'd0);
  end
  expect_equal("group PSDUs sent", u_phy.psdus_sent, 2);
  dump_region("tx_cpl.txt", TX_CPL_BASE, 2 * 16);
endtask
