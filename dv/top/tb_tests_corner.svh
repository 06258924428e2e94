// Corner-case tests

// Receive window straddling SN 4,095, with holes on both sides of the wrap
task automatic test_corner_sn_wrap_rx();
  octets_t psdu;
  octets_t mpdus[$];
  int unsigned sns[$];
  int unsigned flags[$];
  phy_rate_t rate;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  rx_setup(128, 7, 12'd4040);
  u_phy.peer_answers = 1'b0;
  write_info(
      $sformatf(
      "corner_sn_wrap_rx mac %h peer %h ssn 4040 hole_us 2000", u_phy.mac_addr, u_phy.peer_addr));

  // Full window from 4040 to 7, losing 4094 to 1
  for (int i = 0; i < 64; i++) begin
    sns.push_back((4040 + i) % 4096);
    flags.push_back(i == 54 ? FLAG_BAD_DELIM : (i >= 55 && i <= 57) ? FLAG_BAD_FCS : 0);
  end
  build_rx_psdu(rate, sns, flags, 60, 300, psdu, mpdus);
  progress("64 MPDUs from 4040 to 7, 4094 to 1 lost");
  rx_exchange(rate, psdu, 1'b1);

  // Retries across the wrap, then new SNs that move the window
  sns   = '{4094, 4095, 0, 1};
  flags = '{0, 0, 0, 0};
  for (int i = 8; i <= 20; i++) begin
    sns.push_back(i);
    flags.push_back(0);
  end
  build_rx_psdu(rate, sns, flags, 60, 300, psdu, mpdus);
  progress("retries of 4094 to 1 with SNs 8 to 20");
  rx_exchange(rate, psdu, 1'b1);
  finish_rx(64 + 13, 600000);
endtask

// A BlockAckReq that moves the window past buffered MPDUs and across the wrap
task automatic test_corner_bar_past();
  octets_t psdu;
  octets_t mpdus[$];
  int unsigned sns[$];
  int unsigned flags[$];
  phy_rate_t rate;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  rx_setup(64, 6, 12'd4080);
  u_phy.peer_answers = 1'b0;
  write_info($sformatf(
             "corner_bar_past mac %h peer %h ssn 4080 hole_us 2000", u_phy.mac_addr, u_phy.peer_addr
             ));
  for (int i = 4080; i < 4096; i++) begin
    sns.push_back(i);
    flags.push_back(i == 4082 ? FLAG_BAD_FCS : 0);
  end
  build_rx_psdu(rate, sns, flags, 100, 1200, psdu, mpdus);
  progress("SNs 4080 to 4095 with 4082 lost, 4083 to 4095 held");
  rx_exchange(rate, psdu, 1'b1);
  progress("BlockAckReq to 10, past every held MPDU");
  peer_bar(12'd10);
  wait_psdus(2, 20000, "block ack to the BlockAckReq");

  // The late 4082 is old now, 10 to 12 are new
  sns   = '{4082, 10, 11, 12};
  flags = '{0, 0, 0, 0};
  build_rx_psdu(rate, sns, flags, 100, 1200, psdu, mpdus);
  progress("late 4082, then 10 to 12");
  rx_exchange(rate, psdu, 1'b1);
  finish_rx(15 + 3, 400000);
endtask

// Signatures inside payloads at 4-octet alignment, behind corrupted delimiters
task automatic test_corner_sig_payload();
  octets_t psdu;
  octets_t mpdus[$];
  int unsigned sns[$];
  int unsigned flags[$];
  int unsigned lost[$];
  phy_rate_t rate;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  rx_setup(64, 6, 12'd300);
  u_phy.peer_answers = 1'b0;
  write_info(
      $sformatf(
      "corner_sig_payload mac %h peer %h ssn 300 hole_us 2000", u_phy.mac_addr, u_phy.peer_addr));
  for (int i = 0; i < 16; i++) begin
    sns.push_back(300 + i);
    case (i)
      2: flags.push_back(FLAG_BAD_DELIM | FLAG_FAKE_DELIM | FLAG_FAKE_HEADER);
      5: flags.push_back(FLAG_BAD_DELIM | FLAG_SIG_FILL);
      8: flags.push_back(FLAG_FAKE_DELIM | FLAG_SIG_FILL);
      11: flags.push_back(FLAG_BAD_DELIM | FLAG_FAKE_DELIM | FLAG_SIG_FILL);
      13: flags.push_back(FLAG_FAKE_DELIM | FLAG_FAKE_HEADER);
      default: flags.push_back(0);
    endcase
    if ((flags[i] & FLAG_BAD_DELIM) != 0) lost.push_back(300 + i);
  end
  build_rx_psdu(rate, sns, flags, 200, 900, psdu, mpdus);
  progress("16 MPDUs, three behind corrupted delimiters with signatures in their payloads");
  rx_exchange(rate, psdu, 1'b1);

  // Retry the lost ones with their decoys still in place
  sns.delete();
  flags.delete();
  foreach (lost[i]) begin
    sns.push_back(lost[i]);
    flags.push_back(FLAG_FAKE_DELIM | FLAG_SIG_FILL);
  end
  build_rx_psdu(rate, sns, flags, 200, 900, psdu, mpdus);
  progress("retries of the three lost MPDUs");
  rx_exchange(rate, psdu, 1'b1);
  finish_rx(16, 400000);
endtask

// Transmit window straddling SN 4,095, with MPDUs on both sides lost once
task automatic test_corner_sn_wrap_tx();
  phy_rate_t rate;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  tx_setup(40, 60, 1500, 12'd4070, rate);
  u_phy.peer_drop_sns = '{4094, 0, 3};
  write_info("corner_sn_wrap_tx drop 4094 0 3");
  progress("40 MSDUs from SN 4070, the peer loses 4094, 0 and 3 once");
  reg_write(ring_host_reg(4), 32'd40);
  wait_completions(TX_CPL_BASE, 40, 2000000, "transmit completions", 600000);
  progress($sformatf(
           "%0d PSDUs sent, %0d good MPDUs at the peer", u_phy.psdus_sent, u_phy.peer_mpdus_good));
  dump_region("tx_cpl.txt", TX_CPL_BASE, 40 * 16);
endtask

// EOF padding after the last MPDU at a wide rate, for A-MPDUs and a single MPDU
task automatic test_corner_eof_pad();
  phy_rate_t   rate;
  int unsigned batches[$];
  int unsigned queued;
  rate = SMALL_BUILD ? vht_rate(9, 2, BW_80, 1'b1, 1'b1) : vht_rate(9, 4, BW_160, 1'b1, 1'b1);
  tx_setup(7, 61, 1499, 12'd500, rate);
  batches = '{3, 1, 2, 1};
  queued  = 0;
  foreach (batches[i]) begin
    queued += batches[i];
    progress($sformatf("doorbell for %0d MSDUs", batches[i]));
    reg_write(ring_host_reg(4), 32'(queued));
    wait_completions(TX_CPL_BASE, queued, 400000, "transmit completions", 200000);
  end
  progress($sformatf("%0d PSDUs sent", u_phy.psdus_sent));
  dump_region("tx_cpl.txt", TX_CPL_BASE, queued * 16);
endtask
