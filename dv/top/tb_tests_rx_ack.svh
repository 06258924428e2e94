// Old SN tests

// Send one VHT single MPDU from the peer
task automatic rx_single(input phy_rate_t rate, input logic [11:0] sn, input bit response_due);
  octets_t psdu;
  octets_t mpdus[$];
  int unsigned sns[$];
  int unsigned flags[$];
  int unsigned sent_before;
  sns   = '{sn};
  flags = '{0};
  build_rx_psdu(rate, sns, flags, 60, 300, psdu, mpdus);
  progress($sformatf("VHT single MPDU with SN %0d, %s", sn, response_due ? "an ACK due" : "no ACK due"));
  sent_before = u_phy.psdus_sent;
  rx_exchange(rate, psdu, response_due);

  // Wait out an ACK at 6 Mb/s, which is counted only at its end
  if (!response_due) begin
    repeat (20000) @(posedge clk);
    expect_equal($sformatf("responses to SN %0d", sn), u_phy.psdus_sent, sent_before);
  end
endtask

// Resent SNs behind WinStartR, after a hole timeout and after a BlockAckReq
task automatic test_rx_old_single();
  octets_t psdu;
  octets_t mpdus[$];
  int unsigned sns[$];
  int unsigned flags[$];
  int unsigned responses;
  phy_rate_t rate;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  station_setup(1, u_phy.peer_addr, rate, MAX_MPDU_11454, 1'b0);
  rx_session_setup(0, 1, RX_TID, 12'd100, 16'd600);
  rx_rings_setup(6, 64);
  u_phy.peer_answers = 1'b0;
  write_info($sformatf(
             "rx_old_single mac %h peer %h ssn 100 hole_us 600", u_phy.mac_addr, u_phy.peer_addr));

  // Lose SN 101 in an A-MPDU
  for (int i = 100; i < 108; i++) begin
    sns.push_back(i);
    flags.push_back(i == 101 ? FLAG_BAD_FCS : 0);
  end
  build_rx_psdu(rate, sns, flags, 60, 600, psdu, mpdus);
  progress("SNs 100 to 107 with 101 lost");
  rx_exchange(rate, psdu, 1'b1);

  // Let the hole timeout flush 101, then resend it alone
  peer_pause(2000 * CYC_PER_US);
  rx_single(rate, 12'd101, 1'b0);

  // Store 108, then 110 behind a hole, and resend 110 as a duplicate. The
  // duplicate is sent while 110 is held, well inside the hole timeout.
  rx_single(rate, 12'd108, 1'b1);
  rx_single(rate, 12'd110, 1'b1);
  rx_single(rate, 12'd110, 1'b1);

  // Move the window past 115 with a BlockAckReq, then resend 115 alone
  progress("BlockAckReq to 120");
  responses = u_phy.psdus_sent;
  peer_bar(12'd120);
  wait_psdus(responses + 1, 20000, "block ack to the BlockAckReq");
  rx_single(rate, 12'd115, 1'b0);
  rx_single(rate, 12'd120, 1'b1);
  finish_rx(7 + 3, 400000);
endtask
