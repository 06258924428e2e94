// Session entry writes against granted exchanges

localparam int unsigned SWRITE_RING_EXP = 8;
localparam int unsigned SWRITE_CPL_EXP = 9;
localparam int unsigned SWRITE_WIN = 16;
localparam int unsigned SWRITE_LENGTH = 200;
localparam int unsigned SWRITE_SSN_STEP = 1000;
localparam int unsigned SWRITE_STAGE_CYC = 30000;
localparam int unsigned SWRITE_SETTLE_CYC = 200 * CYC_PER_US;
localparam int unsigned SWRITE_STALL_CYC = 200000;
localparam int unsigned SWRITE_WAIT_CYC = 200000;
localparam int unsigned SWRITE_SLOT_CYC = 2880;
localparam logic [15:0] SWRITE_REG_EDCA_BK = 16'h0140;
localparam logic [AXI_ADDR_W-1:0] SWRITE_RING_STRIDE = 40'h2000;

// AIFSN 2 with CWmin and CWmax 0, so a start follows the idle medium by a fixed time
localparam logic [31:0] SWRITE_EDCA = 32'h0000_0002;

typedef enum int {
  SWRITE_AT_NONE,
  SWRITE_AT_FREE,
  SWRITE_AT_REQ,
  SWRITE_AT_TXEND,
  SWRITE_AT_RXSTART,
  SWRITE_AT_RXEND
} swrite_anchor_e;

typedef struct {
  swrite_anchor_e anchor;
  int             index;
  int             offset;
} swrite_place_t;

localparam logic [3:0] SWRITE_TIDS[2] = '{4'd6, 4'd7};

int swrite_fd = 0;
int unsigned swrite_posted[2];
logic [11:0] swrite_ssn[2];
longint swrite_cal[int];
longint swrite_latency = 1;
bit swrite_abort = 1'b0;

// Register port takes of the table command, and the medium events of a round
// The port has taken a write once it holds both address and data, so the later handshake counts.
longint swrite_aw_take = 0;
longint swrite_w_take = 0;
bit swrite_watch = 1'b0;
logic swrite_req_prev = 1'b0;
longint swrite_reqs[$];
longint swrite_txends[$];
longint swrite_rxstarts[$];
longint swrite_rxends[$];

always @(posedge clk) begin
  if (host_reg_aw_valid && reg_host_aw_ready && host_reg_aw.addr == REG_TBL_CMD)
    swrite_aw_take <= cycle;
  if (host_reg_w_valid && reg_host_w_ready) swrite_w_take <= cycle;
  swrite_req_prev <= mac_phy_txstart_valid;
  if (swrite_watch) begin
    if (mac_phy_txstart_valid && !swrite_req_prev) swrite_reqs.push_back(cycle);
    if (phy_mac_txend) swrite_txends.push_back(cycle);
    if (phy_mac_rxstart) swrite_rxstarts.push_back(cycle);
    if (phy_mac_rxend) swrite_rxends.push_back(cycle);
  end
end

function automatic logic [AXI_ADDR_W-1:0] swrite_ring_base(input int unsigned session);
  return TX_RING_BASE + AXI_ADDR_W'(session) * SWRITE_RING_STRIDE;
endfunction

// Reset with fixed backoffs, one station and the given sessions on rings 4 and 5
task automatic swrite_setup(input string name, input int unsigned sessions,
                            input int unsigned txop_us, input logic [15:0] rts_threshold,
                            input int unsigned max_mpdus);
  phy_rate_t rate;
  int fd;
  rate = vht_rate(7, 1, BW_80, 1'b0, 1'b0);
  apply_reset($urandom_range(40, 8));
  basic_setup(32'd0);
  for (int ac = 0; ac < 4; ac++)
    reg_write(16'(SWRITE_REG_EDCA_BK + 4 * ac), 32'(txop_us << 16) | SWRITE_EDCA);

  // Change the own address and back, so every category draws again from CWmin 0
  reg_write(REG_OWN_ADDR_LO, u_phy.mac_addr[31:0] ^ 32'h0000_0100);
  reg_write(REG_OWN_ADDR_LO, u_phy.mac_addr[31:0]);
  reg_write(REG_RTS_THRESHOLD, 32'(rts_threshold));
  reg_write(REG_MAX_MPDUS, 32'(max_mpdus));
  reg_write(REG_CTRL, CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  station_setup(0, u_phy.peer_addr, rate, MAX_MPDU_7991, 1'b0);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, SWRITE_CPL_EXP);
  fd = $fopen({out_dir, "/tx_msdus.txt"}, "w");
  $fwrite(fd, "INFO mac %h peer %h rate %h\n", u_phy.mac_addr, u_phy.peer_addr, rate);
  $fclose(fd);
  swrite_fd = $fopen({out_dir, "/swrite.txt"}, "w");
  for (int s = 0; s < 2; s++) begin
    swrite_posted[s] = 0;
    swrite_ssn[s] = 12'(100 + 1500 * s);
  end
  for (int s = 0; s < int'(sessions); s++) begin
    session_entry_write(s, 0, SWRITE_TIDS[s], swrite_ssn[s], SWRITE_WIN, 16'd0, 1'b1);
    ring_setup(4 + s, swrite_ring_base(s), SWRITE_RING_EXP);
    u_phy.peer_open_session(SWRITE_TIDS[s], swrite_ssn[s]);
    $fwrite(swrite_fd, "SETUP %0d %0d %0d %0d\n", s, SWRITE_TIDS[s], swrite_ssn[s], cycle);
  end
  write_info($sformatf(
             "%s sessions %0d txop_us %0d rts_threshold %0d max_mpdus %0d",
             name,
             sessions,
             txop_us,
             rts_threshold,
             max_mpdus
             ));
  swrite_cal.delete();
  swrite_abort = 1'b0;
endtask

// Queue count MSDUs on a session ring and write its producer index
task automatic swrite_post(input int unsigned round, input int unsigned session,
                           input int unsigned count);
  queue_logged(4 + session, swrite_ring_base(session), SWRITE_RING_EXP, 0, SWRITE_TIDS[session],
               KIND_QOS_DATA, swrite_posted[session], count, SWRITE_LENGTH,
               32'hD000_0000 | 32'(session << 16));
  swrite_posted[session] += count;
  reg_write(ring_host_reg(4 + session), 32'(swrite_posted[session]));
  $fwrite(swrite_fd, "POST %0d %0d %0d %0d %0d\n", round, session,
          swrite_posted[session] - count, count, cycle);
endtask

// Load a new setup of a session into the table window, short of its command
task automatic swrite_stage(input int unsigned session, input logic [11:0] ssn);
  tx_sess_entry_t entry;
  logic [127:0] data;
  entry = '0;
  entry.valid = 1'b1;
  entry.station = STA_W'(0);
  entry.tid = SWRITE_TIDS[session];
  entry.win_size = 7'(SWRITE_WIN);
  entry.ssn = ssn;
  data = 128'(entry);
  reg_write(REG_TBL_TABLE, 32'(TBL_TX_SESS));
  reg_write(REG_TBL_INDEX, 32'(session));
  for (int i = 0; i < 4; i++) reg_write(16'(REG_TBL_DATA0 + 4 * i), data[32*i+:32]);
endtask

// Issue the loaded command so the port takes it at cycle target, then wait for DONE
task automatic swrite_fire(input int unsigned round, input int unsigned session,
                           input logic [11:0] ssn, input longint target, input string what);
  longint posted;
  longint take;
  logic [31:0] status;

  // Aim with the latency of the last command
  while (cycle < target - swrite_latency) @(posedge clk);
  posted = cycle;
  reg_write(REG_TBL_CMD, 32'h1);
  take = swrite_aw_take > swrite_w_take ? swrite_aw_take : swrite_w_take;
  swrite_latency = take - posted;
  u_phy.peer_open_session(SWRITE_TIDS[session], ssn);
  do begin
    reg_read(REG_TBL_STATUS, status);
    if (cycle - posted > SWRITE_WAIT_CYC) begin
      fail($sformatf("round %0d: session write not done within %0d cycles", round, SWRITE_WAIT_CYC
           ));
      swrite_abort = 1'b1;
      break;
    end
  end while (status[0] || !status[1]);
  if (status[2]) fail($sformatf("round %0d: session write refused", round));
  swrite_ssn[session] = ssn;
  $fwrite(swrite_fd, "WRITE %0d %0d %0d %0d %0d %0d %s\n", round, session, ssn, take, cycle,
          take - target, what);
  progress($sformatf(
           "round %0d: session %0d entry taken at cycle %0d (%0d from the target), SSN %0d, %s",
           round,
           session,
           take,
           take - target,
           ssn,
           what
           ));
endtask

// Cycle of a medium event of the round, or -1
function automatic longint swrite_event(input swrite_anchor_e anchor, input int index);
  case (anchor)
    SWRITE_AT_REQ: return index < swrite_reqs.size() ? swrite_reqs[index] : -1;
    SWRITE_AT_TXEND: return index < swrite_txends.size() ? swrite_txends[index] : -1;
    SWRITE_AT_RXSTART: return index < swrite_rxstarts.size() ? swrite_rxstarts[index] : -1;
    SWRITE_AT_RXEND: return index < swrite_rxends.size() ? swrite_rxends[index] : -1;
    default: return -1;
  endcase
endfunction

// Wait until the medium has been quiet for a settle time, so no exchange spills into the next round
task automatic swrite_settle(input int unsigned round);
  longint start;
  longint last;
  start = cycle;
  forever begin
    last = start;
    if (swrite_reqs.size() != 0 && swrite_reqs[$] > last) last = swrite_reqs[$];
    if (swrite_txends.size() != 0 && swrite_txends[$] > last) last = swrite_txends[$];
    if (swrite_rxends.size() != 0 && swrite_rxends[$] > last) last = swrite_rxends[$];
    if (!u_phy.tx_active && !u_phy.rx_active && !mac_phy_txstart_valid &&
        cycle - last > SWRITE_SETTLE_CYC)
      break;
    if (cycle - start > SWRITE_WAIT_CYC) begin
      fail($sformatf("round %0d: the medium did not settle within %0d cycles", round,
                     SWRITE_WAIT_CYC));
      swrite_abort = 1'b1;
      break;
    end
    repeat (64) @(posedge clk);
  end
endtask

function automatic int swrite_key(input swrite_anchor_e anchor, input int index);
  return 1000 * int'(anchor) + index;
endfunction

// One round: MSDUs posted under a busy medium, the medium freed on a slot boundary,
// and the entry of one session written at a place taken from the calibration round
task automatic swrite_round(input int unsigned round, input int unsigned counts[2],
                            input int unsigned first, input int unsigned session,
                            input swrite_place_t place);
  longint freed;
  longint target;
  logic [11:0] new_ssn;
  int unsigned total;
  logic [127:0] last;
  string what;

  // Post under a busy medium and let the plans be built and staged
  u_phy.cca_external = 1;
  for (int k = 0; k < 2; k++) begin
    int unsigned s;
    s = (first + k) % 2;
    if (counts[s] != 0) swrite_post(round, s, counts[s]);
  end
  repeat (SWRITE_STAGE_CYC) @(posedge clk);
  new_ssn = swrite_ssn[session] + 12'(SWRITE_SSN_STEP);
  if (place.anchor != SWRITE_AT_NONE) swrite_stage(session, new_ssn);

  // Free the medium on a slot boundary and watch the exchanges that follow
  swrite_reqs.delete();
  swrite_txends.delete();
  swrite_rxstarts.delete();
  swrite_rxends.delete();
  while (cycle % SWRITE_SLOT_CYC != 0) @(posedge clk);
  u_phy.cca_external = 0;
  freed = cycle;
  swrite_watch = 1'b1;
  $fwrite(swrite_fd, "FREE %0d %0d\n", round, freed);

  // Write the entry at the round's place
  if (place.anchor != SWRITE_AT_NONE) begin
    what = $sformatf("%s %0d %0d", place.anchor.name(), place.index, place.offset);
    if (place.anchor == SWRITE_AT_FREE) begin
      target = freed + place.offset;
    end else if (!swrite_cal.exists(swrite_key(place.anchor, place.index))) begin
      fail($sformatf("round %0d: the calibration round saw no %s %0d", round, place.anchor.name(),
                     place.index));
      swrite_abort = 1'b1;
      return;
    end else begin
      target = freed + swrite_cal[swrite_key(place.anchor, place.index)] + place.offset;
    end
    progress($sformatf(
             "round %0d: medium free at cycle %0d, session %0d entry aimed at cycle %0d (%s)",
             round,
             freed,
             session,
             target,
             what
             ));
    $fwrite(swrite_fd, "PLACE %0d %0d %s %0d %0d %0d\n", round, session, place.anchor.name(),
            place.index, place.offset, target);
    swrite_fire(round, session, new_ssn, target, what);
    if (swrite_abort) return;
  end else begin
    progress($sformatf("round %0d: medium free at cycle %0d, no write", round, freed));
  end

  // Let every MSDU so far complete
  total = swrite_posted[0] + swrite_posted[1];
  wait_completions(TX_CPL_BASE, total, 4000000, $sformatf("round %0d", round), SWRITE_STALL_CYC);
  last = peek128(TX_CPL_BASE + 16 * (total - 1));
  if (!last[63]) swrite_abort = 1'b1;
  swrite_settle(round);
  swrite_watch = 1'b0;

  // Report what the round saw on the medium
  $fwrite(swrite_fd, "SEEN %0d %0d %0d %0d %0d\n", round, swrite_reqs.size(), swrite_txends.size(),
          swrite_rxstarts.size(), swrite_rxends.size());
  progress($sformatf(
           "round %0d: %0d start requests, first at +%0d, %0d receptions, last end at +%0d",
           round,
           swrite_reqs.size(),
           swrite_reqs.size() != 0 ? swrite_reqs[0] - freed : -1,
           swrite_rxends.size(),
           swrite_rxends.size() != 0 ? swrite_rxends[$] - freed : -1
           ));
  if (place.anchor == SWRITE_AT_NONE && swrite_cal.size() == 0) begin
    for (int a = SWRITE_AT_REQ; a <= SWRITE_AT_RXEND; a++) begin
      swrite_anchor_e anchor;
      anchor = swrite_anchor_e'(a);
      for (int i = 0; swrite_event(anchor, i) >= 0; i++) begin
        swrite_cal[swrite_key(anchor, i)] = swrite_event(anchor, i) - freed;
        $fwrite(swrite_fd, "CAL %s %0d %0d\n", anchor.name(), i, swrite_event(anchor, i) - freed);
        progress($sformatf("calibration: %s %0d at +%0d", anchor.name(), i,
                           swrite_event(anchor, i) - freed));
      end
    end
  end
endtask

// Run the rounds after a calibration round, end with a plain round and dump the run
task automatic swrite_run(input swrite_place_t places[$], input int unsigned counts[2],
                          input int unsigned firsts[$], input int unsigned session);
  swrite_place_t none;
  none = '{SWRITE_AT_NONE, 0, 0};
  swrite_round(0, counts, firsts[0], session, none);
  foreach (places[r]) begin
    if (swrite_abort) break;
    swrite_round(r + 1, counts, firsts[(r+1)%firsts.size()], session, places[r]);
  end
  if (!swrite_abort) swrite_round(places.size() + 1, counts, firsts[0], session, none);
  if (swrite_abort) fail("a round did not complete, the sweep ended");
  progress($sformatf(
           "%0d and %0d MSDUs posted, %0d PSDUs sent", swrite_posted[0], swrite_posted[1],
           u_phy.psdus_sent));
  $fwrite(swrite_fd, "END %0d %0d %0d\n", swrite_posted[0], swrite_posted[1], cycle);
  $fclose(swrite_fd);
  swrite_fd = 0;
  dump_region("tx_cpl.txt", TX_CPL_BASE, (1 << SWRITE_CPL_EXP) * 16);
endtask

// Entry written between an RTS that protects its A-MPDU and the A-MPDU's request
task automatic test_tx_session_write_rts();
  swrite_place_t places[$];
  int unsigned counts[2];
  watchdog_cycles = 8000000;
  counts = '{3, 0};
  places = '{
      '{SWRITE_AT_REQ, 0, -4},
      '{SWRITE_AT_REQ, 0, -1},
      '{SWRITE_AT_REQ, 0, 0},
      '{SWRITE_AT_REQ, 0, 1},
      '{SWRITE_AT_REQ, 0, 2},
      '{SWRITE_AT_REQ, 0, 8},
      '{SWRITE_AT_REQ, 0, 300},
      '{SWRITE_AT_TXEND, 0, -1},
      '{SWRITE_AT_TXEND, 0, 0},
      '{SWRITE_AT_TXEND, 0, 1},
      '{SWRITE_AT_TXEND, 0, 2500},
      '{SWRITE_AT_RXSTART, 0, 0},
      '{SWRITE_AT_RXSTART, 0, 2000},
      '{SWRITE_AT_RXEND, 0, -1},
      '{SWRITE_AT_RXEND, 0, 0},
      '{SWRITE_AT_RXEND, 0, 1},
      '{SWRITE_AT_RXEND, 0, 2},
      '{SWRITE_AT_RXEND, 0, 4},
      '{SWRITE_AT_RXEND, 0, 16},
      '{SWRITE_AT_RXEND, 0, 64},
      '{SWRITE_AT_REQ, 1, -24},
      '{SWRITE_AT_REQ, 1, -12},
      '{SWRITE_AT_REQ, 1, -8},
      '{SWRITE_AT_REQ, 1, -7},
      '{SWRITE_AT_REQ, 1, -6},
      '{SWRITE_AT_REQ, 1, -5},
      '{SWRITE_AT_REQ, 1, -4},
      '{SWRITE_AT_REQ, 1, -3},
      '{SWRITE_AT_REQ, 1, -2},
      '{SWRITE_AT_REQ, 1, -1},
      '{SWRITE_AT_REQ, 1, 0},
      '{SWRITE_AT_REQ, 1, 1},
      '{SWRITE_AT_REQ, 1, 4}
  };
  swrite_setup("tx_session_write_rts", 1, 0, 16'd100, 64);
  swrite_run(places, counts, '{0}, 0);
endtask

// Entry of the session of a TXOP continuation written around the first block ack
task automatic test_tx_session_write_txop();
  swrite_place_t places[$];
  int unsigned counts[2];
  watchdog_cycles = 9000000;
  counts = '{6, 0};
  places = '{
      '{SWRITE_AT_REQ, 0, 200},
      '{SWRITE_AT_TXEND, 0, 0},
      '{SWRITE_AT_TXEND, 0, 2500},
      '{SWRITE_AT_RXSTART, 0, 0},
      '{SWRITE_AT_RXSTART, 0, 4000},
      '{SWRITE_AT_RXEND, 0, -2},
      '{SWRITE_AT_RXEND, 0, -1},
      '{SWRITE_AT_RXEND, 0, 0},
      '{SWRITE_AT_RXEND, 0, 1},
      '{SWRITE_AT_RXEND, 0, 2},
      '{SWRITE_AT_RXEND, 0, 4},
      '{SWRITE_AT_RXEND, 0, 8},
      '{SWRITE_AT_RXEND, 0, 16},
      '{SWRITE_AT_RXEND, 0, 32},
      '{SWRITE_AT_RXEND, 0, 64},
      '{SWRITE_AT_RXEND, 0, 128},
      '{SWRITE_AT_RXEND, 0, 256},
      '{SWRITE_AT_REQ, 1, -24},
      '{SWRITE_AT_REQ, 1, -12},
      '{SWRITE_AT_REQ, 1, -8},
      '{SWRITE_AT_REQ, 1, -7},
      '{SWRITE_AT_REQ, 1, -6},
      '{SWRITE_AT_REQ, 1, -5},
      '{SWRITE_AT_REQ, 1, -4},
      '{SWRITE_AT_REQ, 1, -3},
      '{SWRITE_AT_REQ, 1, -2},
      '{SWRITE_AT_REQ, 1, -1},
      '{SWRITE_AT_REQ, 1, 0},
      '{SWRITE_AT_REQ, 1, 1},
      '{SWRITE_AT_REQ, 1, 4}
  };
  swrite_setup("tx_session_write_txop", 1, 1000, 16'hFFFF, 3);
  swrite_run(places, counts, '{0}, 0);
endtask

// Entry of one of two sessions of a category written while its plan waits
task automatic test_tx_session_write_other();
  swrite_place_t places[$];
  int unsigned counts[2];
  watchdog_cycles = 9000000;
  counts = '{3, 3};
  places = '{
      '{SWRITE_AT_FREE, 0, 0},
      '{SWRITE_AT_FREE, 0, 0},
      '{SWRITE_AT_FREE, 0, 5000},
      '{SWRITE_AT_FREE, 0, 5000},
      '{SWRITE_AT_REQ, 0, -12},
      '{SWRITE_AT_REQ, 0, -12},
      '{SWRITE_AT_REQ, 0, -6},
      '{SWRITE_AT_REQ, 0, -6},
      '{SWRITE_AT_REQ, 0, -3},
      '{SWRITE_AT_REQ, 0, -3},
      '{SWRITE_AT_REQ, 0, -2},
      '{SWRITE_AT_REQ, 0, -2},
      '{SWRITE_AT_REQ, 0, -1},
      '{SWRITE_AT_REQ, 0, -1},
      '{SWRITE_AT_REQ, 0, 0},
      '{SWRITE_AT_REQ, 0, 0},
      '{SWRITE_AT_REQ, 0, 1},
      '{SWRITE_AT_REQ, 0, 1},
      '{SWRITE_AT_RXEND, 0, 0},
      '{SWRITE_AT_RXEND, 0, 0},
      '{SWRITE_AT_REQ, 1, -4},
      '{SWRITE_AT_REQ, 1, -4},
      '{SWRITE_AT_REQ, 1, -1},
      '{SWRITE_AT_REQ, 1, -1}
  };
  swrite_setup("tx_session_write_other", 2, 0, 16'hFFFF, 64);
  swrite_run(places, counts, '{0, 1}, 0);
endtask
