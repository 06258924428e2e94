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

// Build a PSDU of MPDUs with the body lengths given, logged for the reorder model
task automatic rx_psdu_lengths(input phy_rate_t rate, input int unsigned sns[$],
                               input int unsigned lengths[$], output octets_t psdu,
                               ref octets_t mpdus[$]);
  int fd;
  fd = $fopen({out_dir, "/rx_psdu.txt"}, "a");
  psdu.delete();
  mpdus.delete();
  foreach (sns[i]) begin
    octets_t mpdu;
    mpdu = qos_data_frame(u_phy.mac_addr, u_phy.peer_addr, 12'(sns[i]), RX_TID, lengths[i],
                          8'(i * 13));
    mpdus.push_back(mpdu);
    push_subframe(psdu, mpdu, sns.size() == 1);
    $fwrite(fd, "MPDU %0d %0d %0d %0d 0\n", i, sns[i] % 4096, lengths[i], (i * 13) % 256);
  end
  push_eof_padding(psdu, psdu_padded(rate, psdu.size()));
  $fwrite(fd, "PSDU %h %0d ", rate, psdu.size());
  foreach (psdu[i]) $fwrite(fd, "%02h", psdu[i]);
  $fwrite(fd, "\n");
  $fclose(fd);
endtask

// Set up one receive session at SN 100 with a 600 us hole timeout
task automatic rx_ack_setup(input string name, input max_mpdu_e max_mpdu);
  phy_rate_t rate;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  station_setup(1, u_phy.peer_addr, rate, max_mpdu, 1'b0);
  rx_session_setup(0, 1, RX_TID, 12'd100, 16'd600);
  rx_rings_setup(6, 64);
  u_phy.peer_answers = 1'b0;
  write_info($sformatf("%s mac %h peer %h ssn 100 hole_us 600 max_mpdu %0d", name,
                       u_phy.mac_addr, u_phy.peer_addr,
                       (max_mpdu == MAX_MPDU_3895) ? 3895 :
                       (max_mpdu == MAX_MPDU_7991) ? 7991 : 11454));
endtask

// Resent SNs already released: duplicates inside the window, old behind WinStartR
task automatic test_rx_released_dup();
  octets_t psdu;
  octets_t mpdus[$];
  int unsigned sns[$];
  int unsigned flags[$];
  phy_rate_t rate;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  rx_ack_setup("rx_released_dup", MAX_MPDU_11454);

  progress("SNs 100 to 107, all released");
  for (int i = 100; i < 108; i++) begin
    sns.push_back(i);
    flags.push_back(0);
  end
  build_rx_psdu(rate, sns, flags, 60, 600, psdu, mpdus);
  rx_exchange(rate, psdu, 1'b1);
  wait_completions(RX_CPL_BASE, 8, 200000, "completions of SNs 100 to 107");

  // Released and inside the window, so acknowledged again
  rx_single(rate, 12'd103, 1'b1);
  rx_single(rate, 12'd100, 1'b1);

  progress("SNs 166 to 169 move WinStartR to 106");
  sns.delete();
  flags.delete();
  for (int i = 166; i < 170; i++) begin
    sns.push_back(i);
    flags.push_back(0);
  end
  build_rx_psdu(rate, sns, flags, 60, 600, psdu, mpdus);
  rx_exchange(rate, psdu, 1'b1);

  // Behind WinStartR now, so old, while 106 and 107 are still in the window
  rx_single(rate, 12'd103, 1'b0);
  rx_single(rate, 12'd106, 1'b1);
  rx_single(rate, 12'd107, 1'b1);

  progress("the hole at 108 times out and SNs 166 to 169 are released");
  peer_pause(2000 * CYC_PER_US);
  finish_rx(12, 400000);
endtask

// The first MPDU of an A-MPDU longer than its peer allows is dropped
task automatic test_rx_first_limit();
  octets_t psdu;
  octets_t mpdus[$];
  int unsigned sns[$];
  int unsigned lengths[$];
  logic [31:0] bad_delim;
  phy_rate_t rate;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  rx_ack_setup("rx_first_limit", MAX_MPDU_3895);

  progress("first MPDU of 3,926 octets from a 3,895-octet peer, then three short ones");
  sns = '{100, 101, 102, 103};
  lengths = '{3896, 200, 300, 400};
  rx_psdu_lengths(rate, sns, lengths, psdu, mpdus);
  rx_exchange(rate, psdu, 1'b1);

  progress("the largest MPDU the peer allows, first in the A-MPDU");
  sns = '{104, 105};
  lengths = '{3865, 100};
  rx_psdu_lengths(rate, sns, lengths, psdu, mpdus);
  rx_exchange(rate, psdu, 1'b1);

  reg_read(16'h0504, bad_delim);
  expect_equal("bad delimiters counted", bad_delim, 32'd1);

  progress("the hole at 100 times out and SNs 101 to 105 are released");
  peer_pause(2000 * CYC_PER_US);
  finish_rx(5, 400000);
endtask
