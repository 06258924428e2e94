// Transmit ring tests

// One session doorbelled with more MSDUs than its window holds. The first A-MPDU fills the
// window, and the rest can go out only once its block ack moves the window.
task automatic test_tx_window_full();
  localparam int unsigned MSDUS = 80;
  phy_rate_t rate;
  logic [11:0] ssn;
  bit seen[int unsigned];
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  ssn  = 12'd100;
  tx_setup(MSDUS, 60, 200, ssn, rate);
  reg_write(REG_MAX_MPDUS, 32'd64);

  // Ring every MSDU at once
  progress($sformatf("ring the doorbell for %0d MSDUs", MSDUS));
  reg_write(ring_host_reg(4), 32'(MSDUS));
  wait_psdus(1, 800000, "first A-MPDU");
  progress($sformatf("first A-MPDU of %0d octets sent", u_phy.tx_psdu.size()));
  wait_completions(TX_CPL_BASE, MSDUS, 4000000, "transmit completions");

  // Check every completion once
  for (int i = 0; i < MSDUS; i++) begin
    tx_cpl_t cpl;
    int unsigned msdu;
    cpl  = peek128(TX_CPL_BASE + 16 * i);
    msdu = cpl.cookie - 32'hC0DE_0000;
    expect_equal($sformatf("completion %0d status", i), cpl.status, TXS_OK);
    expect_equal($sformatf("completion %0d ring", i), cpl.ring, 9'd4);
    if (msdu >= MSDUS || seen.exists(msdu)) begin
      fail($sformatf("completion %0d has cookie %h", i, cpl.cookie));
    end else begin
      seen[msdu] = 1'b1;
      expect_equal($sformatf("completion %0d SN", i), cpl.sn, 12'(ssn + msdu));
    end
  end
  if (u_phy.psdus_sent < 2) fail($sformatf("%0d PSDUs for %0d MSDUs", u_phy.psdus_sent, MSDUS));
  progress($sformatf("%0d PSDUs sent, %0d completions checked", u_phy.psdus_sent, seen.size()));
  dump_region("tx_cpl.txt", TX_CPL_BASE, MSDUS * 16);
endtask
