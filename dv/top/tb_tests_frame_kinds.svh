// Frame kinds: SPP A-MSDU, four-address data, group data without protection, keys of a staged plan

localparam logic [47:0] KINDS_ADDR4 = 48'h08_00_00_00_55_02;
localparam logic [47:0] KINDS_STATION2_ADDR = 48'h0A_00_00_00_55_02;
localparam logic [1:0] KINDS_GROUP_KEY_ID = 2'd1;
localparam int unsigned KINDS_SEAL_NONE = 0;

// Write a key slot with a fresh random key and the SPP flag, logged for the checker
task automatic kinds_key_write(input int unsigned slot, input logic cipher, input logic [47:0] tx_pn,
                               input bit spp, output keys_slot_t entry);
  entry.slot = slot;
  entry.key = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
  if (cipher == CRYPTO_CCMP) entry.key[255:128] = '0;
  entry.tx_pn = tx_pn;
  entry.cipher = cipher;
  entry.spp_amsdu = spp;
  entry.valid = 1'b1;
  entry.key_gen = '0;
  keys_write_slot(entry);
  crypto_log("crypto_keys.txt", $sformatf("KEY %0d %0d %0d %s %0d %0d 1", cycle, slot, cipher,
                                          crypto_key_hex(entry.key), tx_pn, spp));
  progress($sformatf("key slot %0d written: %s, SPP %0d", slot, cipher ? "GCMP-256" : "CCMP-128",
                     spp));
endtask

// Seal plain frames (header and body, no FCS) with the reference model, each with its own key ID
// and seal flags
task automatic kinds_seal(input keys_slot_t key, input octets_t plain[$], input longint pns[$],
                          input int unsigned key_ids[$], input int unsigned flags[$],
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
    $fwrite(fd, "SEAL %0d %0d %0d ", pns[i], key_ids[i], flags[i]);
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

// Log one peer MPDU for the checker: a label, SN, PN (-1 unprotected), the SPP AAD used, and
// the plain octets without FCS
function automatic void kinds_log(input string label, input logic [11:0] sn, input longint pn,
                                  input bit spp, input octets_t plain);
  int fd;
  fd = $fopen({out_dir, "/kinds_sent.txt"}, "a");
  $fwrite(fd, "MPDU %s %0d %0d %0d ", label, sn, pn, spp);
  foreach (plain[k]) $fwrite(fd, "%02h", plain[k]);
  $fwrite(fd, "\n");
  $fclose(fd);
endfunction

// QoS data header of the peer, To DS clear and From DS set, with A-MSDU Present as given
function automatic octets_t kinds_qos_header(input logic [47:0] ra, input logic [47:0] ta,
                                             input logic [11:0] sn, input logic [3:0] tid,
                                             input bit amsdu);
  octets_t frame;
  frame.push_back(8'h88);
  frame.push_back(8'h02);
  push16(frame, 16'd0);
  push_addr(frame, ra);
  push_addr(frame, ta);
  push_addr(frame, ta);
  push16(frame, {sn, 4'd0});
  push16(frame, {8'd0, amsdu, 3'd0, tid});
  return frame;
endfunction

// Append an A-MSDU of count subframes, every one but the last padded to 4 octets
function automatic void kinds_push_amsdu(ref octets_t frame, input int unsigned count,
                                         input int unsigned seed);
  for (int s = 0; s < count; s++) begin
    int unsigned length;
    int unsigned start;
    length = 40 + 37 * s + seed % 50;
    start = frame.size();
    push_addr(frame, u_phy.mac_addr);
    push_addr(frame, KINDS_ADDR4);
    frame.push_back(8'(length >> 8));
    frame.push_back(8'(length));
    for (int k = 0; k < length; k++) frame.push_back(8'(seed * 5 + s * 17 + k));
    if (s != count - 1) while ((frame.size() - start) % 4 != 0) frame.push_back(8'h00);
  end
endfunction

// Delimit sealed MPDUs into one VHT PSDU
function automatic octets_t kinds_psdu(input phy_rate_t rate, input octets_t mpdus[$]);
  octets_t psdu;
  foreach (mpdus[i]) push_subframe(psdu, mpdus[i], mpdus.size() == 1);
  push_eof_padding(psdu, psdu_padded(rate, psdu.size()));
  return psdu;
endfunction

// SPP A-MSDUs from the peer under a slot with spp_amsdu set; one MPDU sealed without SPP
task automatic test_rx_spp_amsdu();
  phy_rate_t rate;
  keys_slot_t entry;
  octets_t plain[$];
  octets_t sealed[$];
  longint pns[$];
  int unsigned key_ids[$];
  int unsigned flags[$];
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  crypto_rx_setup(12'd0, CRYPTO_CCMP, 2'd0, rate, entry);
  clear_file("kinds_sent.txt");
  kinds_key_write(crypto_pairwise_slot(CRYPTO_STATION, 2'd0), CRYPTO_CCMP, 48'd1, 1'b1, entry);

  // SNs 0 to 6: A-MSDUs sealed with SPP, SN 3 sealed as without SPP, SN 6 a plain MSDU
  for (int i = 0; i < 7; i++) begin
    octets_t frame;
    keys_slot_t seal_key;
    octets_t one_plain[$];
    octets_t one_sealed[$];
    longint one_pn[$];
    int unsigned one_id[$];
    int unsigned one_flags[$];
    frame = kinds_qos_header(u_phy.mac_addr, u_phy.peer_addr, 12'(i), RX_TID, i != 6);
    if (i != 6) kinds_push_amsdu(frame, 2 + i % 3, i);
    else for (int k = 0; k < 120; k++) frame.push_back(8'(k * 3));
    seal_key = entry;
    seal_key.spp_amsdu = (i != 3);
    one_plain = '{frame};
    one_pn = '{longint'(20 + i)};
    one_id = '{0};
    one_flags = '{KINDS_SEAL_NONE};
    kinds_seal(seal_key, one_plain, one_pn, one_id, one_flags, one_sealed);
    kinds_log("session", 12'(i), 20 + i, seal_key.spp_amsdu, frame);
    sealed.push_back(one_sealed[0]);
  end
  progress("A-MPDU of SNs 0 to 6: SPP A-MSDUs, SN 3 sealed without SPP, SN 6 one MSDU");
  rx_exchange(rate, kinds_psdu(rate, sealed), 1'b1);
  wait_completions(RX_CPL_BASE, 7, 400000, "receive completions");
  repeat (5000) @(posedge clk);
  crypto_dump_rx(7);
  regs_dump_counters("counters.txt");
endtask

// SPP A-MSDUs sent to the peer under a slot with spp_amsdu set
task automatic test_tx_spp_amsdu();
  phy_rate_t rate;
  keys_slot_t entry;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 4000000;
  crypto_tx_setup(rate, MAX_MPDU_3895, 1'b1, 4, 12'd0, TX_TID);
  kinds_key_write(crypto_pairwise_slot(CRYPTO_STATION, 2'd0), CRYPTO_CCMP, 48'd300, 1'b1, entry);
  crypto_queue_msdus(4, 0, 16, 60, 400, 1'b0, TX_TID);
  progress("queue 16 short MSDUs to a peer that takes A-MSDUs, key slot with SPP");
  reg_write(ring_host_reg(4), 32'd16);
  crypto_wait_tx_msdus(16, 3000000, 1500000);
  progress($sformatf("%0d PSDUs sent", u_phy.psdus_sent));
endtask

// Four-address QoS data of a session, four-address data outside it, and group four-address data
task automatic test_rx_four_addr();
  phy_rate_t rate;
  octets_t mpdus[$];
  octets_t frame;
  octets_t psdu;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  rx_setup(32, 5, 12'd0);
  reg_write(REG_CTRL, CTRL_RX_ENABLE | CTRL_TX_ENABLE | RX_CTRL_ACCEPT_GROUP);
  clear_file("kinds_sent.txt");
  u_phy.peer_answers = 1'b0;
  write_info($sformatf("rx_four_addr mac %h peer %h ssn 0 tid %0d station 1", u_phy.mac_addr,
                       u_phy.peer_addr, RX_TID));

  // QoS Control follows Address 4, so the TID sits at octet 30
  progress("A-MPDU of six four-address QoS data MPDUs, SNs 0 to 5");
  for (int i = 0; i < 6; i++) begin
    frame.delete();
    frame.push_back(8'h88);
    frame.push_back(8'h03);
    push16(frame, 16'd0);
    push_addr(frame, u_phy.mac_addr);
    push_addr(frame, u_phy.peer_addr);
    push_addr(frame, u_phy.mac_addr);
    push16(frame, {12'(i), 4'd0});
    push_addr(frame, KINDS_ADDR4);
    push16(frame, {12'd0, RX_TID});
    for (int k = 0; k < 100 + 40 * i; k++) frame.push_back(8'(i * 9 + k));
    kinds_log("session", 12'(i), -1, 1'b0, frame);
    append_fcs(frame);
    mpdus.push_back(frame);
  end
  rx_exchange(rate, kinds_psdu(rate, mpdus), 1'b1);

  progress("four-address data without QoS, SN 50, outside any session");
  frame = rx_data_frame(u_phy.mac_addr, u_phy.peer_addr, u_phy.mac_addr, 2'b11, 12'd50, 80);
  repeat (4) void'(frame.pop_back());
  for (int k = 0; k < 6; k++) frame.insert(24 + k, KINDS_ADDR4[8*k+:8]);
  kinds_log("single", 12'd50, -1, 1'b0, frame);
  append_fcs(frame);
  rx_exchange(nonht_rate(4'd4), frame, 1'b1);

  progress("group four-address QoS data, SN 60, must be dropped");
  frame.delete();
  frame.push_back(8'h88);
  frame.push_back(8'h03);
  push16(frame, 16'd0);
  push_addr(frame, 48'hFF_FF_FF_FF_FF_FF);
  push_addr(frame, u_phy.peer_addr);
  push_addr(frame, u_phy.mac_addr);
  push16(frame, {12'd60, 4'd0});
  push_addr(frame, KINDS_ADDR4);
  push16(frame, {8'd0, 1'b0, 2'b01, 1'b0, 4'd0});
  for (int k = 0; k < 60; k++) frame.push_back(8'(k));
  kinds_log("group", 12'd60, -1, 1'b0, frame);
  append_fcs(frame);
  mpdus.delete();
  mpdus.push_back(frame);
  rx_exchange(rate, kinds_psdu(rate, mpdus), 1'b0);
  repeat (40000) @(posedge clk);
  dump_region("rx_cpl.txt", RX_CPL_BASE, 16 * 16);
  crypto_dump_rx(8);
  regs_dump_counters("counters.txt");
endtask

// Group QoS data of the own BSS from a transmitter, no acknowledgement
function automatic octets_t kinds_group_frame(input logic [47:0] ta, input logic [11:0] sn,
                                              input int unsigned body_len);
  octets_t frame;
  frame.push_back(8'h88);
  frame.push_back(8'h00);
  push16(frame, 16'd0);
  push_addr(frame, 48'hFF_FF_FF_FF_FF_FF);
  push_addr(frame, ta);
  push_addr(frame, u_phy.mac_addr);
  push16(frame, {sn, 4'd0});
  push16(frame, {8'd0, 1'b0, 2'b01, 1'b0, 4'd0});
  for (int i = 0; i < body_len; i++) frame.push_back(8'(sn * 7 + i));
  return frame;
endfunction

// Unprotected group data while a group key is installed, from a station with a pairwise key
// and from one without
task automatic test_rx_group_unprot();
  phy_rate_t rate;
  keys_slot_t pairwise;
  keys_slot_t group;
  logic [47:0] tas[5];
  bit protect[5];
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  crypto_rx_setup(12'd0, CRYPTO_CCMP, 2'd0, rate, pairwise);
  clear_file("kinds_sent.txt");
  reg_write(REG_CTRL, CTRL_RX_ENABLE | CTRL_TX_ENABLE | RX_CTRL_ACCEPT_GROUP);
  station_setup(2, KINDS_STATION2_ADDR, rate, MAX_MPDU_11454, 1'b0);
  kinds_key_write(crypto_group_slot(KINDS_GROUP_KEY_ID), CRYPTO_CCMP, 48'd1, 1'b0, group);
  write_info($sformatf("station2 %h group_key_id %0d", KINDS_STATION2_ADDR, KINDS_GROUP_KEY_ID));
  tas = '{u_phy.peer_addr, u_phy.peer_addr, KINDS_STATION2_ADDR, u_phy.peer_addr,
          KINDS_STATION2_ADDR};
  protect = '{1'b1, 1'b0, 1'b0, 1'b1, 1'b1};
  for (int i = 0; i < 5; i++) begin
    octets_t plain;
    octets_t sealed[$];
    octets_t psdu;
    octets_t one[$];
    longint pns[$];
    int unsigned ids[$];
    int unsigned flags[$];
    plain = kinds_group_frame(tas[i], 12'(100 + i), 100 + 30 * i);
    one = '{plain};
    pns = '{longint'(10 + i)};
    ids = '{int'(KINDS_GROUP_KEY_ID)};
    flags = '{protect[i] ? KINDS_SEAL_NONE : CRYPTO_SEAL_PLAIN};
    kinds_seal(group, one, pns, ids, flags, sealed);
    kinds_log(tas[i] == u_phy.peer_addr ? "station1" : "station2", 12'(100 + i),
              protect[i] ? 10 + i : -1, 1'b0, plain);
    push_subframe(psdu, sealed[0], 1'b1);
    push_eof_padding(psdu, psdu_padded(rate, psdu.size()));
    progress($sformatf("group frame SN %0d from station %0d, %s", 100 + i,
                       tas[i] == u_phy.peer_addr ? 1 : 2, protect[i] ? "protected" : "unprotected"));
    rx_exchange(rate, psdu, 1'b0);
  end
  wait_completions(RX_CPL_BASE, 5, 400000, "receive completions");
  repeat (5000) @(posedge clk);
  crypto_dump_rx(5);
  regs_dump_counters("counters.txt");
endtask

// A plan staged while its key slot is empty, with the key written before the plan goes out
task automatic test_tx_plain_then_key();
  phy_rate_t rate;
  keys_slot_t entry;
  int unsigned sent_before;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 4000000;
  crypto_tx_setup(rate, MAX_MPDU_3895, 1'b0, 8, 12'd0, 4'd0);
  crypto_queue_msdus(4, 0, 8, 200, 1200, 1'b0, 4'd0);

  // Stage the plan behind a busy medium with no key in the slot
  u_phy.cca_external = 1;
  sent_before = u_phy.psdus_sent;
  progress("medium busy, queue 8 MSDUs with no key in the pairwise slot");
  reg_write(ring_host_reg(4), 32'd8);
  repeat (400 * CYC_PER_US) @(posedge clk);
  if (u_phy.psdus_sent != sent_before) fail("PSDU sent while the medium was busy");
  crypto_key_write(crypto_pairwise_slot(CRYPTO_STATION, 2'd0), CRYPTO_CCMP, 48'd500, 1'b1, entry);
  write_info($sformatf("rekey %0d", cycle));
  repeat (20 * CYC_PER_US) @(posedge clk);
  u_phy.cca_external = 0;
  progress("medium idle after the key write");
  crypto_wait_tx_msdus(8, 3000000, 1500000);
  progress($sformatf("%0d PSDUs sent, %0d MPDUs good at the peer", u_phy.psdus_sent,
                     u_phy.peer_mpdus_good));
endtask
