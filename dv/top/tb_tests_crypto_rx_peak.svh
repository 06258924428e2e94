// Receive crypto tests: the drain at the peak rate

// 64 GCMP-256 MPDUs of the largest size at the build's peak rate. Staging
// holds far less than the PSDU, so every MPDU is acknowledged only if the
// drain, with the receive engine, keeps up with the air.
task automatic test_crypto_rx_peak_gcmp();
  int unsigned mpdu_len;
  phy_rate_t rate;
  keys_slot_t entry;
  crypto_peer_mpdu_t mpdus[$];
  octets_t psdu;
  longint air_cycles;
  longint rxend;
  rate = SMALL_BUILD ? vht_rate(9, 2, BW_80, 1'b1, 1'b1) : vht_rate(9, 4, BW_160, 1'b1, 1'b1);
  mpdu_len = SMALL_BUILD ? 7991 : 11454;
  watchdog_cycles = 8000000;
  crypto_rx_setup(12'd0, CRYPTO_GCMP, 2'd1, rate, entry);

  // Bodies sized so each sealed MPDU is exactly the largest
  for (int i = 0; i < 64; i++) begin
    mpdus.push_back(crypto_mpdu(i, 1 + i, mpdu_len - CRYPTO_QOS_HEADER - CRYPTO_SEC_HEADER -
                                CRYPTO_MIC_GCMP - 4, 0, 2'd1));
  end
  crypto_peer_psdu(entry, rate, mpdus, psdu);
  air_cycles = longint'(ppdu_cycles(rate, psdu.size()));
  progress($sformatf("send 64 GCMP-256 MPDUs of %0d octets, PSDU %0d octets, %0d cycles on air",
                     mpdu_len, psdu.size(), air_cycles));
  u_phy.send_ppdu(rate, psdu);
  wait_psdus(1, 20000, "block ack");
  rxend = u_phy.last_rxend_cycle;
  progress($sformatf("block ack TXSTART %0d cycles after receive end", u_phy.last_txstart_latency));
  write_info($sformatf("ba_latency %0d", u_phy.last_txstart_latency));
  expect_equal("bitmap of 64 MPDUs", crypto_ba_bitmap(), '1);
  wait_completions(RX_CPL_BASE, 64, 2000000, "receive completions");
  progress($sformatf("last completion %0d cycles after receive end, PPDU %0d cycles",
                     cycle - rxend, air_cycles));
  write_info($sformatf("drain_tail %0d air_cycles %0d", cycle - rxend, air_cycles));
  crypto_dump_rx(64);
endtask
