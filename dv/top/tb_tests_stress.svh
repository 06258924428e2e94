// Transmit stress tests: underrun, late host data, small MSDUs, rekey on air

localparam int unsigned STRESS_RING_SIZE_EXP = 8;
localparam int unsigned STRESS_CPL_SIZE_EXP = 10;
localparam int unsigned STRESS_PEER_STATION = 1;
localparam int unsigned STRESS_PEER2_STATION = 2;
localparam logic [47:0] STRESS_PEER2_ADDR = 48'h03_00_00_00_11_02;
localparam int unsigned STRESS_COOKIE_OCTETS = 4;
localparam int unsigned STRESS_BA_BOUND_CYC = 640;

// Underrun watch from the TXSTART handshake to the last beat of the PSDU
bit stress_underrun_check = 1'b0;
bit stress_in_psdu = 1'b0;
int unsigned stress_underruns = 0;
int unsigned stress_cpl_seen = 0;

always @(posedge clk) begin
  if (!rst_n) stress_in_psdu <= 1'b0;
  else if (mac_phy_txstart_valid && phy_mac_txstart_ready) stress_in_psdu <= 1'b1;
  else if (mac_phy_tx_valid && phy_mac_tx_ready && mac_phy_tx_last) stress_in_psdu <= 1'b0;
end

a_stress_no_underrun :
assert property (@(posedge clk) disable iff (!rst_n || !stress_underrun_check)
                 stress_in_psdu && phy_mac_tx_ready |-> mac_phy_tx_valid)
else begin
  stress_underruns++;
  fail($sformatf("transmit data ran dry in PSDU %0d at beat %0d of %0d", u_phy.psdus_sent,
                 u_phy.tx_beats_taken, u_phy.tx_beats_total));
end

function automatic logic [AXI_ADDR_W-1:0] stress_ring_base(input int unsigned ring);
  return TX_RING_BASE + AXI_ADDR_W'(ring) * 'h1_0000;
endfunction

function automatic void stress_log(input string text);
  int fd;
  fd = $fopen({out_dir, "/stress.txt"}, "a");
  $fwrite(fd, "%s\n", text);
  $fclose(fd);
endfunction

// Two peers: station 1 for the sessions, station 2 for the category rings
task automatic stress_setup(input phy_rate_t rate, input phy_rate_t rate2,
                          input max_mpdu_e max_mpdu, input int unsigned max_mpdus);
  apply_reset($urandom_range(40, 8));
  clear_file("tx_msdus.txt");
  clear_file("stress.txt");
  stress_cpl_seen = 0;
  stress_underruns = 0;
  u_phy.peer2_addr = STRESS_PEER2_ADDR;
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  reg_write(REG_MAX_MPDUS, 32'(max_mpdus));
  station_setup(STRESS_PEER_STATION, u_phy.peer_addr, rate, max_mpdu, 1'b0);
  station_setup(STRESS_PEER2_STATION, STRESS_PEER2_ADDR, rate2, MAX_MPDU_3895, 1'b0);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, STRESS_CPL_SIZE_EXP);
  stress_log($sformatf("INFO mac %h peer %h peer2 %h rate %h rate2 %h", u_phy.mac_addr,
                     u_phy.peer_addr, STRESS_PEER2_ADDR, rate, rate2));
endtask

task automatic stress_session(input int unsigned session, input logic [3:0] tid,
                            input logic [11:0] ssn);
  tx_session_setup(session, STRESS_PEER_STATION, tid, ssn);
  ring_setup(4 + session, stress_ring_base(4 + session), STRESS_RING_SIZE_EXP);
  u_phy.peer_open_session(tid, ssn);
  stress_log($sformatf("SESSION %0d %0d %0d %0d", 4 + session, STRESS_PEER_STATION, tid, ssn));
endtask

task automatic stress_category(input int unsigned ring);
  ring_setup(ring, stress_ring_base(ring), STRESS_RING_SIZE_EXP);
  stress_log($sformatf("CATEGORY %0d %0d", ring, STRESS_PEER2_STATION));
endtask

// Queue MSDUs on a ring, each body led by its cookie so the checker can name it
task automatic stress_queue(input int unsigned ring, input int unsigned station,
                          input logic [3:0] tid, input int unsigned first,
                          input int unsigned count, input int unsigned min_len,
                          input int unsigned max_len);
  int fd;
  fd = $fopen({out_dir, "/tx_msdus.txt"}, "a");
  for (int i = first; i < first + count; i++) begin
    tx_desc_t desc;
    int unsigned len;
    logic [31:0] cookie;
    len = $urandom_range(max_len, min_len);
    cookie = 32'hD700_0000 + 32'(ring << 12) + 32'(i);
    desc = make_desc(station, tid, TX_BUF_BASE + AXI_ADDR_W'(ring * 1024 + i) * 'h1000, len,
                     cookie, 1'b0);
    if (station == STRESS_PEER2_STATION) desc.da = STRESS_PEER2_ADDR;
    for (int k = 0; k < STRESS_COOKIE_OCTETS; k++) u_mem.poke_byte(desc.buf_addr + k, cookie[8*k+:8]);
    write_desc(stress_ring_base(ring), STRESS_RING_SIZE_EXP, i, desc);
    $fwrite(fd, "MSDU %0d %0d %h ", i, len, cookie);
    for (int k = 0; k < len; k++) $fwrite(fd, "%02h", u_mem.peek_byte(desc.buf_addr + k));
    $fwrite(fd, " %0d %0d %0d\n", ring, station, tid);
  end
  $fclose(fd);
endtask

// Wait for the completion ring to reach count entries
task automatic stress_wait_cpl(input int unsigned count, input longint stall, input string what);
  longint last_seen;
  last_seen = cycle;
  while (stress_cpl_seen < count) begin
    tx_cpl_t cpl;
    cpl = peek128(TX_CPL_BASE + 16 * stress_cpl_seen);
    if (cpl.phase) begin
      stress_cpl_seen++;
      last_seen = cycle;
      continue;
    end
    repeat (64) @(posedge clk);
    if (cycle - last_seen > stall) begin
      fail($sformatf("%s: %0d of %0d completions, none for %0d cycles", what, stress_cpl_seen,
                     count, stall));
      return;
    end
  end
  progress($sformatf("%s: %0d completions", what, stress_cpl_seen));
endtask

task automatic stress_finish();
  stress_underrun_check = 1'b0;
  dump_region("tx_cpl.txt", TX_CPL_BASE, 16 * (stress_cpl_seen + 4));
  stress_log($sformatf("END %0d underruns %0d", cycle, stress_underruns));
  progress($sformatf("%0d PSDUs sent, %0d responses, %0d underruns", u_phy.psdus_sent,
                     u_phy.responses_sent, stress_underruns));
endtask

// Four sessions and two category rings staging at once at the peak rate,
// with the host answering reads in 4 us
task automatic test_tx_underrun_fetch();
  localparam int unsigned MSDUS = 24;
  localparam int unsigned FRAMES = 4;
  logic [3:0] tids[4];
  phy_rate_t rate;
  tids = '{4'd0, 4'd1, 4'd5, 4'd6};
  rate = SMALL_BUILD ? vht_rate(9, 2, BW_80, 1'b1, 1'b1) : vht_rate(9, 4, BW_160, 1'b1, 1'b1);
  watchdog_cycles = 8000000;
  stress_setup(rate, rate, SMALL_BUILD ? MAX_MPDU_7991 : MAX_MPDU_11454, 8);
  for (int s = 0; s < 4; s++) begin
    stress_session(s, tids[s], 12'(1000 * s + 90));
    stress_queue(4 + s, STRESS_PEER_STATION, tids[s], 0, MSDUS, 1000, 1500);
  end
  stress_category(AC_BE);
  stress_category(AC_VO);
  stress_queue(AC_BE, STRESS_PEER2_STATION, 4'd0, 0, FRAMES, 200, 1500);
  stress_queue(AC_VO, STRESS_PEER2_STATION, 4'd6, 0, FRAMES, 200, 1500);

  // Slow host, then every doorbell at once
  u_mem.latency_min = 1024;
  u_mem.latency_max = 1280;
  stress_log($sformatf("PHASE 0 %0d %0d %0d", cycle, u_mem.latency_min, u_mem.latency_max));
  stress_underrun_check = 1'b1;
  progress($sformatf("four sessions of %0d MSDUs and two category rings of %0d, host latency %0d to %0d cycles",
                     MSDUS, FRAMES, u_mem.latency_min, u_mem.latency_max));
  for (int s = 0; s < 4; s++) reg_write(ring_host_reg(4 + s), 32'(MSDUS));
  reg_write(ring_host_reg(AC_BE), 32'(FRAMES));
  reg_write(ring_host_reg(AC_VO), 32'(FRAMES));
  stress_wait_cpl(4 * MSDUS + 2 * FRAMES, 1500000, "transmit completions");
  stress_finish();
endtask

// Host latency stepped from short to 20 us under VHT session and non-HT
// category traffic. Each step must finish within its own watchdog.
task automatic test_tx_late_sweep();
  localparam int unsigned STEPS = 5;
  localparam int unsigned MSDUS = 16;
  localparam int unsigned FRAMES = 2;
  localparam longint STEP_LIMIT_CYC = 3000000;
  int unsigned latency_min[STEPS];
  int unsigned latency_max[STEPS];
  phy_rate_t rate;
  int unsigned want;
  latency_min = '{8, 640, 1600, 3200, 5760};
  latency_max = '{64, 960, 1920, 3840, 6400};
  rate = SMALL_BUILD ? vht_rate(9, 2, BW_80, 1'b1, 1'b1) : vht_rate(9, 4, BW_160, 1'b1, 1'b1);
  watchdog_cycles = STEPS * STEP_LIMIT_CYC + 1000000;
  stress_setup(rate, nonht_rate(4'd7), SMALL_BUILD ? MAX_MPDU_7991 : MAX_MPDU_11454, 8);
  stress_session(0, 4'd0, 12'd4088);
  stress_session(1, 4'd5, 12'd0);
  stress_category(AC_VO);
  want = 0;
  for (int p = 0; p < STEPS; p++) begin
    longint start;
    int unsigned sent_before;
    stress_queue(4, STRESS_PEER_STATION, 4'd0, p * MSDUS, MSDUS, 200, 1500);
    stress_queue(5, STRESS_PEER_STATION, 4'd5, p * MSDUS, MSDUS, 200, 1500);
    stress_queue(AC_VO, STRESS_PEER2_STATION, 4'd6, p * FRAMES, FRAMES, 100, 1500);
    u_mem.latency_min = latency_min[p];
    u_mem.latency_max = latency_max[p];
    start = cycle;
    sent_before = u_phy.psdus_sent;
    stress_log($sformatf("PHASE %0d %0d %0d %0d", p, cycle, latency_min[p], latency_max[p]));
    stress_underrun_check = 1'b1;
    progress($sformatf("step %0d: host latency %0d to %0d cycles", p, latency_min[p],
                       latency_max[p]));
    reg_write(ring_host_reg(4), 32'((p + 1) * MSDUS));
    reg_write(ring_host_reg(5), 32'((p + 1) * MSDUS));
    reg_write(ring_host_reg(AC_VO), 32'((p + 1) * FRAMES));
    want += 2 * MSDUS + FRAMES;
    stress_wait_cpl(want, 1000000, $sformatf("step %0d", p));
    progress($sformatf("step %0d took %0d cycles and %0d PSDUs", p, cycle - start,
                       u_phy.psdus_sent - sent_before));
    if (cycle - start > STEP_LIMIT_CYC)
      fail($sformatf("step %0d took %0d cycles, limit %0d", p, cycle - start, STEP_LIMIT_CYC));
    if (stress_cpl_seen < want) break;
  end
  stress_finish();
endtask

// Transmit peak rate with CCMP and 64-octet MSDUs, eight to an A-MSDU
task automatic test_crypto_tx_peak_64();
  localparam int unsigned PPDUS = 3;
  localparam int unsigned PER_PPDU = 8;
  localparam int unsigned PER_MPDU = 8;
  localparam int unsigned MSDU_LEN = 64;
  phy_rate_t rate;
  keys_slot_t entry;
  max_mpdu_e max_mpdu;
  int unsigned msdus;
  int fd;
  rate = SMALL_BUILD ? vht_rate(9, 2, BW_80, 1'b1, 1'b1) : vht_rate(9, 4, BW_160, 1'b1, 1'b1);
  max_mpdu = SMALL_BUILD ? MAX_MPDU_7991 : MAX_MPDU_11454;
  msdus = PPDUS * PER_PPDU * PER_MPDU;
  watchdog_cycles = 4000000;
  crypto_tx_setup(rate, max_mpdu, 1'b1, PER_PPDU, 12'd0, TX_TID);
  crypto_key_write(crypto_pairwise_slot(CRYPTO_STATION, 2'd0), CRYPTO_CCMP, 48'd1, 1'b1, entry);
  crypto_queue_msdus(4, 0, msdus, MSDU_LEN, MSDU_LEN, 1'b1, TX_TID);
  fd = $fopen({out_dir, "/tx_peak.txt"}, "w");
  $fwrite(fd, "msdus %0d per_mpdu %0d rate %h\n", msdus, PER_MPDU, rate);
  $fclose(fd);
  stress_underruns = 0;
  stress_underrun_check = 1'b1;
  progress($sformatf("ring the doorbell for %0d MSDUs of %0d octets at the peak rate with CCMP",
                     msdus, MSDU_LEN));
  reg_write(ring_host_reg(4), 32'(msdus));
  crypto_wait_tx_msdus(msdus, 3000000, 1500000);
  stress_underrun_check = 1'b0;
  progress($sformatf("%0d PSDUs sent, %0d underruns", u_phy.psdus_sent, stress_underruns));
endtask

// Four A-MPDUs of 64 GCMP-256 MPDUs with 64-octet bodies at the peak rate,
// each sent as soon as the block ack of the one before has ended
task automatic test_crypto_rx_peak_gcmp_64();
  localparam int unsigned PPDUS = 4;
  localparam int unsigned PER_PPDU = 64;
  localparam int unsigned MSDU_LEN = 64;
  phy_rate_t rate;
  keys_slot_t entry;
  longint air_cycles;
  longint first_start;
  longint rxend;
  longint worst_latency;
  rate = SMALL_BUILD ? vht_rate(9, 2, BW_80, 1'b1, 1'b1) : vht_rate(9, 4, BW_160, 1'b1, 1'b1);
  watchdog_cycles = 8000000;
  apply_reset($urandom_range(40, 8));
  crypto_clear_files();
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  crypto_station_setup(rate, MAX_MPDU_11454, 1'b0, 1'b0);
  rx_session_setup(0, CRYPTO_STATION, RX_TID, 12'd0, 16'd2000);
  rx_rings_setup(9, PPDUS * PER_PPDU);
  u_phy.peer_answers = 1'b0;
  crypto_key_write(crypto_pairwise_slot(CRYPTO_STATION, 2'd1), CRYPTO_GCMP, 48'd1, 1'b1, entry);
  write_info($sformatf("station %0d stations %0d ssn 0 mac %h peer %h tid %0d", CRYPTO_STATION,
                       STATIONS, u_phy.mac_addr, u_phy.peer_addr, RX_TID));
  air_cycles = 0;
  first_start = cycle;
  worst_latency = 0;
  for (int p = 0; p < PPDUS; p++) begin
    crypto_peer_mpdu_t mpdus[$];
    octets_t psdu;
    for (int i = 0; i < PER_PPDU; i++) begin
      mpdus.push_back(crypto_mpdu(p * PER_PPDU + i, 1 + p * PER_PPDU + i, MSDU_LEN, 0, 2'd1));
    end
    crypto_peer_psdu(entry, rate, mpdus, psdu);
    air_cycles += longint'(ppdu_cycles(rate, psdu.size()));
    if (p == 0) first_start = cycle;
    progress($sformatf("A-MPDU %0d: %0d MPDUs of %0d octets of data, PSDU %0d octets", p,
                       PER_PPDU, MSDU_LEN, psdu.size()));
    u_phy.send_ppdu(rate, psdu);
    wait_psdus(p + 1, 20000, "block ack");
    if (u_phy.last_txstart_latency > worst_latency) worst_latency = u_phy.last_txstart_latency;
    expect_equal($sformatf("bitmap of A-MPDU %0d", p), crypto_ba_bitmap(), '1);
  end
  rxend = u_phy.last_rxend_cycle;
  write_info($sformatf("ba_latency %0d", worst_latency));
  wait_completions(RX_CPL_BASE, PPDUS * PER_PPDU, 4000000, "receive completions");
  progress($sformatf("last completion %0d cycles after the last receive end, %0d cycles from the first PPDU, %0d on air",
                     cycle - rxend, cycle - first_start, air_cycles));
  write_info($sformatf("drain_tail %0d air_cycles %0d span %0d octets %0d", cycle - rxend,
                       air_cycles, cycle - first_start, PPDUS * PER_PPDU * MSDU_LEN));
  crypto_dump_rx(PPDUS * PER_PPDU);
endtask

// The pairwise key rewritten while an A-MPDU of that key is on air, after
// its first three MPDUs have left; the peer loses SN 1
task automatic test_crypto_key_on_air();
  localparam int unsigned MPDUS = 16;
  localparam int unsigned PER_PPDU = 8;
  localparam int unsigned LEN = 900;
  localparam int unsigned SUBFRAME = LEN + 52;
  localparam int unsigned REKEY_OCTET = 3 * SUBFRAME + 200;
  phy_rate_t rate;
  keys_slot_t entry;
  keys_slot_t fresh;
  int unsigned slot;
  int unsigned on_air;
  int unsigned octet_before;
  int unsigned octet_after;
  longint start;
  // A slow rate keeps the A-MPDU on air for about 2.5 ms
  rate = vht_rate(3, 1, BW_20, 1'b0, 1'b0);
  watchdog_cycles = 8000000;
  crypto_tx_setup(rate, MAX_MPDU_3895, 1'b0, PER_PPDU, 12'd0, 4'd0);
  slot = crypto_pairwise_slot(CRYPTO_STATION, 2'd0);
  crypto_key_write(slot, CRYPTO_CCMP, 48'd1000, 1'b1, entry);
  crypto_queue_msdus(4, 0, MPDUS, LEN, LEN, 1'b0, 4'd0);

  // Stage the new key halves ahead, so the control write alone lands on air
  fresh = entry;
  fresh.key = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
  fresh.key[255:128] = '0;
  fresh.tx_pn = 48'd5000;
  table_write(TBL_KEY, slot, {128'(fresh.key[127:0])});
  table_write(TBL_KEY, KEYS_KEY_HALF + slot, {128'(fresh.key[255:128])});

  u_phy.peer_drop_sns = '{1};
  progress($sformatf("queue %0d MPDUs of %0d octets, the peer loses SN 1", MPDUS, LEN));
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

  // Rekey with the A-MPDU on air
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
  progress($sformatf("key slot %0d rewritten in PSDU %0d between octets %0d and %0d, first PN %0d",
                     slot, on_air, octet_before, octet_after, fresh.tx_pn));
  crypto_wait_tx_msdus(MPDUS, 4000000, 2000000);
  progress($sformatf("%0d PSDUs sent, %0d MPDUs good at the peer", u_phy.psdus_sent,
                     u_phy.peer_mpdus_good));
endtask
