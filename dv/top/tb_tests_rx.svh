// Receive and response tests

localparam logic [31:0] RX_CTRL_ACCEPT_GROUP = 32'h4;
localparam logic [47:0] RX_OTHER_BSSID = 48'h07_00_00_00_77_02;

// RTS from the peer
function automatic octets_t rx_rts_frame(input logic [47:0] ra, input logic [47:0] ta,
                                         input logic [15:0] duration);
  octets_t frame;
  frame.push_back(8'hB4);
  frame.push_back(8'h00);
  push16(frame, duration);
  push_addr(frame, ra);
  push_addr(frame, ta);
  append_fcs(frame);
  return frame;
endfunction

// Data frame without QoS, with the To DS and From DS bits given
function automatic octets_t rx_data_frame(input logic [47:0] a1, input logic [47:0] a2,
                                          input logic [47:0] a3, input logic [1:0] ds,
                                          input logic [11:0] sn, input int unsigned body_len);
  octets_t frame;
  frame.push_back(8'h08);
  frame.push_back({6'd0, ds});
  push16(frame, 16'd0);
  push_addr(frame, a1);
  push_addr(frame, a2);
  push_addr(frame, a3);
  push16(frame, {sn, 4'd0});
  for (int i = 0; i < body_len; i++) frame.push_back(8'(sn + i));
  append_fcs(frame);
  return frame;
endfunction

// Duration of a response, from the soliciting Duration and the response time
function automatic logic [15:0] rx_response_duration(input logic [15:0] duration,
                                                     input logic [3:0] rate_index,
                                                     input int unsigned length);
  longint left;
  left = longint'(duration) * CYC_PER_US - SIFS_CYC - longint'(ppdu_cycles(nonht_rate(rate_index),
                                                                              length));
  if (left <= 0) return 16'd0;
  return 16'((left + CYC_PER_US - 1) / CYC_PER_US);
endfunction

// Send a PSDU and wait for a response long enough for a block ack at 6 Mb/s
task automatic rx_exchange_slow(input phy_rate_t rate, input octets_t psdu,
                                input int error_octet = -1,
                                input rxend_error_e error_code = RXEND_OK);
  int unsigned sent_before;
  sent_before = u_phy.psdus_sent;
  u_phy.send_ppdu(rate, psdu, 1'b0, error_octet, error_code);
  wait_psdus(sent_before + 1, 60000, "response");
endtask

// Check the response that the last reception got
task automatic rx_expect_response(input string what, input logic [7:0] frame_control,
                                  input int unsigned length, input phy_rate_t rx_rate,
                                  input logic [7:0] basic, input logic [15:0] rx_duration);
  logic [3:0] rate_index;
  rate_index = response_rate(rx_rate, basic);
  expect_equal({what, " length"}, u_phy.tx_psdu.size(), length);
  expect_equal({what, " rate"}, u_phy.tx_vector.rate, nonht_rate(rate_index));
  expect_equal({what, " SIFS start"}, u_phy.tx_vector.sifs_start, 1'b1);
  if (u_phy.tx_psdu.size() == length) begin
    expect_equal({what, " frame control"}, u_phy.tx_psdu[0], frame_control);
    expect_equal({what, " RA"}, get_addr(u_phy.tx_psdu, 4), u_phy.peer_addr);
    expect_equal({what, " Duration"}, get16(u_phy.tx_psdu, 2),
                 rx_response_duration(rx_duration, rate_index, length));
    if (!fcs_good(u_phy.tx_psdu, 0, length)) fail({what, " FCS"});
  end
  if (u_phy.last_txstart_latency > 640 || u_phy.last_txstart_latency < 0) begin
    fail($sformatf("%s TXSTART %0d cycles after receive end", what, u_phy.last_txstart_latency));
  end
endtask

// An RTS is answered while CCA is busy, and not while the NAV is set
task automatic test_rx_cts_cca();
  octets_t frame;
  phy_rate_t rate;
  int unsigned sent_before;
  rate = nonht_rate(4'd4);
  rx_setup(16, 5, 12'd0);
  u_phy.peer_answers = 1'b0;

  progress("RTS with CCA busy and the NAV idle");
  u_phy.cca_external = 1;
  frame = rx_rts_frame(u_phy.mac_addr, u_phy.peer_addr, 16'd500);
  rx_exchange_slow(rate, frame);
  u_phy.cca_external = 0;
  expect_equal("CTS sent", u_phy.psdus_sent, 1);
  if (u_phy.psdus_sent == 1) rx_expect_response("CTS", 8'hC4, 14, rate, 8'h15, 16'd500);

  progress("frame to another station sets the NAV, then an RTS");
  frame = rx_data_frame(RX_OTHER_BSSID, u_phy.peer_addr, RX_OTHER_BSSID, 2'b01, 12'd9, 40);
  frame[2] = 8'hD0;
  frame[3] = 8'h07;
  repeat (4) void'(frame.pop_back());
  append_fcs(frame);
  rx_exchange(rate, frame, 1'b0);
  sent_before = u_phy.psdus_sent;
  frame = rx_rts_frame(u_phy.mac_addr, u_phy.peer_addr, 16'd500);
  rx_exchange(rate, frame, 1'b0);
  expect_equal("no CTS with the NAV set", u_phy.psdus_sent, sent_before);

  progress("RTS after the NAV ran out, CCA busy again");
  repeat (2100 * CYC_PER_US) @(posedge clk);
  u_phy.cca_external = 1;
  frame = rx_rts_frame(u_phy.mac_addr, u_phy.peer_addr, 16'd300);
  rx_exchange_slow(nonht_rate(4'd7), frame);
  u_phy.cca_external = 0;
  expect_equal("second CTS sent", u_phy.psdus_sent, sent_before + 1);
  if (u_phy.psdus_sent == sent_before + 1) begin
    rx_expect_response("second CTS", 8'hC4, 14, nonht_rate(4'd7), 8'h15, 16'd300);
  end
endtask

// Group data is taken from the own BSS only, in each address form
task automatic test_rx_group_bss();
  octets_t frame;
  phy_rate_t rate;
  logic [47:0] bssid;
  logic [47:0] group;
  rx_cpl_t cpl;
  rate = nonht_rate(4'd4);
  bssid = u_phy.mac_addr;
  group = 48'hFF_FF_FF_FF_FF_FF;
  rx_setup(16, 5, 12'd0);
  reg_write(REG_CTRL, CTRL_RX_ENABLE | CTRL_TX_ENABLE | RX_CTRL_ACCEPT_GROUP);
  u_phy.peer_answers = 1'b0;

  progress("group data of another BSS in three address forms, and of the own BSS");
  frame = rx_data_frame(group, u_phy.peer_addr, RX_OTHER_BSSID, 2'b00, 12'd1, 60);
  rx_exchange(rate, frame, 1'b0);
  frame = rx_data_frame(group, RX_OTHER_BSSID, u_phy.peer_addr, 2'b10, 12'd2, 60);
  rx_exchange(rate, frame, 1'b0);
  frame = rx_data_frame(group, u_phy.peer_addr, bssid, 2'b11, 12'd3, 60);
  rx_exchange(rate, frame, 1'b0);
  frame = rx_data_frame(group, u_phy.peer_addr, bssid, 2'b00, 12'd4, 60);
  rx_exchange(rate, frame, 1'b0);
  frame = rx_data_frame(group, bssid, u_phy.peer_addr, 2'b10, 12'd5, 60);
  rx_exchange(rate, frame, 1'b0);
  expect_equal("no response to group data", u_phy.psdus_sent, 0);

  wait_completions(RX_CPL_BASE, 2, 200000, "receive completions");
  repeat (20000) @(posedge clk);
  for (int i = 0; i < 3; i++) begin
    cpl = peek128(RX_CPL_BASE + 16 * i);
    if (i < 2) begin
      expect_equal($sformatf("completion %0d SN", i), cpl.sn, 12'(4 + i));
      expect_equal($sformatf("completion %0d status", i), cpl.status, RXS_OK);
      expect_equal($sformatf("completion %0d in session", i), cpl.in_session, 1'b0);
    end else begin
      expect_equal("no third completion", cpl.phase, 1'b0);
    end
  end
endtask

// Session set up again while drain results are in flight
task automatic test_rx_teardown_inflight();
  octets_t psdu;
  octets_t mpdus[$];
  octets_t second[$];
  phy_rate_t rate;
  rx_cpl_t cpl;
  int unsigned ok_first;
  int unsigned flushed;
  int unsigned seen_buffer[int];
  int unsigned first_length[int];
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  rx_setup(64, 7, 12'd200);
  u_phy.peer_answers = 1'b0;

  progress("16 MPDUs, then the session is set up again as they drain");
  build_rx_ampdu(rate, 16, 12'd200, 1400, 1500, psdu, mpdus);
  foreach (mpdus[i]) first_length[200+i] = mpdus[i].size() - 4;
  // Slow host writes keep most MPDUs in staging until after the setup
  u_mem.ready_percent = 2;
  u_phy.send_ppdu(rate, psdu);
  rx_session_setup(0, 1, RX_TID, 12'd200, 16'd2000);
  u_mem.ready_percent = 80;
  wait_psdus(1, 20000, "block ack");
  wait_completions(RX_CPL_BASE, 16, 400000, "first completions");

  progress("the same SNs again under the new setup");
  build_rx_ampdu(rate, 16, 12'd200, 100, 200, psdu, second);
  rx_exchange(rate, psdu, 1'b1);
  wait_completions(RX_CPL_BASE, 32, 400000, "all completions");
  repeat (20000) @(posedge clk);

  // The first A-MPDU took buffers 0 to 15 and completes first, delivered or
  // flushed, and the second is delivered in order
  ok_first = 0;
  flushed  = 0;
  for (int i = 0; i < 32; i++) begin
    cpl = peek128(RX_CPL_BASE + 16 * i);
    if (seen_buffer.exists(int'(cpl.buf_index))) begin
      fail($sformatf("buffer %0d completed twice", cpl.buf_index));
    end
    seen_buffer[int'(cpl.buf_index)] = 1;
    if (i < 16) begin
      if (cpl.buf_index >= 16 || cpl.sn < 200 || cpl.sn >= 216) begin
        fail($sformatf("completion %0d: buffer %0d SN %0d", i, cpl.buf_index, cpl.sn));
      end else if (cpl.status == RXS_FLUSHED) begin
        flushed++;
      end else if (cpl.status == RXS_OK && (int'(cpl.length) == first_length[int'(cpl.sn)])) begin
        ok_first++;
      end else begin
        fail($sformatf("completion %0d: SN %0d status %0d length %0d", i, cpl.sn, cpl.status,
                       cpl.length));
      end
    end else begin
      expect_equal($sformatf("second %0d SN", i - 16), cpl.sn, 12'(200 + i - 16));
      expect_equal($sformatf("second %0d status", i - 16), cpl.status, RXS_OK);
      expect_equal($sformatf("second %0d length", i - 16), cpl.length, second[i-16].size() - 4);
    end
  end
  progress($sformatf("first A-MPDU: %0d delivered, %0d flushed", ok_first, flushed));
  expect_equal("first MPDUs completed once", ok_first + flushed, 16);
  if (flushed == 0) fail("no drain result came back after the setup");
  dump_region("rx_cpl.txt", RX_CPL_BASE, 16 * 32);
endtask

// A block ack for an A-MPDU whose last MPDU ends one cycle before receive end
task automatic test_rx_ba_tail();
  octets_t psdu;
  octets_t mpdus[$];
  phy_rate_t rate;
  logic [63:0] bitmap;
  rate = vht_rate(0, 1, BW_20, 1'b0, 1'b0);
  rx_setup(64, 7, 12'd300);
  rx_session_setup(0, 1, RX_TID, 12'd300, 16'd0);
  u_phy.peer_answers = 1'b0;
  for (int count = 1; count <= 8; count++) begin
    int unsigned sent_before;
    logic [11:0] sn0;
    sn0 = 12'(300 + 8 * (count - 1));
    psdu.delete();
    mpdus.delete();
    for (int i = 0; i < count; i++) begin
      octets_t mpdu;
      mpdu = qos_data_frame(u_phy.mac_addr, u_phy.peer_addr, 12'(sn0 + i), RX_TID,
                            8 + 4 * i + count, 8'(i));
      mpdus.push_back(mpdu);
      push_subframe(psdu, mpdu, count == 1);
    end
    // No EOF padding, and the reception ends in the cycle after the last beat
    progress($sformatf("%0d MPDUs ending at receive end, %0d octets", count, psdu.size()));
    sent_before = u_phy.psdus_sent;
    rx_exchange_slow(rate, psdu, psdu.size(), RXEND_CARRIER_LOST);
    if (u_phy.psdus_sent == sent_before + 1) begin
      if (count == 1) begin
        rx_expect_response("ACK", 8'hD4, 14, rate, 8'h15, 16'd0);
      end else begin
        rx_expect_response("block ack", 8'h94, 32, rate, 8'h15, 16'd0);
        if (u_phy.tx_psdu.size() == 32) begin
          for (int k = 0; k < 8; k++) bitmap[8*k+:8] = u_phy.tx_psdu[20+k];
          expect_equal("block ack SSN", get16(u_phy.tx_psdu, 18) >> 4, 16'(300));
          expect_equal("block ack bits of the A-MPDU", (bitmap >> (sn0 - 300)) &
                       ((64'd1 << count) - 1), (64'd1 << count) - 1);
        end
      end
    end
    repeat (SIFS_CYC + 2000) @(posedge clk);
  end
endtask

// Response rate and Duration for every VHT-MCS and non-HT rate
task automatic test_rx_resp_rates();
  octets_t psdu;
  octets_t mpdus[$];
  phy_rate_t rate;
  logic [7:0] basic_sets[2];
  int unsigned sn;
  basic_sets = '{8'h15, 8'hFF};
  rx_setup(64, 8, 12'd0);
  u_phy.peer_answers = 1'b0;
  sn = 0;
  foreach (basic_sets[b]) begin
    reg_write(REG_BASIC_RATES, 32'(basic_sets[b]));
    for (int r = 0; r < 18; r++) begin
      int unsigned sent_before;
      rate = (r < 8) ? nonht_rate(4'(r)) : vht_rate(r - 8, 1, BW_40, 1'b0, 1'b0);
      psdu.delete();
      mpdus.delete();
      for (int i = 0; i < 2; i++) begin
        octets_t mpdu;
        mpdu = qos_data_frame(u_phy.mac_addr, u_phy.peer_addr, 12'(sn + i), RX_TID, 40, 8'(r));
        mpdu[2] = 8'(100 + r);
        repeat (4) void'(mpdu.pop_back());
        append_fcs(mpdu);
        mpdus.push_back(mpdu);
      end
      if (r < 8) begin
        psdu = mpdus[0];
        sn += 1;
      end else begin
        push_subframe(psdu, mpdus[0], 1'b0);
        push_subframe(psdu, mpdus[1], 1'b0);
        push_eof_padding(psdu, psdu_padded(rate, psdu.size()));
        sn += 2;
      end
      sent_before = u_phy.psdus_sent;
      rx_exchange_slow(rate, psdu);
      if (u_phy.psdus_sent == sent_before + 1) begin
        if (r < 8) begin
          rx_expect_response($sformatf("ACK to rate %0d basic %h", r, basic_sets[b]), 8'hD4, 14,
                             rate, basic_sets[b], 16'(100 + r));
        end else begin
          rx_expect_response($sformatf("block ack to MCS %0d basic %h", r - 8, basic_sets[b]),
                             8'h94, 32, rate, basic_sets[b], 16'(100 + r));
        end
      end
      repeat (2000) @(posedge clk);
    end
  end
endtask

// Fewer host buffers than one window, with a hole, runs to completion (DR-4)
task automatic test_rx_few_buffers();
  octets_t psdu;
  octets_t mpdus[$];
  int unsigned sns[$];
  int unsigned flags[$];
  phy_rate_t rate;
  logic [63:0] bitmap;
  rx_cpl_t cpl;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  rx_setup(8, 6, 12'd0);
  rx_session_setup(0, 1, RX_TID, 12'd0, 16'd100);
  u_phy.peer_answers = 1'b0;

  progress("16 MPDUs with SN 0 lost and 8 host buffers");
  for (int i = 0; i < 16; i++) begin
    sns.push_back(i);
    flags.push_back(i == 0 ? FLAG_BAD_FCS : 0);
  end
  build_rx_psdu(rate, sns, flags, 100, 300, psdu, mpdus);
  rx_exchange(rate, psdu, 1'b1);
  if (u_phy.tx_psdu.size() == 32) begin
    for (int k = 0; k < 8; k++) bitmap[8*k+:8] = u_phy.tx_psdu[20+k];
    expect_equal("block ack SSN", get16(u_phy.tx_psdu, 18) >> 4, 16'd0);
    expect_equal("block ack of the MPDUs with a buffer", bitmap, 64'h1FE);
  end

  progress("the hole times out and SNs 1 to 8 are released");
  repeat (300 * CYC_PER_US) @(posedge clk);
  wait_completions(RX_CPL_BASE, 8, 400000, "completions of SNs 1 to 8");

  progress("the host gives 8 more buffers and the peer sends SNs 0 and 9 to 15 again");
  reg_write(ring_host_reg(REG_RING_RX_BUF), 32'd16);
  sns.delete();
  flags.delete();
  sns.push_back(0);
  flags.push_back(0);
  for (int i = 9; i < 16; i++) begin
    sns.push_back(i);
    flags.push_back(0);
  end
  build_rx_psdu(rate, sns, flags, 100, 300, psdu, mpdus);
  rx_exchange(rate, psdu, 1'b1);
  if (u_phy.tx_psdu.size() == 32) begin
    for (int k = 0; k < 8; k++) bitmap[8*k+:8] = u_phy.tx_psdu[20+k];
    expect_equal("second block ack SSN", get16(u_phy.tx_psdu, 18) >> 4, 16'd1);
    expect_equal("second block ack bitmap", bitmap, 64'h7FFF);
  end
  wait_completions(RX_CPL_BASE, 15, 400000, "all completions");
  repeat (20000) @(posedge clk);
  for (int i = 0; i < 16; i++) begin
    cpl = peek128(RX_CPL_BASE + 16 * i);
    if (i < 15) begin
      expect_equal($sformatf("completion %0d SN", i), cpl.sn, 12'(i + 1));
      expect_equal($sformatf("completion %0d status", i), cpl.status, RXS_OK);
    end else begin
      expect_equal("no sixteenth completion", cpl.phase, 1'b0);
    end
  end
  dump_region("rx_cpl.txt", RX_CPL_BASE, 16 * 16);
endtask

// One A-MPDU of a TID from the peer, logged for the churn check
typedef struct {
  octets_t     mpdu;
  logic [3:0]  tid;
  logic [11:0] sn;
} churn_mpdu_t;

churn_mpdu_t churn_sent[$];

task automatic churn_log(input string line);
  int fd;
  fd = $fopen({out_dir, "/churn.txt"}, "a");
  $fwrite(fd, "%s\n", line);
  $fclose(fd);
endtask

task automatic churn_ppdu(input logic [3:0] tid, input logic [11:0] sn0, input int unsigned count,
                          input int unsigned lost_index, input bit response_due);
  octets_t psdu;
  phy_rate_t rate;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  psdu.delete();
  for (int i = 0; i < count; i++) begin
    octets_t mpdu;
    mpdu = qos_data_frame(u_phy.mac_addr, u_phy.peer_addr, 12'(sn0 + i), tid,
                          $urandom_range(300, 60), 8'(sn0 + 7 * i));
    if (i == lost_index) begin
      mpdu[mpdu.size()-1] ^= 8'hFF;
    end else begin
      churn_mpdu_t sent;
      sent.mpdu = mpdu;
      sent.tid = tid;
      sent.sn = 12'(sn0 + i);
      churn_sent.push_back(sent);
    end
    push_subframe(psdu, mpdu, 1'b0);
  end
  push_eof_padding(psdu, psdu_padded(rate, psdu.size()));
  churn_log($sformatf("PPDU %0d %0d %0d %0d", tid, sn0, count, lost_index));
  rx_exchange(rate, psdu, response_due);
endtask

task automatic churn_setup(input int unsigned index, input logic [3:0] tid,
                           input logic [11:0] ssn, input bit valid);
  if (valid) begin
    rx_session_setup(index, 1, tid, ssn, 16'd2000);
  end else begin
    rx_sess_entry_t entry;
    entry = '0;
    entry.station = 7'd1;
    entry.tid = tid;
    entry.win_size = 7'd64;
    host_api::table_write(TBL_RX_SESS, index, 128'(entry));
  end
  churn_log($sformatf("SETUP %0d %0d %0d", tid, ssn, valid));
endtask

// Receive sessions torn down and set up again under traffic (DR-5)
task automatic test_rx_session_churn();
  logic [11:0] next_sn[3];
  logic [3:0] tids[3];
  logic [31:0] hw_index;
  rx_cpl_t cpl;
  bit seen[int];
  tids = '{RX_TID, 4'd5, 4'd3};
  next_sn = '{12'd0, 12'd1000, 12'd2000};
  churn_sent.delete();
  clear_file("churn.txt");
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  station_setup(1, u_phy.peer_addr, vht_rate(7, 2, BW_40, 1'b1, 1'b1), MAX_MPDU_11454, 1'b0);
  rx_rings_setup(8, 256);
  u_phy.peer_answers = 1'b0;
  write_info($sformatf("rx_session_churn mac %h peer %h", u_phy.mac_addr, u_phy.peer_addr));
  for (int s = 0; s < 3; s++) churn_setup(s, tids[s], next_sn[s], 1'b1);

  for (int round = 0; round < 6; round++) begin
    progress($sformatf("round %0d: traffic on three sessions", round));
    churn_ppdu(tids[0], next_sn[0], 8, (round % 2 == 1) ? 2 : 99, 1'b1);
    next_sn[0] += 8;
    churn_ppdu(tids[1], next_sn[1], 6, 99, round != 2 && round != 3);
    next_sn[1] += 6;

    // Set the first session up again while its drain results are in flight,
    // with MPDUs held behind a hole in the odd rounds
    progress($sformatf("round %0d: session 0 set up again under traffic", round));
    u_mem.ready_percent = 3;
    churn_ppdu(tids[0], next_sn[0], 8, 99, 1'b1);
    next_sn[0] = 12'(300 * (round + 1));
    churn_setup(0, tids[0], next_sn[0], 1'b1);
    churn_ppdu(tids[2], next_sn[2], 4, 99, 1'b1);
    next_sn[2] += 4;
    u_mem.ready_percent = 80;

    // Tear the second session down, and set it up again two rounds later
    if (round == 1) begin
      progress("session 1 torn down");
      churn_setup(1, tids[1], 12'd0, 1'b0);
    end else if (round == 3) begin
      progress("session 1 set up again");
      next_sn[1] = 12'd1500;
      churn_setup(1, tids[1], next_sn[1], 1'b1);
    end
  end

  // Every good MPDU comes back once, and no buffer is left taken
  progress($sformatf("%0d MPDUs sent, waiting for their completions", churn_sent.size()));
  wait_completions(RX_CPL_BASE, churn_sent.size(), 2000000, "receive completions", 300000);
  repeat (20000) @(posedge clk);
  for (int n = 0; n <= churn_sent.size(); n++) begin
    cpl = peek128(RX_CPL_BASE + 16 * n);
    if (n == churn_sent.size()) begin
      if (cpl.phase) fail("a completion beyond the MPDUs sent");
      break;
    end
    if (!cpl.phase) break;
    if (seen.exists(int'(cpl.buf_index))) fail($sformatf("buffer %0d completed twice", cpl.buf_index));
    seen[int'(cpl.buf_index)] = 1'b1;
    if (cpl.status == RXS_OK) begin
      int found;
      found = -1;
      foreach (churn_sent[i]) begin
        if (churn_sent[i].tid == cpl.tid && churn_sent[i].sn == cpl.sn) found = i;
      end
      if (found < 0) begin
        fail($sformatf("completion %0d: TID %0d SN %0d was not sent", n, cpl.tid, cpl.sn));
      end else begin
        logic [AXI_ADDR_W-1:0] buf_addr;
        expect_equal($sformatf("TID %0d SN %0d length", cpl.tid, cpl.sn), cpl.length,
                     churn_sent[found].mpdu.size() - 4);
        buf_addr = RX_BUF_BASE + AXI_ADDR_W'(cpl.buf_index) * RX_BUF_STRIDE;
        for (int k = 0; k < churn_sent[found].mpdu.size() - 4; k++) begin
          if (u_mem.peek_byte(buf_addr + k) != churn_sent[found].mpdu[k]) begin
            fail($sformatf("TID %0d SN %0d octet %0d", cpl.tid, cpl.sn, k));
            break;
          end
        end
      end
    end
  end
  reg_read(ring_host_reg(REG_RING_RX_BUF) + 16'd4, hw_index);
  expect_equal("receive buffers taken", hw_index[15:0], 16'(churn_sent.size()));
  dump_region("rx_cpl.txt", RX_CPL_BASE, 16 * 256);
endtask
