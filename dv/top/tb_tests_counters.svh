// Counter tests against the counter model

localparam logic [3:0] COUNT_SINGLE_TID = 4'd2;
localparam logic [47:0] COUNT_OTHER_ADDR = 48'h07_00_00_00_33_02;
localparam int unsigned COUNT_BUFFERS = 16;
localparam logic [15:0] COUNT_NAV_US = 16'd2000;

// Send one peer PPDU, log it for the checker and wait for the response if one is due
task automatic count_send(input phy_rate_t rate, input octets_t psdu, input bit response_due,
                          input int error_octet = -1,
                          input rxend_error_e error_code = RXEND_OK);
  int unsigned sent_before;
  int fd;

  // Let the block's last PPDU leave the air first
  while (u_phy.tx_active) @(posedge clk);
  repeat (SIFS_CYC) @(posedge clk);
  sent_before = u_phy.psdus_sent;
  u_phy.send_ppdu(rate, psdu, 1'b0, error_octet, error_code);
  fd = $fopen({out_dir, "/cnt_air.txt"}, "a");
  $fwrite(fd, "PPDU %h %0d %0d %0d ", rate, error_octet, error_code, u_phy.last_rxend_cycle);
  foreach (psdu[i]) $fwrite(fd, "%02h", psdu[i]);
  $fwrite(fd, "\n");
  $fclose(fd);

  // A response starts SIFS after the receive end, so wait past that either way
  if (response_due) begin
    wait_psdus(sent_before + 1, 20000, "response");
  end else begin
    repeat (SIFS_CYC + 1000) @(posedge clk);
    if (u_phy.psdus_sent != sent_before) fail("a response where none is due");
  end
  while (u_phy.tx_active) @(posedge clk);
endtask

// A-MPDU or VHT single MPDU of QoS data from the peer, flag bits as build_rx_psdu
function automatic octets_t count_psdu(input phy_rate_t rate, input logic [3:0] tid,
                                       input int unsigned sns[$], input int unsigned flags[$],
                                       input int unsigned body_len, input bit retry);
  octets_t psdu;
  foreach (sns[i]) begin
    octets_t mpdu;
    mpdu = qos_data_frame(u_phy.mac_addr, u_phy.peer_addr, 12'(sns[i]), tid, body_len + 16 * i,
                          8'(sns[i]));
    if (retry) begin
      mpdu[1] = mpdu[1] | 8'h08;
      repeat (4) void'(mpdu.pop_back());
      append_fcs(mpdu);
    end
    if ((flags[i] & FLAG_BAD_FCS) != 0) mpdu[mpdu.size()-1] ^= 8'hFF;
    push_subframe(psdu, mpdu, sns.size() == 1);
  end
  push_eof_padding(psdu, psdu_padded(rate, psdu.size()));
  return psdu;
endfunction

// Response counters: CTS, CTS withheld by the NAV, block acks, ACKs and no buffer
task automatic test_cnt_responses();
  phy_rate_t rate;
  phy_rate_t legacy;
  octets_t frame;
  octets_t psdu;
  rate   = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  legacy = nonht_rate(4'd4);
  watchdog_cycles = 6000000;
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  station_setup(1, u_phy.peer_addr, rate, MAX_MPDU_11454, 1'b0);
  rx_session_setup(0, 1, RX_TID, 12'd0, 16'd2000);
  rx_rings_setup(5, COUNT_BUFFERS);
  u_phy.peer_answers = 1'b0;
  write_info($sformatf("cnt_responses mac %h peer %h station 1 tid %0d ssn 0 buffers %0d",
                       u_phy.mac_addr, u_phy.peer_addr, RX_TID, COUNT_BUFFERS));

  // RTS with the NAV idle
  progress("RTS with the NAV idle");
  frame = rx_rts_frame(u_phy.mac_addr, u_phy.peer_addr, 16'd500);
  count_send(legacy, frame, 1'b1);

  // Set the NAV with a frame to another station, then an RTS
  progress("data to another station sets the NAV, then an RTS");
  frame = rx_data_frame(COUNT_OTHER_ADDR, u_phy.peer_addr, COUNT_OTHER_ADDR, 2'b01, 12'd9, 40);
  frame[2] = COUNT_NAV_US[7:0];
  frame[3] = COUNT_NAV_US[15:8];
  repeat (4) void'(frame.pop_back());
  append_fcs(frame);
  count_send(legacy, frame, 1'b0);
  frame = rx_rts_frame(u_phy.mac_addr, u_phy.peer_addr, 16'd500);
  count_send(legacy, frame, 1'b0);

  // Wait for the NAV to run out
  repeat ((COUNT_NAV_US + 100) * CYC_PER_US) @(posedge clk);
  progress("A-MPDU of SNs 0 to 7 with SN 3 lost");
  psdu = count_psdu(rate, RX_TID, '{0, 1, 2, 3, 4, 5, 6, 7}, '{0, 0, 0, FLAG_BAD_FCS, 0, 0, 0, 0},
                    200, 1'b0);
  count_send(rate, psdu, 1'b1);

  progress("retry of SN 3 with SNs 8 and 9");
  psdu = count_psdu(rate, RX_TID, '{3, 8, 9}, '{0, 0, 0}, 300, 1'b0);
  count_send(rate, psdu, 1'b1);

  progress("BlockAckReq at SN 10");
  frame = block_ack_req_frame(u_phy.mac_addr, u_phy.peer_addr, RX_TID, 12'd10);
  count_send(legacy, frame, 1'b1);

  progress("A-MPDU with every FCS bad");
  psdu = count_psdu(rate, RX_TID, '{10, 11, 12, 13}, '{1, 1, 1, 1}, 100, 1'b0);
  count_send(rate, psdu, 1'b0);

  // The PHY error cuts the third MPDU, and the two whole ones are answered
  progress("A-MPDU of SNs 10 to 15 cut by a PHY error in the third MPDU");
  psdu = count_psdu(rate, RX_TID, '{10, 11, 12, 13, 14, 15}, '{0, 0, 0, 0, 0, 0}, 400, 1'b0);
  count_send(rate, psdu, 1'b1, 2 * 460 + 200, RXEND_DECODE_ERR);

  progress("single MPDU outside any session, then its retry");
  psdu = count_psdu(rate, COUNT_SINGLE_TID, '{40}, '{0}, 500, 1'b0);
  count_send(rate, psdu, 1'b1);
  psdu = count_psdu(rate, COUNT_SINGLE_TID, '{40}, '{0}, 500, 1'b1);
  count_send(rate, psdu, 1'b1);
  wait_completions(RX_CPL_BASE, 13, 400000, "receive completions before the last A-MPDU");

  // Three buffers are left for six MPDUs
  progress("A-MPDU of SNs 12 to 17 with three host buffers left");
  repeat (2000) @(posedge clk);
  psdu = count_psdu(rate, RX_TID, '{12, 13, 14, 15, 16, 17}, '{0, 0, 0, 0, 0, 0}, 600, 1'b0);
  count_send(rate, psdu, 1'b1);
  wait_completions(RX_CPL_BASE, 16, 400000, "receive completions");
  repeat (20000) @(posedge clk);
  dump_region("rx_cpl.txt", RX_CPL_BASE, 16 * 32);
  regs_dump_counters("counters.txt");
endtask

// Transmit drops at the retry limit and the lifetime, and the TXOPs of the BlockAckReqs after them
localparam logic [3:0] COUNT_LIFE_TID = 4'd5;
localparam logic [3:0] COUNT_LIMIT_TID = 4'd0;
localparam logic [AXI_ADDR_W-1:0] COUNT_RING_LIFE = TX_RING_BASE + 'h8000;

// Queue count MSDUs on a session ring from slot first and log their lengths
task automatic count_queue(input int unsigned ring, input logic [AXI_ADDR_W-1:0] base,
                           input logic [3:0] tid, input int unsigned first,
                           input int unsigned count, input string label);
  int fd;
  fd = $fopen({out_dir, "/tx_batches.txt"}, "a");
  $fwrite(fd, "BATCH %s tid %0d", label, tid);
  for (int i = first; i < first + count; i++) begin
    tx_desc_t desc;
    int unsigned len;
    len = 200 + 100 * i;
    desc = make_desc(1, tid, TX_BUF_BASE + AXI_ADDR_W'(ring * 64 + i) * 'h1000, len,
                     32'hD0_0000 + 32'(ring << 8) + 32'(i), 1'b0);
    write_desc(base, 6, i, desc);
    $fwrite(fd, " %0d", len);
  end
  $fwrite(fd, "\n");
  $fclose(fd);
endtask

// Session 0 on AC_BE and session 1 on AC_VI with a lifetime, one station, empty batch log
task automatic count_drops_setup(input string name, input logic [15:0] lifetime_us);
  phy_rate_t rate;
  tx_sess_entry_t entry;
  int fd;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  reg_write(16'h012C, 32'd300);
  station_setup(1, u_phy.peer_addr, rate, MAX_MPDU_11454, 1'b0);
  rx_rings_setup(5, 32);
  tx_session_setup(0, 1, COUNT_LIMIT_TID, 12'd0);
  entry = '0;
  entry.valid = 1'b1;
  entry.station = STA_W'(1);
  entry.tid = COUNT_LIFE_TID;
  entry.win_size = 7'd64;
  entry.ssn = 12'd0;
  entry.lifetime_us = lifetime_us;
  table_write(TBL_TX_SESS, 1, 128'(entry));
  ring_setup(4, TX_RING_BASE, 6);
  ring_setup(5, COUNT_RING_LIFE, 6);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, 6);
  u_phy.peer_open_session(COUNT_LIMIT_TID, 12'd0);
  u_phy.peer_open_session(COUNT_LIFE_TID, 12'd0);
  write_info($sformatf("%s mac %h peer %h station 1 lifetime_us %0d", name, u_phy.mac_addr,
                       u_phy.peer_addr, lifetime_us));
  fd = $fopen({out_dir, "/tx_batches.txt"}, "w");
  $fclose(fd);
endtask

// Retry limit: four MSDUs to a silent peer, then the BlockAckReq and four more answered
task automatic test_cnt_drops();
  watchdog_cycles = 6000000;
  count_drops_setup("cnt_drops", 16'd0);
  progress("four MSDUs on AC_BE to a silent peer, retry limit 3");
  reg_write(REG_RETRY_LIMIT, 32'h0000_0303);
  u_phy.peer_answers = 1'b0;
  count_queue(4, TX_RING_BASE, COUNT_LIMIT_TID, 0, 4, "limit");
  reg_write(ring_host_reg(4), 32'd4);
  wait_completions(TX_CPL_BASE, 4, 4000000, "retry limit completions");

  progress("the peer answers the BlockAckReq, then four more MSDUs");
  u_phy.peer_answers = 1'b1;
  repeat (700 * CYC_PER_US) @(posedge clk);
  count_queue(4, TX_RING_BASE, COUNT_LIMIT_TID, 4, 4, "after");
  reg_write(ring_host_reg(4), 32'd8);
  wait_completions(TX_CPL_BASE, 8, 2000000, "completions after the drops");
  repeat (500 * CYC_PER_US) @(posedge clk);
  dump_region("tx_cpl.txt", TX_CPL_BASE, 8 * 16);
  regs_dump_counters("counters.txt");
endtask

// Lifetime: two MSDUs on air to a silent peer, with a retry limit the lifetime comes before.
// The lifetime runs out within 300 us of any start the MPDU can have, and 15 transmissions
// take longer than that.
task automatic test_cnt_lifetime();
  watchdog_cycles = 6000000;
  count_drops_setup("cnt_lifetime", 16'd300);
  progress("two MSDUs on AC_VI to a silent peer, lifetime 300 us, retry limit 15");
  reg_write(REG_RETRY_LIMIT, 32'h0000_0F0F);
  u_phy.peer_answers = 1'b0;
  count_queue(5, COUNT_RING_LIFE, COUNT_LIFE_TID, 0, 2, "life");
  reg_write(ring_host_reg(5), 32'd2);
  wait_completions(TX_CPL_BASE, 2, 4000000, "lifetime completions");

  // The peer answers again, so the BlockAckReq after the drops ends
  u_phy.peer_answers = 1'b1;
  repeat (700 * CYC_PER_US) @(posedge clk);
  dump_region("tx_cpl.txt", TX_CPL_BASE, 2 * 16);
  regs_dump_counters("counters.txt");
endtask

// Two categories reach zero in one slot once: AC_BE counts one internal collision
task automatic test_cnt_collision();
  phy_rate_t rate;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 3000000;
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  reg_write(REG_MAX_MPDUS, 32'd4);

  // AIFSN 2 and CWmin 0 on AC_BE and AC_VI, CWmax 1; redraw the backoffs by rewriting the address
  reg_write(REG_EDCA_BE, 32'h0000_0102);
  reg_write(REG_EDCA_BE + 16'h4, 32'h0000_0102);
  reg_write(REG_OWN_ADDR_LO, u_phy.mac_addr[31:0] ^ 32'h0000_0100);
  reg_write(REG_OWN_ADDR_LO, u_phy.mac_addr[31:0]);
  station_setup(1, u_phy.peer_addr, rate, MAX_MPDU_11454, 1'b0);
  rx_rings_setup(5, 32);
  tx_session_setup(0, 1, COUNT_LIMIT_TID, 12'd0);
  tx_session_setup(1, 1, COUNT_LIFE_TID, 12'd0);
  ring_setup(4, TX_RING_BASE, 6);
  ring_setup(5, COUNT_RING_LIFE, 6);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, 6);
  u_phy.peer_open_session(COUNT_LIMIT_TID, 12'd0);
  u_phy.peer_open_session(COUNT_LIFE_TID, 12'd0);
  write_info($sformatf("cnt_collision mac %h peer %h station 1", u_phy.mac_addr, u_phy.peer_addr));
  begin
    int fd;
    fd = $fopen({out_dir, "/tx_batches.txt"}, "w");
    $fclose(fd);
  end
  count_queue(4, TX_RING_BASE, COUNT_LIMIT_TID, 0, 4, "be");
  count_queue(5, COUNT_RING_LIFE, COUNT_LIFE_TID, 0, 4, "vi");

  // One PPDU each, both staged behind a busy medium
  progress("one A-MPDU on AC_BE and one on AC_VI behind a busy medium");
  u_phy.cca_external = 1;
  reg_write(ring_host_reg(4), 32'd4);
  reg_write(ring_host_reg(5), 32'd4);
  repeat (200 * CYC_PER_US) @(posedge clk);
  u_phy.cca_external = 0;
  wait_completions(TX_CPL_BASE, 8, 2000000, "completions of both categories");
  repeat (1000 * CYC_PER_US) @(posedge clk);
  dump_region("tx_cpl.txt", TX_CPL_BASE, 8 * 16);
  regs_dump_counters("counters.txt");
endtask

// Seal plain frames (no FCS) for the peer with the reference model
task automatic count_seal(input keys_slot_t key, input octets_t plain[$], input longint pns[$],
                          output octets_t sealed[$]);
  string in_path;
  string out_path;
  int fd;
  int status;
  int unsigned count;
  in_path  = {out_dir, "/crypto_seal_in.txt"};
  out_path = {out_dir, "/crypto_seal_out.txt"};
  fd = $fopen(in_path, "w");
  $fwrite(fd, "KEY %0d %s %0d\n", key.cipher, crypto_key_hex(key.key), key.spp_amsdu);
  foreach (plain[i]) begin
    $fwrite(fd, "SEAL %0d 0 0 ", pns[i]);
    foreach (plain[i][k]) $fwrite(fd, "%02h", plain[i][k]);
    $fwrite(fd, "\n");
  end
  $fclose(fd);
  status = $system({"python3 dv/top/crypto_peer.py ", in_path, " ", out_path, " >> ", out_dir,
                    "/crypto_peer.log 2>&1"});
  if (status != 0) begin
    fail($sformatf("peer script ended with status %0d", status));
    finish_test();
  end
  sealed.delete();
  fd = $fopen(out_path, "r");
  while (fd != 0 && $fscanf(fd, "%d", count) == 1) begin
    octets_t frame;
    for (int k = 0; k < count; k++) begin
      logic [7:0] value;
      if ($fscanf(fd, "%h", value) != 1) break;
      frame.push_back(value);
    end
    sealed.push_back(frame);
  end
  if (fd != 0) $fclose(fd);
  if (sealed.size() != plain.size()) begin
    fail($sformatf("peer script sealed %0d frames of %0d", sealed.size(), plain.size()));
    finish_test();
  end
endtask

// Log a peer frame for the checker: its TID (16 for data without QoS), SN, PN and plain octets
function automatic void count_log_sent(input int tid, input logic [11:0] sn, input longint pn,
                                       input octets_t plain);
  int fd;
  fd = $fopen({out_dir, "/count_sent.txt"}, "a");
  $fwrite(fd, "MPDU %0d %0d %0d ", tid, sn, pn);
  foreach (plain[k]) $fwrite(fd, "%02h", plain[k]);
  $fwrite(fd, "\n");
  $fclose(fd);
endfunction

// Protected data without QoS has its own replay counter (TID 15), apart from every QoS TID
task automatic test_rx_replay_nonqos();
  localparam int unsigned FRAMES = 7;
  phy_rate_t rate;
  keys_slot_t entry;
  int tids[FRAMES] = '{16, 16, 2, 16, 16, 0, 16};
  longint pns[FRAMES] = '{100, 101, 300, 102, 101, 102, 103};
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  crypto_rx_setup(12'd0, CRYPTO_CCMP, 2'd0, rate, entry);
  clear_file("count_sent.txt");
  for (int i = 0; i < FRAMES; i++) begin
    octets_t plain;
    octets_t one[$];
    longint pn_one[$];
    octets_t sealed[$];
    octets_t psdu;
    if (tids[i] == 16) begin
      plain = rx_data_frame(u_phy.mac_addr, u_phy.peer_addr, u_phy.peer_addr, 2'b01, 12'(10 + i),
                            120 + 40 * i);
    end else begin
      plain = qos_data_frame(u_phy.mac_addr, u_phy.peer_addr, 12'(10 + i), 4'(tids[i]),
                             120 + 40 * i, 8'(i * 11));
    end
    repeat (4) void'(plain.pop_back());
    count_log_sent(tids[i], 12'(10 + i), pns[i], plain);
    one = '{plain};
    pn_one = '{pns[i]};
    count_seal(entry, one, pn_one, sealed);
    push_subframe(psdu, sealed[0], 1'b1);
    push_eof_padding(psdu, psdu_padded(rate, psdu.size()));
    progress($sformatf("protected single MPDU %0d, %s, PN %0d", i,
                       tids[i] == 16 ? "data without QoS" : $sformatf("QoS TID %0d", tids[i]),
                       pns[i]));
    count_send(rate, psdu, 1'b1);
  end
  wait_completions(RX_CPL_BASE, FRAMES, 400000, "receive completions");
  repeat (5000) @(posedge clk);
  crypto_dump_rx(FRAMES);
  regs_dump_counters("counters.txt");
endtask

// Session MPDUs decrypted before a key write and checked after it complete as RXS_KEY_OLD
task automatic test_rx_key_old();
  phy_rate_t rate;
  keys_slot_t entry;
  keys_slot_t fresh;
  crypto_peer_mpdu_t mpdus[$];
  octets_t psdu;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  crypto_rx_setup(12'd0, CRYPTO_CCMP, 2'd0, rate, entry);

  // SN 1 is lost, so SNs 2 to 5 are decrypted and wait for their replay check
  for (int i = 0; i < 6; i++) begin
    mpdus.push_back(crypto_mpdu(i, 10 + i, 200 + 30 * i, i == 1 ? CRYPTO_BAD_FCS : 0));
  end
  crypto_peer_psdu(entry, rate, mpdus, psdu);
  progress("SNs 0 to 5 under the first key, SN 1 lost");
  rx_exchange(rate, psdu, 1'b1);
  wait_completions(RX_CPL_BASE, 1, 200000, "completion of SN 0");
  repeat (5000) @(posedge clk);

  // A new key in the same slot, then the retry of SN 1 under it
  crypto_key_write(crypto_pairwise_slot(CRYPTO_STATION, 2'd0), CRYPTO_CCMP, 48'd1, 1'b1, fresh);
  mpdus.delete();
  mpdus.push_back(crypto_mpdu(1, 5, 230));
  crypto_peer_psdu(fresh, rate, mpdus, psdu);
  progress("retry of SN 1 under the new key");
  rx_exchange(rate, psdu, 1'b1);
  wait_completions(RX_CPL_BASE, 6, 400000, "receive completions");
  repeat (5000) @(posedge clk);
  crypto_dump_rx(6);
  regs_dump_counters("counters.txt");
endtask

// Receive buffer ring restarts, idle and in mid-reception
localparam int unsigned COUNT_PATTERN = 8'hA5;
localparam int unsigned COUNT_PATTERN_LEN = 64;

// Fill a buffer ring of 32 entries: buffer k of the ring sits at buffer slot first + k and is
// named index0 + k. Each buffer starts with a pattern that no MPDU carries.
task automatic count_ring_fill(input logic [AXI_ADDR_W-1:0] ring_base, input int unsigned first,
                               input int unsigned index0);
  for (int k = 0; k < 32; k++) begin
    logic [AXI_ADDR_W-1:0] addr;
    addr = RX_BUF_BASE + AXI_ADDR_W'(first + k) * RX_BUF_STRIDE;
    u_mem.poke_word32(ring_base + 16 * k, addr[31:0]);
    u_mem.poke_word32(ring_base + 16 * k + 4, 32'(addr[39:32]));
    u_mem.poke_word32(ring_base + 16 * k + 8, 32'(index0 + k));
    u_mem.poke_word32(ring_base + 16 * k + 12, 32'd0);
    for (int i = 0; i < COUNT_PATTERN_LEN; i++) u_mem.poke_byte(addr + i, 8'(COUNT_PATTERN));
  end
endtask

// Buffer slot of a buffer named index, or -1
function automatic int count_buffer_slot(input int unsigned index);
  if (index < 32) return int'(index);
  if (index >= 100 && index < 132) return int'(index) - 100 + 32;
  if (index >= 200 && index < 232) return int'(index) - 200 + 64;
  return -1;
endfunction

// Check completions first to first + count - 1 against the MPDUs of SNs sn0 onward, and
// return the buffer names they used
task automatic count_check_delivery(input int unsigned first, input octets_t mpdus[$],
                                    input int unsigned sn0, ref int unsigned used[$]);
  foreach (mpdus[i]) begin
    rx_cpl_t cpl;
    int slot;
    logic [AXI_ADDR_W-1:0] addr;
    cpl = peek128(RX_CPL_BASE + 16 * (first + i));
    expect_equal($sformatf("completion %0d SN", first + i), cpl.sn, 12'(sn0 + i));
    expect_equal($sformatf("completion %0d status", first + i), cpl.status, RXS_OK);
    expect_equal($sformatf("completion %0d length", first + i), cpl.length, mpdus[i].size() - 4);
    used.push_back(cpl.buf_index);
    slot = count_buffer_slot(cpl.buf_index);
    if (slot < 0) begin
      fail($sformatf("completion %0d names buffer %0d, of no ring", first + i, cpl.buf_index));
      continue;
    end
    addr = RX_BUF_BASE + AXI_ADDR_W'(slot) * RX_BUF_STRIDE;
    for (int k = 0; k < mpdus[i].size(); k++) begin
      if (u_mem.peek_byte(addr + k) != mpdus[i][k]) begin
        fail($sformatf("SN %0d octet %0d in buffer %0d differs", sn0 + i, k, cpl.buf_index));
        break;
      end
    end
  end
endtask

// A buffer that got no completion still holds its pattern
task automatic count_check_unwritten(input int unsigned index0, input int unsigned count,
                                     input int unsigned used[$]);
  for (int k = 0; k < count; k++) begin
    int unsigned index;
    bit named;
    logic [AXI_ADDR_W-1:0] addr;
    index = index0 + k;
    named = 1'b0;
    foreach (used[j]) named |= (used[j] == index);
    if (named) continue;
    addr = RX_BUF_BASE + AXI_ADDR_W'(count_buffer_slot(index)) * RX_BUF_STRIDE;
    for (int i = 0; i < COUNT_PATTERN_LEN; i++) begin
      if (u_mem.peek_byte(addr + i) != 8'(COUNT_PATTERN)) begin
        fail($sformatf("buffer %0d has no completion but was written", index));
        break;
      end
    end
  end
endtask

task automatic test_rx_ring_restart();
  localparam logic [AXI_ADDR_W-1:0] RING_B = RX_BUF_RING_BASE + 'h1000;
  localparam logic [AXI_ADDR_W-1:0] RING_C = RX_BUF_RING_BASE + 'h2000;
  phy_rate_t rate;
  octets_t psdu;
  octets_t mpdus[$];
  int unsigned used[$];
  int unsigned first_c;
  logic [31:0] value;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 3000000;
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  station_setup(1, u_phy.peer_addr, rate, MAX_MPDU_11454, 1'b0);
  rx_session_setup(0, 1, RX_TID, 12'd0, 16'd2000);
  u_phy.peer_answers = 1'b0;
  count_ring_fill(RX_BUF_RING_BASE, 0, 0);
  count_ring_fill(RING_B, 32, 100);
  count_ring_fill(RING_C, 64, 200);
  ring_setup(TABLE_RING_RX_BUF, RX_BUF_RING_BASE, 5);
  ring_setup(TABLE_RING_RX_CPL, RX_CPL_BASE, 6);
  reg_write(ring_host_reg(REG_RING_RX_BUF), 32'd8);

  progress("SNs 0 to 2 on the first ring of 8 buffers");
  build_rx_ampdu(rate, 3, 12'd0, 200, 600, psdu, mpdus);
  count_send(rate, psdu, 1'b1);
  wait_completions(RX_CPL_BASE, 3, 200000, "completions on the first ring");
  count_check_delivery(0, mpdus, 0, used);
  repeat (2000) @(posedge clk);

  // Idle restart: the five fetched buffers left on the first ring are never written
  progress("restart on a second ring with nothing received");
  ring_setup(TABLE_RING_RX_BUF, RING_B, 5);
  reg_write(ring_host_reg(REG_RING_RX_BUF), 32'd8);
  build_rx_ampdu(rate, 4, 12'd3, 200, 600, psdu, mpdus);
  count_send(rate, psdu, 1'b1);
  wait_completions(RX_CPL_BASE, 7, 200000, "completions on the second ring");
  count_check_delivery(3, mpdus, 3, used);
  for (int i = 3; i < 7; i++) begin
    if (used[i] != 100 + i - 3) fail($sformatf("SN %0d used buffer %0d, want %0d", i, used[i],
                                               100 + i - 3));
  end
  repeat (2000) @(posedge clk);

  // Restart in mid-reception: MPDUs drained before the write keep second-ring buffers, and
  // the rest take the first buffers of the third ring
  progress("restart on a third ring after two of eight MPDUs");
  build_rx_ampdu(rate, 8, 12'd7, 1400, 1400, psdu, mpdus);
  fork
    count_send(rate, psdu, 1'b1);
  join_none
  repeat (preamble_cycles(rate) + 2 * 1440 * 8 * symbol_cycles(rate) / ndbps(rate)) @(posedge clk);
  ring_setup(TABLE_RING_RX_BUF, RING_C, 5);
  reg_write(ring_host_reg(REG_RING_RX_BUF), 32'd8);
  wait fork;
  wait_completions(RX_CPL_BASE, 15, 400000, "completions after the restart in mid-reception");
  count_check_delivery(7, mpdus, 7, used);
  first_c = 0;
  for (int i = 7; i < 15; i++) begin
    if (used[i] >= 200) begin
      if (first_c == 0) first_c = i;
      if (used[i] != 200 + i - first_c)
        fail($sformatf("SN %0d used buffer %0d, want %0d", i, used[i], 200 + i - first_c));
    end else if (first_c != 0) begin
      fail($sformatf("SN %0d used an old buffer %0d after a third-ring buffer", i, used[i]));
    end else if (used[i] != 100 + i - 3) begin
      fail($sformatf("SN %0d used buffer %0d, want %0d", i, used[i], 100 + i - 3));
    end
  end
  progress($sformatf("%0d MPDUs completed in second-ring buffers before the third ring",
                     first_c == 0 ? 8 : first_c - 7));
  count_check_unwritten(0, 8, used);
  count_check_unwritten(100, 8, used);
  reg_read(REG_CNT_BAD_FCS + 16'h000C, value);
  expect_equal("CNT_NO_BUFFER", value, 32'd0);
  dump_region("rx_cpl.txt", RX_CPL_BASE, 16 * 16);
endtask

// Per-station transmit counters of category-ring frames: data and management frames count for
// the station of their first descriptor, no-ack and group frames for none
localparam int unsigned COUNT_CAT_FRAMES = 7;

task automatic test_cnt_category();
  phy_rate_t rate;
  int fd;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 4000000;
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  reg_write(REG_RETRY_LIMIT, 32'h0000_0202);
  station_setup(1, u_phy.peer_addr, rate, MAX_MPDU_11454, 1'b0);
  rx_rings_setup(5, 32);
  ring_setup(AC_VO, TX_RING_BASE, 4);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, 4);
  write_info($sformatf("cnt_category mac %h peer %h station 1", u_phy.mac_addr, u_phy.peer_addr));

  // Frames, each with its own length: management, data without QoS, QoS data, QoS data with
  // no-ack, group data, QoS data whose first ACK is lost, QoS data to a silent peer
  fd = $fopen({out_dir, "/cnt_frames.txt"}, "w");
  for (int i = 0; i < COUNT_CAT_FRAMES; i++) begin
    tx_desc_t desc;
    desc = make_desc(1, 4'd6, TX_BUF_BASE + AXI_ADDR_W'(i) * 'h1000, 40 + 60 * i,
                     32'hCA00_0000 + 32'(i), 1'b0);
    if (i == 0) begin
      desc.kind = KIND_MGMT;
      desc.mgmt_subtype = 4'd1;
    end
    if (i == 1) desc.kind = KIND_DATA;
    if (i == 3) desc.no_ack = 1'b1;
    if (i == 4) begin
      desc.group = 1'b1;
      desc.da = 48'hFF_FF_FF_FF_FF_FF;
    end
    write_desc(TX_RING_BASE, 4, i, desc);
    $fwrite(fd, "FRAME %0d %0d %0d %0d %0d %0d %h\n", i, desc.kind, desc.no_ack, desc.group,
            desc.buf_len, desc.station, desc.cookie);
  end
  $fclose(fd);

  // One doorbell per frame, so each loss is placed on its own frame
  for (int i = 0; i < COUNT_CAT_FRAMES; i++) begin
    int unsigned sent;
    sent = u_phy.psdus_sent;
    progress($sformatf("category frame %0d", i));
    u_phy.lost_response_percent = (i == 5) ? 100 : 0;
    u_phy.peer_answers = (i != 6);
    reg_write(ring_host_reg(AC_VO), 32'(i + 1));
    if (i == 5) begin
      wait_psdus(sent + 1, 400000, "frame with the lost ACK");
      repeat (16) @(posedge clk);
      u_phy.lost_response_percent = 0;
    end
    wait_completions(TX_CPL_BASE, i + 1, 2000000, $sformatf("completion of frame %0d", i));
    while (u_phy.tx_active) @(posedge clk);
    repeat (300 * CYC_PER_US) @(posedge clk);
  end
  u_phy.peer_answers = 1'b1;
  dump_region("tx_cpl.txt", TX_CPL_BASE, COUNT_CAT_FRAMES * 16);
  regs_dump_counters("counters.txt");
endtask
