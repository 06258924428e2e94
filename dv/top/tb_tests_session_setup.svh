// Transmit sessions written again or ended

localparam logic [15:0] SETUP_REG_BAR_TIMEOUT = 16'h012C;
localparam int unsigned SETUP_RING_EXP = 6;
localparam int unsigned SETUP_WATCH_CYC = 100000;

// Write a transmit session entry with its window, lifetime and valid bit
task automatic session_entry_write(input int unsigned index, input int unsigned station,
                                   input logic [3:0] tid, input logic [11:0] ssn,
                                   input int unsigned win_size, input logic [15:0] lifetime_us,
                                   input bit valid);
  tx_sess_entry_t entry;
  entry = '0;
  entry.valid = valid;
  entry.station = STA_W'(station);
  entry.tid = tid;
  entry.win_size = 7'(win_size);
  entry.ssn = ssn;
  entry.lifetime_us = lifetime_us;
  table_write(TBL_TX_SESS, index, 128'(entry));
endtask

// Reset, one station, session 0 on ring 4 and an empty MSDU log
task automatic setup_session_run(input string name, input phy_rate_t rate,
                                 input logic [31:0] retry_limit, input logic [3:0] tid,
                                 input logic [11:0] ssn, input int unsigned win_size,
                                 input logic [15:0] lifetime_us);
  int fd;
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  reg_write(REG_RETRY_LIMIT, retry_limit);
  station_setup(1, u_phy.peer_addr, rate, MAX_MPDU_7991, 1'b0);
  session_entry_write(0, 1, tid, ssn, win_size, lifetime_us, 1'b1);
  ring_setup(4, TX_RING_BASE, SETUP_RING_EXP);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, 8);
  u_phy.peer_open_session(tid, ssn);
  fd = $fopen({out_dir, "/tx_msdus.txt"}, "w");
  $fwrite(fd, "INFO mac %h peer %h tid %0d ssn %0d rate %h\n", u_phy.mac_addr, u_phy.peer_addr,
          tid, ssn, rate);
  $fclose(fd);
  write_info($sformatf("%s tid %0d ssn %0d win %0d retry_limit %0d", name, tid, ssn, win_size,
                       retry_limit[15:8]));
endtask

// Wait for the block to finish count PSDUs, the last of them a BlockAckReq
task automatic wait_bar_sent(input int unsigned count, input longint timeout, input string what);
  longint start;
  start = cycle;
  while (u_phy.psdus_sent < count || u_phy.tx_vector.rate.format != FMT_NON_HT ||
         u_phy.tx_psdu.size() < 1 || u_phy.tx_psdu[0] != 8'h84) begin
    @(posedge clk);
    if (cycle - start > timeout) begin
      fail($sformatf("%s: no BlockAckReq after %0d cycles, %0d PSDUs sent", what, timeout,
                     u_phy.psdus_sent));
      return;
    end
  end
endtask

// Session ended once every descriptor of eight MSDUs has been read
task automatic test_tx_session_end_held();
  localparam int unsigned MSDUS = 8;
  localparam logic [3:0] TID = 4'd1;
  localparam logic [11:0] SSN = 12'd500;
  phy_rate_t rate;
  longint start;
  longint end_cycle;
  longint free_cycle;
  logic [31:0] hw_index;
  rate = vht_rate(7, 1, BW_80, 1'b0, 1'b0);
  watchdog_cycles = 1500000;
  setup_session_run("tx_session_end_held", rate, 32'h0000_0407, TID, SSN, 16, 16'd0);
  queue_logged(4, TX_RING_BASE, SETUP_RING_EXP, 1, TID, KIND_QOS_DATA, 0, MSDUS, 200,
               32'hC100_0000);
  read_watch_base = TX_RING_BASE;
  read_watch_slots = MSDUS;
  read_first_cycle.delete();
  read_watch_on = 1'b1;

  // Hold the medium busy, so the MPDUs are held and none goes on air before the end
  progress("eight MSDUs of 200 octets on TID 1 from SSN 500, medium busy");
  u_phy.cca_external = 1;
  reg_write(ring_host_reg(4), 32'(MSDUS));
  start = cycle;
  while (read_first_cycle.num() < MSDUS) begin
    repeat (16) @(posedge clk);
    if (cycle - start > 200000) begin
      fail($sformatf("%0d of %0d descriptors read", read_first_cycle.num(), MSDUS));
      break;
    end
  end
  repeat (20 * CYC_PER_US) @(posedge clk);
  read_watch_on = 1'b0;

  // End the session with every MPDU held
  progress("every descriptor read, end the session");
  session_entry_write(0, 1, TID, SSN, 16, 16'd0, 1'b0);
  end_cycle = cycle;
  repeat (10 * CYC_PER_US) @(posedge clk);
  u_phy.cca_external = 0;
  free_cycle = cycle;
  progress("session ended, medium free");
  wait_completions(TX_CPL_BASE, MSDUS, SETUP_WATCH_CYC, "completions after the end");

  // Watch the air for anything of the ended session
  repeat (SETUP_WATCH_CYC) @(posedge clk);
  reg_read(ring_host_reg(4) + 16'd4, hw_index);
  progress($sformatf("ring 4 consumer index %0d, %0d PSDUs sent", hw_index[15:0],
                     u_phy.psdus_sent));
  write_info($sformatf("end_cycle %0d free_cycle %0d msdus %0d hw_index %0d", end_cycle,
                       free_cycle, MSDUS, hw_index[15:0]));
  dump_first_reads("desc_reads.txt");
  dump_region("tx_cpl.txt", TX_CPL_BASE, 2 * MSDUS * 16);
endtask

// Session written again while a BlockAckReq of its earlier setup waits for the medium
task automatic test_tx_session_reset_bar();
  localparam int unsigned MSDUS = 4;
  localparam logic [3:0] TID = 4'd2;
  localparam logic [11:0] SSN = 12'd1000;
  localparam logic [11:0] NEW_SSN = 12'd2000;
  phy_rate_t rate;
  longint write_cycle;
  longint free_cycle;
  rate = vht_rate(7, 1, BW_80, 1'b0, 1'b0);
  watchdog_cycles = 1500000;
  setup_session_run("tx_session_reset_bar", rate, 32'h0000_0101, TID, SSN, 16, 16'd0);
  u_phy.peer_answers = 1'b0;
  queue_logged(4, TX_RING_BASE, SETUP_RING_EXP, 1, TID, KIND_QOS_DATA, 0, MSDUS, 100,
               32'hC200_0000);

  // One unanswered A-MPDU drops all four at the retry limit of 1
  progress("four MSDUs of 100 octets from SSN 1000 to a silent peer, retry limit 1");
  reg_write(ring_host_reg(4), 32'(MSDUS));
  wait_completions(TX_CPL_BASE, MSDUS, 400000, "drops of the first setup");
  u_phy.cca_external = 1;
  if (u_phy.psdus_sent != 1)
    fail($sformatf("%0d PSDUs sent before the medium was held, want the A-MPDU alone",
                   u_phy.psdus_sent));

  // Write the entry again while the BlockAckReq waits for the medium
  repeat (20 * CYC_PER_US) @(posedge clk);
  progress("BlockAckReq due and medium busy, write the session again at SSN 2000");
  session_entry_write(0, 1, TID, NEW_SSN, 16, 16'd0, 1'b1);
  write_cycle = cycle;
  u_phy.peer_open_session(TID, NEW_SSN);
  repeat (2 * CYC_PER_US) @(posedge clk);
  u_phy.cca_external = 0;
  free_cycle = cycle;
  progress("medium free");
  repeat (SETUP_WATCH_CYC) @(posedge clk);
  progress($sformatf("%0d PSDUs sent", u_phy.psdus_sent));
  write_info($sformatf("write_cycle %0d free_cycle %0d msdus %0d new_ssn %0d", write_cycle,
                       free_cycle, MSDUS, NEW_SSN));
  dump_region("tx_cpl.txt", TX_CPL_BASE, 2 * MSDUS * 16);
endtask

// Session written again while the timeout of its earlier setup's BlockAckReq runs
task automatic test_tx_session_reset_timeout();
  localparam int unsigned MSDUS = 4;
  localparam logic [3:0] TID = 4'd2;
  localparam logic [11:0] SSN = 12'd1000;
  localparam logic [11:0] NEW_SSN = 12'd2000;
  phy_rate_t rate;
  longint bar_end;
  longint write_cycle;
  rate = vht_rate(7, 1, BW_80, 1'b0, 1'b0);
  watchdog_cycles = 2000000;
  setup_session_run("tx_session_reset_timeout", rate, 32'h0000_0101, TID, SSN, 16, 16'd0);
  reg_write(SETUP_REG_BAR_TIMEOUT, 32'd300);
  u_phy.peer_answers = 1'b0;
  queue_logged(4, TX_RING_BASE, SETUP_RING_EXP, 1, TID, KIND_QOS_DATA, 0, MSDUS, 100,
               32'hC300_0000);

  // The A-MPDU and then a BlockAckReq go unanswered
  progress("four MSDUs of 100 octets from SSN 1000 to a silent peer, BAR_TIMEOUT 300 us");
  reg_write(ring_host_reg(4), 32'(MSDUS));
  wait_bar_sent(2, 600000, "BlockAckReq of the first setup");
  bar_end = cycle;

  // Set the session up again 5 us after the BlockAckReq, with a peer that answers
  repeat (5 * CYC_PER_US) @(posedge clk);
  progress("5 us after the BlockAckReq, write the session again at SSN 2000");
  session_entry_write(0, 1, TID, NEW_SSN, 16, 16'd0, 1'b1);
  write_cycle = cycle;
  u_phy.peer_open_session(TID, NEW_SSN);
  u_phy.peer_answers = 1'b1;
  queue_logged(4, TX_RING_BASE, SETUP_RING_EXP, 1, TID, KIND_QOS_DATA, MSDUS, MSDUS, 100,
               32'hC300_0000);
  reg_write(ring_host_reg(4), 32'(2 * MSDUS));
  wait_completions(TX_CPL_BASE, 2 * MSDUS, 800000, "completions of both setups", 500000);
  repeat (300 * CYC_PER_US) @(posedge clk);
  progress($sformatf("%0d PSDUs sent, %0d responses", u_phy.psdus_sent, u_phy.responses_sent));
  write_info($sformatf("bar_end %0d write_cycle %0d msdus %0d new_ssn %0d", bar_end, write_cycle,
                       MSDUS, NEW_SSN));
  dump_region("tx_cpl.txt", TX_CPL_BASE, 3 * MSDUS * 16);
endtask
