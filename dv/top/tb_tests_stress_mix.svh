// Mixed traffic stress: sessions both ways, losses, a silent peer, a rekey

localparam int unsigned MIX_CPL_SIZE_EXP = 4;
localparam int unsigned MIX_RX_SIZE_EXP = 10;
localparam int unsigned MIX_RX_BUFFERS = 1023;
localparam int unsigned MIX_TX_SESSIONS = 4;
localparam int unsigned MIX_KEY_SLOT = 2 * STRESS_PEER2_STATION;
localparam int unsigned MIX_MAX_MPDUS = 16;
localparam int unsigned MIX_RETRY_LIMIT = 3;
localparam int unsigned MIX_BAR_TIMEOUT_US = 200;
localparam int unsigned MIX_HOLE_TIMEOUT_US = 65000;
localparam int unsigned MIX_MPDU_LOSS_PERCENT = 4;
localparam int unsigned MIX_BA_LOSS_PERCENT = 3;
localparam longint MIX_DROPOUT_CYC = 1600 * CYC_PER_US;
localparam longint MIX_STALL_CYC = 600000;

// The peer waits an idle medium and the NAV for SIFS plus 4 us or more,
// which is past every response start (SIFS plus 640 cycles) and off the
// block's slot grid, then counts down a backoff of whole slots while the
// medium stays idle
int unsigned mix_peer_ifs_us = 20;
localparam int unsigned MIX_PEER_BURST = 12;
localparam int unsigned MIX_PEER_TRIES = 4;
localparam int unsigned MIX_PEER_SKIP_PERCENT = 3;
localparam int unsigned MIX_PEER_FCS_PERCENT = 5;
localparam int unsigned MIX_PEER_DELIM_PERCENT = 1;
int unsigned mix_peer_cw = 3;

bit mix_consuming = 1'b0;
bit mix_peer_done = 1'b0;
int unsigned mix_cpl_consumed = 0;
int unsigned mix_msdus_completed = 0;
int unsigned mix_ring_ok[int unsigned];
longint mix_nav_end = 0;
int unsigned mix_nav_psdus = 0;

function automatic void mix_log(input string name, input string text);
  int fd;
  fd = $fopen({out_dir, "/", name}, "a");
  $fwrite(fd, "%s\n", text);
  $fclose(fd);
endfunction

function automatic string mix_hex(input octets_t data);
  string text;
  text = "";
  foreach (data[i]) text = {text, $sformatf("%02h", data[i])};
  return text;
endfunction

// NAV of the block's last PSDU. The peer keeps it also for frames to
// itself, so a lost block ack never lets it start inside the exchange.
function automatic void mix_note_nav();
  int unsigned pos;
  logic [15:0] duration;
  if (u_phy.psdus_sent == mix_nav_psdus) return;
  mix_nav_psdus = u_phy.psdus_sent;
  duration = '0;
  if (u_phy.tx_vector.rate.format == FMT_NON_HT) begin
    if (u_phy.tx_psdu.size() >= 10) duration = get16(u_phy.tx_psdu, 2);
  end else begin
    pos = 0;
    while (pos + 4 <= u_phy.tx_psdu.size()) begin
      int unsigned length;
      length = int'(get16(u_phy.tx_psdu, pos) >> 2);
      if (length != 0) begin
        duration = get16(u_phy.tx_psdu, pos + 6);
        break;
      end
      pos += 4;
    end
  end
  if (duration[15]) duration = '0;
  mix_nav_end = u_phy.last_txend_cycle + longint'(duration) * CYC_PER_US;
endfunction

// Wait for the medium as the peer sees it
task automatic mix_wait_idle();
  int unsigned quiet;
  longint backoff;
  quiet = 0;
  backoff = longint'($urandom_range(mix_peer_cw)) * SLOT_CYC;
  forever begin
    @(posedge clk);
    mix_note_nav();
    if (u_phy.tx_active || u_phy.rx_active || mac_phy_txstart_valid ||
        u_phy.rx_requests_posted != u_phy.rx_requests_done)
      quiet = 0;
    else quiet++;
    if (quiet >= mix_peer_ifs_us * CYC_PER_US && cycle >= mix_nav_end) begin
      if (backoff == 0) break;
      backoff--;
    end
  end
endtask

// Host side of the transmit completion ring: consume in bursts, hold it at times
task automatic mix_consume_cpl();
  while (mix_consuming) begin
    int unsigned taken;
    int unsigned limit;
    int fd;
    if ($urandom_range(99) < 4) repeat ($urandom_range(300, 100) * CYC_PER_US) @(posedge clk);
    else repeat ($urandom_range(3000, 200)) @(posedge clk);
    taken = 0;
    limit = $urandom_range(1 << MIX_CPL_SIZE_EXP, 1);
    fd = $fopen({out_dir, "/mix_tx_cpl.txt"}, "a");
    while (taken < limit) begin
      tx_cpl_t cpl;
      logic [127:0] raw;
      bit phase;
      phase = ((mix_cpl_consumed >> MIX_CPL_SIZE_EXP) % 2) == 0;
      raw = peek128(TX_CPL_BASE + 16 * (mix_cpl_consumed % (1 << MIX_CPL_SIZE_EXP)));
      cpl = raw;
      if (cpl.phase != phase) break;
      $fwrite(fd, "CPL %0d %0d %h\n", cycle, mix_cpl_consumed, raw);
      mix_cpl_consumed++;
      mix_msdus_completed += int'(cpl.msdus);
      if (cpl.status == TXS_OK) begin
        if (!mix_ring_ok.exists(int'(cpl.ring))) mix_ring_ok[int'(cpl.ring)] = 0;
        mix_ring_ok[int'(cpl.ring)] += int'(cpl.msdus);
      end
      taken++;
    end
    $fclose(fd);
    if (taken != 0) reg_write(ring_host_reg(REG_RING_TX_CPL), 32'(mix_cpl_consumed % 65536));
  end
endtask

// Send one peer PPDU and return the block's response, if any
task automatic mix_peer_send(input phy_rate_t rate, input octets_t psdu, input string head,
                             output octets_t response);
  int unsigned sent_before;
  longint rxend;
  response.delete();
  mix_wait_idle();
  mix_log("mix_rx.txt", $sformatf("%s %s", head, mix_hex(psdu)));
  sent_before = u_phy.psdus_sent;
  u_phy.send_ppdu(rate, psdu);
  rxend = u_phy.last_rxend_cycle;
  while (cycle < rxend + SIFS_CYC + 700) @(posedge clk);
  while (u_phy.tx_active) @(posedge clk);
  mix_log("mix_rx.txt", $sformatf("END %0d", rxend));
  if (u_phy.psdus_sent > sent_before && u_phy.tx_vector.sifs_start &&
      u_phy.tx_preamble_start == rxend + SIFS_CYC)
    response = u_phy.tx_psdu;
endtask

// One receive session as the peer's originator sees it
typedef struct {
  int unsigned index;
  int unsigned station;
  logic [47:0] addr;
  logic [3:0]  tid;
  logic [11:0] ssn;
} mix_rx_session_t;

// Write a receive session entry and log the setup for the checker
task automatic mix_rx_setup(input mix_rx_session_t session, input bit valid);
  rx_sess_entry_t entry;
  entry = '0;
  entry.valid = valid;
  entry.station = STA_W'(session.station);
  entry.tid = session.tid;
  entry.win_size = 7'd64;
  entry.ssn = session.ssn;
  entry.hole_timeout_us = 16'(MIX_HOLE_TIMEOUT_US);
  table_write(TBL_RX_SESS, session.index, 128'(entry));
  mix_log("mix_rx.txt", $sformatf("SETUP %0d %0d %0d %0d %0d", session.index, session.station,
                                  session.tid, session.ssn, valid));
endtask

// Peer originators of the receive sessions: new SNs and retries in A-MPDUs,
// random FCS and delimiter errors, resent SNs that were acknowledged, SNs
// given up and passed with a BlockAckReq. Session pause ends at its PPDU
// count and the session is set up again resume PPDUs later, past its old SNs.
task automatic mix_peer_rx(input phy_rate_t rate, input mix_rx_session_t sessions[$],
                           input int unsigned per_session, input int unsigned dup_percent,
                           input int pause = -1, input int unsigned resume = 0,
                           input int unsigned pause_ppdus = 0);
  logic [11:0] next_sn[$];
  int unsigned sent_new[$];
  int unsigned pending[$][$];
  logic [11:0] acked_sns[$][$];
  bit bar_due[$];
  logic [11:0] gone_last[$];
  bit paused[$];
  int unsigned tries[int unsigned];
  int unsigned lengths[int unsigned];
  int unsigned ppdus;
  int unsigned bars;
  int unsigned paused_at;
  foreach (sessions[t]) begin
    next_sn.push_back(sessions[t].ssn);
    sent_new.push_back(0);
    pending.push_back('{});
    acked_sns.push_back('{});
    bar_due.push_back(1'b0);
    gone_last.push_back('0);
    paused.push_back(1'b0);
  end
  ppdus = 0;
  bars = 0;
  paused_at = 0;
  forever begin
    int unsigned open[$];
    int unsigned t;
    int unsigned key_base;
    octets_t psdu;
    octets_t response;
    int unsigned sns[$];

    // Tear one session down mid-traffic and set it up again later
    if (pause >= 0 && ppdus == pause_ppdus && !paused[pause]) begin
      mix_rx_setup(sessions[pause], 1'b0);
      paused[pause] = 1'b1;
      paused_at = ppdus;
      pending[pause].delete();
      acked_sns[pause].delete();
      bar_due[pause] = 1'b0;
      progress($sformatf("receive session %0d torn down", sessions[pause].index));
    end
    if (pause >= 0 && paused[pause] && ppdus >= paused_at + resume && resume != 0) begin
      sessions[pause].ssn = next_sn[pause] + 12'd100;
      next_sn[pause] = sessions[pause].ssn;
      mix_rx_setup(sessions[pause], 1'b1);
      paused[pause] = 1'b0;
      resume = 0;
      progress($sformatf("receive session %0d set up again at SN %0d", sessions[pause].index,
                         sessions[pause].ssn));
    end

    foreach (sessions[k]) begin
      if (paused[k]) continue;
      if (sent_new[k] < per_session || pending[k].size() != 0 || bar_due[k]) open.push_back(k);
    end
    if (open.size() == 0) begin
      if (pause >= 0 && paused[pause]) begin
        repeat (2000) @(posedge clk);
        ppdus++;
        continue;
      end
      break;
    end
    t = open[$urandom_range(open.size() - 1)];
    key_base = t * 4096;

    // BlockAckReq past the SNs given up, once no earlier SN is pending
    if (bar_due[t] && (pending[t].size() == 0 ||
                       12'(12'(pending[t][0]) - gone_last[t]) < 12'd2048)) begin
      logic [11:0] ssn;
      ssn = pending[t].size() != 0 ? 12'(pending[t][0]) : next_sn[t];
      psdu = block_ack_req_frame(u_phy.mac_addr, sessions[t].addr, sessions[t].tid, ssn);
      mix_peer_send(nonht_rate(4'd4), psdu, $sformatf("BAR %0d %0d %0d", sessions[t].tid,
                                                      sessions[t].station, ssn), response);
      bars++;
      ppdus++;
      if (response.size() == 32 && response[0] == 8'h94 && (get16(response, 18) >> 4) == ssn)
        bar_due[t] = 1'b0;
      continue;
    end

    // Retries first, then an SN sent again after its block ack, then new SNs
    foreach (pending[t][i]) if (sns.size() < MIX_PEER_BURST) sns.push_back(pending[t][i]);
    if (acked_sns[t].size() != 0 && $urandom_range(99) < dup_percent)
      sns.push_back(int'(acked_sns[t][$urandom_range(acked_sns[t].size() - 1)]));
    while (sns.size() < MIX_PEER_BURST && sent_new[t] < per_session) begin
      logic [11:0] start;
      int unsigned key;
      start = pending[t].size() != 0 ? 12'(pending[t][0]) : next_sn[t];
      if (12'(next_sn[t] - start) >= 12'd64) break;
      key = key_base + int'(next_sn[t]);
      tries[key] = 0;
      case ($urandom_range(9))
        0, 1, 2: lengths[key] = 64;
        3: lengths[key] = $urandom_range(2304, 1500);
        default: lengths[key] = $urandom_range(1500, 30);
      endcase
      sent_new[t]++;
      if ($urandom_range(99) < MIX_PEER_SKIP_PERCENT) begin
        bar_due[t] = 1'b1;
        gone_last[t] = next_sn[t];
      end else begin
        pending[t].push_back(int'(next_sn[t]));
        sns.push_back(int'(next_sn[t]));
      end
      next_sn[t]++;
    end
    if (sns.size() == 0) continue;

    // Build the A-MPDU, a retry with Retry set
    foreach (sns[i]) begin
      octets_t mpdu;
      int unsigned key;
      int unsigned start;
      key  = key_base + sns[i];
      mpdu = qos_data_frame(u_phy.mac_addr, sessions[t].addr, 12'(sns[i]), sessions[t].tid,
                            lengths[key], 8'(sns[i] * 5 + t));
      if (tries[key] != 0) begin
        mpdu[1] |= 8'h08;
        repeat (4) void'(mpdu.pop_back());
        append_fcs(mpdu);
      end
      if ($urandom_range(99) < MIX_PEER_FCS_PERCENT) mpdu[mpdu.size()-1] ^= 8'hFF;
      start = psdu.size();
      push_subframe(psdu, mpdu, sns.size() == 1);
      if ($urandom_range(99) < MIX_PEER_DELIM_PERCENT) psdu[start+2] ^= 8'hFF;
      tries[key]++;
    end
    push_eof_padding(psdu, psdu_padded(rate, psdu.size()));
    mix_peer_send(rate, psdu, $sformatf("PPDU %0d %0d %h", sessions[t].tid, sessions[t].station,
                                        rate), response);
    ppdus++;

    // Take the acknowledged SNs off the pending list
    begin
      bit acked[int unsigned];
      int unsigned left[$];
      if (response.size() == 32 && response[0] == 8'h94 &&
          response[17][7:4] == sessions[t].tid) begin
        logic [11:0] ba_ssn;
        logic [63:0] bitmap;
        ba_ssn = get16(response, 18) >> 4;
        for (int k = 0; k < 8; k++) bitmap[8*k+:8] = response[20+k];
        foreach (pending[t][i]) begin
          logic [11:0] offset;
          offset = 12'(pending[t][i]) - ba_ssn;
          if (offset < 12'd64 && bitmap[offset[5:0]]) acked[pending[t][i]] = 1'b1;
        end
      end else if (response.size() == 14 && response[0] == 8'hD4 && sns.size() == 1) begin
        acked[sns[0]] = 1'b1;
      end
      foreach (pending[t][i]) begin
        int unsigned key;
        key = key_base + pending[t][i];
        if (acked.exists(pending[t][i])) begin
          acked_sns[t].push_back(12'(pending[t][i]));
          if (acked_sns[t].size() > 16) void'(acked_sns[t].pop_front());
          continue;
        end
        if (tries[key] >= MIX_PEER_TRIES) begin
          bar_due[t] = 1'b1;
          if (12'(12'(pending[t][i]) - gone_last[t]) < 12'd2048) gone_last[t] = 12'(pending[t][i]);
        end else begin
          left.push_back(pending[t][i]);
        end
      end
      pending[t] = left;
    end
  end
  progress($sformatf("peer: %0d A-MPDUs and %0d BlockAckReqs sent on %0d receive sessions",
                     ppdus - bars, bars, sessions.size()));
  mix_peer_done = 1'b1;
endtask

// Queue MSDUs of random sizes on a session ring, 64-octet runs among them
task automatic mix_queue(input int unsigned ring, input int unsigned station,
                         input logic [3:0] tid, input int unsigned first, input int unsigned count);
  int unsigned i;
  i = first;
  while (i < first + count) begin
    int unsigned run;
    case ($urandom_range(9))
      0, 1, 2: begin
        run = $urandom_range(8, 2);
        if (i + run > first + count) run = first + count - i;
        stress_queue(ring, station, tid, i, run, 64, 64);
      end
      3: begin
        run = 1;
        stress_queue(ring, station, tid, i, run, 2304, 1500);
      end
      default: begin
        run = 1;
        stress_queue(ring, station, tid, i, run, 1500, 40);
      end
    endcase
    i += run;
  end
endtask

function automatic int unsigned mix_ok(input int unsigned ring);
  return mix_ring_ok.exists(ring) ? mix_ring_ok[ring] : 0;
endfunction

// Wait for the receive completions to settle, then dump them and their buffers
task automatic mix_rx_finish();
  int unsigned rx_seen;
  longint last_change;
  rx_seen = 0;
  last_change = cycle;
  while (cycle - last_change < 40000) begin
    logic [127:0] entry;
    entry = peek128(RX_CPL_BASE + 16 * rx_seen);
    if (entry[39]) begin
      rx_seen++;
      last_change = cycle;
    end else begin
      repeat (256) @(posedge clk);
    end
  end
  progress($sformatf("%0d receive completions", rx_seen));
  dump_region("rx_cpl.txt", RX_CPL_BASE, 16 * (rx_seen + 4));
  for (int i = 0; i < rx_seen; i++) begin
    rx_cpl_t cpl;
    logic [AXI_ADDR_W-1:0] buf_addr;
    octets_t data;
    cpl = peek128(RX_CPL_BASE + 16 * i);
    if (cpl.status != RXS_OK) continue;
    buf_addr = RX_BUF_BASE + AXI_ADDR_W'(cpl.buf_index) * RX_BUF_STRIDE;
    for (int k = 0; k < int'(cpl.length) + 4; k++) data.push_back(u_mem.peek_byte(buf_addr + k));
    mix_log("mix_rx_buf.txt", $sformatf("BUF %0d %s", i, mix_hex(data)));
  end
endtask

task automatic test_stress_mix();
  localparam int unsigned FIRST = 16;
  localparam int unsigned SECOND = 10;
  localparam int unsigned RX_PER_TID = 40;
  int unsigned stations[MIX_TX_SESSIONS];
  logic [3:0] tx_tids[MIX_TX_SESSIONS];
  logic [11:0] tx_ssns[MIX_TX_SESSIONS];
  mix_rx_session_t rx_sessions[$];
  phy_rate_t rate;
  phy_rate_t rate2;
  phy_rate_t rx_rate;
  keys_slot_t key;
  int unsigned total;
  longint start;
  longint last_change;
  stations = '{STRESS_PEER_STATION, STRESS_PEER_STATION, STRESS_PEER2_STATION,
               STRESS_PEER2_STATION};
  tx_tids = '{4'd0, 4'd5, 4'd0, 4'd3};
  tx_ssns = '{12'd4080, 12'd100, 12'd2000, 12'd4090};
  rx_sessions = '{'{0, STRESS_PEER_STATION, u_phy.peer_addr, 4'd6, 12'd4030},
                 '{1, STRESS_PEER_STATION, u_phy.peer_addr, 4'd2, 12'd10}};
  rate = vht_rate(9, 2, BW_80, 1'b1, 1'b1);
  rate2 = vht_rate(7, 1, BW_80, 1'b1, 1'b1);
  rx_rate = vht_rate(9, 2, BW_80, 1'b1, 1'b1);
  watchdog_cycles = 2500000;
  mix_peer_cw = 31;
  mix_peer_ifs_us = 47;

  // Stations, sessions, rings and the pairwise key of station 2
  apply_reset($urandom_range(40, 8));
  clear_file("tx_msdus.txt");
  clear_file("stress.txt");
  clear_file("crypto_keys.txt");
  clear_file("mix_rx.txt");
  clear_file("mix_tx_cpl.txt");
  clear_file("mix_rx_buf.txt");
  clear_file("rx_cpl.txt");
  u_phy.peer2_addr = STRESS_PEER2_ADDR;
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  reg_write(REG_MAX_MPDUS, 32'(MIX_MAX_MPDUS));
  reg_write(REG_RETRY_LIMIT, 32'((MIX_RETRY_LIMIT << 8) | MIX_RETRY_LIMIT));
  reg_write(16'h012C, 32'(MIX_BAR_TIMEOUT_US));
  reg_write(REG_EDCA_BE, 32'h0000_0543);
  station_setup(STRESS_PEER_STATION, u_phy.peer_addr, rate, MAX_MPDU_3895, 1'b1);
  station_setup(STRESS_PEER2_STATION, STRESS_PEER2_ADDR, rate2, MAX_MPDU_3895, 1'b0);
  crypto_key_write(MIX_KEY_SLOT, CRYPTO_CCMP, 48'd100, 1'b1, key);
  stress_log($sformatf(
             "INFO mac %h peer %h peer2 %h sta1 %h rate %h rate2 %h rx_rate %h key_slot %0d",
             u_phy.mac_addr, u_phy.peer_addr, STRESS_PEER2_ADDR, u_phy.peer_addr, rate, rate2,
             rx_rate, MIX_KEY_SLOT));
  for (int s = 0; s < MIX_TX_SESSIONS; s++) begin
    tx_session_setup(s, stations[s], tx_tids[s], tx_ssns[s]);
    ring_setup(4 + s, stress_ring_base(4 + s), STRESS_RING_SIZE_EXP);
    if (stations[s] == STRESS_PEER_STATION) u_phy.peer_open_session(tx_tids[s], tx_ssns[s]);
    else u_phy.peer2_open_session(tx_tids[s], tx_ssns[s]);
    stress_log($sformatf("SESSION %0d %0d %0d %0d", 4 + s, stations[s], tx_tids[s], tx_ssns[s]));
  end
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, MIX_CPL_SIZE_EXP);
  foreach (rx_sessions[t]) mix_rx_setup(rx_sessions[t], 1'b1);
  rx_rings_setup(MIX_RX_SIZE_EXP, MIX_RX_BUFFERS);

  // First batch, host and peer processes, losses on
  for (int s = 0; s < MIX_TX_SESSIONS; s++) mix_queue(4 + s, stations[s], tx_tids[s], 0, FIRST);
  total = MIX_TX_SESSIONS * (FIRST + SECOND);
  mix_cpl_consumed = 0;
  mix_msdus_completed = 0;
  mix_ring_ok.delete();
  mix_peer_done = 1'b0;
  mix_consuming = 1'b1;
  u_phy.peer_loss_percent = MIX_MPDU_LOSS_PERCENT;
  u_phy.lost_response_percent = MIX_BA_LOSS_PERCENT;
  fork
    mix_consume_cpl();
    mix_peer_rx(rx_rate, rx_sessions, RX_PER_TID, 0);
  join_none
  progress($sformatf("%0d transmit sessions of %0d MSDUs, %0d receive sessions of %0d MPDUs",
                     MIX_TX_SESSIONS, FIRST + SECOND, rx_sessions.size(), RX_PER_TID));
  for (int s = 0; s < MIX_TX_SESSIONS; s++) reg_write(ring_host_reg(4 + s), 32'(FIRST));

  // Rekey station 2 once both of its sessions have delivered
  start = cycle;
  while ((mix_ok(6) < 4 || mix_ok(7) < 4) && cycle - start < MIX_STALL_CYC)
    repeat (256) @(posedge clk);
  stress_log($sformatf("REKEY_START %0d", cycle));
  crypto_key_write(MIX_KEY_SLOT, CRYPTO_CCMP, 48'd5000, 1'b1, key);
  stress_log($sformatf("REKEY %0d", cycle));

  // Second batch of station 2, so the silence finds its sessions busy
  for (int s = 2; s < MIX_TX_SESSIONS; s++) begin
    mix_queue(4 + s, stations[s], tx_tids[s], FIRST, SECOND);
    reg_write(ring_host_reg(4 + s), 32'(FIRST + SECOND));
  end

  // Station 2 drops out and comes back
  repeat (100 * CYC_PER_US) @(posedge clk);
  u_phy.peer2_addr = '0;
  stress_log($sformatf("DROPOUT %0d", cycle));
  progress("station 2 stops answering");
  repeat (MIX_DROPOUT_CYC) @(posedge clk);
  u_phy.peer2_addr = STRESS_PEER2_ADDR;
  stress_log($sformatf("RETURN %0d", cycle));
  progress("station 2 answers again");

  // Second batch of station 1
  for (int s = 0; s < 2; s++) begin
    mix_queue(4 + s, stations[s], tx_tids[s], FIRST, SECOND);
    reg_write(ring_host_reg(4 + s), 32'(FIRST + SECOND));
  end

  // Every MSDU completed, every peer MPDU resolved
  last_change = cycle;
  begin
    int unsigned seen_before;
    seen_before = mix_msdus_completed;
    while (mix_msdus_completed < total || !mix_peer_done) begin
      repeat (256) @(posedge clk);
      if (mix_msdus_completed != seen_before) begin
        seen_before = mix_msdus_completed;
        last_change = cycle;
      end
      if (cycle - last_change > MIX_STALL_CYC && mix_msdus_completed < total) begin
        fail($sformatf("transmit completions stopped at %0d of %0d MSDUs for %0d cycles",
                       mix_msdus_completed, total, MIX_STALL_CYC));
        break;
      end
    end
  end
  progress($sformatf("%0d completions for %0d of %0d MSDUs", mix_cpl_consumed,
                     mix_msdus_completed, total));
  mix_consuming = 1'b0;

  mix_rx_finish();
  stress_log($sformatf("END %0d underruns 0", cycle));
  progress($sformatf("%0d PSDUs sent, %0d responses", u_phy.psdus_sent, u_phy.responses_sent));
endtask

// Receive stress: four sessions from three peers, errors, duplicates,
// BlockAckReqs and one session torn down and set up again mid-traffic
task automatic test_stress_rx();
  localparam int unsigned PER_SESSION = 48;
  localparam int unsigned DUP_PERCENT = 10;
  localparam int unsigned PAUSE_AT = 12;
  localparam int unsigned PAUSE_PPDUS = 6;
  logic [47:0] addrs[3];
  mix_rx_session_t sessions[$];
  phy_rate_t rate;
  rate = vht_rate(9, 2, BW_80, 1'b1, 1'b1);
  addrs = '{u_phy.peer_addr, 48'h04_00_00_00_21_02, 48'h05_00_00_00_31_02};
  watchdog_cycles = 2000000;
  mix_peer_cw = 3;
  mix_peer_ifs_us = 20;
  apply_reset($urandom_range(40, 8));
  clear_file("stress.txt");
  clear_file("mix_rx.txt");
  clear_file("mix_rx_buf.txt");
  clear_file("rx_cpl.txt");
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  foreach (addrs[i]) station_setup(i + 1, addrs[i], rate, MAX_MPDU_3895, 1'b0);
  stress_log($sformatf("INFO mac %h sta1 %h sta2 %h sta3 %h rx_rate %h", u_phy.mac_addr, addrs[0],
                       addrs[1], addrs[2], rate));
  sessions = '{'{0, 1, addrs[0], 4'd6, 12'd4060}, '{1, 2, addrs[1], 4'd6, 12'd100},
               '{2, 3, addrs[2], 4'd1, 12'd2040}, '{3, 1, addrs[0], 4'd2, 12'd0}};
  foreach (sessions[t]) mix_rx_setup(sessions[t], 1'b1);
  rx_rings_setup(MIX_RX_SIZE_EXP, MIX_RX_BUFFERS);
  mix_peer_done = 1'b0;
  progress($sformatf("%0d receive sessions from 3 peers, %0d MPDUs each, session 1 torn down after %0d PPDUs",
                     sessions.size(), PER_SESSION, PAUSE_AT));
  mix_peer_rx(rate, sessions, PER_SESSION, DUP_PERCENT, 1, PAUSE_PPDUS, PAUSE_AT);
  mix_rx_finish();
  stress_log($sformatf("END %0d underruns 0", cycle));
  progress($sformatf("%0d PSDUs sent, %0d responses", u_phy.psdus_sent, u_phy.responses_sent));
endtask
