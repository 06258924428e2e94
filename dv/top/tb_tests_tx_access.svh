// Channel access and transmit scoreboard tests

localparam logic [15:0] ACCESS_REG_RTS_THRESHOLD = 16'h0118;
localparam logic [15:0] ACCESS_REG_RETRY_LIMIT = 16'h011C;
localparam logic [15:0] ACCESS_REG_BA_TIMEOUT = 16'h0128;
localparam logic [15:0] ACCESS_REG_BAR_TIMEOUT = 16'h012C;
localparam logic [15:0] ACCESS_REG_EDCA_BE = 16'h0144;
localparam logic [47:0] ACCESS_OTHER_ADDR = 48'h07_00_00_00_11_02;
localparam logic [3:0] ACCESS_TID = 4'd0;
localparam logic [AXI_ADDR_W-1:0] ACCESS_RING_B = TX_RING_BASE + 'h8000;

// Queue count MSDUs of one station on a session ring
task automatic access_queue(input int unsigned ring, input logic [AXI_ADDR_W-1:0] base,
                           input int unsigned station, input logic [3:0] tid,
                           input int unsigned first, input int unsigned count,
                           input logic [31:0] cookie);
  for (int i = first; i < first + count; i++) begin
    tx_desc_t desc;
    desc = make_desc(station, tid, TX_BUF_BASE + AXI_ADDR_W'(ring * 64 + i) * 'h800, 400 + 16 * i,
                     cookie + i, 1'b0);
    write_desc(base, 6, i, desc);
  end
endtask

// Find the first MPDU of a VHT PSDU behind its delimiter
function automatic int access_first_mpdu(input octets_t psdu);
  for (int unsigned pos = 0; pos + 4 <= psdu.size(); pos += 4) begin
    logic [15:0] bits;
    bits = get16(psdu, pos);
    if (psdu[pos+3] == DELIM_SIGNATURE && bits[15:2] != '0) return int'(pos + 4);
  end
  return -1;
endfunction

// Count the completions written so far, phase 1 in the first pass
function automatic int unsigned access_completions(input int unsigned limit);
  for (int unsigned seen = 0; seen < limit; seen++) begin
    tx_cpl_t cpl;
    cpl = peek128(TX_CPL_BASE + 16 * seen);
    if (!cpl.phase) return seen;
  end
  return limit;
endfunction

// Answer the next data PPDU in place of the peer: a block ack from another station or for
// another TID, then, if asked, the peer's own block ack SIFS later
task automatic access_answer(input bit other_station, input bit other_tid, input bit peer_too);
  int unsigned sent;
  phy_rate_t rate;
  octets_t frame;
  sent = u_phy.psdus_sent;
  wait (u_phy.psdus_sent != sent);
  rate = nonht_rate(response_rate(u_phy.tx_vector.rate, u_phy.peer_basic_rates));
  frame = block_ack_frame(u_phy.mac_addr, other_station ? ACCESS_OTHER_ADDR : u_phy.peer_addr,
                          other_tid ? ACCESS_TID + 4'd3 : ACCESS_TID,
                          u_phy.peer_win_start[ACCESS_TID], '1, 16'd0);
  while (cycle < u_phy.last_txend_cycle + SIFS_CYC - 1) @(posedge clk);
  progress($sformatf("foreign block ack (other station %0d, other TID %0d)", other_station,
                     other_tid));
  u_phy.send_ppdu(rate, frame);
  if (peer_too) begin
    repeat (SIFS_CYC - 2) @(posedge clk);
    progress("the peer's own block ack");
    frame = block_ack_frame(u_phy.mac_addr, u_phy.peer_addr, ACCESS_TID,
                            u_phy.peer_win_start[ACCESS_TID], u_phy.peer_bitmap[ACCESS_TID], 16'd0);
    u_phy.send_ppdu(rate, frame);
  end
endtask

// A block ack from another station, or for another TID, never merges into the session
task automatic test_tx_foreign_ba();
  phy_rate_t rate;
  int unsigned done;
  longint start;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 4000000;
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  station_setup(1, u_phy.peer_addr, rate, MAX_MPDU_11454, 1'b0);
  station_setup(2, ACCESS_OTHER_ADDR, rate, MAX_MPDU_11454, 1'b0);
  tx_session_setup(0, 1, ACCESS_TID, 12'd0);
  tx_session_setup(1, 2, ACCESS_TID, 12'd0);
  ring_setup(4, TX_RING_BASE, 6);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, 6);
  u_phy.peer_open_session(ACCESS_TID, 12'd0);
  access_queue(4, TX_RING_BASE, 1, ACCESS_TID, 0, 16, 32'hF0_0000);

  // The other station's block ack acknowledges every MPDU, and the exchange must time out
  progress("8 MSDUs answered only by another station's block ack");
  u_phy.peer_answers = 1'b0;
  reg_write(REG_MAX_MPDUS, 32'd8);
  fork
    access_answer(1'b1, 1'b0, 1'b0);
  join_none
  reg_write(ring_host_reg(4), 32'd8);
  wait_psdus(1, 400000, "first A-MPDU");
  start = cycle;
  while (u_phy.last_rxend_cycle < u_phy.last_txend_cycle && cycle - start < 100000) begin
    @(posedge clk);
  end
  repeat (200 * CYC_PER_US) @(posedge clk);
  done = access_completions(8);
  progress($sformatf("%0d completions 200 us after the foreign block ack", done));
  if (done != 0) fail($sformatf("%0d MPDUs completed by another station's block ack", done));

  // The peer answers the BlockAckReq that follows the timeout
  u_phy.peer_answers = 1'b1;
  wait_completions(TX_CPL_BASE, 8, 1000000, "completions after the BlockAckReq");
  for (int i = 0; i < 8; i++) begin
    tx_cpl_t cpl;
    cpl = peek128(TX_CPL_BASE + 16 * i);
    expect_equal($sformatf("completion %0d status", i), cpl.status, TXS_OK);
    expect_equal($sformatf("completion %0d ring", i), cpl.ring, 9'd4);
  end

  // A block ack for another TID comes first, and the peer's own follows inside the timeout
  progress("8 MSDUs answered by a block ack for another TID, then the peer's");
  reg_write(ACCESS_REG_BA_TIMEOUT, 32'd100);
  u_phy.peer_answers = 1'b0;
  fork
    access_answer(1'b0, 1'b1, 1'b1);
  join_none
  reg_write(ring_host_reg(4), 32'd16);
  wait_completions(TX_CPL_BASE, 16, 1000000, "completions of the second A-MPDU");
  for (int i = 8; i < 16; i++) begin
    tx_cpl_t cpl;
    cpl = peek128(TX_CPL_BASE + 16 * i);
    expect_equal($sformatf("completion %0d status", i), cpl.status, TXS_OK);
    expect_equal($sformatf("completion %0d retries", i), cpl.retries, 4'd0);
  end
  u_phy.peer_answers = 1'b1;
  progress($sformatf("%0d PSDUs sent", u_phy.psdus_sent));
  dump_region("tx_cpl.txt", TX_CPL_BASE, 16 * 16);
endtask

// A peer that never answers RTS loses its MPDUs at the short retry limit, and a second station
// of the same category is still served
task automatic test_tx_rts_noanswer();
  localparam int unsigned MSDUS = 6;
  localparam int unsigned SHORT_LIMIT = 3;
  phy_rate_t rate;
  int unsigned dropped;
  int unsigned acked;
  logic [31:0] rts_fail;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 4000000;
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  reg_write(ACCESS_REG_RTS_THRESHOLD, 32'd256);
  reg_write(ACCESS_REG_RETRY_LIMIT, 32'h0000_0700 | 32'(SHORT_LIMIT));
  reg_write(ACCESS_REG_BAR_TIMEOUT, 32'd400);
  reg_write(REG_MAX_MPDUS, 32'(MSDUS));
  station_setup(1, u_phy.peer_addr, rate, MAX_MPDU_11454, 1'b0);
  station_setup(2, ACCESS_OTHER_ADDR, rate, MAX_MPDU_11454, 1'b0);

  // Both sessions use AC_BE: session 1 goes to the silent station
  tx_session_setup(0, 1, ACCESS_TID, 12'd0);
  tx_session_setup(1, 2, 4'd3, 12'd0);
  ring_setup(4, TX_RING_BASE, 6);
  ring_setup(5, ACCESS_RING_B, 6);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, 6);
  u_phy.peer_open_session(ACCESS_TID, 12'd0);
  access_queue(5, ACCESS_RING_B, 2, 4'd3, 0, MSDUS, 32'hDD_0000);
  access_queue(4, TX_RING_BASE, 1, ACCESS_TID, 0, MSDUS, 32'hAA_0000);
  progress("silent station first, then the answering one");
  reg_write(ring_host_reg(5), 32'(MSDUS));
  repeat (2000) @(posedge clk);
  reg_write(ring_host_reg(4), 32'(MSDUS));
  wait_completions(TX_CPL_BASE, 2 * MSDUS, 3000000, "completions of both stations");
  dropped = 0;
  acked = 0;
  for (int i = 0; i < 2 * MSDUS; i++) begin
    tx_cpl_t cpl;
    cpl = peek128(TX_CPL_BASE + 16 * i);
    if (cpl.cookie[23:16] == 8'hDD) begin
      dropped++;
      expect_equal($sformatf("silent station completion %0d status", i), cpl.status,
                   TXS_RETRY_LIMIT);
      // Never on air: retries counts transmissions only, so 0
      expect_equal($sformatf("silent station completion %0d retries", i), cpl.retries,
                   4'd0);
      expect_equal($sformatf("silent station completion %0d ring", i), cpl.ring, 9'd5);
    end else begin
      acked++;
      expect_equal($sformatf("answering station completion %0d status", i), cpl.status, TXS_OK);
      expect_equal($sformatf("answering station completion %0d ring", i), cpl.ring, 9'd4);
    end
  end
  expect_equal("MPDUs of the silent station dropped", dropped, MSDUS);
  expect_equal("MPDUs of the answering station acknowledged", acked, MSDUS);

  // Each RTS to the silent station counts once against the short retry limit
  reg_read(16'h0620 + 16'(4 * AC_BE), rts_fail);
  expect_equal("RTS failures counted on AC_BE", rts_fail, 32'(SHORT_LIMIT));
  progress($sformatf("%0d PSDUs sent, %0d responses", u_phy.psdus_sent, u_phy.responses_sent));
  dump_region("tx_cpl.txt", TX_CPL_BASE, 2 * MSDUS * 16);
endtask

// A TXOP-limited exchange with RTS ends within its limit (review case DR-9)
task automatic test_tx_txop_rts();
  localparam int unsigned MSDUS = 12;
  localparam longint LIMIT_CYC = 3008 * CYC_PER_US;
  phy_rate_t rate;
  longint txop_start;
  longint txop_end;
  longint longest;
  longint seen_preamble;
  int unsigned txops;
  int unsigned rts_frames;
  logic [31:0] rts_fail;
  rate = vht_rate(3, 1, BW_20, 1'b0, 1'b0);
  watchdog_cycles = 5000000;
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  reg_write(ACCESS_REG_RTS_THRESHOLD, 32'd256);
  station_setup(1, u_phy.peer_addr, rate, MAX_MPDU_11454, 1'b0);

  // TID 5 maps to AC_VI, whose reset TXOP limit is 3,008 us
  tx_session_setup(0, 1, TX_TID, 12'd0);
  ring_setup(4, TX_RING_BASE, 6);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, 6);
  u_phy.peer_open_session(TX_TID, 12'd0);
  for (int i = 0; i < MSDUS; i++) begin
    tx_desc_t desc;
    desc = make_desc(1, TX_TID, TX_BUF_BASE + AXI_ADDR_W'(i) * 'h800, 1500, 32'hE0_0000 + i,
                     1'b0);
    write_desc(TX_RING_BASE, 6, i, desc);
  end
  progress("12 MSDUs of 1,500 octets on AC_VI at VHT-MCS 3, 20 MHz, with RTS");
  reg_write(ring_host_reg(4), 32'(MSDUS));

  // Follow each TXOP from the preamble of its first frame to the end of its last
  txop_start = -1;
  txop_end = -1;
  longest = 0;
  seen_preamble = u_phy.tx_preamble_start;
  txops = 0;
  rts_frames = 0;
  while (access_completions(MSDUS) < MSDUS) begin
    @(posedge clk);
    if (u_phy.tx_preamble_start != seen_preamble) begin
      seen_preamble = u_phy.tx_preamble_start;
      if (u_phy.tx_vector.rate.format == FMT_NON_HT && u_phy.tx_vector.psdu_length == 20) begin
        rts_frames++;
      end
      if (!u_phy.tx_vector.sifs_start) begin
        if (txop_start >= 0 && txop_end - txop_start > longest) longest = txop_end - txop_start;
        txop_start = seen_preamble;
        txops++;
      end
    end
    if (txop_start >= 0) begin
      if (u_phy.last_rxend_cycle > txop_end) txop_end = u_phy.last_rxend_cycle;
      if (u_phy.last_txend_cycle > txop_end) txop_end = u_phy.last_txend_cycle;
    end
    if (cycle > 4500000) begin
      fail("transmit completions did not all arrive");
      break;
    end
  end
  if (txop_start >= 0 && txop_end - txop_start > longest) longest = txop_end - txop_start;
  progress($sformatf("%0d TXOPs, %0d RTS, longest %0d cycles against a limit of %0d", txops,
                     rts_frames, longest, LIMIT_CYC));
  if (rts_frames == 0) fail("no exchange was protected by RTS");
  if (longest > LIMIT_CYC) fail($sformatf("a TXOP lasted %0d cycles", longest));
  for (int i = 0; i < MSDUS; i++) begin
    tx_cpl_t cpl;
    cpl = peek128(TX_CPL_BASE + 16 * i);
    expect_equal($sformatf("completion %0d status", i), cpl.status, TXS_OK);
  end
  reg_read(16'h0620 + 16'(4 * AC_VI), rts_fail);
  expect_equal("RTS failures counted on AC_VI", rts_fail, 32'd0);
  dump_region("tx_cpl.txt", TX_CPL_BASE, MSDUS * 16);
endtask

// Two categories reach zero in one slot: AC_VI sends first and AC_BE counts an internal collision
task automatic test_tx_collision();
  localparam int unsigned MSDUS = 8;
  phy_rate_t rate;
  int first;
  logic [31:0] lost_be;
  logic [31:0] lost_vi;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 3000000;
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  reg_write(REG_MAX_MPDUS, 32'd4);

  // The same AIFSN and a window of zero, so both categories end their backoff together. The
  // backoffs were drawn from the reset windows when the own address was written, so change the
  // address and restore it to draw them again from the new windows.
  reg_write(ACCESS_REG_EDCA_BE, 32'h0000_0102);
  reg_write(ACCESS_REG_EDCA_BE + 16'h4, 32'h0000_0102);
  reg_write(REG_OWN_ADDR_LO, u_phy.mac_addr[31:0] ^ 32'h0000_0100);
  reg_write(REG_OWN_ADDR_LO, u_phy.mac_addr[31:0]);
  station_setup(1, u_phy.peer_addr, rate, MAX_MPDU_11454, 1'b0);
  tx_session_setup(0, 1, ACCESS_TID, 12'd0);
  tx_session_setup(1, 1, TX_TID, 12'd0);
  ring_setup(4, TX_RING_BASE, 6);
  ring_setup(5, ACCESS_RING_B, 6);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, 6);
  u_phy.peer_open_session(ACCESS_TID, 12'd0);
  u_phy.peer_open_session(TX_TID, 12'd0);
  access_queue(4, TX_RING_BASE, 1, ACCESS_TID, 0, MSDUS, 32'hBE_0000);
  access_queue(5, ACCESS_RING_B, 1, TX_TID, 0, MSDUS, 32'hC1_0000);

  // Hold the medium busy while both plans are built and staged
  progress("both categories ready behind a busy medium");
  u_phy.cca_external = 1;
  reg_write(ring_host_reg(4), 32'(MSDUS));
  reg_write(ring_host_reg(5), 32'(MSDUS));
  repeat (200 * CYC_PER_US) @(posedge clk);
  u_phy.cca_external = 0;
  wait_psdus(1, 400000, "first A-MPDU");
  if (u_phy.psdus_sent != 0) begin
    first = access_first_mpdu(u_phy.tx_psdu);
    if (first < 0) begin
      fail("first A-MPDU carries no MPDU");
    end else begin
      expect_equal("TID of the first A-MPDU", u_phy.tx_psdu[first+24][3:0], TX_TID);
    end
  end
  wait_completions(TX_CPL_BASE, 2 * MSDUS, 2000000, "completions of both categories");
  for (int i = 0; i < 2 * MSDUS; i++) begin
    tx_cpl_t cpl;
    cpl = peek128(TX_CPL_BASE + 16 * i);
    expect_equal($sformatf("completion %0d status", i), cpl.status, TXS_OK);
  end
  reg_read(16'h0610 + 16'(4 * AC_BE), lost_be);
  reg_read(16'h0610 + 16'(4 * AC_VI), lost_vi);
  progress($sformatf("internal collisions lost: AC_BE %0d, AC_VI %0d", lost_be, lost_vi));
  if (lost_be == 0) fail("AC_BE counted no internal collision");
  expect_equal("internal collisions lost by AC_VI", lost_vi, 32'd0);
  dump_region("tx_cpl.txt", TX_CPL_BASE, 2 * MSDUS * 16);
endtask

// Slot boundaries that channel access won, for the CCA edge test
longint cca_slot_wins[$];
always @(posedge clk) begin
  if (u_dut.u_chan_access.win_valid) cca_slot_wins.push_back(u_phy.cycle);
end

// Run one contention: hold CCA busy, release it, and raise it again at pulse_on when asked.
// Return the edge the next request rises in and the last slot boundary won before it.
task automatic cca_slot_trial(input longint hold, input bit pulse, input longint pulse_offset,
                              input longint pulse_cycles, output longint idle_at,
                              output longint rise, output longint win);
  longint now;
  longint request_before;
  longint start;
  int unsigned sent;
  now = u_phy.cycle;
  idle_at = now + hold;
  request_before = u_phy.last_txreq_rise;
  sent = u_phy.psdus_sent;
  cca_slot_wins.delete();
  u_phy.schedule_cca(now + 2, idle_at);
  if (pulse) u_phy.schedule_cca(idle_at + pulse_offset, idle_at + pulse_offset + pulse_cycles);
  repeat (4) @(posedge clk);
  u_phy.cca_external = 0;

  // Wait for the request, then for the peer's block ack and a short quiet time
  start = cycle;
  while (u_phy.last_txreq_rise == request_before && cycle - start < 400000) @(posedge clk);
  rise = u_phy.last_txreq_rise;
  win = -1;
  foreach (cca_slot_wins[i]) if (cca_slot_wins[i] <= rise) win = cca_slot_wins[i];
  if (rise == request_before) begin
    fail("no transmit request within 400,000 cycles");
    return;
  end
  wait_psdus(sent + 1, 400000, "PPDU of the trial");
  start = cycle;
  while (u_phy.last_rxend_cycle < u_phy.last_txend_cycle && cycle - start < 100000) begin
    @(posedge clk);
  end
  repeat (2000) @(posedge clk);
endtask

// CCA rises a few cycles before, at and after the slot boundary that ends a zero backoff. A
// request must not rise once the block has seen CCA busy. A request that rises in the edge CCA
// rises was registered before the block could see it, so it is a collision in one slot.
task automatic test_tx_cca_slot();
  localparam int unsigned HOLD_CYC = 64000;
  localparam int unsigned PULSE_CYC = 3000;
  localparam int OFFSETS[8] = '{-2, -1, 0, 1, 2, 3, 4, 5};
  phy_rate_t rate;
  longint idle_at;
  longint rise;
  longint win;
  longint ref_rise;
  longint ref_win;
  int unsigned same_before;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 3000000;
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  reg_write(REG_MAX_MPDUS, 32'd1);

  // AIFSN 2 and a window of zero put every start on the first boundary after AIFS. Change the
  // own address and restore it to draw the backoffs again from the new window.
  reg_write(ACCESS_REG_EDCA_BE, 32'h0000_0002);
  reg_write(REG_OWN_ADDR_LO, u_phy.mac_addr[31:0] ^ 32'h0000_0100);
  reg_write(REG_OWN_ADDR_LO, u_phy.mac_addr[31:0]);
  station_setup(1, u_phy.peer_addr, rate, MAX_MPDU_11454, 1'b0);
  tx_session_setup(0, 1, ACCESS_TID, 12'd0);
  ring_setup(4, TX_RING_BASE, 6);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, 6);
  u_phy.peer_open_session(ACCESS_TID, 12'd0);
  access_queue(4, TX_RING_BASE, 1, ACCESS_TID, 0, $size(OFFSETS) + 1, 32'hCC_0000);
  u_phy.cca_external = 1;
  reg_write(ring_host_reg(4), 32'($size(OFFSETS) + 1));

  // Measure the boundary and the request edge with an idle medium
  cca_slot_trial(HOLD_CYC, 1'b0, 0, 0, idle_at, rise, win);
  ref_rise = rise - idle_at;
  ref_win = win - idle_at;
  progress($sformatf("idle medium: boundary won %0d cycles after CCA fell, request %0d after",
                     ref_win, ref_rise));
  if (win < 0) fail("no slot boundary won before the request");

  // Raise CCA at each offset from the boundary
  foreach (OFFSETS[i]) begin
    longint pulse_on;
    string verdict;
    same_before = u_phy.same_slot_starts;
    cca_slot_trial(HOLD_CYC, 1'b1, ref_win + OFFSETS[i], PULSE_CYC, idle_at, rise, win);
    pulse_on = idle_at + ref_win + OFFSETS[i];
    verdict = (u_phy.same_slot_starts != same_before) ? ", a start in one slot" : "";
    progress($sformatf("CCA seen %0d cycles after the boundary: request %0d cycles after CCA rose%s",
                       OFFSETS[i], rise - pulse_on, verdict));
    write_info($sformatf("cca_offset %0d request_after_cca %0d win_after_idle %0d", OFFSETS[i],
                         rise - pulse_on, win - idle_at));
    if (idle_at + ref_rise < pulse_on) begin
      expect_equal($sformatf("request edge with CCA %0d after the boundary", OFFSETS[i]),
                   64'(rise - idle_at), 64'(ref_rise));
    end else if (idle_at + ref_rise == pulse_on && rise == pulse_on) begin
      expect_equal("starts in one slot counted", u_phy.same_slot_starts, same_before + 1);
    end else if (rise < pulse_on + PULSE_CYC) begin
      fail($sformatf("request %0d cycles after CCA rose %0d cycles after the boundary",
                     rise - pulse_on, OFFSETS[i]));
    end
  end

  // Every MSDU is acknowledged
  wait_completions(TX_CPL_BASE, $size(OFFSETS) + 1, 1000000, "completions");
  for (int i = 0; i < $size(OFFSETS) + 1; i++) begin
    tx_cpl_t cpl;
    cpl = peek128(TX_CPL_BASE + 16 * i);
    expect_equal($sformatf("completion %0d status", i), cpl.status, TXS_OK);
  end
  dump_region("tx_cpl.txt", TX_CPL_BASE, ($size(OFFSETS) + 1) * 16);
endtask

// Run one contention of a non-HT ring frame: hold CCA busy, release it, and raise it again for
// pulse_cycles from pulse_on when asked. Return the edge the next request rises in.
task automatic cca_nonht_trial(input longint hold, input bit pulse, input longint pulse_on_offset,
                               input longint pulse_cycles, output longint idle_at,
                               output longint rise);
  longint now;
  longint request_before;
  longint start;
  int unsigned sent;
  now = u_phy.cycle;
  idle_at = now + hold;
  request_before = u_phy.last_txreq_rise;
  sent = u_phy.psdus_sent;
  u_phy.schedule_cca(now + 2, idle_at);
  if (pulse) begin
    u_phy.schedule_cca(idle_at + pulse_on_offset, idle_at + pulse_on_offset + pulse_cycles);
  end
  repeat (4) @(posedge clk);
  u_phy.cca_external = 0;

  // Wait for the request, the PSDU, its ACK and a short quiet time
  start = cycle;
  while (u_phy.last_txreq_rise == request_before && cycle - start < 400000) @(posedge clk);
  rise = u_phy.last_txreq_rise;
  if (rise == request_before) begin
    fail("no transmit request within 400,000 cycles");
    return;
  end
  wait_psdus(sent + 1, 400000, "PPDU of the trial");
  if (u_phy.psdus_sent == sent + 1) begin
    expect_equal("format of the trial PSDU", u_phy.tx_vector.rate.format, FMT_NON_HT);
    expect_equal("Retry bit of the trial frame", u_phy.tx_psdu[1][3], 1'b0);
  end
  start = cycle;
  while (u_phy.last_rxend_cycle < u_phy.last_txend_cycle && cycle - start < 100000) begin
    @(posedge clk);
  end
  repeat (2000) @(posedge clk);
endtask

// CCA rises in the cycles between the slot boundary a non-HT ring frame wins and its start
// request, which waits for the MPDU check. No request may rise once the block has seen CCA
// busy since the boundary. The frame contends again after AIFS, is sent once and completes, and
// the start given back counts no TXOP and charges no attempt.
task automatic test_tx_cca_nonht();
  localparam int unsigned HOLD_CYC = 64000;
  localparam int unsigned PULSE_CYC = 3000;
  localparam int unsigned EARLIEST = 8;
  localparam int unsigned FRAMES = EARLIEST + 2;
  localparam logic [15:0] CNT_RETRY = 16'h0514;
  localparam logic [15:0] CNT_LATE_START = 16'h052C;
  localparam logic [15:0] CNT_TXOP_WON_BE = 16'h0604;
  longint idle_at;
  longint rise;
  longint ref_rise;
  int unsigned same_before;
  int unsigned given_back;
  logic [31:0] retries;
  logic [31:0] late_starts;
  logic [31:0] txops_won;
  watchdog_cycles = 4000000;
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);

  // AIFSN 2 and a window of zero put every start on the first boundary after AIFS
  reg_write(ACCESS_REG_EDCA_BE, 32'h0000_0002);
  reg_write(REG_OWN_ADDR_LO, u_phy.mac_addr[31:0] ^ 32'h0000_0100);
  reg_write(REG_OWN_ADDR_LO, u_phy.mac_addr[31:0]);
  station_setup(1, u_phy.peer_addr, nonht_rate(4'd4), MAX_MPDU_3895, 1'b0);
  ring_setup(int'(AC_BE), TX_RING_BASE, 6);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, 6);
  access_queue(int'(AC_BE), TX_RING_BASE, 1, ACCESS_TID, 0, FRAMES, 32'hCD_0000);
  u_phy.cca_external = 1;
  reg_write(ring_host_reg(int'(AC_BE)), 32'(FRAMES));

  // Measure the request edge with an idle medium
  cca_nonht_trial(HOLD_CYC, 1'b0, 0, 0, idle_at, rise);
  ref_rise = rise - idle_at;
  progress($sformatf("idle medium: non-HT request %0d cycles after CCA fell, AIFS is %0d",
                     ref_rise, SIFS_CYC + 2 * SLOT_CYC));
  if (ref_rise < SIFS_CYC + 2 * SLOT_CYC) fail("request before AIFS on an idle medium");

  // Raise CCA from EARLIEST cycles before that edge up to the edge itself
  given_back = 0;
  for (int k = EARLIEST; k >= 0; k--) begin
    longint pulse_on;
    string verdict;
    same_before = u_phy.same_slot_starts;
    cca_nonht_trial(HOLD_CYC, 1'b1, ref_rise - k, PULSE_CYC, idle_at, rise);
    pulse_on = idle_at + ref_rise - k;
    verdict = (u_phy.same_slot_starts != same_before) ? ", a start in one slot" : "";
    progress($sformatf("CCA seen %0d cycles before the idle-medium request: request %0d cycles after CCA rose%s",
                       k, rise - pulse_on, verdict));
    write_info($sformatf("nonht_cca_before_request %0d request_after_cca %0d", k, rise - pulse_on));
    if (k == 0 && rise == pulse_on) begin
      expect_equal("starts in one slot counted", u_phy.same_slot_starts, same_before + 1);
    end else if (rise < pulse_on + PULSE_CYC) begin
      fail($sformatf("request %0d cycles after CCA rose %0d cycles before the idle-medium request",
                     rise - pulse_on, k));
    end else if (rise - (pulse_on + PULSE_CYC) < SIFS_CYC + 2 * SLOT_CYC) begin
      fail($sformatf("request %0d cycles after CCA fell, before AIFS",
                     rise - (pulse_on + PULSE_CYC)));
    end
    if (rise >= pulse_on + PULSE_CYC) given_back++;
  end
  progress($sformatf("%0d of %0d starts waited for the medium", given_back, EARLIEST + 1));
  if (given_back < EARLIEST) fail("CCA before the request deferred fewer starts than raised");

  // Every frame went once and is acknowledged, and no trial counted a TXOP or an attempt for a
  // start it gave back
  wait_completions(TX_CPL_BASE, FRAMES, 1000000, "completions");
  expect_equal("PSDUs sent", u_phy.psdus_sent, FRAMES);
  for (int i = 0; i < FRAMES; i++) begin
    tx_cpl_t cpl;
    cpl = peek128(TX_CPL_BASE + 16 * i);
    expect_equal($sformatf("completion %0d status", i), cpl.status, TXS_OK);
    expect_equal($sformatf("completion %0d cookie", i), cpl.cookie, 32'hCD_0000 + 32'(i));
    expect_equal($sformatf("completion %0d retries", i), cpl.retries, 4'd0);
  end
  reg_read(CNT_RETRY, retries);
  reg_read(CNT_LATE_START, late_starts);
  reg_read(CNT_TXOP_WON_BE, txops_won);
  progress($sformatf("CNT_RETRY %0d, CNT_LATE_START %0d, CNT_TXOP_WON(AC_BE) %0d", retries,
                     late_starts, txops_won));
  expect_equal("CNT_RETRY", retries, 32'd0);
  expect_equal("CNT_LATE_START", late_starts, 32'd0);
  expect_equal("CNT_TXOP_WON(AC_BE), one per frame", txops_won, 32'(FRAMES));
  dump_region("tx_cpl.txt", TX_CPL_BASE, FRAMES * 16);
endtask
