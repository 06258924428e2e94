// Transmit protection smoke test

// Retries under pairwise key ID 1 with GCMP-256: the peer loses two MPDUs once each
task automatic test_crypto_tx_retry();
  localparam int unsigned MSDUS = 16;
  phy_rate_t rate;
  keys_slot_t entry;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 6000000;
  crypto_tx_setup(rate, MAX_MPDU_3895, 1'b0, 8, 12'd100, TX_TID);

  // Send with key ID 1 of the station
  crypto_station_setup(rate, MAX_MPDU_3895, 1'b0, 1'b1);
  crypto_key_write(crypto_pairwise_slot(CRYPTO_STATION, 2'd1), CRYPTO_GCMP, 48'h0000_1234_FFFE,
                   1'b1, entry);
  crypto_queue_msdus(4, 0, MSDUS, 100, 1500, 1'b1, TX_TID);
  u_phy.peer_drop_sns = '{101, 106};
  progress($sformatf("queue %0d MSDUs under key ID 1, the peer loses SNs 101 and 106 once",
                     MSDUS));
  reg_write(ring_host_reg(4), 32'(MSDUS));
  crypto_wait_tx_msdus(MSDUS, 4000000, 1500000);
  progress($sformatf("%0d PSDUs sent, %0d MPDUs good at the peer", u_phy.psdus_sent,
                     u_phy.peer_mpdus_good));
endtask
