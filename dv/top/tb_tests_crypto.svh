// Crypto tests: protected traffic at the top level

localparam int unsigned CRYPTO_STATION = 1;
localparam int unsigned CRYPTO_RING_SIZE_EXP = 10;
localparam logic CRYPTO_CCMP = 1'b0;
localparam logic CRYPTO_GCMP = 1'b1;
localparam int unsigned CRYPTO_MIC_CCMP = 8;
localparam int unsigned CRYPTO_MIC_GCMP = 16;
localparam int unsigned CRYPTO_SEC_HEADER = 8;
localparam int unsigned CRYPTO_QOS_HEADER = 26;
localparam int unsigned CRYPTO_BA_BOUND_CYC = 640;

// Seal flags, as the peer script reads them
localparam int unsigned CRYPTO_SEAL_CORRUPT_MIC = 1;
localparam int unsigned CRYPTO_SEAL_PLAIN = 2;

// Flag of this testbench alone: spoil the FCS after sealing
localparam int unsigned CRYPTO_BAD_FCS = 256;

localparam logic [15:0] CRYPTO_REG_IRQ_RAW = 16'h0408;
localparam logic [15:0] CRYPTO_REG_CNT_REPLAY = 16'h054C;
localparam logic [15:0] CRYPTO_REG_CNT_MIC_FAIL = 16'h0550;
localparam int unsigned CRYPTO_IRQ_MIC_FAIL = 4;

// One MPDU the peer sends
typedef struct {
  logic [11:0] sn;
  logic [47:0] pn;
  logic [1:0]  key_id;
  int unsigned flags;
  int unsigned body_len;
  logic [3:0]  tid;
  bit          group;
} crypto_peer_mpdu_t;

// Group QoS data from the peer inside the own BSS, no acknowledgement
function automatic octets_t crypto_group_frame(input logic [11:0] sn, input logic [3:0] tid,
                                               input int unsigned body_len);
  octets_t frame;
  frame.push_back(8'h88);
  frame.push_back(8'h00);
  push16(frame, 16'd0);
  push_addr(frame, 48'hFF_FF_FF_FF_FF_FF);
  push_addr(frame, u_phy.peer_addr);
  push_addr(frame, u_phy.mac_addr);
  push16(frame, {sn, 4'd0});
  push16(frame, {8'd0, 1'b0, 2'b01, 1'b0, tid});
  for (int i = 0; i < body_len; i++) frame.push_back(8'(sn * 7 + i));
  return frame;
endfunction

function automatic logic [AXI_ADDR_W-1:0] crypto_ring_base(input int unsigned ring);
  return TX_RING_BASE + AXI_ADDR_W'(ring) * 'h1_0000;
endfunction

function automatic int unsigned crypto_pairwise_slot(input int unsigned station,
                                                     input logic [1:0] key_id);
  return 2 * station + int'(key_id);
endfunction

function automatic int unsigned crypto_group_slot(input logic [1:0] key_id);
  return 2 * STATIONS + int'(key_id);
endfunction

// Append a line to one of the test's files
function automatic void crypto_log(input string name, input string text);
  int fd;
  fd = $fopen({out_dir, "/", name}, "a");
  $fwrite(fd, "%s\n", text);
  $fclose(fd);
endfunction

function automatic string crypto_key_hex(input logic [255:0] key);
  string text;
  text = "";
  for (int k = 0; k < 32; k++) text = {text, $sformatf("%02h", key[8*k+:8])};
  return text;
endfunction

// Start the test's own files empty
function automatic void crypto_clear_files();
  clear_file("crypto_keys.txt");
  clear_file("crypto_peer_sent.txt");
  clear_file("crypto_peer.log");
  clear_file("tx_msdus.txt");
endfunction

// Write a key slot with a fresh random key and log it for the checker
task automatic crypto_key_write(input int unsigned slot, input logic cipher,
                                input logic [47:0] tx_pn, input bit valid,
                                output keys_slot_t entry);
  string cipher_name;
  entry.slot = slot;
  entry.key = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
  if (cipher == CRYPTO_CCMP) entry.key[255:128] = '0;
  entry.tx_pn = tx_pn;
  entry.cipher = cipher;
  entry.spp_amsdu = 1'b0;
  entry.valid = valid;
  entry.key_gen = '0;
  keys_write_slot(entry);
  crypto_log("crypto_keys.txt", $sformatf("KEY %0d %0d %0d %s %0d %0d %0d", cycle, slot, cipher,
                                          crypto_key_hex(entry.key), tx_pn, entry.spp_amsdu,
                                          valid));
  cipher_name = cipher == CRYPTO_GCMP ? "GCMP-256" : "CCMP-128";
  if (!valid) cipher_name = {cipher_name, " not valid"};
  progress($sformatf("key slot %0d written: %s, first PN %0d", slot, cipher_name, tx_pn));
endtask

// Peer station entry with its transmit key ID
task automatic crypto_station_setup(input phy_rate_t rate, input max_mpdu_e max_mpdu,
                                    input bit amsdu_ok, input logic tx_key_id);
  sta_entry_t entry;
  entry = '0;
  entry.valid = 1'b1;
  entry.tx_key_id = tx_key_id;
  entry.addr = u_phy.peer_addr;
  entry.aid = 12'(CRYPTO_STATION + 1);
  entry.max_mpdu = max_mpdu;
  entry.max_ampdu_exp = 3'd7;
  entry.amsdu_ok = amsdu_ok;
  entry.rate = rate;
  entry.qos = 1'b1;
  table_write(TBL_STATION, CRYPTO_STATION, 128'(entry));
endtask

// Transmit session to the peer and the rings it uses
task automatic crypto_tx_setup(input phy_rate_t rate, input max_mpdu_e max_mpdu,
                               input bit amsdu_ok, input int unsigned max_mpdus,
                               input logic [11:0] ssn, input logic [3:0] tid);
  apply_reset($urandom_range(40, 8));
  crypto_clear_files();
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  reg_write(REG_MAX_MPDUS, 32'(max_mpdus));
  crypto_station_setup(rate, max_mpdu, amsdu_ok, 1'b0);
  tx_session_setup(0, CRYPTO_STATION, tid, ssn);
  ring_setup(4, crypto_ring_base(4), CRYPTO_RING_SIZE_EXP);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, CRYPTO_RING_SIZE_EXP);
  u_phy.peer_open_session(tid, ssn);
  crypto_log("tx_msdus.txt", $sformatf("INFO mac %h peer %h tid %0d ssn %0d rate %h",
                                       u_phy.mac_addr, u_phy.peer_addr, tid, ssn, rate));
  write_info($sformatf("station %0d stations %0d", CRYPTO_STATION, STATIONS));
endtask

// Queue MSDUs on a transmit ring and log their bodies
task automatic crypto_queue_msdus(input int unsigned ring, input int unsigned first,
                                  input int unsigned count, input int unsigned min_len,
                                  input int unsigned max_len, input bit ht_control,
                                  input logic [3:0] tid, input bit group = 1'b0,
                                  input logic [1:0] group_key_id = 2'd0);
  int fd;
  fd = $fopen({out_dir, "/tx_msdus.txt"}, "a");
  for (int i = first; i < first + count; i++) begin
    tx_desc_t desc;
    int unsigned len;
    len = $urandom_range(max_len, min_len);
    desc = make_desc(CRYPTO_STATION, tid, TX_BUF_BASE + AXI_ADDR_W'(ring * 1024 + i) * 'h1000,
                     len, 32'hC0DE_0000 + 32'(ring << 12) + 32'(i), ht_control);
    if (group) begin
      desc.group = 1'b1;
      desc.da = 48'hFF_FF_FF_FF_FF_FF;
      desc.key_id = group_key_id;
    end
    write_desc(crypto_ring_base(ring), CRYPTO_RING_SIZE_EXP, i, desc);
    $fwrite(fd, "MSDU %0d %0d %h ", i, len, desc.cookie);
    for (int k = 0; k < len; k++) begin
      $fwrite(fd, "%02h", u_mem.peek_byte(desc.buf_addr + AXI_ADDR_W'(k)));
    end
    $fwrite(fd, " %0d\n", ring);
  end
  $fclose(fd);
endtask

// Wait until the transmit completions account for count MSDUs
task automatic crypto_wait_tx_msdus(input int unsigned count, input longint timeout,
                                    input longint stall);
  longint start;
  longint last_seen;
  int unsigned seen;
  int unsigned msdus;
  start = cycle;
  last_seen = cycle;
  seen = 0;
  msdus = 0;
  while (msdus < count) begin
    tx_cpl_t cpl;
    cpl = peek128(TX_CPL_BASE + 16 * seen);
    if (cpl.phase) begin
      msdus += int'(cpl.msdus);
      seen++;
      last_seen = cycle;
      continue;
    end
    repeat (64) @(posedge clk);
    if (cycle - start > timeout || cycle - last_seen > stall) begin
      fail($sformatf("%0d completions for %0d of %0d MSDUs, waited %0d cycles", seen, msdus, count,
                     cycle - start));
      break;
    end
  end
  progress($sformatf("%0d transmit completions for %0d MSDUs", seen, msdus));
  dump_region("tx_cpl.txt", TX_CPL_BASE, 16 * (seen + 4));
endtask

// Protected A-MPDUs of A-MSDUs to one peer, the first block ack lost
task automatic test_crypto_tx(input logic cipher);
  localparam int unsigned MSDUS = 40;
  phy_rate_t rate;
  keys_slot_t entry;
  logic [47:0] first_pn;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 6000000;
  crypto_tx_setup(rate, MAX_MPDU_3895, 1'b1, 4, 12'd4090, TX_TID);

  // Start below a carry into PN2, so the split PN field is exercised
  first_pn = cipher == CRYPTO_GCMP ? 48'h0001_0000_FFFC : 48'h0000_0000_FFF8;
  crypto_key_write(crypto_pairwise_slot(CRYPTO_STATION, 2'd0), cipher, first_pn, 1'b1, entry);
  crypto_queue_msdus(4, 0, MSDUS, 40, 1500, cipher == CRYPTO_CCMP, TX_TID);

  // Lose the block ack of the first A-MPDU, and two MPDUs so they are retried
  progress($sformatf("queue %0d MSDUs, the first block ack and SNs 4091 and 1 lost", MSDUS));
  u_phy.peer_drop_sns = '{4091, 1};
  u_phy.lost_response_percent = 100;
  reg_write(ring_host_reg(4), 32'(MSDUS));
  wait_psdus(1, 600000, "first A-MPDU");
  repeat (16) @(posedge clk);
  u_phy.lost_response_percent = 0;
  crypto_wait_tx_msdus(MSDUS, 4000000, 1500000);
  progress($sformatf("%0d PSDUs sent, %0d MPDUs good at the peer", u_phy.psdus_sent,
                     u_phy.peer_mpdus_good));
endtask

// Transmit peak rate with CCMP keys
task automatic test_crypto_tx_peak();
  localparam int unsigned PPDUS = 3;
  localparam int unsigned PER_PPDU = 8;
  phy_rate_t rate;
  keys_slot_t entry;
  int unsigned per_mpdu;
  int unsigned msdus;
  max_mpdu_e max_mpdu;
  int fd;
  if (SMALL_BUILD) begin
    rate = vht_rate(9, 2, BW_80, 1'b1, 1'b1);
    max_mpdu = MAX_MPDU_7991;
    per_mpdu = 5;
  end else begin
    rate = vht_rate(9, 4, BW_160, 1'b1, 1'b1);
    max_mpdu = MAX_MPDU_11454;
    per_mpdu = 7;
  end
  msdus = PPDUS * PER_PPDU * per_mpdu;
  watchdog_cycles = 4000000;
  crypto_tx_setup(rate, max_mpdu, 1'b1, PER_PPDU, 12'd0, TX_TID);
  crypto_key_write(crypto_pairwise_slot(CRYPTO_STATION, 2'd0), CRYPTO_CCMP, 48'd1, 1'b1, entry);
  crypto_queue_msdus(4, 0, msdus, 1500, 1500, 1'b1, TX_TID);
  fd = $fopen({out_dir, "/tx_peak.txt"}, "w");
  $fwrite(fd, "msdus %0d per_mpdu %0d rate %h\n", msdus, per_mpdu, rate);
  $fclose(fd);
  progress($sformatf("ring the doorbell for %0d MSDUs at the peak rate with CCMP", msdus));
  reg_write(ring_host_reg(4), 32'(msdus));
  crypto_wait_tx_msdus(msdus, 3000000, 1500000);
  progress($sformatf("%0d PSDUs sent, %0d underruns", u_phy.psdus_sent, u_phy.underruns));
  if (u_phy.underruns != 0) fail($sformatf("%0d transmit underruns", u_phy.underruns));
endtask

// Key replaced while retries are pending and later MPDUs are staged
task automatic test_crypto_key_replace();
  localparam int unsigned FIRST = 8;
  localparam int unsigned SECOND = 8;
  phy_rate_t rate;
  keys_slot_t entry;
  longint start;
  int unsigned sent_before;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 6000000;
  // AC_BE has no TXOP limit, so the retries cannot follow the block ack at SIFS
  crypto_tx_setup(rate, MAX_MPDU_3895, 1'b0, FIRST, 12'd0, 4'd0);
  crypto_key_write(crypto_pairwise_slot(CRYPTO_STATION, 2'd0), CRYPTO_CCMP, 48'd1000, 1'b1,
                   entry);
  crypto_queue_msdus(4, 0, FIRST + SECOND, 200, 1200, 1'b0, 4'd0);

  // SNs 2 and 5 lost by the peer, so they wait for retry
  u_phy.peer_drop_sns = '{2, 5};
  progress("first A-MPDU of SNs 0 to 7, the peer loses 2 and 5");
  reg_write(ring_host_reg(4), 32'(FIRST));
  wait_psdus(1, 600000, "first A-MPDU");
  start = cycle;
  while (u_phy.responses_sent == 0 && cycle - start < 20000) @(posedge clk);
  repeat (200) @(posedge clk);

  // Hold the medium busy while SNs 8 to 15 are planned and staged
  u_phy.cca_external = 1;
  sent_before = u_phy.psdus_sent;
  progress("medium busy, queue SNs 8 to 15");
  reg_write(ring_host_reg(4), 32'(FIRST + SECOND));
  repeat (400 * CYC_PER_US) @(posedge clk);
  if (u_phy.psdus_sent != sent_before) fail("PSDU sent while the medium was busy");

  // Rekey key ID 0 under the staged and pending MPDUs
  crypto_key_write(crypto_pairwise_slot(CRYPTO_STATION, 2'd0), CRYPTO_CCMP, 48'd5000, 1'b1,
                   entry);
  write_info($sformatf("rekey %0d", cycle));
  repeat (20 * CYC_PER_US) @(posedge clk);
  u_phy.cca_external = 0;
  progress("medium idle after the rekey");
  crypto_wait_tx_msdus(FIRST + SECOND, 4000000, 2000000);
  progress($sformatf("%0d PSDUs sent, %0d MPDUs good at the peer", u_phy.psdus_sent,
                     u_phy.peer_mpdus_good));
endtask

// Rekey through key ID 1 while retries of key ID 0 are pending: no loss
task automatic test_crypto_key_switch();
  localparam int unsigned FIRST = 8;
  localparam int unsigned SECOND = 8;
  phy_rate_t rate;
  keys_slot_t entry;
  longint start;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 6000000;
  crypto_tx_setup(rate, MAX_MPDU_3895, 1'b0, FIRST, 12'd0, 4'd0);
  crypto_key_write(crypto_pairwise_slot(CRYPTO_STATION, 2'd0), CRYPTO_CCMP, 48'd1000, 1'b1,
                   entry);
  crypto_queue_msdus(4, 0, FIRST + SECOND, 200, 1200, 1'b0, 4'd0);
  u_phy.peer_drop_sns = '{2, 5};
  progress("first A-MPDU of SNs 0 to 7 under key ID 0, the peer loses 2 and 5");
  reg_write(ring_host_reg(4), 32'(FIRST));
  wait_psdus(1, 600000, "first A-MPDU");
  start = cycle;
  while (u_phy.responses_sent == 0 && cycle - start < 20000) @(posedge clk);
  repeat (200) @(posedge clk);
  u_phy.cca_external = 1;
  progress("medium busy, queue SNs 8 to 15");
  reg_write(ring_host_reg(4), 32'(FIRST + SECOND));
  repeat (400 * CYC_PER_US) @(posedge clk);

  // New key in key ID 1, then the station sends under it
  crypto_key_write(crypto_pairwise_slot(CRYPTO_STATION, 2'd1), CRYPTO_CCMP, 48'd7000, 1'b1,
                   entry);
  crypto_station_setup(rate, MAX_MPDU_3895, 1'b0, 1'b1);
  write_info($sformatf("rekey %0d", cycle));
  repeat (20 * CYC_PER_US) @(posedge clk);
  u_phy.cca_external = 0;
  progress("medium idle, station switched to key ID 1");
  crypto_wait_tx_msdus(FIRST + SECOND, 4000000, 2000000);
  progress($sformatf("%0d PSDUs sent, %0d MPDUs good at the peer", u_phy.psdus_sent,
                     u_phy.peer_mpdus_good));
endtask

// Group frames from two categories under one group key
task automatic test_crypto_group();
  localparam int unsigned PER_RING = 6;
  localparam logic [1:0] GROUP_KEY_ID = 2'd1;
  phy_rate_t rate;
  keys_slot_t entry;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 6000000;
  apply_reset($urandom_range(40, 8));
  crypto_clear_files();
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  crypto_station_setup(rate, MAX_MPDU_3895, 1'b0, 1'b0);
  ring_setup(int'(AC_BE), crypto_ring_base(int'(AC_BE)), CRYPTO_RING_SIZE_EXP);
  ring_setup(int'(AC_VO), crypto_ring_base(int'(AC_VO)), CRYPTO_RING_SIZE_EXP);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, CRYPTO_RING_SIZE_EXP);
  crypto_log("tx_msdus.txt", $sformatf("INFO mac %h peer %h tid 0 ssn 0 rate %h", u_phy.mac_addr,
                                       u_phy.peer_addr, rate));
  write_info($sformatf("station %0d stations %0d group_key_id %0d", CRYPTO_STATION, STATIONS,
                       GROUP_KEY_ID));
  crypto_key_write(crypto_group_slot(GROUP_KEY_ID), CRYPTO_CCMP, 48'd77, 1'b1, entry);
  crypto_queue_msdus(int'(AC_BE), 0, PER_RING, 60, 600, 1'b0, 4'd0, 1'b1, GROUP_KEY_ID);
  crypto_queue_msdus(int'(AC_VO), 0, PER_RING, 60, 600, 1'b0, 4'd6, 1'b1, GROUP_KEY_ID);
  progress($sformatf("queue %0d group frames on AC_BE (TID 0) and AC_VO (TID 6)", 2 * PER_RING));
  reg_write(ring_host_reg(AC_BE), 32'(PER_RING));
  reg_write(ring_host_reg(AC_VO), 32'(PER_RING));
  crypto_wait_tx_msdus(2 * PER_RING, 2000000, 1000000);
  progress($sformatf("%0d PSDUs sent", u_phy.psdus_sent));
endtask

// Seal the peer's MPDUs with the reference model and build its A-MPDU
task automatic crypto_peer_psdu(input keys_slot_t key, input phy_rate_t rate,
                                input crypto_peer_mpdu_t mpdus[$], output octets_t psdu);
  string in_path;
  string out_path;
  int fd;
  int status;
  int unsigned count;
  octets_t sealed[$];
  in_path  = {out_dir, "/crypto_seal_in.txt"};
  out_path = {out_dir, "/crypto_seal_out.txt"};

  // Plain MPDUs for the peer script
  fd = $fopen(in_path, "w");
  $fwrite(fd, "KEY %0d %s %0d\n", key.cipher, crypto_key_hex(key.key), key.spp_amsdu);
  foreach (mpdus[i]) begin
    octets_t plain;
    string line;
    if (mpdus[i].group) begin
      plain = crypto_group_frame(mpdus[i].sn, mpdus[i].tid, mpdus[i].body_len);
    end else begin
      plain = qos_data_frame(u_phy.mac_addr, u_phy.peer_addr, mpdus[i].sn, RX_TID,
                             mpdus[i].body_len, 8'(mpdus[i].sn * 7));
      repeat (4) void'(plain.pop_back());
    end
    line = $sformatf("%0d %0d %0d %0d ", mpdus[i].sn, mpdus[i].pn, mpdus[i].key_id,
                     mpdus[i].flags);
    $fwrite(fd, "SEAL %0d %0d %0d ", mpdus[i].pn, mpdus[i].key_id,
            mpdus[i].flags & (CRYPTO_SEAL_CORRUPT_MIC | CRYPTO_SEAL_PLAIN));
    foreach (plain[k]) $fwrite(fd, "%02h", plain[k]);
    $fwrite(fd, "\n");
    crypto_log("crypto_peer_sent.txt", {"MPDU ", line, $sformatf("%0d %0d %0d", plain.size(),
                                                                  mpdus[i].tid, mpdus[i].group)});
  end
  $fclose(fd);

  // Seal them
  status = $system({"python3 dv/top/crypto_peer.py ", in_path, " ", out_path, " >> ", out_dir,
                    "/crypto_peer.log 2>&1"});
  if (status != 0) begin
    fail($sformatf("peer script ended with status %0d", status));
    finish_test();
  end
  fd = $fopen(out_path, "r");
  if (fd == 0) begin
    fail("peer script wrote no sealed MPDUs");
    finish_test();
  end
  while ($fscanf(fd, "%d", count) == 1) begin
    octets_t frame;
    for (int k = 0; k < count; k++) begin
      logic [7:0] value;
      if ($fscanf(fd, "%h", value) != 1) begin
        fail("sealed MPDU file ends early");
        break;
      end
      frame.push_back(value);
    end
    sealed.push_back(frame);
  end
  $fclose(fd);
  if (sealed.size() != mpdus.size()) begin
    fail($sformatf("peer script sealed %0d MPDUs of %0d", sealed.size(), mpdus.size()));
    finish_test();
  end

  // Delimit, spoil the listed FCSs and pad
  psdu.delete();
  foreach (sealed[i]) begin
    octets_t frame;
    frame = sealed[i];
    if ((mpdus[i].flags & CRYPTO_BAD_FCS) != 0) frame[frame.size()-1] = ~frame[frame.size()-1];
    push_subframe(psdu, frame, sealed.size() == 1);
  end
  push_eof_padding(psdu, psdu_padded(rate, psdu.size()));
  crypto_log("crypto_peer_sent.txt", $sformatf("PPDU %0d %0d", mpdus.size(), psdu.size()));
endtask

function automatic crypto_peer_mpdu_t crypto_mpdu(input int unsigned sn, input longint pn,
                                                  input int unsigned body_len,
                                                  input int unsigned flags = 0,
                                                  input logic [1:0] key_id = 2'd0);
  crypto_peer_mpdu_t mpdu;
  mpdu.sn = 12'(sn);
  mpdu.pn = 48'(pn);
  mpdu.key_id = key_id;
  mpdu.flags = flags;
  mpdu.body_len = body_len;
  mpdu.tid = RX_TID;
  mpdu.group = 1'b0;
  return mpdu;
endfunction

// Receive session from the peer with its pairwise key
task automatic crypto_rx_setup(input logic [11:0] ssn, input logic cipher,
                               input logic [1:0] key_id, input phy_rate_t rate,
                               output keys_slot_t entry);
  apply_reset($urandom_range(40, 8));
  crypto_clear_files();
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  crypto_station_setup(rate, MAX_MPDU_11454, 1'b0, 1'b0);
  rx_session_setup(0, CRYPTO_STATION, RX_TID, ssn, 16'd2000);
  rx_rings_setup(6, 64);
  u_phy.peer_answers = 1'b0;
  crypto_key_write(crypto_pairwise_slot(CRYPTO_STATION, key_id), cipher, 48'd1, 1'b1, entry);
  write_info($sformatf("station %0d stations %0d ssn %0d mac %h peer %h tid %0d", CRYPTO_STATION,
                       STATIONS, ssn, u_phy.mac_addr, u_phy.peer_addr, RX_TID));
endtask

// Dump the receive completions and the buffers they name
task automatic crypto_dump_rx(input int unsigned count);
  int fd;
  dump_region("rx_cpl.txt", RX_CPL_BASE, 16 * (count + 4));
  fd = $fopen({out_dir, "/rx_buffers.txt"}, "w");
  for (int i = 0; i < count; i++) begin
    rx_cpl_t cpl;
    logic [AXI_ADDR_W-1:0] buf_addr;
    cpl = peek128(RX_CPL_BASE + 16 * i);
    if (!cpl.phase) break;
    buf_addr = RX_BUF_BASE + AXI_ADDR_W'(cpl.buf_index) * RX_BUF_STRIDE;
    $fwrite(fd, "BUF %0d ", cpl.buf_index);
    for (int k = 0; k < int'(cpl.length) + 4 + 32 && k < RX_BUF_STRIDE; k++)
      $fwrite(fd, "%02h", u_mem.peek_byte(buf_addr + k));
    $fwrite(fd, "\n");
  end
  $fclose(fd);
endtask

// Block-ack bitmap of the last response
function automatic logic [63:0] crypto_ba_bitmap();
  logic [63:0] bitmap;
  bitmap = '0;
  if (u_phy.tx_psdu.size() != 32) return bitmap;
  for (int k = 0; k < 8; k++) bitmap[8*k+:8] = u_phy.tx_psdu[20+k];
  return bitmap;
endfunction

// Protected A-MPDUs from the peer, one MPDU lost and retried later
task automatic test_crypto_rx(input logic cipher);
  localparam int unsigned FIRST = 16;
  localparam int unsigned LOST = 3;
  phy_rate_t rate;
  keys_slot_t entry;
  crypto_peer_mpdu_t mpdus[$];
  octets_t psdu;
  logic [11:0] sn0;
  logic [1:0] key_id;
  longint pn0;
  int unsigned body_len;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  sn0 = 12'd4088;
  key_id = cipher == CRYPTO_GCMP ? 2'd1 : 2'd0;
  pn0 = cipher == CRYPTO_GCMP ? 64'h0000_0001_0000_FFF0 : 64'h0000_0000_0000_FFF0;
  crypto_rx_setup(sn0, cipher, key_id, rate, entry);

  // SNs 4088 to 7 with PNs rising, one lost to a bad FCS
  for (int i = 0; i < FIRST; i++) begin
    body_len = $urandom_range(1500, 40);
    mpdus.push_back(crypto_mpdu((sn0 + i) % 4096, pn0 + i, body_len, i == LOST ? CRYPTO_BAD_FCS : 0,
                                key_id));
  end
  crypto_peer_psdu(entry, rate, mpdus, psdu);
  progress($sformatf("send %0d protected MPDUs, SN %0d lost", FIRST, (sn0 + LOST) % 4096));
  rx_exchange(rate, psdu, 1'b1);
  expect_equal("block ack bitmap, first A-MPDU", crypto_ba_bitmap(),
               64'(~(64'd1 << LOST) & ((64'd1 << FIRST) - 1)));

  // The lost MPDU with its first PN, then new SNs
  mpdus.delete();
  body_len = $urandom_range(1500, 40);
  mpdus.push_back(crypto_mpdu((sn0 + LOST) % 4096, pn0 + LOST, body_len, 0, key_id));
  for (int i = FIRST; i < FIRST + 8; i++) begin
    body_len = $urandom_range(1500, 40);
    mpdus.push_back(crypto_mpdu((sn0 + i) % 4096, pn0 + i, body_len, 0, key_id));
  end
  crypto_peer_psdu(entry, rate, mpdus, psdu);
  progress("send the lost MPDU with its first PN and 8 new ones");
  rx_exchange(rate, psdu, 1'b1);
  expect_equal("block ack bitmap, second A-MPDU", crypto_ba_bitmap(), 64'((64'd1 << 24) - 1));
  wait_completions(RX_CPL_BASE, FIRST + 8, 400000, "receive completions");
  crypto_dump_rx(FIRST + 8);
endtask

// Replay, MIC failure, an unprotected frame and a frame without a key
task automatic test_crypto_replay_mic();
  phy_rate_t rate;
  keys_slot_t entry;
  crypto_peer_mpdu_t mpdus[$];
  octets_t psdu;
  logic [31:0] value;
  int unsigned body_len;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  crypto_rx_setup(12'd10, CRYPTO_CCMP, 2'd0, rate, entry);
  reg_read(CRYPTO_REG_CNT_REPLAY, value);
  reg_read(CRYPTO_REG_CNT_MIC_FAIL, value);

  // SNs 10 to 17 with PNs 100 to 107
  for (int i = 0; i < 8; i++) begin
    body_len = $urandom_range(800, 40);
    mpdus.push_back(crypto_mpdu(10 + i, 100 + i, body_len));
  end
  crypto_peer_psdu(entry, rate, mpdus, psdu);
  progress("SNs 10 to 17 with PNs 100 to 107");
  rx_exchange(rate, psdu, 1'b1);

  // Replayed PN, corrupted MIC, good ones around them
  mpdus.delete();
  mpdus.push_back(crypto_mpdu(18, 104, 300));
  mpdus.push_back(crypto_mpdu(19, 108, 300, CRYPTO_SEAL_CORRUPT_MIC));
  mpdus.push_back(crypto_mpdu(20, 109, 300));
  mpdus.push_back(crypto_mpdu(21, 110, 300, CRYPTO_SEAL_PLAIN));
  mpdus.push_back(crypto_mpdu(22, 111, 300, 0, 2'd1));
  mpdus.push_back(crypto_mpdu(23, 112, 300));
  crypto_peer_psdu(entry, rate, mpdus, psdu);
  progress("SN 18 replays PN 104, SN 19 has a bad MIC, SN 21 is unprotected, SN 22 has no key");
  rx_exchange(rate, psdu, 1'b1);
  wait_completions(RX_CPL_BASE, 14, 400000, "receive completions");
  repeat (2000) @(posedge clk);
  crypto_dump_rx(14);

  // Counters and the MIC interrupt
  reg_read(CRYPTO_REG_CNT_REPLAY, value);
  progress($sformatf("CNT_REPLAY %0d", value));
  expect_equal("CNT_REPLAY", value, 32'd1);
  reg_read(CRYPTO_REG_CNT_MIC_FAIL, value);
  progress($sformatf("CNT_MIC_FAIL %0d", value));
  expect_equal("CNT_MIC_FAIL", value, 32'd1);
  reg_read(CRYPTO_REG_IRQ_RAW, value);
  expect_equal("MIC_FAIL in IRQ_RAW", value[CRYPTO_IRQ_MIC_FAIL], 1'b1);
endtask

// Block-ack TXSTART after 64 protected MPDUs of the largest size
task automatic test_crypto_ba_latency();
  int unsigned mpdu_len;
  phy_rate_t rate;
  keys_slot_t entry;
  crypto_peer_mpdu_t mpdus[$];
  octets_t psdu;
  rate = SMALL_BUILD ? vht_rate(9, 2, BW_80, 1'b1, 1'b1) : vht_rate(9, 4, BW_160, 1'b1, 1'b1);
  mpdu_len = SMALL_BUILD ? 7991 : 11454;
  watchdog_cycles = 8000000;
  crypto_rx_setup(12'd0, CRYPTO_CCMP, 2'd0, rate, entry);

  // Bodies sized so each sealed MPDU is exactly the largest
  for (int i = 0; i < 64; i++) begin
    mpdus.push_back(crypto_mpdu(i, 1 + i, mpdu_len - CRYPTO_QOS_HEADER - CRYPTO_SEC_HEADER -
                                CRYPTO_MIC_CCMP - 4));
  end
  crypto_peer_psdu(entry, rate, mpdus, psdu);
  progress($sformatf("send 64 CCMP MPDUs of %0d octets, PSDU %0d octets", mpdu_len, psdu.size()));
  u_phy.send_ppdu(rate, psdu);
  wait_psdus(1, 20000, "block ack");
  progress($sformatf("block ack TXSTART %0d cycles after receive end", u_phy.last_txstart_latency));
  write_info($sformatf("ba_latency %0d", u_phy.last_txstart_latency));
  if (u_phy.psdus_sent == 0 || u_phy.last_txstart_latency > CRYPTO_BA_BOUND_CYC ||
      u_phy.last_txstart_latency < 0) begin
    fail($sformatf("block ack TXSTART latency %0d, bound %0d", u_phy.last_txstart_latency,
                   CRYPTO_BA_BOUND_CYC));
  end
  expect_equal("bitmap of 64 MPDUs", crypto_ba_bitmap(), '1);
  wait_completions(RX_CPL_BASE, 64, 2000000, "receive completions");
  crypto_dump_rx(64);
endtask

// Group frames of two TIDs under one group key with interleaved PNs (R-4)
task automatic test_crypto_rx_group();
  localparam logic [1:0] GROUP_KEY_ID = 2'd1;
  phy_rate_t rate;
  keys_slot_t entry;
  keys_slot_t pairwise;
  crypto_peer_mpdu_t frames[$];
  int unsigned tids[6];
  longint pns[6];
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  crypto_rx_setup(12'd0, CRYPTO_CCMP, 2'd0, rate, pairwise);
  reg_write(REG_CTRL, CTRL_RX_ENABLE | CTRL_TX_ENABLE | RX_CTRL_ACCEPT_GROUP);
  crypto_key_write(crypto_group_slot(GROUP_KEY_ID), CRYPTO_CCMP, 48'd1, 1'b1, entry);

  // TID 0 runs ahead of TID 6, and TID 6 repeats its PN 11 once
  tids = '{0, 6, 0, 6, 6, 0};
  pns  = '{20, 10, 21, 11, 11, 22};
  progress("group frames: TID 0 PNs 20 to 22 and TID 6 PNs 10, 11 interleaved, PN 11 again");
  for (int i = 0; i < 6; i++) begin
    crypto_peer_mpdu_t mpdu;
    octets_t psdu;
    frames.delete();
    mpdu = crypto_mpdu(100 + i, pns[i], 200 + 40 * i, 0, GROUP_KEY_ID);
    mpdu.tid = 4'(tids[i]);
    mpdu.group = 1'b1;
    frames.push_back(mpdu);
    crypto_peer_psdu(entry, rate, frames, psdu);
    rx_exchange(rate, psdu, 1'b0);
  end
  expect_equal("no response to group data", u_phy.psdus_sent, 0);
  wait_completions(RX_CPL_BASE, 6, 400000, "receive completions");
  repeat (2000) @(posedge clk);
  crypto_dump_rx(6);
endtask

// A key written to the session's empty slot while a plain A-MPDU is on air. The MPDUs reached
// after the write go out empty and are sent again protected under the new key.
task automatic test_crypto_key_plain();
  localparam int unsigned MPDUS = 12;
  localparam int unsigned PER_PPDU = 8;
  localparam int unsigned LEN = 900;
  localparam int unsigned SUBFRAME = LEN + 36;
  localparam int unsigned REKEY_OCTET = 3 * SUBFRAME + 200;
  phy_rate_t rate;
  keys_slot_t fresh;
  int unsigned slot;
  int unsigned on_air;
  int unsigned octet_before;
  int unsigned octet_after;
  longint start;
  rate = vht_rate(3, 1, BW_20, 1'b0, 1'b0);
  watchdog_cycles = 8000000;
  crypto_tx_setup(rate, MAX_MPDU_3895, 1'b0, PER_PPDU, 12'd0, 4'd0);
  slot = crypto_pairwise_slot(CRYPTO_STATION, 2'd0);
  crypto_queue_msdus(4, 0, MPDUS, LEN, LEN, 1'b0, 4'd0);

  // Stage the key halves ahead, so the control write alone lands on air
  fresh.slot = slot;
  fresh.key = {$urandom, $urandom, $urandom, $urandom, 128'd0};
  fresh.tx_pn = 48'd700;
  fresh.cipher = CRYPTO_CCMP;
  fresh.spp_amsdu = 1'b0;
  fresh.valid = 1'b1;
  fresh.key_gen = 4'd1;
  table_write(TBL_KEY, slot, {128'(fresh.key[127:0])});
  table_write(TBL_KEY, KEYS_KEY_HALF + slot, {128'(fresh.key[255:128])});

  progress($sformatf("queue %0d MPDUs of %0d octets to a peer without a key", MPDUS, LEN));
  reg_write(ring_host_reg(4), 32'(MPDUS));
  start = cycle;
  while (!(u_phy.tx_active && u_phy.tx_beats_taken * 8 >= REKEY_OCTET &&
           u_phy.tx_beats_taken < u_phy.tx_beats_total)) begin
    @(posedge clk);
    if (cycle - start > 4000000) begin
      fail("the first A-MPDU never reached its fourth MPDU");
      finish_test();
    end
  end

  // Install the key with the plain A-MPDU on air
  on_air = u_phy.psdus_sent;
  octet_before = u_phy.tx_beats_taken * 8;
  table_write(TBL_KEY_CTRL, slot, 128'({fresh.valid, fresh.spp_amsdu, fresh.cipher, fresh.tx_pn}));
  octet_after = u_phy.tx_beats_taken * 8;
  crypto_log("crypto_keys.txt", $sformatf("KEY %0d %0d %0d %s %0d %0d %0d", cycle, slot,
                                          fresh.cipher, crypto_key_hex(fresh.key), fresh.tx_pn,
                                          fresh.spp_amsdu, fresh.valid));
  write_info($sformatf("rekey %0d rekey_psdu %0d rekey_octet_before %0d rekey_octet_after %0d",
                       cycle, on_air, octet_before, octet_after));
  if (u_phy.psdus_sent != on_air || !u_phy.tx_active)
    fail("the A-MPDU left the air during the key write");
  progress($sformatf("key slot %0d written in PSDU %0d between octets %0d and %0d, first PN %0d",
                     slot, on_air, octet_before, octet_after, fresh.tx_pn));

  // No MPDU of the started PPDU takes a PN under the new key
  keys_check_slot(fresh, "on air after the write");
  crypto_wait_tx_msdus(MPDUS, 4000000, 2000000);
  progress($sformatf("%0d PSDUs sent, %0d MPDUs good at the peer", u_phy.psdus_sent,
                     u_phy.peer_mpdus_good));
endtask

// Unprotected group data is accepted only while no group key is installed
task automatic test_crypto_rx_group_plain();
  localparam logic [1:0] GROUP_KEY_ID = 2'd2;
  phy_rate_t rate;
  keys_slot_t entry;
  keys_slot_t pairwise;
  int unsigned flags[6];
  longint pns[6];
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  crypto_rx_setup(12'd0, CRYPTO_CCMP, 2'd0, rate, pairwise);
  reg_write(REG_CTRL, CTRL_RX_ENABLE | CTRL_TX_ENABLE | RX_CTRL_ACCEPT_GROUP);
  entry = pairwise;

  // Plain, then protected and plain frames once the group key is in
  flags = '{CRYPTO_SEAL_PLAIN, 0, CRYPTO_SEAL_PLAIN, 0, CRYPTO_SEAL_PLAIN, 0};
  pns = '{0, 30, 0, 31, 0, 32};
  for (int i = 0; i < 6; i++) begin
    crypto_peer_mpdu_t frames[$];
    crypto_peer_mpdu_t mpdu;
    octets_t psdu;
    if (i == 1) begin
      crypto_key_write(crypto_group_slot(GROUP_KEY_ID), CRYPTO_GCMP, 48'd1, 1'b1, entry);
      write_info($sformatf("group_key_sn %0d", 300 + i));
    end
    mpdu = crypto_mpdu(300 + i, pns[i], 150 + 30 * i, flags[i], GROUP_KEY_ID);
    mpdu.tid = 4'(i % 3);
    mpdu.group = 1'b1;
    frames.push_back(mpdu);
    crypto_peer_psdu(entry, rate, frames, psdu);
    progress($sformatf("group frame SN %0d %s", 300 + i,
                       (flags[i] != 0) ? "unprotected" : "protected"));
    rx_exchange(rate, psdu, 1'b0);
  end
  expect_equal("no response to group data", u_phy.psdus_sent, 0);
  wait_completions(RX_CPL_BASE, 6, 400000, "receive completions");
  repeat (2000) @(posedge clk);
  crypto_dump_rx(6);
endtask

// MPDUs decrypted under a key and held for reorder while the slot is written exactly 16 times,
// so its generation comes back to the value they carry
task automatic test_crypto_key_gen_wrap();
  localparam int unsigned WRITES = 16;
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

  // Rewrite the slot until its generation has made a full lap
  progress($sformatf("key slot written %0d times while SNs 2 to 5 are held", WRITES));
  for (int i = 0; i < WRITES; i++) begin
    crypto_key_write(crypto_pairwise_slot(CRYPTO_STATION, 2'd0), CRYPTO_CCMP, 48'd1, 1'b1, fresh);
  end
  write_info($sformatf("key_writes %0d", WRITES + 1));
  mpdus.delete();
  mpdus.push_back(crypto_mpdu(1, 5, 230));
  crypto_peer_psdu(fresh, rate, mpdus, psdu);
  progress("retry of SN 1 under the last key");
  rx_exchange(rate, psdu, 1'b1);
  wait_completions(RX_CPL_BASE, 6, 400000, "receive completions");
  repeat (5000) @(posedge clk);
  crypto_dump_rx(6);
endtask
