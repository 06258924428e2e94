// Peers that stop answering

localparam logic [47:0] SILENT_ADDR = 48'h02_00_00_00_44_02;
localparam int unsigned SILENT_MSDUS = 64;
localparam int unsigned SILENT_LENGTH = 400;
localparam int unsigned SILENT_BUSY_MSDUS = 360;
localparam int unsigned SILENT_MAX_MPDUS = 8;
localparam int unsigned SILENT_RETRY_LIMIT = 3;
localparam int unsigned SILENT_BAR_TIMEOUT_US = 200;
localparam int unsigned SILENT_BA_TIMEOUT_US = 45;
localparam int unsigned SILENT_QUANTUM_US = 150;
localparam int unsigned SILENT_AIFSN = 3;
localparam int unsigned SILENT_CWMAX = 15;
localparam int unsigned SILENT_WINDOW_US = 1500;
localparam logic [AXI_ADDR_W-1:0] SILENT_RING_B = TX_RING_BASE + 'h2000;
localparam logic [AXI_ADDR_W-1:0] SILENT_RING_C = TX_RING_BASE + 'h4000;

// Completions seen so far, by ring
int unsigned silent_scanned = 0;
int unsigned silent_done[int unsigned];
int unsigned silent_ok[int unsigned];
longint silent_first_busy = -1;

// Count the completions written since the last scan
function automatic void silent_scan();
  tx_cpl_t cpl;
  cpl = peek128(TX_CPL_BASE + 16 * silent_scanned);
  while (cpl.phase && silent_scanned < 512) begin
    int unsigned ring;
    ring = int'(cpl.ring);
    if (!silent_done.exists(ring)) begin
      silent_done[ring] = 0;
      silent_ok[ring]   = 0;
    end
    silent_done[ring]++;
    if (cpl.status == TXS_OK) silent_ok[ring]++;
    if (ring == 6 && silent_first_busy < 0) silent_first_busy = cycle;
    silent_scanned++;
    cpl = peek128(TX_CPL_BASE + 16 * silent_scanned);
  end
endfunction

function automatic int unsigned silent_done_count(input int unsigned ring);
  return silent_done.exists(ring) ? silent_done[ring] : 0;
endfunction

function automatic int unsigned silent_ok_count(input int unsigned ring);
  return silent_ok.exists(ring) ? silent_ok[ring] : 0;
endfunction

// Two sessions to a station that goes silent, a third to one that keeps answering
task automatic test_tx_silent_peers();
  phy_rate_t rate;
  longint ampdu_cyc;
  longint ba_cyc;
  longint exchange_cyc;
  longint access_cyc;
  longint per_round;
  longint bound_cyc;
  longint silence_cycle;
  longint done_cycle;
  int unsigned rounds;
  logic [31:0] tsf_silence;
  logic [31:0] tsf_done;
  logic [31:0] tsf_end;
  int fd;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 12000000;
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  reg_write(REG_RETRY_LIMIT, 32'((SILENT_RETRY_LIMIT << 8) | SILENT_RETRY_LIMIT));
  reg_write(REG_MAX_MPDUS, 32'(SILENT_MAX_MPDUS));
  reg_write(16'h0128, 32'(SILENT_BA_TIMEOUT_US));
  reg_write(16'h012C, 32'(SILENT_BAR_TIMEOUT_US));
  reg_write(16'h0138, 32'(SILENT_QUANTUM_US));
  reg_write(REG_EDCA_BE, 32'h0000_0400 | 32'h30 | 32'(SILENT_AIFSN));
  station_setup(1, u_phy.peer_addr, rate, MAX_MPDU_11454, 1'b0);
  station_setup(2, SILENT_ADDR, rate, MAX_MPDU_11454, 1'b0);
  tx_session_setup(0, 2, 4'd0, 12'd0);
  tx_session_setup(1, 2, 4'd3, 12'd0);
  tx_session_setup(2, 1, 4'd0, 12'd0);
  ring_setup(4, TX_RING_BASE, 7);
  ring_setup(5, SILENT_RING_B, 7);
  ring_setup(6, SILENT_RING_C, 9);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, 9);
  u_phy.peer2_addr = SILENT_ADDR;
  u_phy.peer2_open_session(4'd0, 12'd0);
  u_phy.peer2_open_session(4'd3, 12'd0);
  u_phy.peer_open_session(4'd0, 12'd0);

  // Bound on the drain of a silent session once its station stops answering:
  //   (L + 2) x (BAR_TIMEOUT + (2 + K) x (T_access + T_exchange))
  // L is the retry limit. Every round charges one attempt, and the first two
  // rounds cover the exchange on air at the silence. A round holds one access
  // of each silent session and K of the answering one, where
  //   K = ceil(DRR_QUANTUM / T_ampdu) + 1
  //   T_access = AIFS + CWmax slots
  //   T_exchange = T_ampdu + SIFS + T_blockack at 6 Mb/s + BA_TIMEOUT
  ampdu_cyc = longint'(ppdu_cycles(rate, SILENT_MAX_MPDUS * (SILENT_LENGTH + 40)));
  ba_cyc = longint'(ppdu_cycles(nonht_rate(4'd0), 32));
  exchange_cyc = ampdu_cyc + SIFS_CYC + ba_cyc + SILENT_BA_TIMEOUT_US * CYC_PER_US;
  access_cyc = SIFS_CYC + (SILENT_AIFSN + SILENT_CWMAX) * SLOT_CYC;
  rounds = (SILENT_QUANTUM_US * CYC_PER_US + ampdu_cyc - 1) / ampdu_cyc + 1;
  per_round = SILENT_BAR_TIMEOUT_US * CYC_PER_US + (2 + rounds) * (access_cyc + exchange_cyc);
  bound_cyc = (SILENT_RETRY_LIMIT + 2) * per_round;
  progress($sformatf("drain bound %0d us (A-MPDU %0d us, exchange %0d us, access %0d us, K %0d)",
                     bound_cyc / CYC_PER_US, ampdu_cyc / CYC_PER_US, exchange_cyc / CYC_PER_US,
                     access_cyc / CYC_PER_US, rounds));

  // Queue both silent sessions and the busy one
  fd = $fopen({out_dir, "/tx_msdus.txt"}, "w");
  $fwrite(fd, "INFO mac %h peer %h silent %h\n", u_phy.mac_addr, u_phy.peer_addr, SILENT_ADDR);
  $fclose(fd);
  queue_logged(4, TX_RING_BASE, 7, 2, 4'd0, KIND_QOS_DATA, 0, SILENT_MSDUS, SILENT_LENGTH,
               32'hA400_0000);
  queue_logged(5, SILENT_RING_B, 7, 2, 4'd3, KIND_QOS_DATA, 0, SILENT_MSDUS, SILENT_LENGTH,
               32'hA500_0000);
  queue_logged(6, SILENT_RING_C, 9, 1, 4'd0, KIND_QOS_DATA, 0, SILENT_BUSY_MSDUS, SILENT_LENGTH,
               32'hA600_0000);
  silent_scanned = 0;
  silent_done.delete();
  silent_ok.delete();
  silent_first_busy = -1;
  progress("three sessions on AC_BE, two of them to the station that will go silent");
  reg_write(ring_host_reg(4), 32'(SILENT_MSDUS));
  reg_write(ring_host_reg(5), 32'(SILENT_MSDUS));
  reg_write(ring_host_reg(6), 32'(SILENT_BUSY_MSDUS));

  // Go silent once both sessions have delivered some MSDUs and the busy one has run a window
  do begin
    repeat (64) @(posedge clk);
    silent_scan();
  end while (silent_ok_count(4) < 8 || silent_ok_count(5) < 8 ||
             silent_first_busy < 0 || cycle < silent_first_busy + SILENT_WINDOW_US * CYC_PER_US);
  if (silent_done_count(4) >= SILENT_MSDUS || silent_done_count(5) >= SILENT_MSDUS)
    fail("a silent session finished before its station went silent");
  u_phy.peer2_addr = '0;
  silence_cycle = cycle;
  reg_read(16'h0200, tsf_silence);
  progress($sformatf("station 2 silent after %0d and %0d MSDUs delivered",
                     silent_ok_count(4), silent_ok_count(5)));

  // Wait for every MSDU of both silent sessions, up to the bound
  while (silent_done_count(4) + silent_done_count(5) < 2 * SILENT_MSDUS &&
         cycle < silence_cycle + bound_cyc) begin
    repeat (256) @(posedge clk);
    silent_scan();
  end
  done_cycle = cycle;
  reg_read(16'h0200, tsf_done);
  if (silent_done_count(4) + silent_done_count(5) < 2 * SILENT_MSDUS) begin
    fail($sformatf("silent sessions: %0d and %0d of %0d MSDUs completed within the bound of %0d us",
                   silent_done_count(4), silent_done_count(5), SILENT_MSDUS,
                   bound_cyc / CYC_PER_US));
  end else begin
    progress($sformatf("silent sessions drained %0d us after the silence",
                       (done_cycle - silence_cycle) / CYC_PER_US));
  end

  // Measure the busy session for one more window
  repeat (SILENT_WINDOW_US * CYC_PER_US) @(posedge clk);
  silent_scan();
  reg_read(16'h0200, tsf_end);
  if (silent_done_count(6) >= SILENT_BUSY_MSDUS)
    fail("the busy session ran out of MSDUs before the end of the last window");
  write_info($sformatf(
             "tsf_silence %0d tsf_done %0d tsf_end %0d bound_us %0d window_us %0d msdus %0d max_mpdus %0d",
             tsf_silence, tsf_done, tsf_end, bound_cyc / CYC_PER_US, SILENT_WINDOW_US,
             SILENT_MSDUS, SILENT_MAX_MPDUS));
  progress($sformatf("busy session: %0d completions, %0d PSDUs sent", silent_done_count(6),
                     u_phy.psdus_sent));
  dump_region("tx_cpl.txt", TX_CPL_BASE, silent_scanned * 16);
endtask
